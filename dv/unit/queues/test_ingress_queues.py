"""Unit tests of the ingress queues against the lane reference model."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from queue_model import (CLUSTER_CODE, DROP_MAX, FLAG_LOST, FLAG_TRUNCATED, KIND_CLOSE, KIND_HIT,
                         SEAL_SPAN, WINDOW_DEPTH, Hit, LaneEntry, LaneModel, distance, wrap)

ENTRY_W = 65
WORD_W = 60
LATE_MARGIN = 16
MAX_SKEW = 8


def pack_entry(entry):
    return (entry.kind << 64) | (entry.xing << 32) | entry.data


def unpack_word(bits):
    value = int(bits, 2)
    return {
        "bank": (value >> 56) & 0xF,
        "link": (value >> 52) & 0xF,
        "kind": (value >> 51) & 1,
        "xing": (value >> 35) & 0xFFFF,
        "data": (value >> 3) & 0xFFFF_FFFF,
        "blocked": value & 0x7,
    }


class LaneSource:
    """Lane stream as the link ingress sends it: hits of the open crossing,
    then a close of a run that starts at the open crossing."""

    def __init__(self, rng, enable_xing):
        self.rng = rng
        self.open = enable_xing
        self.skew = 0
        self.silent_until = 0
        self.serial = None
        self.flag_mask = 0xF
        self.masked_prob = 0.0
        self.clustered = False
        self.size_word = None

    def next_entry(self, now, horizon, cycle, rate, close_prob, run_prob, flag_prob):
        rng = self.rng
        # A cluster's size word always comes in the cycle after its origin word
        if self.size_word is not None:
            entry = self.size_word
            self.size_word = None
            return entry
        if distance(horizon, self.open) > 0:
            # Forced close of every crossing the horizon has passed
            return self.close(wrap(horizon - 1), flag_prob)
        if cycle < self.silent_until or rng.random() >= rate:
            return None
        newest = wrap(now - self.skew)
        span = distance(newest, self.open)
        if span >= 1 and rng.random() < close_prob:
            length = 0
            if span > 1 and rng.random() < run_prob:
                length = rng.randint(1, min(span - 1, 70))
            return self.close(wrap(self.open + length), flag_prob)
        if span >= 0:
            if self.clustered:
                return self.cluster_word()
            return LaneEntry(KIND_HIT, self.open, self.hit_data())
        return None

    def cluster_word(self):
        """A lone hit, or an origin word with its size word queued behind it.
        A few size words carry the code, which must not make them origins."""
        rng = self.rng
        if rng.random() < 0.5:
            data = rng.getrandbits(32)
            while data & CLUSTER_CODE == CLUSTER_CODE:
                data = rng.getrandbits(32)
            return LaneEntry(KIND_HIT, self.open, data)
        size = (rng.getrandbits(26) << 6) | rng.randint(0, 62)
        if rng.random() < 0.05:
            size |= CLUSTER_CODE
        self.size_word = LaneEntry(KIND_HIT, self.open, size)
        return LaneEntry(KIND_HIT, self.open, (rng.getrandbits(23) << 9) | CLUSTER_CODE)

    def hit_data(self):
        if self.serial is None:
            return self.rng.getrandbits(32)
        self.serial += 1
        return self.serial

    def close(self, end, flag_prob):
        rng = self.rng
        dropped = 0
        flags = 0
        run_flagged = 0
        if rng.random() < flag_prob:
            dropped = rng.choice([rng.randint(0, 20), rng.randint(0, DROP_MAX), DROP_MAX])
            flags = rng.randint(0, 15) & self.flag_mask
            run_flagged = rng.randint(0, 1)
        masked = int(self.masked_prob > 0 and rng.random() < self.masked_prob)
        self.open = wrap(end + 1)
        return LaneEntry(KIND_CLOSE, end,
                         (masked << 17) | (run_flagged << 16) | (flags << 12) | dropped)


class Phase:
    def __init__(self, **settings):
        self.cycles = 1000
        self.rate = 0.4
        self.close_prob = 0.3
        self.run_prob = 0.1
        self.flag_prob = 0.2
        self.ready_prob = 1.0
        self.strobe_period = 10
        self.horizon = "follow"
        self.seal_prob = 0.5
        self.collect_prob = 0.5
        self.generate = True
        self.__dict__.update(settings)


class Bench:
    def __init__(self, dut, seed, enable_xing=None, cluster_mask=0):
        self.dut = dut
        self.cluster_mask = cluster_mask
        self.rng = random.Random(seed)
        self.num_links = len(dut.net_valid)
        self.ring_depth = int(dut.RING_DEPTH.value)
        self.msb = (self.num_links // 2).bit_length() - 1
        self.cycle = 0
        self.sent = [0] * self.num_links
        self.markers = [0] * self.num_links
        self.both_offered = 0
        self.looked_ahead = 0
        self.bank_log = {}
        self.ledger = None
        if enable_xing is None:
            enable_xing = self.rng.choice([self.rng.getrandbits(32), 0xFFFF_FF00, 5])
        self.start(enable_xing)

    def start(self, enable_xing):
        self.enable_xing = enable_xing
        self.now = enable_xing
        self.horizon = enable_xing
        self.collect = enable_xing
        self.sealed = enable_xing
        self.strobe_count = 0
        self.sources = [LaneSource(self.rng, enable_xing) for _ in range(self.num_links)]
        for lane, source in enumerate(self.sources):
            source.skew = self.rng.randint(0, MAX_SKEW)
            source.clustered = bool(self.cluster_mask >> lane & 1)
        self.models = [LaneModel(lane, self.num_links, enable_xing,
                                 bool(self.cluster_mask >> lane & 1))
                       for lane in range(self.num_links)]
        self.lane_entries = [None] * self.num_links
        self.ready = 0
        self.rst = 0
        self.bank_log = {}

    def drive(self):
        dut = self.dut
        dut.rst.value = self.rst
        dut.enable_xing.value = self.enable_xing
        dut.cluster_enable.value = self.cluster_mask
        dut.horizon.value = self.horizon
        dut.collect.value = self.collect
        dut.sealed.value = self.sealed
        valid = 0
        packed = 0
        for lane, entry in enumerate(self.lane_entries):
            if entry is not None:
                valid |= 1 << lane
                packed |= pack_entry(entry) << (lane * ENTRY_W)
        dut.lane_valid.value = valid
        dut.lane_entry.value = packed
        dut.net_ready.value = self.ready
        if self.ledger is not None and not self.rst:
            self.ledger.present(self.cycle, self.lane_entries)

    def observe(self):
        dut = self.dut
        valid = int(dut.net_valid.value)
        drops = int(dut.overflow_drop.value)
        if self.rst:
            assert valid == 0, f"cycle {self.cycle}: word offered in reset"
            assert drops == 0, f"cycle {self.cycle}: overflow event in reset"
            for model in self.models:
                model.reset(self.enable_xing)
            return
        bits = str(dut.net_word.value)
        total = len(bits)
        words = {}
        for lane in range(self.num_links):
            if valid >> lane & 1:
                low = lane * WORD_W
                words[lane] = unpack_word(bits[total - low - WORD_W:total - low])
        if self.ledger is not None:
            self.ledger.observe(self.cycle, {lane: word for lane, word in words.items()
                                             if self.ready >> lane & 1}, drops)

        for lane, model in enumerate(self.models):
            seen = bool(drops >> lane & 1)
            assert seen == model.drop_seen_next, (
                f"cycle {self.cycle} lane {lane}: overflow event {seen}, "
                f"model {model.drop_seen_next}")
            model.drop_seen_next = model.admit()

        half = self.num_links // 2
        for pair in range(half):
            if pair in words and pair + half in words:
                self.both_offered += 1
                assert (words[pair]["bank"] >> self.msb) != (words[pair + half]["bank"] >> self.msb), (
                    f"cycle {self.cycle}: pair {pair} offers banks {words[pair]['bank']} and "
                    f"{words[pair + half]['bank']}")

        for lane, word in words.items():
            model = self.models[lane]
            due = model.due(word["bank"])
            assert due is not None, (
                f"cycle {self.cycle} lane {lane}: word offered {word}, none due for its bank")
            index, kind, xing, data = due
            assert index < WINDOW_DEPTH, (
                f"cycle {self.cycle} lane {lane}: offered {word} from entry {index}, "
                f"beyond the head window")
            assert word["kind"] == kind and word["xing"] == xing & 0xFFFF and word["data"] == data, (
                f"cycle {self.cycle} lane {lane}: offered {word}, expected kind {kind} "
                f"crossing {xing:#x} data {data:#x}")
            assert word["bank"] == model.bank(xing) and word["link"] == lane and word["blocked"] == 0, (
                f"cycle {self.cycle} lane {lane}: address {word}, crossing {xing:#x}")
            assert distance(xing, self.horizon) <= 0, (
                f"cycle {self.cycle} lane {lane}: crossing {xing:#x} offered before horizon "
                f"{self.horizon:#x}")
            assert wrap(xing - self.collect) < self.ring_depth, (
                f"cycle {self.cycle} lane {lane}: crossing {xing:#x} offered with collect "
                f"{self.collect:#x}")
            assert wrap(xing - self.sealed) < SEAL_SPAN, (
                f"cycle {self.cycle} lane {lane}: crossing {xing:#x} offered with sealed "
                f"{self.sealed:#x}")
            if self.ready >> lane & 1:
                self.log_bank(lane, kind, xing)
                model.sent(word["bank"])
                self.sent[lane] += 1
                if index != 0:
                    self.looked_ahead += 1
                if kind == KIND_CLOSE:
                    self.markers[lane] += 1

        for lane, model in enumerate(self.models):
            model.end_cycle(self.lane_entries[lane])

    def log_bank(self, lane, kind, xing):
        """Per bank and link, crossings only move forward and a marker ends its crossing."""
        key = (self.models[lane].bank(xing), lane)
        last = self.bank_log.get(key)
        if last is not None:
            last_xing, last_kind = last
            if last_kind == KIND_CLOSE:
                assert distance(xing, last_xing) > 0, (
                    f"bank {key[0]} link {lane}: crossing {xing:#x} after the marker of "
                    f"{last_xing:#x}")
            else:
                assert xing == last_xing, (
                    f"bank {key[0]} link {lane}: crossing {xing:#x} before the marker of "
                    f"{last_xing:#x}")
        self.bank_log[key] = (xing, kind)

    def plan(self, phase):
        rng = self.rng
        self.strobe_count += 1
        if self.strobe_count >= phase.strobe_period:
            self.strobe_count = 0
            self.now = wrap(self.now + 1)

        for lane, source in enumerate(self.sources):
            if phase.generate:
                self.lane_entries[lane] = source.next_entry(
                    self.now, self.horizon, self.cycle, phase.rate, phase.close_prob, phase.run_prob,
                    phase.flag_prob)
            else:
                self.lane_entries[lane] = None
            if phase.generate and rng.random() < 0.0005:
                source.silent_until = self.cycle + rng.randint(50, 600)

        if phase.horizon == "follow":
            oldest = min((source.open for source in self.sources),
                         key=lambda xing: distance(xing, self.now))
            target = oldest if distance(oldest, wrap(self.now - LATE_MARGIN)) > 0 else wrap(
                self.now - LATE_MARGIN)
            if distance(target, self.horizon) > 0 and rng.random() < 0.5:
                self.horizon = wrap(self.horizon + 1)
        elif phase.horizon == "ahead":
            target = wrap(self.now - MAX_SKEW)
            if distance(target, self.horizon) > 0:
                self.horizon = target

        frontier = min((model.marker_xing for model in self.models),
                       key=lambda xing: distance(xing, self.now))
        if distance(frontier, self.sealed) > 0 and rng.random() < phase.seal_prob:
            self.sealed = wrap(self.sealed + rng.randint(1, distance(frontier, self.sealed)))
        if distance(self.sealed, self.collect) > 0 and rng.random() < phase.collect_prob:
            self.collect = wrap(self.collect + rng.randint(1, distance(self.sealed, self.collect)))

        ready = 0
        for lane in range(self.num_links):
            if rng.random() < phase.ready_prob:
                ready |= 1 << lane
        self.ready = ready

    async def step(self):
        await RisingEdge(self.dut.clk)
        self.drive()
        await ReadOnly()
        self.observe()
        self.cycle += 1

    async def run_phase(self, phase):
        for _ in range(phase.cycles):
            self.plan(phase)
            await self.step()

    async def reset(self, cycles, enable_xing):
        self.start(enable_xing)
        self.rst = 1
        for _ in range(cycles):
            await self.step()
        self.rst = 0

    async def drain(self, limit=20000):
        """Close every lane up to now, open all frontiers and wait until all is sent."""
        # Hits of the current crossing can be queued, and they leave only once
        # the horizon reaches them, so the current crossing is closed too.
        last = self.now
        if any(source.size_word is not None for source in self.sources):
            self.lane_entries = [source.size_word for source in self.sources]
            for source in self.sources:
                source.size_word = None
            await self.step()
        self.now = wrap(self.now + 1)
        for lane, source in enumerate(self.sources):
            source.silent_until = 0
            entry = None
            if distance(last, source.open) >= 0:
                entry = source.close(last, 0.2)
            self.lane_entries[lane] = entry
        self.ready = (1 << self.num_links) - 1
        if distance(last, self.horizon) > 0:
            self.horizon = last
        await self.step()
        self.lane_entries = [None] * self.num_links
        quiet = Phase(generate=False, horizon="hold", seal_prob=1.0, collect_prob=1.0,
                      strobe_period=1 << 30)
        for _ in range(limit):
            if all(model.idle() for model in self.models):
                break
            self.plan(quiet)
            await self.step()
        for lane, model in enumerate(self.models):
            assert model.idle(), (
                f"lane {lane}: {len(model.entries)} entries still queued after the drain, "
                f"pending {model.pending}")
            assert model.marker_xing == self.sources[lane].open, (
                f"lane {lane}: markers up to {model.marker_xing:#x}, closed up to "
                f"{self.sources[lane].open:#x}")
        for _ in range(4):
            self.plan(quiet)
            await self.step()

    def summary(self):
        return (f"{self.cycle} cycles, {sum(self.sent)} words, {sum(self.markers)} markers, "
                f"{sum(m.drops for m in self.models)} overflow drops, "
                f"{sum(m.pending_count for m in self.models)} pending closes, "
                f"{sum(m.merges for m in self.models)} merges, "
                f"{self.both_offered} cycles with both lanes of a pair offered, "
                f"{self.looked_ahead} words sent past an older entry")


class Ledger:
    """Hit accounting from the lane and network ports alone, kept apart from
    the lane model. Every hit offered to a lane must leave on the network or
    raise exactly one overflow event two cycles later, and the marker of every
    list must give stored + dropped = sent unless it carries the lost flag."""

    EVENT_DELAY = 2

    def __init__(self, num_links, enable_xing):
        self.num_links = num_links
        self.cursor = [enable_xing] * num_links
        self.offered = [{} for _ in range(num_links)]
        self.offered_at = [{} for _ in range(num_links)]
        self.list_hits = [{} for _ in range(num_links)]
        self.delivered = [{} for _ in range(num_links)]
        self.delivered_set = [set() for _ in range(num_links)]
        self.runs = [[] for _ in range(num_links)]
        self.crossing_of = [{} for _ in range(num_links)]
        self.markers = [{} for _ in range(num_links)]
        self.events = [[] for _ in range(num_links)]
        self.lost_runs = 0
        self.exact_truncated = 0
        self.masked_runs = 0
        self.masked_merged = 0

    def present(self, cycle, entries):
        for lane, entry in enumerate(entries):
            if entry is None:
                continue
            if entry.kind == KIND_HIT:
                assert entry.data not in self.offered[lane], (
                    f"lane {lane}: hit {entry.data:#x} offered twice")
                self.offered[lane][entry.data] = entry.xing
                self.offered_at[lane][cycle] = entry.data
                self.list_hits[lane].setdefault(entry.xing, []).append(entry.data)
                continue
            start = self.cursor[lane]
            dropped = entry.data & 0xFFF
            flags = (entry.data >> 12) & 0xF
            run_flagged = entry.data >> 16 & 1
            masked = entry.data >> 17 & 1
            self.runs[lane].append((start, entry.xing, dropped, flags, run_flagged, masked))
            for step in range(distance(entry.xing, start) + 1):
                crossing = wrap(start + step)
                self.crossing_of[lane][crossing & 0xFFFF] = crossing
            self.cursor[lane] = wrap(entry.xing + 1)

    def observe(self, cycle, sent, drops):
        for lane, word in sent.items():
            if word["kind"] == KIND_HIT:
                data = word["data"]
                assert data in self.offered[lane], (
                    f"cycle {cycle} lane {lane}: hit {data:#x} never offered")
                assert data not in self.delivered_set[lane], (
                    f"cycle {cycle} lane {lane}: hit {data:#x} sent twice")
                crossing = self.offered[lane][data]
                assert word["xing"] == crossing & 0xFFFF, (
                    f"cycle {cycle} lane {lane}: hit {data:#x} of {crossing:#x} sent as "
                    f"{word['xing']:#x}")
                self.delivered_set[lane].add(data)
                self.delivered[lane].setdefault(crossing, []).append(data)
            else:
                crossing = self.crossing_of[lane].get(word["xing"])
                assert crossing is not None, (
                    f"cycle {cycle} lane {lane}: marker of unclosed {word['xing']:#x}")
                assert word["data"] >> 17 == 0, (
                    f"cycle {cycle} lane {lane}: marker {word['data']:#x} with reserved bits set")
                marker = (word["data"] & 0xFFF, (word["data"] >> 12) & 0xF,
                          (word["data"] >> 16) & 1)
                self.markers[lane].setdefault(crossing, []).append(marker)
        for lane in range(self.num_links):
            if drops >> lane & 1:
                self.events[lane].append(cycle)

    def lost_hits(self, lane, crossing):
        return len(self.list_hits[lane].get(crossing, [])) - len(self.delivered[lane].get(crossing, []))

    def marker(self, lane, crossing):
        markers = self.markers[lane].get(crossing, [])
        assert len(markers) == 1, f"lane {lane} crossing {crossing:#x}: {len(markers)} markers"
        return markers[0]

    def check(self):
        for lane in range(self.num_links):
            self.check_hits(lane)
            self.check_lists(lane)

    def check_hits(self, lane):
        offered = len(self.offered[lane])
        delivered = len(self.delivered_set[lane])
        events = len(self.events[lane])
        assert offered == delivered + events, (
            f"lane {lane}: {offered} hits offered, {delivered} sent, {events} overflow events")
        for cycle in self.events[lane]:
            data = self.offered_at[lane].get(cycle - self.EVENT_DELAY)
            assert data is not None, (
                f"lane {lane}: overflow event in cycle {cycle} with no hit offered before it")
            assert data not in self.delivered_set[lane], (
                f"lane {lane}: overflow event in cycle {cycle} for hit {data:#x}, which was sent")
        for crossing, hits in self.list_hits[lane].items():
            sent = self.delivered[lane].get(crossing, [])
            assert sent == hits[:len(sent)], (
                f"lane {lane} crossing {crossing:#x}: sent hits are not a prefix of the offered ones")

    def check_lists(self, lane):
        runs = self.runs[lane]
        index = 0
        while index < len(runs):
            start, end, dropped, flags, run_flagged, masked = runs[index]
            crossings = [wrap(start + step) for step in range(distance(end, start) + 1)]
            first_dropped, first_flags, first_masked = self.marker(lane, start)
            if first_flags & FLAG_LOST:
                index = self.check_merged(lane, index)
                continue
            lost = self.lost_hits(lane, start)
            self.exact_truncated += lost > 0
            want_flags = flags | (FLAG_TRUNCATED if lost else 0)
            assert (first_dropped, first_flags) == (min(DROP_MAX, dropped + lost), want_flags), (
                f"lane {lane} crossing {start:#x}: marker dropped {first_dropped} flags "
                f"{first_flags:#x}, {lost} hits lost, close gave dropped {dropped} flags {flags:#x}")
            assert first_masked == masked, (
                f"lane {lane} crossing {start:#x}: marker masked {first_masked}, close {masked}")
            self.masked_runs += masked
            # The later crossings of a flagged run take the flags of its
            # first list, the queue's own truncation included, and never the
            # masked flag
            for crossing in crossings[1:]:
                want = (0, want_flags if run_flagged else 0, 0)
                seen = self.marker(lane, crossing)
                assert seen == want, (
                    f"lane {lane} crossing {crossing:#x}: marker {seen}, expected {want}")
            index += 1

    def check_merged(self, lane, index):
        """Closes merged behind a full queue. Their groups cannot be told apart
        from the markers, so a stretch of them is checked as one sum."""
        runs = self.runs[lane]
        want = 0
        seen = 0
        want_masked = 0
        seen_masked = 0
        while index < len(runs):
            start, end, dropped, _, _, masked = runs[index]
            if not self.marker(lane, start)[1] & FLAG_LOST:
                break
            want += dropped + self.lost_hits(lane, start)
            want_masked += masked
            for step in range(distance(end, start) + 1):
                crossing = wrap(start + step)
                marker_dropped, marker_flags, marker_masked = self.marker(lane, crossing)
                assert marker_flags & FLAG_LOST, (
                    f"lane {lane} crossing {crossing:#x}: merged close without the lost flag")
                seen += marker_dropped
                seen_masked += marker_masked
            self.lost_runs += 1
            index += 1
        # Merged closes keep their masked flags on the first crossing of the
        # merged run, so a stretch has one at most for each masked close
        assert bool(seen_masked) == bool(want_masked) and seen_masked <= want_masked, (
            f"lane {lane}: merged closes carry {seen_masked} masked markers for "
            f"{want_masked} masked closes")
        self.masked_merged += want_masked
        if want < DROP_MAX:
            assert seen == want, f"lane {lane}: merged closes carry {seen} dropped, {want} expected"
        else:
            assert seen <= want, (
                f"lane {lane}: merged closes carry {seen} dropped, at most {want} expected")
        return index

    def summary(self):
        return (f"{sum(len(hits) for hits in self.offered)} hits offered, "
                f"{sum(len(sent) for sent in self.delivered_set)} sent, "
                f"{sum(len(events) for events in self.events)} overflow events, "
                f"{sum(len(runs) for runs in self.runs)} closes, {self.lost_runs} of them merged, "
                f"{self.exact_truncated} unmerged lists with overflow drops, "
                f"{self.masked_runs} masked closes unmerged, {self.masked_merged} merged")


async def setup(dut, enable_xing=None, cluster_mask=0):
    seed = cocotb.RANDOM_SEED if hasattr(cocotb, "RANDOM_SEED") else 1
    bench = Bench(dut, seed, enable_xing, cluster_mask)
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    await bench.reset(4, bench.enable_xing)
    return bench


def random_phase(rng):
    return Phase(
        cycles=rng.randint(300, 1500),
        rate=rng.choice([0.1, 0.4, 0.4, 0.7, 1.0]),
        close_prob=rng.choice([0.1, 0.3, 0.6]),
        run_prob=rng.choice([0.0, 0.1, 0.4]),
        flag_prob=rng.choice([0.0, 0.2, 0.8]),
        ready_prob=rng.choice([1.0, 1.0, 0.8, 0.5, 0.1]),
        strobe_period=rng.choice([2, 5, 10]),
        horizon=rng.choice(["follow", "follow", "hold", "ahead"]),
        seal_prob=rng.choice([1.0, 0.3, 0.05, 0.0]),
        collect_prob=rng.choice([1.0, 0.3, 0.02, 0.0]),
    )


@cocotb.test()
async def random_traffic(dut):
    """Random lane streams, frontiers and backpressure, checked word by word."""
    bench = await setup(dut)
    for _ in range(10):
        await bench.run_phase(random_phase(bench.rng))
    await bench.drain()
    dut._log.info(bench.summary())
    assert sum(bench.markers) > 0


@cocotb.test()
async def overflow_and_pending_close(dut):
    """A held horizon fills the queues, drops hits and parks and merges closes."""
    bench = await setup(dut)
    await bench.run_phase(Phase(cycles=200, rate=0.4))
    flood = Phase(cycles=1500, rate=1.0, close_prob=0.05, run_prob=0.3, flag_prob=0.5,
                  strobe_period=3, horizon="hold")
    await bench.run_phase(flood)
    await bench.run_phase(Phase(cycles=200, rate=0.9, close_prob=0.8, strobe_period=2,
                                horizon="hold"))
    await bench.run_phase(Phase(cycles=600, rate=0.6, ready_prob=0.5))
    await bench.drain()
    dut._log.info(bench.summary())
    assert sum(m.drops for m in bench.models) > 0, "no hit met a full queue"
    assert sum(m.merges for m in bench.models) > 0, "no close merged into a pending close"


@cocotb.test()
async def frontiers_hold(dut):
    """Collect and sealed held back stop the lanes at the ring guard and the seal span."""
    bench = await setup(dut)
    for _ in range(4):
        await bench.run_phase(Phase(cycles=800, rate=0.3, strobe_period=2, horizon="ahead",
                                    seal_prob=0.02, collect_prob=0.01, run_prob=0.3))
        await bench.run_phase(Phase(cycles=300, rate=0.3, strobe_period=2, horizon="ahead"))
    await bench.drain()
    dut._log.info(bench.summary())


@cocotb.test()
async def full_rate(dut):
    """A backlog of one crossing drains at one word a cycle on every port, and a
    run of closes expands at one marker a cycle. The crossings wrap at 2^32."""
    bench = await setup(dut, 0xFFFF_FFF0)
    depth = 100
    first = bench.enable_xing
    bench.horizon = first
    # One crossing closed, then a backlog of the next crossing
    for lane, source in enumerate(bench.sources):
        bench.lane_entries[lane] = source.close(first, 0.0)
    bench.ready = (1 << bench.num_links) - 1
    await bench.step()
    for _ in range(depth):
        for lane, source in enumerate(bench.sources):
            bench.lane_entries[lane] = LaneEntry(KIND_HIT, source.open, bench.rng.getrandbits(32))
        await bench.step()
    bench.lane_entries = [None] * bench.num_links
    for _ in range(10):
        await bench.step()
    assert all(len(model.entries) == depth for model in bench.models)

    bench.horizon = wrap(first + 1)
    start = bench.cycle
    while any(model.entries for model in bench.models):
        await bench.step()
        assert bench.cycle - start < depth + 10, "backlog drains slower than a word a cycle"
    hit_cycles = bench.cycle - start

    # A close run of 40 crossings on every lane, frontiers following
    run = 40
    for lane, source in enumerate(bench.sources):
        bench.lane_entries[lane] = source.close(wrap(first + run), 0.5)
    await bench.step()
    bench.lane_entries = [None] * bench.num_links
    bench.horizon = wrap(first + run)
    start = bench.cycle
    while not all(model.idle() for model in bench.models):
        frontier = min((model.marker_xing for model in bench.models),
                       key=lambda xing: distance(xing, first))
        bench.sealed = frontier
        bench.collect = frontier
        await bench.step()
        assert bench.cycle - start < run + 12, "close run expands slower than a marker a cycle"
    marker_cycles = bench.cycle - start
    dut._log.info(f"{depth} hits in {hit_cycles} cycles, {run - 1} markers in {marker_cycles} cycles")
    bench.now = wrap(first + run + 1)
    await bench.drain()


@cocotb.test()
async def reset_under_traffic(dut):
    """Data-path reset in mid-traffic, with a lane entry in the first cycle after it."""
    bench = await setup(dut)
    for round_index in range(3):
        await bench.run_phase(random_phase(bench.rng))
        enable_xing = wrap(bench.now + bench.rng.randint(1, 1000))
        await bench.reset(bench.rng.randint(1, 4), enable_xing)
        for lane, source in enumerate(bench.sources):
            bench.lane_entries[lane] = LaneEntry(KIND_HIT, source.open, bench.rng.getrandbits(32))
        await bench.step()
        await bench.run_phase(Phase(cycles=400))
    await bench.drain()
    dut._log.info(bench.summary())


@cocotb.test()
async def skew_without_loss(dut):
    """Lanes skewed by up to 8 crossings at 0.4 words a cycle, with silent lanes,
    lose nothing."""
    bench = await setup(dut)
    await bench.run_phase(Phase(cycles=6000, rate=0.4, close_prob=0.3, run_prob=0.05,
                                flag_prob=0.1, ready_prob=0.9, strobe_period=10,
                                horizon="follow", seal_prob=0.5, collect_prob=0.5))
    await bench.drain()
    dut._log.info(bench.summary())
    assert sum(m.drops for m in bench.models) == 0, "hits dropped below the queue budget"
    assert sum(m.pending_count for m in bench.models) == 0


@cocotb.test()
async def latency(dut):
    """An entry into an empty lane is offered two cycles after it is presented,
    and a word held by the horizon three cycles after the horizon passes it:
    the lane registers the horizon, then its send test, and the steering
    decides a cycle ahead."""
    bench = await setup(dut)
    first = bench.enable_xing
    bench.ready = (1 << bench.num_links) - 1
    lanes = range(bench.num_links)
    for lane in lanes:
        bench.lane_entries[lane] = LaneEntry(KIND_HIT, first, lane)
    await bench.step()
    bench.lane_entries = [None] * bench.num_links
    await bench.step()
    assert int(dut.net_valid.value) == 0, "word offered one cycle after the lane port"
    await bench.step()
    assert int(dut.net_valid.value) == (1 << bench.num_links) - 1, "word not offered after two cycles"

    for lane, source in enumerate(bench.sources):
        bench.lane_entries[lane] = source.close(first, 0.0)
    await bench.step()
    for lane, source in enumerate(bench.sources):
        bench.lane_entries[lane] = LaneEntry(KIND_HIT, source.open, lane)
    await bench.step()
    bench.lane_entries = [None] * bench.num_links
    for _ in range(6):
        await bench.step()
    assert int(dut.net_valid.value) == 0, "word offered past the horizon"
    bench.horizon = wrap(first + 1)
    await bench.step()
    await bench.step()
    assert int(dut.net_valid.value) == 0, "word offered one cycle after the horizon moved"
    await bench.step()
    assert int(dut.net_valid.value) == 0, "word offered two cycles after the horizon moved"
    await bench.step()
    assert int(dut.net_valid.value) == (1 << bench.num_links) - 1, (
        "word not offered three cycles after the horizon moved")
    bench.now = wrap(first + 2)
    await bench.drain()


@cocotb.test()
async def pair_alternates(dut):
    """Two lanes of a pair with hits for one bank take turns at the element."""
    bench = await setup(dut)
    half = bench.num_links // 2
    depth = 60
    first = bench.enable_xing
    bench.ready = (1 << bench.num_links) - 1
    # Lane l + N/2 runs N/2 crossings ahead, so both lanes' hits go to one bank
    for lane, source in enumerate(bench.sources):
        bench.lane_entries[lane] = source.close(wrap(first + (half if lane >= half else 0)), 0.0)
    await bench.step()
    for _ in range(depth):
        for lane, source in enumerate(bench.sources):
            bench.lane_entries[lane] = LaneEntry(KIND_HIT, source.open, bench.rng.getrandbits(32))
        await bench.step()
    bench.lane_entries = [None] * bench.num_links
    bench.horizon = wrap(first + half + 1)

    shares = [[0, 0] for _ in range(half)]
    start = bench.cycle
    while not all(model.idle() for model in bench.models):
        # Two lanes share an element, so a pair sends its 2 x depth hits in about as many cycles
        assert bench.cycle - start < 8 * depth + 200, "pairs stalled"
        both = [all(bench.models[lane].entries and
                    isinstance(bench.models[lane].entries[0], Hit) for lane in (pair, pair + half))
                for pair in range(half)]
        before = list(bench.sent)
        await bench.step()
        for pair in range(half):
            if both[pair]:
                shares[pair][0] += bench.sent[pair] - before[pair]
                shares[pair][1] += bench.sent[pair + half] - before[pair + half]
    for pair, (low, high) in enumerate(shares):
        assert low + high > depth // 2, f"pair {pair}: only {low + high} contested sends"
        assert abs(low - high) <= 2, f"pair {pair}: lanes sent {low} and {high} words in turn"
    dut._log.info(f"contested sends per pair: {shares}")
    bench.now = wrap(first + half + 2)
    await bench.drain()


def strict_order_cycles(lower, upper, half, skew):
    """Cycles one pair takes to send two lists of banks when only the oldest
    word of each lane is offered: both go when their MSBs differ, otherwise
    one goes and the turn passes. Before that the upper lane alone sends skew
    words, and a meeting there leaves the turn with the lower lane."""
    banks = (lower, upper)
    heads = [0, 0]
    turn = 0
    while heads[1] < skew:
        if lower[heads[0]] // half == upper[heads[1]] // half:
            turn = 0
        heads[1] += 1
    cycles = 0
    while heads[0] < len(lower) or heads[1] < len(upper):
        cycles += 1
        waiting = [heads[lane] < len(banks[lane]) for lane in (0, 1)]
        if all(waiting) and lower[heads[0]] // half == upper[heads[1]] // half:
            heads[turn] += 1
            turn ^= 1
        else:
            for lane in (0, 1):
                heads[lane] += waiting[lane]
    return cycles


@cocotb.test()
async def look_ahead(dut):
    """Lanes of a pair whose oldest words keep meeting in one bank, because the
    upper lane runs N/2 crossings ahead. The head windows find words of the
    other MSB behind the heads, and the pairs must send a fifth more than in
    strict head order."""
    bench = await setup(dut)
    num_links = bench.num_links
    half = num_links // 2
    upper = range(half, num_links)
    count = 64
    first = bench.enable_xing

    def follow_frontiers():
        frontier = min((model.marker_xing for model in bench.models),
                       key=lambda xing: distance(xing, first))
        bench.sealed = frontier
        bench.collect = frontier

    # One close a crossing on every lane, held back by the network
    bench.ready = 0
    for _ in range(count):
        for lane, source in enumerate(bench.sources):
            bench.lane_entries[lane] = source.close(source.open, 0.0)
        await bench.step()
    bench.lane_entries = [None] * num_links
    bench.horizon = wrap(first + count - 1)
    for _ in range(4):
        await bench.step()

    # The upper lanes go N/2 markers ahead
    start = bench.cycle
    while any(bench.sent[lane] < half for lane in upper):
        assert bench.cycle - start < 4 * half + 100, "upper lanes stalled"
        bench.ready = sum(1 << lane for lane in upper if bench.sent[lane] < half)
        follow_frontiers()
        await bench.step()

    bench.ready = (1 << num_links) - 1
    before = sum(bench.sent)
    looked_ahead = bench.looked_ahead
    start = bench.cycle
    while not all(model.idle() for model in bench.models):
        follow_frontiers()
        await bench.step()
        assert bench.cycle - start < 4 * count, "pairs stalled"
    cycles = bench.cycle - start
    words = sum(bench.sent) - before

    strict_cycles = max(
        strict_order_cycles([(first + k + lane) % num_links for k in range(count)],
                            [(first + k + lane + half) % num_links for k in range(count)],
                            half, half)
        for lane in range(half))
    rate = words / (cycles * half)
    strict_rate = words / (strict_cycles * half)
    dut._log.info(f"look-ahead: {words} words in {cycles} cycles, {rate:.3f} words a cycle "
                  f"per pair, {bench.looked_ahead - looked_ahead} sent past an older entry; "
                  f"strict head order: {strict_cycles} cycles, {strict_rate:.3f} words a cycle")
    assert rate >= 1.2 * strict_rate, (
        f"pairs send {rate:.3f} words a cycle, strict head order {strict_rate:.3f}")
    bench.now = wrap(first + count)
    await bench.drain()


@cocotb.test()
async def ring_guard_hold_accounting(dut):
    """Collect held for well over RING_DEPTH crossings under full-rate hits and
    frequent closes, so the ring guard stops every lane and the queues stay
    full. The ledger counts every hit at the ports, apart from the lane model."""
    bench = await setup(dut)
    ledger = Ledger(bench.num_links, bench.enable_xing)
    bench.ledger = ledger
    for lane, source in enumerate(bench.sources):
        source.serial = lane << 24
        source.flag_mask = 0xF & ~FLAG_LOST
    strobe_period = 2
    hold = strobe_period * (bench.ring_depth + 100) + 800
    flood = dict(rate=1.0, close_prob=0.25, run_prob=0.3, flag_prob=0.3, strobe_period=strobe_period,
                 horizon="ahead", seal_prob=1.0)
    await bench.run_phase(Phase(cycles=300, rate=0.6, strobe_period=strobe_period, horizon="ahead"))
    await bench.run_phase(Phase(cycles=hold, collect_prob=0.0, **flood))
    # Room opens now and then, so pending closes leave while hits keep coming
    await bench.run_phase(Phase(cycles=1500, collect_prob=0.05, **flood))
    await bench.run_phase(Phase(cycles=1500, collect_prob=0.01, ready_prob=0.5, **flood))
    await bench.run_phase(Phase(cycles=1500, rate=0.4, strobe_period=strobe_period, horizon="ahead",
                                seal_prob=1.0, collect_prob=1.0))
    await bench.drain()
    ledger.check()
    dut._log.info(bench.summary())
    dut._log.info(ledger.summary())
    events = sum(len(lane_events) for lane_events in ledger.events)
    assert events > 10 * bench.num_links, "too few hits met a full queue"
    assert ledger.lost_runs > 0, "no close merged into a pending close"
    assert ledger.exact_truncated > 0, "no unmerged list lost hits to a full queue"
    assert sum(m.pending_count for m in bench.models) > 0


def follow_markers(bench, first):
    """Sealed and collect at the oldest crossing still without all its markers."""
    frontier = min((model.marker_xing for model in bench.models),
                   key=lambda xing: distance(xing, first))
    bench.sealed = frontier
    bench.collect = frontier


@cocotb.test()
async def held_offers_keep_rate(dut):
    """The steering decides a cycle ahead, so an offer that its port refuses
    must stand again in the next cycle. On a deskewed backlog with runs of
    closes, every port sends a word in every cycle its network port is ready,
    while the ready pattern flickers. Both ports of a pair flicker alike, so
    the pair's lanes stay at one crossing and never meet in a bank MSB."""
    bench = await setup(dut)
    first = bench.enable_xing
    crossings = 12
    bench.ready = 0
    # The same stream on every lane: hits of each crossing, then its close,
    # with a run of three crossings in the middle
    xing = first
    while distance(xing, wrap(first + crossings)) < 0:
        for _ in range(bench.rng.randint(3, 7)):
            for lane, source in enumerate(bench.sources):
                bench.lane_entries[lane] = LaneEntry(KIND_HIT, source.open,
                                                     bench.rng.getrandbits(32))
            await bench.step()
        end = wrap(xing + 2) if distance(xing, wrap(first + 5)) == 0 else xing
        for lane, source in enumerate(bench.sources):
            bench.lane_entries[lane] = source.close(end, 0.3)
        await bench.step()
        xing = wrap(end + 1)
    bench.lane_entries = [None] * bench.num_links
    bench.horizon = wrap(xing - 1)
    for _ in range(6):
        await bench.step()

    patterns = [lambda cycle: bench.rng.random() < 0.5,
                lambda cycle: cycle % 2 == 0,
                lambda cycle: cycle % 3 != 1,
                lambda cycle: bench.rng.random() < 0.2]
    half = bench.num_links // 2
    pair_pattern = [bench.rng.randrange(len(patterns)) for _ in range(half)]
    lane_pattern = pair_pattern + pair_pattern
    ready_cycles = [0] * bench.num_links
    sends = [0] * bench.num_links
    measured = 0
    queued = max(len(model.entries) for model in bench.models)
    while all(len(model.entries) > WINDOW_DEPTH + 2 for model in bench.models):
        # The sparsest ready pattern lets a lane send on a fifth of the cycles
        assert measured < 10 * queued + 100, "backlog stalled"
        ready = 0
        for pair in range(half):
            if patterns[pair_pattern[pair]](bench.cycle):
                ready |= 1 << pair | 1 << (pair + half)
        bench.ready = ready
        follow_markers(bench, first)
        before = list(bench.sent)
        await bench.step()
        measured += 1
        for lane in range(bench.num_links):
            if ready >> lane & 1:
                ready_cycles[lane] += 1
            sends[lane] += bench.sent[lane] - before[lane]
    dut._log.info(f"{measured} cycles measured, ready cycles {ready_cycles}, sends {sends}")
    assert measured > 40, f"backlog lasted only {measured} cycles"
    for lane in range(bench.num_links):
        assert sends[lane] == ready_cycles[lane], (
            f"lane {lane}: {sends[lane]} words in {ready_cycles[lane]} ready cycles "
            f"(pattern {lane_pattern[lane]})")
    bench.now = wrap(xing)
    await bench.drain()


@cocotb.test()
async def close_then_hit_rate(dut):
    """A hit that loads in the cycle after a close moved the lane's crossing
    waits for its send test a cycle longer. A deskewed stream of one hit and
    one close a cycle, with the horizon at the open crossing, must still
    leave at the rate it arrives, so the queues stay short."""
    bench = await setup(dut)
    first = bench.enable_xing
    bench.ready = (1 << bench.num_links) - 1
    longest = 0
    for cycle in range(800):
        for lane, source in enumerate(bench.sources):
            if cycle % 2 == 0:
                bench.lane_entries[lane] = LaneEntry(KIND_HIT, source.open,
                                                     bench.rng.getrandbits(32))
            else:
                bench.lane_entries[lane] = source.close(source.open, 0.2)
        bench.horizon = bench.sources[0].open if cycle % 2 == 0 else wrap(
            bench.sources[0].open - 1)
        follow_markers(bench, first)
        await bench.step()
        if cycle > 100:
            longest = max(longest, max(model.held for model in bench.models))
    dut._log.info(f"longest queue after the start: {longest} entries")
    assert longest <= 16, f"queues grew to {longest} entries at one entry a cycle"
    bench.lane_entries = [None] * bench.num_links
    bench.now = bench.sources[0].open
    await bench.drain()


def cluster_summary(bench):
    models = bench.models
    return (f"{sum(m.origins for m in models)} origin words, "
            f"{sum(m.origin_drops for m in models)} dropped, "
            f"{sum(m.origins_refused_with_room for m in models)} of them with one word of room, "
            f"{sum(m.size_drops for m in models)} size words dropped")


def mixed_mask(rng, num_links):
    """Some lanes clustered and some not, in both halves of the pairs."""
    mask = rng.getrandbits(num_links)
    mask |= 1
    mask &= ~(1 << (num_links - 1))
    return mask


@cocotb.test()
async def clustered_random_traffic(dut):
    """Clustered lanes beside plain ones under random traffic. The pair rule
    is checked by the model, whose word order includes every size word."""
    seed = cocotb.RANDOM_SEED if hasattr(cocotb, "RANDOM_SEED") else 1
    mask = mixed_mask(random.Random(seed + 7), len(dut.net_valid))
    bench = await setup(dut, cluster_mask=mask)
    for _ in range(6):
        await bench.run_phase(random_phase(bench.rng))
    await bench.drain()
    dut._log.info(f"clustered lanes {mask:#x}: {bench.summary()}; {cluster_summary(bench)}")
    assert sum(m.origins for m in bench.models) > 0, "no origin word reached the queues"


@cocotb.test()
async def clustered_overflow(dut):
    """Full queues on clustered lanes: an origin word that finds room for one
    word only is dropped with its size word, and the list stays truncated."""
    num_links = len(dut.net_valid)
    bench = await setup(dut, cluster_mask=(1 << num_links) - 1 - (1 << (num_links // 2)))
    await bench.run_phase(Phase(cycles=200, rate=0.4))
    for _ in range(3):
        await bench.run_phase(Phase(cycles=800, rate=1.0, close_prob=0.05, run_prob=0.3,
                                    flag_prob=0.5, strobe_period=3, horizon="hold"))
        await bench.run_phase(Phase(cycles=150, rate=0.9, close_prob=0.3, strobe_period=2,
                                    horizon="follow", ready_prob=0.3))
    await bench.run_phase(Phase(cycles=600, rate=0.6, ready_prob=0.5))
    await bench.drain()
    dut._log.info(f"{bench.summary()}; {cluster_summary(bench)}")
    models = bench.models
    assert sum(m.origin_drops for m in models) > 0, "no origin word was dropped"
    assert sum(m.origins_refused_with_room for m in models) > 0, (
        "no origin word met a queue with room for one word only")
    assert sum(m.size_drops for m in models) > 0, "no size word was dropped"


@cocotb.test()
async def masked_markers(dut):
    """Closes with the masked flag, single and in runs, flagged and not, parked
    behind a full queue and merged there. Only the marker of a run's first
    crossing carries the flag."""
    bench = await setup(dut)
    ledger = Ledger(bench.num_links, bench.enable_xing)
    bench.ledger = ledger
    for lane, source in enumerate(bench.sources):
        source.serial = lane << 24
        source.flag_mask = 0xF & ~FLAG_LOST
        source.masked_prob = 0.5
    await bench.run_phase(Phase(cycles=800, rate=0.4, run_prob=0.4, flag_prob=0.3))
    await bench.run_phase(Phase(cycles=1500, rate=1.0, close_prob=0.05, run_prob=0.3,
                                flag_prob=0.5, strobe_period=3, horizon="hold"))
    await bench.run_phase(Phase(cycles=200, rate=0.9, close_prob=0.8, strobe_period=2,
                                horizon="hold"))
    await bench.run_phase(Phase(cycles=600, rate=0.6, ready_prob=0.5, run_prob=0.4))
    await bench.drain()
    ledger.check()
    dut._log.info(bench.summary())
    dut._log.info(ledger.summary())
    runs = [run for lane_runs in ledger.runs for run in lane_runs]
    assert any(run[5] and run[1] != run[0] and not run[4] for run in runs), "no masked run"
    assert any(run[5] and run[1] != run[0] and run[4] for run in runs), "no masked flagged run"
    assert ledger.masked_runs > 0, "no masked close reached the network unmerged"
    assert ledger.masked_merged > 0, "no masked close merged behind a full queue"
