"""Cluster finder bench: drives lane entries at up to one a cycle and checks every entry that leaves."""
import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from akt_cluster import CLUSTER_CODE, LANE_CLOSE, LANE_HIT, LEAVE_FULL, ClusterFinder, is_origin, split_size

ENTRY_W = 65
XING_MASK = 0xFFFF_FFFF
XING_LOW_MASK = 0xFFFF

# A close taken in cycle t is on out_entry by cycle t + 11, and the split
# pulses of a hit taken in cycle t are in cycle t + 2, behind the finder's
# entry register. Words of a cluster that a join filled leave a cycle later
# than the rule says, because the finder moves past a full oldest cluster in
# the cycle after the join.
CLOSE_BOUND = 11
EVENT_DELAY = 2
FULL_DELAY = 1

FLAG_TRUNCATED = 1
FLAG_LATE = 2
FLAG_ERROR = 4
FLAG_LOST = 8


def close_info(dropped=0, flags=0, run_flagged=0):
    return (run_flagged << 16) | (flags << 12) | dropped


def precedes(first, second):
    return ((first - second) & XING_MASK) >> 31 == 1


def kind_of(entry):
    return entry[0]


def describe(entry):
    kind, xing, data = entry
    return f"{'close' if kind == LANE_CLOSE else 'hit'} {xing:#x}:{data:#010x}"


class Segment:
    """The hits given between two closes, and the close that ends them."""

    def __init__(self):
        self.xing = None
        self.hits = 0
        self.close = None


class Port:
    """One clustered link: its model, the words it still owes and the checks that need no model."""

    def __init__(self, name, open_clusters, pixels_max):
        self.name = name
        self.model = ClusterFinder(open_clusters, pixels_max)
        self.expected = collections.deque()
        self.due = collections.defaultdict(set)
        self.events_taken = 0
        self.segments = collections.deque([Segment()])
        self.pixels = 0
        self.size_next = False
        self.last_close = None
        self.log = collections.deque(maxlen=16)
        self.entries = 0
        self.words = 0
        self.clusters = 0
        self.peak = 0
        self.close_delay = 0

    def history(self):
        return "; recent: " + ", ".join(f"{cycle} {way} {describe(entry)}" for cycle, way, entry in self.log)

    def give(self, cycle, entry):
        if entry is None:
            return
        kind, xing, data = entry
        self.log.append((cycle, "in", entry))
        self.entries += 1
        segment = self.segments[-1]
        self.check_lane_order(cycle, kind, xing, segment)
        if kind == LANE_HIT:
            segment.xing = xing
            segment.hits += 1
        else:
            segment.close = (xing, data)
            self.last_close = xing
            self.segments.append(Segment())
        self.expected.extend(self.model.take(kind, xing, data, cycle))
        for stamp, name in self.model.events[self.events_taken:]:
            self.due[stamp + EVENT_DELAY].add(name)
        self.events_taken = len(self.model.events)

    def check_lane_order(self, cycle, kind, xing, segment):
        """The stimulus must keep the order that the link ingress gives every lane."""
        where = f"{self.name} cycle {cycle}: stimulus out of lane order"
        if kind == LANE_HIT and segment.hits:
            assert xing == segment.xing, f"{where}, hit of {xing:#x} among hits of {segment.xing:#x}"
        elif kind == LANE_HIT and self.last_close is not None:
            assert precedes(self.last_close, xing), (
                f"{where}, hit of {xing:#x} after the close of {self.last_close:#x}")
        elif kind == LANE_CLOSE and segment.hits:
            assert not precedes(xing, segment.xing), f"{where}, close of {xing:#x} after hits of {segment.xing:#x}"
        elif kind == LANE_CLOSE and self.last_close is not None:
            assert precedes(self.last_close, xing), (
                f"{where}, close of {xing:#x} after the close of {self.last_close:#x}")

    def limit(self, word):
        return word.stamp + CLOSE_BOUND + (FULL_DELAY if word.reason == LEAVE_FULL else 0)

    def observe(self, cycle, valid, entry, sent, split_full, split_size_event):
        where = f"{self.name} cycle {cycle}"
        for name, seen in (("split_full", split_full), ("split_size", split_size_event)):
            want = int(name in self.due.get(cycle, ()))
            assert seen == want, f"{where}: {name} is {seen}, the model expects {want}{self.history()}"
        self.due.pop(cycle, None)
        waiting = sum(1 for word in self.expected if word.stamp < cycle)
        self.peak = max(self.peak, waiting)

        if not valid:
            assert not sent, f"{where}: cluster_sent with no word{self.history()}"
            if self.expected:
                head = self.expected[0]
                assert cycle < self.limit(head), (
                    f"{where}: {describe((head.kind, head.xing, head.data))}, released by the entry of cycle "
                    f"{head.stamp} ({head.reason}), has not left by cycle {self.limit(head)}{self.history()}")
            return

        self.log.append((cycle, "out", entry))
        assert self.expected, f"{where}: {describe(entry)} leaves, the model expects nothing{self.history()}"
        head = self.expected.popleft()
        want = (head.kind, head.xing, head.data)
        assert entry == want, f"{where}: {describe(entry)} leaves, the model expects {describe(want)}{self.history()}"
        assert head.stamp < cycle <= self.limit(head), (
            f"{where}: {describe(entry)} leaves {cycle - head.stamp} cycles after the entry of cycle {head.stamp} "
            f"that released it ({head.reason}), bound {self.limit(head) - head.stamp}{self.history()}")
        assert sent == int(head.first), (
            f"{where}: cluster_sent is {sent} with {describe(entry)}, expected {int(head.first)}{self.history()}")
        self.words += 1
        self.clusters += int(head.first)
        if kind_of(entry) == LANE_CLOSE:
            self.close_delay = max(self.close_delay, cycle - head.stamp)
        self.check_stream(where, entry)

    def check_stream(self, where, entry):
        """Order, framing and pixel count from the words alone."""
        kind, xing, data = entry
        segment = self.segments[0]
        if kind == LANE_CLOSE:
            assert not self.size_next, f"{where}: close between an origin word and its size word"
            assert segment.close == (xing, data), f"{where}: close {describe(entry)} ahead of its turn"
            assert self.pixels == segment.hits, (
                f"{where}: the clusters before close {xing:#x} carry {self.pixels} pixels, {segment.hits} hits "
                f"were given")
            self.segments.popleft()
            self.pixels = 0
            return
        assert segment.xing is not None, f"{where}: cluster word {data:#010x} of a crossing with no hits"
        assert xing == segment.xing & XING_LOW_MASK, (
            f"{where}: cluster word {data:#010x} carries crossing {xing:#x}, its hits came in {segment.xing:#x}")
        if self.size_next:
            assert data & CLUSTER_CODE != CLUSTER_CODE, f"{where}: size word {data:#010x} carries the code"
            self.pixels += split_size(data)["pixels"]
            self.size_next = False
        elif is_origin(data):
            self.size_next = True
        else:
            self.pixels += 1

    def reset(self):
        self.model.reset()
        self.expected.clear()
        self.due.clear()
        self.events_taken = len(self.model.events)
        self.segments = collections.deque([Segment()])
        self.pixels = 0
        self.size_next = False
        self.last_close = None


class Bench:
    """Either wrapper: one finder, or the finders of every link with the enable vector."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.many = hasattr(dut, "cluster_enable")
        self.num_links = len(dut.in_valid) if self.many else 1
        self.open_clusters = int(dut.OPEN_CLUSTERS.value)
        self.pixels_max = int(dut.PIXELS_MAX.value)
        self.enable = (1 << self.num_links) - 1
        self.ports = [Port(f"link {link}", self.open_clusters, self.pixels_max) for link in range(self.num_links)]
        self.bypassed = [0] * self.num_links
        self.cycle = 0
        self.rst = 1
        self.rst_before = None

    async def start(self, enable=None, cycles=3):
        if enable is not None:
            self.enable = enable
        cocotb.start_soon(Clock(self.dut.clk, 2500, unit="ps").start())
        await self.reset(cycles)

    def clustered(self, link):
        return bool(self.enable >> link & 1)

    async def reset(self, cycles=2, enable=None):
        """Hold rst for some cycles. The enable vector may change only here."""
        self.rst = 1
        for index in range(cycles):
            if index == cycles - 1 and enable is not None:
                self.enable = enable
            await self.step()
        self.rst = 0

    def drive(self, entries):
        dut = self.dut
        dut.rst.value = self.rst
        valid = 0
        packed = 0
        for link, entry in enumerate(entries):
            if entry is not None:
                kind, xing, data = entry
                valid |= 1 << link
                packed |= ((kind << 64) | ((xing & XING_MASK) << 32) | data) << (link * ENTRY_W)
        dut.in_valid.value = valid
        dut.in_entry.value = packed
        if self.many:
            dut.cluster_enable.value = self.enable

    def read(self, name, width):
        """Per-link slices of an output, as ints, or None where a slice is not 0 or 1."""
        bits = str(getattr(self.dut, name).value)
        assert len(bits) == width * self.num_links, f"{name}: {len(bits)} bits"
        slices = []
        for link in range(self.num_links):
            low = len(bits) - (link + 1) * width
            piece = bits[low:low + width]
            slices.append(int(piece, 2) if set(piece) <= {"0", "1"} else None)
        return slices

    async def step(self, entries=None):
        entries = list(entries or [None] * self.num_links)
        if self.rst:
            entries = [None] * self.num_links
        await RisingEdge(self.dut.clk)
        self.drive(entries)
        await ReadOnly()
        self.observe(entries)
        self.rst_before = self.rst
        self.cycle += 1

    def observe(self, entries):
        if self.rst_before is None:
            return
        valid = self.read("out_valid", 1)
        entry = self.read("out_entry", ENTRY_W)
        sent = self.read("cluster_sent", 1)
        split_full = self.read("split_full", 1)
        split_size_event = self.read("split_size", 1)
        for link, port in enumerate(self.ports):
            where = f"{port.name} cycle {self.cycle}"
            values = (valid[link], sent[link], split_full[link], split_size_event[link])
            assert None not in values, f"{where}: unknown output (valid, cluster_sent, splits) {values}"
            if valid[link]:
                assert entry[link] is not None, f"{where}: out_entry unknown while out_valid is set"
            out = None
            if valid[link]:
                out = ((entry[link] >> 64) & 1, (entry[link] >> 32) & XING_MASK, entry[link] & 0xFFFF_FFFF)
            if not self.clustered(link):
                self.check_bypass(where, entries[link], out, values[1:])
                self.bypassed[link] += int(out is not None)
                continue
            if self.rst_before:
                assert values == (0, 0, 0, 0), f"{where}: output {values} in the cycle after a reset cycle"
            else:
                port.observe(self.cycle, valid[link], out, sent[link], split_full[link], split_size_event[link])
            if self.rst:
                port.reset()
            else:
                port.give(self.cycle, entries[link])

    def check_bypass(self, where, given, out, events):
        assert out == given, (f"{where}: a link not clustered gives "
                              f"{describe(out) if out else 'nothing'} for {describe(given) if given else 'nothing'}")
        assert events == (0, 0, 0), f"{where}: events {events} on a link not clustered"

    async def play(self, streams, settle=True):
        """Drive one stream a link (a list of entries and None, or ("reset", cycles)), then let the finders empty."""
        if len(streams) < self.num_links:
            streams = list(streams) + [[]] * (self.num_links - len(streams))
        length = max(len(stream) for stream in streams)
        for index in range(length):
            items = [stream[index] if index < len(stream) else None for stream in streams]
            reset = next((item for item in items if item is not None and item[0] == "reset"), None)
            if reset is not None:
                await self.reset(reset[1], reset[2] if len(reset) > 2 else None)
                continue
            await self.step(items)
        if settle:
            await self.settle()

    async def settle(self, limit=CLOSE_BOUND + FULL_DELAY + 4):
        """Idle until every owed word has left, failing after limit cycles, and a few cycles more to catch
        extra words."""
        for _ in range(limit):
            if not any(port.expected for port in self.ports):
                break
            await self.step()
        owed = {port.name: len(port.expected) for port in self.ports if port.expected}
        assert not owed, f"cycle {self.cycle}: words still owed after {limit} idle cycles: {owed}"
        for _ in range(4):
            await self.step()

    def summary(self):
        lines = []
        for link, port in enumerate(self.ports):
            if self.clustered(link):
                lines.append(f"{port.name}: {port.entries} entries in, {port.words} words out, {port.clusters} "
                             f"clusters, splits {port.model.counts['split_full']} full and "
                             f"{port.model.counts['split_size']} size, peak of {port.peak} words owed, "
                             f"closes out after {port.close_delay} cycles at most")
            else:
                lines.append(f"{port.name}: bypassed, {self.bypassed[link]} entries through")
        return lines
