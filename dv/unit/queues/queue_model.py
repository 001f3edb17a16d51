"""Reference model of one ingress lane queue, checked against the network words."""
from collections import deque
from dataclasses import dataclass, field

QUEUE_DEPTH = 128
WINDOW_DEPTH = 4
SEAL_SPAN = 32
DROP_MAX = 4095
XING_MASK = 0xFFFF_FFFF

FLAG_TRUNCATED = 1
FLAG_LATE = 2
FLAG_ERROR = 4
FLAG_LOST = 8

KIND_HIT = 0
KIND_CLOSE = 1

CLUSTER_CODE = 0x1FF


def wrap(value):
    return value & XING_MASK


def distance(a, b):
    """a - b as a signed 32-bit number."""
    diff = wrap(a - b)
    return diff - (1 << 32) if diff >> 31 else diff


@dataclass
class LaneEntry:
    kind: int
    xing: int
    data: int


@dataclass
class Close:
    start: int
    end: int
    dropped: int
    flags: int
    run_flagged: bool
    # The lane's mask removed a hit of the first crossing
    masked: bool = False
    # Markers sent so far, per bank, counted from the first crossing's bank
    sent: dict = field(default_factory=dict)
    total_sent: int = 0

    def length(self):
        return distance(self.end, self.start) + 1

    def next_of(self, offset, num_links):
        """Oldest crossing of the run still without its marker whose bank is
        offset banks past the bank of the run's first crossing, or None."""
        step = offset + num_links * self.sent.get(offset, 0)
        return wrap(self.start + step) if step < self.length() else None

    def marker_data(self, xing):
        first = xing == self.start
        dropped = self.dropped if first else 0
        flags = self.flags if (first or self.run_flagged) else 0
        masked = self.masked and first
        return (int(masked) << 16) | (flags << 12) | dropped


@dataclass
class Hit:
    xing: int
    data: int


def close_info(data):
    return data & 0xFFF, (data >> 12) & 0xF, bool((data >> 16) & 1), bool((data >> 17) & 1)


class LaneModel:
    """Admission, overflow and per-bank send order of one lane, cycle by cycle.

    An entry presented at the lane port in cycle t is judged in cycle t + 1
    against the entries held at the start of that cycle (accepted earlier and
    not yet sent to the end). Its overflow event is seen in cycle t + 2.
    """

    def __init__(self, lane, num_links, enable_xing, clustered=False):
        self.lane = lane
        self.num_links = num_links
        self.clustered = clustered
        self.reset(enable_xing)

    def reset(self, enable_xing):
        self.held = 0
        self.pending = None
        self.open_dropped = 0
        self.open_truncated = False
        self.close_cursor = enable_xing
        self.staged = None
        self.entries = deque()
        self.drop_seen_next = False
        self.drops = 0
        self.merges = 0
        self.pending_count = 0
        self.accepted_this_cycle = 0
        self.popped_this_cycle = 0
        self.after_origin = False
        self.origins = 0
        self.origin_drops = 0
        self.origins_refused_with_room = 0
        self.size_drops = 0

    # Admission of the staged entry, first step of a cycle
    def admit(self):
        full = self.held >= QUEUE_DEPTH
        pending_before = self.pending is not None
        accepted = 0
        drop = False
        if pending_before and not full:
            self.entries.append(self.pending)
            self.pending = None
            accepted = 1
        entry = self.staged
        self.staged = None
        # On a clustered lane an origin word needs room for its size word as
        # well, and the word right after it is its size word, whatever its code
        size_word = self.after_origin
        origin = (self.clustered and entry is not None and entry.kind == KIND_HIT
                  and (entry.data & CLUSTER_CODE) == CLUSTER_CODE and not size_word)
        self.after_origin = origin
        if entry is not None and entry.kind == KIND_HIT:
            if entry.xing != self.close_cursor:
                raise AssertionError(f"lane {self.lane}: stimulus hit of {entry.xing:#x} "
                                     f"outside open crossing {self.close_cursor:#x}")
            room = self.held <= QUEUE_DEPTH - 2 if origin else not full
            if origin:
                self.origins += 1
            if room and not pending_before and not self.open_truncated:
                self.entries.append(Hit(entry.xing, entry.data))
                accepted = 1
            else:
                if origin:
                    self.origin_drops += 1
                    if not full and not pending_before and not self.open_truncated:
                        self.origins_refused_with_room += 1
                if size_word:
                    self.size_drops += 1
                drop = True
                self.drops += 1
                self.open_dropped = min(DROP_MAX, self.open_dropped + 1)
                self.open_truncated = True
        elif entry is not None:
            dropped, flags, run_flagged, masked = close_info(entry.data)
            dropped = min(DROP_MAX, dropped + self.open_dropped)
            if self.open_truncated:
                flags |= FLAG_TRUNCATED
            self.open_dropped = 0
            self.open_truncated = False
            close = Close(self.close_cursor, entry.xing, dropped, flags, run_flagged, masked)
            self.close_cursor = wrap(entry.xing + 1)
            if pending_before and full:
                self.pending.end = close.end
                self.pending.dropped = min(DROP_MAX, self.pending.dropped + close.dropped)
                self.pending.flags |= close.flags | FLAG_LOST
                self.pending.run_flagged = True
                # A merged run keeps one masked flag, on its first crossing
                self.pending.masked = self.pending.masked or close.masked
                self.merges += 1
            elif pending_before or full:
                self.pending = close
                self.pending_count += 1
            else:
                self.entries.append(close)
                accepted = 1
        self.accepted_this_cycle = accepted
        self.popped_this_cycle = 0
        return drop

    def due(self, bank):
        """(entry index, kind, crossing, data) of the oldest word of the lane
        still to send that is bound for the bank, or None. Per lane and bank
        the words must leave in stream order, and nothing else is ordered."""
        for index, entry in enumerate(self.entries):
            if isinstance(entry, Hit):
                if self.bank(entry.xing) == bank:
                    return index, KIND_HIT, entry.xing, entry.data
                continue
            offset = (bank - self.bank(entry.start)) % self.num_links
            xing = entry.next_of(offset, self.num_links)
            if xing is not None:
                return index, KIND_CLOSE, xing, entry.marker_data(xing)
        return None

    def sent(self, bank):
        """The DUT sent the word due for the bank."""
        index = self.due(bank)[0]
        entry = self.entries[index]
        if isinstance(entry, Close):
            offset = (bank - self.bank(entry.start)) % self.num_links
            entry.sent[offset] = entry.sent.get(offset, 0) + 1
            entry.total_sent += 1
            if entry.total_sent < entry.length():
                return
        del self.entries[index]
        self.popped_this_cycle += 1

    @property
    def marker_xing(self):
        """Oldest crossing of the lane without its marker on the network."""
        for entry in self.entries:
            if isinstance(entry, Close):
                return min((xing for xing in (entry.next_of(offset, self.num_links)
                                              for offset in range(self.num_links))
                            if xing is not None),
                           key=lambda xing: distance(xing, entry.start))
        if self.pending is not None:
            return self.pending.start
        return self.close_cursor

    def end_cycle(self, staged):
        self.held += self.accepted_this_cycle - self.popped_this_cycle
        self.staged = staged

    def idle(self):
        return not self.entries and self.pending is None and self.staged is None

    def bank(self, xing):
        return (xing + self.lane) % self.num_links
