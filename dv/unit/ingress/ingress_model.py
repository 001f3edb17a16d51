"""Cycle model of the link ingress, from the unit rules of the specification."""
from dataclasses import dataclass, field

XING_MASK = (1 << 32) - 1
XING_HALF = 1 << 31
DROP_MAX = 4095
TOKEN_UNIT = 256

LANE_HIT = 0
LANE_CLOSE = 1

MASK_ENTRIES = 16
PIXEL_LSB = 9

# list_flags_t bits
TRUNCATED = 1
LATE = 2
ERROR = 4


def precedes(a, b):
    """Crossing a comes before b in modular order."""
    return ((a - b) & XING_MASK) >= XING_HALF


def earliest(a, b):
    return a if precedes(a, b) else b


def latest(a, b):
    return b if precedes(a, b) else a


def close_info(dropped, flags, run_flagged, masked=False):
    return (int(masked) << 17) | (run_flagged << 16) | (flags << 12) | min(dropped, DROP_MAX)


def split_close_info(data):
    return data & 0xFFF, (data >> 12) & 0xF, (data >> 16) & 1


def close_masked(data):
    return (data >> 17) & 1


@dataclass
class Inputs:
    """Everything the unit samples in one cycle."""
    rst: int = 1
    datapath_rst: int = 1
    strobe: int = 0
    bc0: int = 0
    valid: int = 0
    header: int = 0
    error: int = 0
    data: list = field(default_factory=list)
    run: int = 0
    enable_xing: int = 0
    orbit_len: int = 3564
    orbit_len_written: int = 0
    late_margin: int = 16
    police_rate: int = 256
    police_burst: int = 64
    resync: int = 0
    # Mask tables as the lanes see them in this cycle: MASK_LINKS bits, and
    # per link a list of (valid, pixel)
    mask_on: int = 0
    mask_entries: list = field(default_factory=list)


@dataclass
class Entry:
    kind: int
    xing: int
    data: int


class Counter:
    def __init__(self):
        self.now = 0
        self.strobe = 0
        self.loaded = 0
        self.bcid = 0
        self.orbit = 0
        self.orbit_error = 0

    def clock(self, inp):
        if inp.rst:
            self.__init__()
            return
        self.orbit_error = 0
        if inp.orbit_len_written:
            self.loaded = 0
        elif inp.strobe:
            if inp.bc0 and (not self.loaded or not inp.run):
                self.orbit = (self.orbit + 1) & XING_MASK if self.loaded else 0
                self.bcid = 0
                self.loaded = 1
            elif self.loaded:
                last = inp.orbit_len - 1
                if inp.bc0 and self.bcid != last:
                    self.orbit_error = 1
                if self.bcid == last:
                    self.bcid = 0
                    self.orbit = (self.orbit + 1) & XING_MASK
                else:
                    self.bcid += 1
        self.strobe = inp.strobe
        self.now = (self.now + inp.strobe) & XING_MASK


def locking_candidate(now, bcid, orbit_len, low):
    """Latest crossing not after now whose bcid has these low bits, and the
    crossing before it with the same low bits. Found by stepping back."""
    for back in range(orbit_len + 256):
        candidate_bcid = (bcid - back) % orbit_len
        if candidate_bcid & 0xFF == low:
            candidate = (now - back) & XING_MASK
            for distance in range(1, orbit_len + 257):
                if (candidate_bcid - distance) % orbit_len & 0xFF == low:
                    return candidate, candidate_bcid, (candidate - distance) & XING_MASK
    return None


def successor(xing, bcid, orbit_len, low):
    """First crossing after xing whose bcid has these low bits."""
    for step in range(1, orbit_len + 257):
        next_bcid = (bcid + step) % orbit_len
        if next_bcid & 0xFF == low:
            return (xing + step) & XING_MASK, next_bcid
    return None


@dataclass
class Word:
    valid: int
    header: int
    error: int
    data: int
    resync: int
    run: int
    now: int = 0
    # Whether a strobe came in the word's own cycle
    strobe: int = 0
    lock: tuple = None
    # Entries of its link that hold the word's pixel, one-hot, taken with the
    # table of the cycle after the word's own. held ignores MASK_LINKS.
    mask: int = 0
    held: bool = False


class Lane:
    def __init__(self, enable_xing=0, police_burst=64):
        # Where a locked lane's headers are logged, for the tests' coverage
        # counts: a list that outlives the lane's resets, or None
        self.header_log = None
        self.index = 0
        self.reset(enable_xing, police_burst)

    def reset(self, enable_xing, police_burst):
        self.locked = False
        self.late_mode = False
        self.open = enable_xing
        self.open_bcid = 0
        self.list_dropped = 0
        self.list_flags = 0
        self.list_masked = False
        self.truncated = False
        self.unlocked_dropped = 0
        self.carries = False
        self.tokens = police_burst * TOKEN_UNIT
        self.sample = Word(0, 0, 0, 0, 0, 0)
        self.check = Word(0, 0, 0, 0, 0, 0)
        self.entry = None
        self.events = {}
        self.masked_words = []

    def clear_list(self):
        self.list_dropped = 0
        self.list_flags = 0
        self.list_masked = False
        self.truncated = False

    def decide(self, inp, horizon):
        """Late-check stage: one word against the registered horizon."""
        word = self.check
        entry = None
        events = {}
        take_token = False
        run_dropped = min(self.list_dropped + self.unlocked_dropped, DROP_MAX)
        aborted = self.locked and (word.resync or not word.run)
        flags = self.list_flags | (ERROR if aborted else 0)
        held = self.locked and not aborted
        late_mode = self.late_mode and not word.resync and word.run
        is_error = word.valid and word.error
        is_header = word.valid and not word.error and word.header
        is_hit = word.valid and not word.error and not word.header
        low = word.data & 0xFF
        behind = precedes(self.open, horizon)
        # The mask acts on hits of a locked link only, ahead of the late
        # check and the policer. Every other hit of a locked link is tapped.
        masked = held and is_hit and word.mask != 0
        if masked:
            events["masked"] = word.mask
            self.masked_words.append((self.open, word.data))
        elif held and is_hit:
            events["tap"] = word.data
            events["tap_held"] = word.held
        list_masked = self.list_masked or masked

        self.locked = held
        self.late_mode = late_mode
        self.list_flags = flags

        if held:
            found = None
            if is_header:
                found = successor(self.open, self.open_bcid, inp.orbit_len, low)
                if self.header_log is not None:
                    self.header_log.append((self.index, self.open, self.open_bcid, low, found,
                                            word.now, word.strobe, inp.orbit_len))
            if is_error or (is_header and (found is None or precedes(word.now, found[0]))):
                events["link_error"] = 1
                self.locked = False
                self.list_flags |= ERROR
            elif is_header:
                entry = Entry(LANE_CLOSE, (found[0] - 1) & XING_MASK,
                              close_info(self.list_dropped, flags, 0, self.list_masked))
                self.open, self.open_bcid = found
                self.clear_list()
            elif behind:
                entry = Entry(LANE_CLOSE, self.open,
                              close_info(self.list_dropped, flags | LATE, 0, list_masked))
                self.open = (self.open + 1) & XING_MASK
                self.locked = False
                self.late_mode = True
                self.clear_list()
                if is_hit and not masked:
                    events["late_hit"] = 1
            elif masked:
                self.list_masked = True
            elif is_hit:
                if not self.truncated and self.tokens >= TOKEN_UNIT:
                    entry = Entry(LANE_HIT, self.open, word.data)
                    take_token = True
                else:
                    events["police_drop"] = 1
                    self.list_dropped = min(self.list_dropped + 1, DROP_MAX)
                    self.list_flags |= TRUNCATED
                    self.truncated = True
        else:
            lock = word.lock if is_header else None
            can_lock = (lock is not None
                        and not precedes(lock[0], horizon)
                        and not precedes(lock[0], inp.enable_xing)
                        and not precedes(lock[0], self.open)
                        and precedes(lock[2], horizon)
                        and precedes(lock[2], (word.now - inp.late_margin) & XING_MASK))
            if can_lock:
                candidate, candidate_bcid, _ = lock
                if candidate != self.open:
                    entry = Entry(LANE_CLOSE, (candidate - 1) & XING_MASK,
                                  close_info(run_dropped, flags | ERROR | TRUNCATED, 1,
                                             self.list_masked))
                    self.clear_list()
                elif self.unlocked_dropped and self.carries:
                    # Nothing closes, so the list of the lock takes the drops.
                    # The first lock since the enable clears them instead, as
                    # they belong to crossings before e.
                    self.list_dropped = run_dropped
                    self.list_flags |= ERROR | TRUNCATED
                self.locked = True
                self.late_mode = False
                self.open = candidate
                self.open_bcid = candidate_bcid
                self.unlocked_dropped = 0
            else:
                dropped_now = False
                if is_error:
                    events["link_error"] = 1
                    self.late_mode = False
                elif is_header:
                    events["unlocked_drop"] = 1
                    self.late_mode = False
                elif is_hit and late_mode:
                    events["late_hit"] = 1
                elif is_hit:
                    events["unlocked_drop"] = 1
                    dropped_now = True
                    self.unlocked_dropped = min(self.unlocked_dropped + 1, DROP_MAX)
                if behind:
                    entry = Entry(LANE_CLOSE, (horizon - 1) & XING_MASK,
                                  close_info(run_dropped, flags | ERROR, 1, self.list_masked))
                    self.open = horizon
                    self.clear_list()
                    self.unlocked_dropped = 1 if dropped_now else 0

        cap = inp.police_burst * TOKEN_UNIT
        self.tokens = min(self.tokens + inp.police_rate - (TOKEN_UNIT if take_token else 0), cap)
        if self.locked or (entry is not None and entry.kind == LANE_CLOSE):
            self.carries = True
        self.entry = entry
        self.events = events


class Horizon:
    """Registered horizon fed by a fixed two-stage minimum pipeline."""

    def __init__(self):
        self.horizon = 0
        self.margin_floor = 0
        self.stages = [None, None]

    def clock(self, inp, counter, lanes):
        if inp.datapath_rst:
            self.horizon = inp.enable_xing
            self.stages = [None, None]
        elif self.stages[1] is not None:
            self.horizon = latest(self.horizon, self.stages[1])
        if not inp.datapath_rst:
            counting = inp.run and counter.loaded
            standings = [lane.open if counting and lane.locked else self.margin_floor
                         for lane in lanes]
            lanes_min = standings[0]
            for standing in standings[1:]:
                lanes_min = earliest(lanes_min, standing)
            computed = latest(latest(inp.enable_xing, self.margin_floor), lanes_min)
            self.stages = [computed, self.stages[0]]
        self.margin_floor = (counter.now - inp.late_margin) & XING_MASK


class IngressModel:
    def __init__(self, num_links):
        self.num_links = num_links
        self.counter = Counter()
        self.horizon = Horizon()
        self.lanes = [Lane() for _ in range(num_links)]
        # Headers of locked lanes: (lane, open crossing, its bcid, low bits,
        # successor and its bcid or None, NOW of the word, strobe of its
        # cycle, ORBIT_LEN)
        self.header_log = []
        for index, lane in enumerate(self.lanes):
            lane.index = index
            lane.header_log = self.header_log
        self.datapath_rst = 1
        # NOW of the last three cycles, newest first
        self.now_pipe = [0, 0, 0]

    @staticmethod
    def table_match(inp, index, data):
        """One-hot entries of the link that hold the hit's pixel, whatever MASK_LINKS says."""
        if index >= len(inp.mask_entries):
            return 0
        pixel = data >> PIXEL_LSB
        match = 0
        for entry, (valid, entry_pixel) in enumerate(inp.mask_entries[index]):
            if valid and entry_pixel == pixel:
                match |= 1 << entry
        return match

    def clock(self, inp):
        """Advance one clock edge with the inputs sampled at it."""
        horizon = self.horizon.horizon
        self.horizon.clock(inp, self.counter, self.lanes)
        for index, lane in enumerate(self.lanes):
            if inp.datapath_rst:
                lane.reset(inp.enable_xing, inp.police_burst)
                continue
            lane.decide(inp, horizon)
            match = self.table_match(inp, index, lane.sample.data)
            lane.sample.held = match != 0
            lane.sample.mask = match if (inp.mask_on >> index) & 1 else 0
            lane.check = lane.sample
            # Every test of a word uses NOW as it stands in the word's own
            # cycle, before a strobe of that cycle counts
            word = Word(valid=(inp.valid >> index) & 1 and inp.run,
                        header=(inp.header >> index) & 1,
                        error=(inp.error >> index) & 1,
                        data=inp.data[index],
                        resync=(inp.resync >> index) & 1,
                        run=inp.run,
                        now=self.counter.now,
                        strobe=inp.strobe)
            if word.valid and word.header and not word.error and self.counter.loaded:
                word.lock = locking_candidate(self.counter.now, self.counter.bcid,
                                              inp.orbit_len, word.data & 0xFF)
            lane.sample = word
        self.now_pipe = [self.counter.now] + self.now_pipe[:2]
        self.counter.clock(inp)

    def outputs(self, datapath_rst):
        """Outputs in the cycle after the last edge, for the reset input now."""
        valid = 0
        entries = {}
        events = {name: 0 for name in ("late_hit", "police_drop", "unlocked_drop", "link_error")}
        locked = 0
        masked = tap_valid = 0
        masked_entry = {}
        tap_data = {}
        tap_held = {}
        for index, lane in enumerate(self.lanes):
            if lane.entry is not None and not datapath_rst:
                valid |= 1 << index
                entries[index] = lane.entry
            for name in lane.events:
                if name in events:
                    events[name] |= 1 << index
            if "masked" in lane.events and not datapath_rst:
                masked |= 1 << index
                masked_entry[index] = lane.events["masked"]
            if "tap" in lane.events and not datapath_rst:
                tap_valid |= 1 << index
                tap_data[index] = lane.events["tap"]
                tap_held[index] = int(lane.events["tap_held"])
            locked |= int(lane.locked) << index
        return {
            "lane_valid": valid,
            "entries": entries,
            "events": events,
            "locked": locked,
            "now": self.counter.now,
            "strobe": self.counter.strobe,
            "loaded": self.counter.loaded,
            "bcid": self.counter.bcid,
            "orbit": self.counter.orbit,
            "orbit_error": self.counter.orbit_error,
            "horizon": self.horizon.horizon,
            "masked": masked,
            "masked_entry": masked_entry,
            "tap_valid": tap_valid,
            "tap_data": tap_data,
            "tap_held": tap_held,
            "mask_now": self.now_pipe[2],
        }
