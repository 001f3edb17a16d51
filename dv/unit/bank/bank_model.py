"""Transaction-level model of the banks and the buffer manager."""
from collections import deque
from dataclasses import dataclass, field

BANK_CELLS = 2048
DROP_MAX = 4095
FLAG_TRUNCATED = 0x1
CLUSTER_CODE = 0x1FF


def is_origin(word):
    return word & CLUSTER_CODE == CLUSTER_CODE


@dataclass
class OpenList:
    cells: list = field(default_factory=list)
    hits: list = field(default_factory=list)
    dropped: int = 0
    truncated: bool = False
    # Second cell of a stored origin word, waiting for its size word
    pair_cell: int = None


@dataclass
class ClosedList:
    bank: int
    link: int
    xing: int
    cells: list
    hits: list
    entry: dict


class QuotaModel:
    """Reserve, cap and shared pool of one bank."""

    def __init__(self, num_links, reserve, cap):
        shift = num_links.bit_length() - 1
        self.reserve = [min(r >> shift, BANK_CELLS) for r in reserve]
        self.cap = [min(c >> shift, BANK_CELLS) for c in cap]
        self.pool = max(0, BANK_CELLS - sum(self.reserve))
        self.used = [0] * num_links

    def shared(self):
        return sum(max(0, u - r) for u, r in zip(self.used, self.reserve))

    def fits(self, link):
        used = self.used[link]
        return used < self.reserve[link] or (used < self.cap[link] and self.shared() < self.pool)

    def acquire(self, link, cells=1):
        """Grant `cells` cells as one, each tested with the counts the cells
        before it leave, or none."""
        before = self.used[link]
        for _ in range(cells):
            if not self.fits(link):
                self.used[link] = before
                return False
            self.used[link] += 1
        return True

    def release(self, link, count):
        assert self.used[link] >= count
        self.used[link] -= count


class BankModel:
    """One bank: cell order, open lists, closed lists and quota."""

    def __init__(self, index, num_links, ring_depth, reserve, cap, clustered=()):
        self.index = index
        self.clustered = set(clustered)
        self.ring_shift = ring_depth.bit_length() - 1
        self.never_used = 0
        self.free = deque()
        self.open = [OpenList() for _ in range(num_links)]
        self.quota = QuotaModel(num_links, reserve, cap)
        self.events = deque()
        self.entries = deque()

    def free_cells(self):
        return BANK_CELLS - self.never_used + len(self.free)

    def _take_cell(self):
        if self.never_used < BANK_CELLS:
            self.never_used += 1
            return self.never_used - 1
        return self.free.popleft()

    def _drop(self, lst, link):
        lst.dropped = min(DROP_MAX, lst.dropped + 1)
        lst.truncated = True
        self.events.append(("drop", link, 0))

    def size_next(self, link):
        """The link's next word goes into a pair cell"""
        return self.open[link].pair_cell is not None

    def hit(self, link, data):
        """A hit, or a word of a clustered link. Events carry the cells the
        word was granted: two for an origin word, none for its size word."""
        lst = self.open[link]
        if lst.pair_cell is not None:
            lst.cells.append(lst.pair_cell)
            lst.hits.append(data)
            lst.pair_cell = None
            self.events.append(("stored", link, 0))
            return
        cells = 2 if link in self.clustered and is_origin(data) else 1
        if lst.truncated or self.free_cells() < cells:
            self._drop(lst, link)
            return
        if not self.quota.acquire(link, cells):
            self._drop(lst, link)
            return
        lst.cells.append(self._take_cell())
        lst.hits.append(data)
        if cells == 2:
            lst.pair_cell = self._take_cell()
        self.events.append(("stored", link, cells))

    def marker(self, link, xing, dropped, flags, masked=0):
        lst = self.open[link]
        assert lst.pair_cell is None, f"link {link}: close between an origin and its size word"
        entry = {
            "xing": xing,
            "head": lst.cells[0] if lst.cells else 0,
            "tail": lst.cells[-1] if lst.cells else 0,
            "count": len(lst.cells),
            "dropped": min(DROP_MAX, lst.dropped + dropped),
            "flags": flags | (FLAG_TRUNCATED if lst.truncated else 0),
            "masked": masked,
            "tag": (xing >> self.ring_shift) & 0xFF,
        }
        closed = ClosedList(self.index, link, xing, list(lst.cells), list(lst.hits), entry)
        self.open[link] = OpenList()
        self.entries.append(closed)
        return closed

    def splice(self, closed):
        self.free.extend(closed.cells)
        self.quota.release(closed.link, len(closed.cells))
