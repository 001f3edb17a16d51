"""Unit tests of the bank front ends, cell allocators and buffer manager."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from bank_model import BANK_CELLS, CLUSTER_CODE, BankModel, is_origin

LINK_W = 4
XING_W = 16
HIT_W = 32
CELL_W = 11
TAG_W = 6
COUNT_W = 12
QUOTA_W = 17
FLAGS_W = 4
DROP_W = 12
# Bit of a marker's masked flag, above its flags
MASKED_BIT = DROP_W + FLAGS_W
DIR_TAG_W = 8
UNLIMITED = 1 << 15
USED_W = 17

# Cycles from a stored event, and from a driven release, to used_cells. The
# bank count moves with the stored event and two cycles after the release
# input, then the two-stage total adds two more.
USED_STORE_LAG = 2
USED_RELEASE_LAG = 4

# A bank takes an offered word, walk read or splice within a few cycles, so
# traffic still pending after this many cycles without one of them has hung
QUIET_CYCLES = 2000


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(signal, width, count):
    """Split a packed port into fields, with None for a field holding X or Z."""
    text = str(signal.value)
    fields = []
    for index in range(count):
        part = text[len(text) - (index + 1) * width:len(text) - index * width]
        fields.append(int(part, 2) if set(part) <= {"0", "1"} else None)
    return fields


class Walk:
    """One list being walked, one read in flight at a time."""

    def __init__(self, closed):
        self.closed = closed
        self.index = 0
        self.cell = closed.entry["head"]
        self.busy = False


class BankTb:
    def __init__(self, dut):
        self.dut = dut
        self.num_banks = int(dut.NUM_BANKS.value)
        self.ring_depth = int(dut.RING_DEPTH.value)
        self.rng = random.Random(int(cocotb.RANDOM_SEED))
        self.cycle = 0
        # Reserves past the bank size, so the manager never refuses and the
        # tests without quota pressure may splice at any time
        self.reserve = [UNLIMITED] * self.num_banks
        self.cap = [UNLIMITED] * self.num_banks
        self.net_rate = 0.8
        self.walk_rate = 0.7
        self.splice_rate = 0.5
        self.traffic_on = True
        self.splices_on = True
        self.keep_free = 0
        self.splice_after_walk = True
        # Links whose CLUSTER_ENABLE bit is set, fixed from start()
        self.clustered = set()
        self.pair_share = 0.5
        self.reset_state()

    def reset_state(self):
        n = self.num_banks
        self.models = [BankModel(b, n, self.ring_depth, self.reserve, self.cap, self.clustered)
                       for b in range(n)]
        self.words = [deque() for _ in range(n)]
        self.offer = [None] * n
        self.walks = [[] for _ in range(n)]
        self.walk_offer = [None] * n
        self.walk_due = [deque() for _ in range(n)]
        self.to_splice = [deque() for _ in range(n)]
        self.splice_offer = [None] * n
        self.release = [None] * n
        self.closed_seen = 0
        self.walked = 0
        self.spliced = 0
        self.stats = {"stored": 0, "drop": 0, "cells": 0}
        self.counters = {name: 0 for name in (
            "splice_empty", "last_pop_splice", "bypass", "row_clash", "wait_cell", "walk_held",
            "splice_held", "release_grant", "pair_wait", "pair_short")}
        self.pairs_in_flight = 0
        self.offered = 0
        self.held = 0
        self.handshakes = 0
        self.tag = 0
        self.released_cells = 0
        self.used_history = {}
        self.used_nonzero = 0

    # Traffic
    def lone_hit(self):
        """A hit word whose bits 8:0 are not the cluster code"""
        word = self.rng.getrandbits(HIT_W)
        return word ^ 1 if is_origin(word) else word

    def origin_word(self):
        return (self.rng.getrandbits(HIT_W - 9) << 9) | CLUSTER_CODE

    def size_word(self):
        """A size word: its row span is at most 62, so it never carries the code"""
        return (self.rng.getrandbits(HIT_W - 6) << 6) | self.rng.randrange(63)

    def make_hits(self, link, count):
        """`count` words of one list. A clustered link sends lone hits and
        origin words each followed by its size word; any other link sends
        random hits, the cluster code among them."""
        if link not in self.clustered:
            words = []
            for _ in range(count):
                word = self.rng.getrandbits(HIT_W)
                if self.rng.random() < 0.1:
                    word |= CLUSTER_CODE
                words.append(word)
            return words
        words = []
        while len(words) < count:
            if count - len(words) >= 2 and self.rng.random() < self.pair_share:
                words += [self.origin_word(), self.size_word()]
            else:
                words.append(self.lone_hit())
        return words

    def add_list(self, bank, link, xing, hits, dropped=0, flags=0, masked=0):
        for data in self.make_hits(link, hits):
            self.words[bank].append(("hit", link, xing, data))
        self.words[bank].append(("marker", link, xing,
                                 (masked << MASKED_BIT) | (flags << DROP_W) | dropped))

    def interleave(self, bank, lists):
        """Queue lists, mixing the links' words but keeping each link's
        words, and so its lists, in order."""
        by_link = {}
        for link, xing, hits, dropped, flags, *masked in lists:
            stream = by_link.setdefault(link, deque())
            for data in self.make_hits(link, hits):
                stream.append(("hit", link, xing, data))
            masked = masked[0] if masked else 0
            stream.append(("marker", link, xing,
                           (masked << MASKED_BIT) | (flags << DROP_W) | dropped))
        streams = list(by_link.values())
        while any(streams):
            stream = self.rng.choice([s for s in streams if s])
            self.words[bank].append(stream.popleft())

    def pending(self):
        return (any(self.words) or any(o is not None for o in self.offer)
                or any(self.walks) or any(self.walk_due) or any(self.to_splice)
                or any(o is not None for o in self.splice_offer))

    # One clock cycle
    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await FallingEdge(self.dut.clk)
        self.sample()

    def drive(self):
        dut, n = self.dut, self.num_banks
        net_valid, net_link, net_kind, net_xing, net_data = [], [], [], [], []
        for b in range(n):
            if self.offer[b] is None and self.words[b] and self.traffic_on:
                kind, link, _, data = self.words[b][0]
                model = self.models[b]
                # An origin word asks for two cells, its size word for none
                need = 0 if kind == "marker" or model.size_next(link) else \
                    2 if link in self.clustered and is_origin(data) else 1
                if need == 0 or self.keep_free < 0 or model.free_cells() - need >= self.keep_free:
                    self.offer[b] = self.words[b].popleft()
            # The network may drop valid while a word waits
            word = self.offer[b]
            show = word is not None and self.rng.random() < self.net_rate
            net_valid.append(int(show))
            word = word or ("hit", 0, 0, 0)
            net_kind.append(int(word[0] == "marker"))
            net_link.append(word[1])
            net_xing.append(word[2])
            net_data.append(word[3])
        dut.net_valid.value = pack(net_valid, 1)
        dut.net_link.value = pack(net_link, LINK_W)
        dut.net_kind.value = pack(net_kind, 1)
        dut.net_xing.value = pack(net_xing, XING_W)
        dut.net_data.value = pack(net_data, HIT_W)
        self.net_shown = net_valid

        # Walk reads stay offered until taken
        walk_valid, walk_cell, walk_tag = [], [], []
        for b in range(n):
            if self.walk_offer[b] is None:
                idle = [w for w in self.walks[b] if not w.busy]
                if idle and self.rng.random() < self.walk_rate:
                    walk = self.rng.choice(idle)
                    walk.busy = True
                    self.tag = (self.tag + 1) % (1 << TAG_W)
                    self.walk_offer[b] = (walk, self.tag)
            offer = self.walk_offer[b]
            walk_valid.append(int(offer is not None))
            walk_cell.append(offer[0].cell if offer else 0)
            walk_tag.append(offer[1] if offer else 0)
        dut.walk_req_valid.value = pack(walk_valid, 1)
        dut.walk_req_cell.value = pack(walk_cell, CELL_W)
        dut.walk_req_tag.value = pack(walk_tag, TAG_W)
        dut.walk_req_source.value = 0

        # Splices, and the release one cycle after each
        splice_valid, heads, tails, counts = [], [], [], []
        release_valid, release_link, release_count = [], [], []
        for b in range(n):
            if (self.splice_offer[b] is None and self.to_splice[b] and self.splices_on
                    and self.rng.random() < self.splice_rate):
                self.splice_offer[b] = self.to_splice[b].popleft()
            closed = self.splice_offer[b]
            splice_valid.append(int(closed is not None))
            heads.append(closed.entry["head"] if closed else 0)
            tails.append(closed.entry["tail"] if closed else 0)
            counts.append(closed.entry["count"] if closed else 0)
            rel = self.release[b]
            self.release[b] = None
            release_valid.append(int(rel is not None))
            release_link.append(rel[0] if rel else 0)
            release_count.append(rel[1] if rel else 0)
            if rel is not None:
                self.released_cells += rel[1]
        dut.splice_valid.value = pack(splice_valid, 1)
        dut.splice_head.value = pack(heads, CELL_W)
        dut.splice_tail.value = pack(tails, CELL_W)
        dut.splice_count.value = pack(counts, COUNT_W)
        dut.release_valid.value = pack(release_valid, 1)
        dut.release_link.value = pack(release_link, LINK_W)
        dut.release_count.value = pack(release_count, COUNT_W)

    def sample(self):
        dut, n = self.dut, self.num_banks
        net_ready = unpack(dut.net_ready, 1, n)
        walk_ready = unpack(dut.walk_req_ready, 1, n)
        splice_ready = unpack(dut.splice_ready, 1, n)
        dir_valid = unpack(dut.dir_valid, 1, n)
        rsp_valid = unpack(dut.walk_rsp_valid, 1, n)
        stored = unpack(dut.stored, 1, n)
        stored_link = unpack(dut.stored_link, LINK_W, n)
        quota_drop = unpack(dut.quota_drop, 1, n)
        quota_drop_link = unpack(dut.quota_drop_link, LINK_W, n)
        for name in self.counters:
            self.counters[name] += sum(v or 0 for v in unpack(getattr(dut, "event_" + name), 1, n))
        self.pairs_in_flight = max(self.pairs_in_flight,
                                   sum(v or 0 for v in unpack(dut.pair_cells, 5, n)))
        for b in range(n):
            assert None not in (net_ready[b], walk_ready[b], splice_ready[b], dir_valid[b],
                                rsp_valid[b], stored[b], quota_drop[b]), \
                f"bank {b}: control output unknown at cycle {self.cycle}"

        # Outputs of this cycle, in order against the model
        if any(dir_valid):
            self.check_entries(dir_valid)
        for b in range(n):
            for kind, valid, link in (("stored", stored[b], stored_link[b]),
                                      ("drop", quota_drop[b], quota_drop_link[b])):
                if valid:
                    events = self.models[b].events
                    assert events, f"bank {b}: unexpected {kind} event of link {link}"
                    expected = events.popleft()
                    assert expected[:2] == (kind, link), \
                        f"bank {b} cycle {self.cycle}: event {(kind, link)}, model {expected}"
                    self.stats[kind] += 1
                    self.stats["cells"] += expected[2]
        self.check_used_cells()
        if any(rsp_valid):
            self.check_walks(rsp_valid)
        for b in range(n):
            due = self.walk_due[b]
            assert not (due and due[0][0] < self.cycle), \
                f"bank {b}: walk response missing at cycle {due[0][0]}"

        # Handshakes that complete at the next edge
        for b in range(n):
            self.offered += self.net_shown[b]
            if self.net_shown[b] and not net_ready[b]:
                self.held += 1
            if self.net_shown[b] and net_ready[b]:
                self.accept_word(b, self.offer[b])
                self.offer[b] = None
                self.handshakes += 1
            if self.walk_offer[b] is not None and walk_ready[b]:
                walk, tag = self.walk_offer[b]
                self.walk_due[b].append((self.cycle + 2, tag, walk))
                self.walk_offer[b] = None
                self.handshakes += 1
            if self.splice_offer[b] is not None and splice_ready[b]:
                closed = self.splice_offer[b]
                self.handshakes += 1
                self.models[b].splice(closed)
                self.release[b] = (closed.link, len(closed.cells))
                self.splice_offer[b] = None
                self.spliced += 1

    def check_used_cells(self):
        """used_cells against the cells the model has seen granted and released.
        An origin word's stored event brings both cells of its pair."""
        stored = self.used_history.get(self.cycle - USED_STORE_LAG, (0, 0))[0]
        released = self.used_history.get(self.cycle - USED_RELEASE_LAG, (0, 0))[1]
        self.used_history[self.cycle] = (self.stats["cells"], self.released_cells)
        self.used_history.pop(self.cycle - max(USED_STORE_LAG, USED_RELEASE_LAG), None)
        used = unpack(self.dut.used_cells, USED_W, 1)[0]
        assert used == stored - released, \
            f"cycle {self.cycle}: used_cells {used}, model {stored - released}"
        self.used_nonzero += used != 0

    def accept_word(self, bank, word):
        kind, link, xing, data = word
        model = self.models[bank]
        if kind == "hit":
            model.hit(link, data)
        else:
            model.marker(link, xing, data & ((1 << DROP_W) - 1), (data >> DROP_W) & 0xF,
                         (data >> MASKED_BIT) & 1)

    def check_entries(self, dir_valid):
        dut, n = self.dut, self.num_banks
        fields = {
            "xing": unpack(dut.dir_xing, XING_W, n),
            "head": unpack(dut.dir_head, CELL_W, n),
            "tail": unpack(dut.dir_tail, CELL_W, n),
            "count": unpack(dut.dir_count, COUNT_W, n),
            "dropped": unpack(dut.dir_dropped, DROP_W, n),
            "flags": unpack(dut.dir_flags, FLAGS_W, n),
            "masked": unpack(dut.dir_masked, 1, n),
            "tag": unpack(dut.dir_tag, DIR_TAG_W, n),
        }
        for b in range(n):
            if not dir_valid[b]:
                continue
            entries = self.models[b].entries
            assert entries, f"bank {b}: directory write with no list closed"
            closed = entries.popleft()
            seen = {name: values[b] for name, values in fields.items()}
            assert seen == closed.entry, \
                f"bank {b} cycle {self.cycle}: entry {seen}, model {closed.entry}"
            self.closed_seen += 1
            self.on_closed(closed)

    def on_closed(self, closed):
        if closed.cells and self.rng.random() < 0.7:
            self.walks[closed.bank].append(Walk(closed))
        elif closed.cells:
            self.to_splice[closed.bank].append(closed)

    def check_walks(self, rsp_valid):
        dut, n = self.dut, self.num_banks
        hits = unpack(dut.walk_rsp_hit, HIT_W, n)
        nexts = unpack(dut.walk_rsp_next, CELL_W, n)
        tags = unpack(dut.walk_rsp_tag, TAG_W, n)
        for b in range(n):
            if not rsp_valid[b]:
                continue
            assert self.walk_due[b], f"bank {b}: walk response with no read at cycle {self.cycle}"
            due, tag, walk = self.walk_due[b].popleft()
            assert due == self.cycle, f"bank {b}: walk response at {self.cycle}, due {due}"
            assert tags[b] == tag, f"bank {b}: tag {tags[b]}, expected {tag}"
            closed, i = walk.closed, walk.index
            assert hits[b] == closed.hits[i], \
                f"bank {b} link {closed.link} xing {closed.xing} hit {i}: " \
                f"{hits[b]}, model {closed.hits[i]}"
            last = i == len(closed.cells) - 1
            expected_next = closed.cells[-1] if last else closed.cells[i + 1]
            assert nexts[b] == expected_next, \
                f"bank {b} link {closed.link} hit {i}: next {nexts[b]}, model {expected_next}"
            walk.index += 1
            walk.cell = nexts[b]
            walk.busy = False
            if last:
                self.walks[b].remove(walk)
                self.walked += 1
                if self.splice_after_walk:
                    self.to_splice[b].append(closed)

    # Control
    async def start(self, reset_cycles=4):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.cluster_enable.value = pack(
            [int(link in self.clustered) for link in range(self.num_banks)], 1)
        self.dut.link_reserve.value = pack(self.reserve, QUOTA_W)
        self.dut.link_cap.value = pack(self.cap, QUOTA_W)
        await self.reset(reset_cycles)

    async def reset(self, cycles, traffic=None, block=True):
        """Hold reset for `cycles` edges; `traffic` queues words that are
        offered from the first cycle after reset. With `block` false only
        the data path resets, as at the end of a drain."""
        dut = self.dut
        dut.rst.value = 1
        dut.block_rst.value = int(block)
        dut.inject_valid.value = 0
        dut.inject_bank.value = 0
        dut.inject_ram.value = 0
        dut.inject_mask.value = 0
        dut.walk_req_source.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            for name in ("net_valid", "walk_req_valid", "splice_valid", "release_valid"):
                getattr(dut, name).value = 0
            await FallingEdge(dut.clk)
            for name in ("net_ready", "walk_req_ready", "splice_ready"):
                assert unpack(getattr(dut, name), 1, self.num_banks) == [0] * self.num_banks, \
                    f"{name} high in reset"
        self.reset_state()
        if traffic:
            traffic()
        await RisingEdge(dut.clk)
        self.cycle += 1
        dut.rst.value = 0
        dut.block_rst.value = 0
        self.drive()
        await FallingEdge(dut.clk)
        self.sample()

    async def run_until_idle(self, limit):
        await self.run_while(self.pending, limit, "traffic")
        for _ in range(8):
            await self.step()

    async def run_while(self, busy, limit, what):
        """Step while busy() holds, at most `limit` cycles, and fail once the
        bank takes nothing for QUIET_CYCLES."""
        start = self.cycle
        last = (self.cycle, self.handshakes)
        while busy():
            assert self.cycle - start < limit, f"{what} did not finish in {limit} cycles"
            await self.step()
            if self.handshakes != last[1]:
                last = (self.cycle, self.handshakes)
            assert self.cycle - last[0] < QUIET_CYCLES, (
                f"watchdog: {what} pending and no word, walk read or splice taken for "
                f"{QUIET_CYCLES} cycles at cycle {self.cycle}")

    def check_quiet(self):
        for b, model in enumerate(self.models):
            assert not model.events, f"bank {b}: events missing {list(model.events)[:4]}"
            assert not model.entries, f"bank {b}: directory writes missing"

    def check_conserved(self):
        """Every cell back in the bank once all lists are spliced."""
        n = self.num_banks
        free = unpack(self.dut.free_count, 12, n)
        never = unpack(self.dut.never_used, 12, n)
        prefetch = unpack(self.dut.prefetch_count, 3, n)
        pending = unpack(self.dut.splice_pending, 1, n)
        pairs = unpack(self.dut.pair_cells, 5, n)
        for b in range(n):
            assert self.models[b].free_cells() == BANK_CELLS, f"bank {b}: model holds cells"
            total = free[b] + (BANK_CELLS - never[b]) + prefetch[b]
            assert pending[b] == 0 and pairs[b] == 0 and total == BANK_CELLS, \
                f"bank {b}: free {free[b]} unused {BANK_CELLS - never[b]} prefetch {prefetch[b]} " \
                f"pairs {pairs[b]}"
        used = unpack(self.dut.used_cells, 17, 1)[0]
        assert used == 0, f"used_cells {used} with every list spliced"


def random_lists(tb, bank, first_xing, rounds, max_hits, flag_rate=0.2, masked_rate=0.0):
    """Lists of bank `bank` for `rounds` crossings per link, as deskew sends them."""
    n = tb.num_banks
    per_link = []
    for link in range(n):
        lists = []
        xing = first_xing + ((bank - link - first_xing) % n)
        for _ in range(rounds):
            hits = tb.rng.randint(0, max_hits)
            dropped, flags = 0, 0
            if tb.rng.random() < flag_rate:
                dropped = tb.rng.choice([1, 7, 300, 4000, 4095])
                flags = tb.rng.randint(0, 15)
            masked = int(masked_rate > 0 and tb.rng.random() < masked_rate)
            lists.append((link, xing & 0xFFFF, hits, dropped, flags, masked))
            xing += n
        per_link.append(lists)
    # Several links at a time, each link in crossing order
    for index in range(rounds):
        tb.interleave(bank, [lists[index] for lists in per_link])


@cocotb.test()
async def test_random_traffic(dut):
    """Hits and markers of every link, walks and splices, no quota limit."""
    tb = BankTb(dut)
    await tb.start()
    # Enough hits that every bank also reuses spliced cells
    rounds = max(12, 3000 // (12 * tb.num_banks))
    for b in range(tb.num_banks):
        random_lists(tb, b, 0xFFC0, rounds=rounds, max_hits=24)
    await tb.run_until_idle(60000)
    assert all(m.never_used == BANK_CELLS for m in tb.models), "no bank reused a cell"
    tb.check_quiet()
    tb.check_conserved()
    assert tb.walked > 0 and tb.spliced > tb.walked
    assert tb.used_nonzero > 0, "used_cells never checked while cells were in use"
    dut._log.info("cycles %d lists %d walked %d spliced %d stored %d counters %s",
                  tb.cycle, tb.closed_seen, tb.walked, tb.spliced, tb.stats["stored"], tb.counters)


@cocotb.test()
async def test_burst_backpressure(dut):
    """Words on every cycle, so the bank must hold ready low and lose nothing."""
    tb = BankTb(dut)
    tb.net_rate = 1.0
    tb.walk_rate = 1.0
    await tb.start()
    for b in range(tb.num_banks):
        random_lists(tb, b, 100, rounds=4, max_hits=40, flag_rate=0.0)
    await tb.run_until_idle(30000)
    tb.check_quiet()
    tb.check_conserved()
    dut._log.info("cycles %d stored %d offered %d held %d counters %s", tb.cycle,
                  tb.stats["stored"], tb.offered, tb.held, tb.counters)
    assert tb.held * 100 <= tb.offered, "bank fell below one word per cycle"


# Cells of link-RAM row 100, kept back to test a splice meeting a walk
ROW_CELLS = [100, 612, 1124, 1636]


def row_clash_order():
    """Free-list order in which a pop five cells after another reads the row
    that the other's list append is writing (cells 512 apart share a row).
    It ends on cell 100 and leaves out the rest of that row."""
    order = []
    for group in range(510 // 5):
        for lane in range(4):
            order += [512 * lane + 5 * group + r for r in range(5)]
    order += [c for c in range(BANK_CELLS) if c not in set(order)]
    return [c for c in order if c not in ROW_CELLS] + ROW_CELLS[:1]


@cocotb.test()
async def test_free_list_corners(dut):
    """Fill every bank with one-hit lists, splice them back in an order that
    makes free-list reads meet list appends on one link-RAM row, then pop the
    last free cell while a splice writes its link."""
    tb = BankTb(dut)
    n = tb.num_banks
    tb.net_rate = 1.0
    tb.walk_rate = 0.0
    tb.splice_rate = 1.0
    await tb.start()
    held = [{} for _ in range(n)]
    tb.on_closed = lambda c: held[c.bank].__setitem__(c.cells[0], c) if c.cells else None
    xing = [0] * n

    def queue_list(bank, hits):
        link = (bank - xing[bank]) % n
        tb.add_list(bank, link, xing[bank] & 0xFFFF, hits)
        xing[bank] += 1
        return link

    # Fill
    for b in range(n):
        for _ in range(BANK_CELLS):
            queue_list(b, 1)
    await tb.run_until_idle(20000)
    assert all(len(h) == BANK_CELLS for h in held), "banks not full"
    dut._log.info("filled at cycle %d", tb.cycle)

    # Splice back in row-clash order, the first into an empty free list
    for b in range(n):
        tb.to_splice[b].extend(held[b].pop(cell) for cell in row_clash_order())
    await tb.run_until_idle(20000)

    # A splice writes the link of the free tail (cell 100) in the cycle a
    # walk reads cell 612 of the same row, so the splice waits a cycle
    for b in range(n):
        tb.splice_offer[b] = held[b].pop(1124)
    await tb.step()
    for b in range(n):
        walk = Walk(held[b].pop(612))
        walk.busy = True
        tb.walks[b].append(walk)
        tb.walk_offer[b] = (walk, 0)
    await tb.step()
    assert all(o is None for o in tb.walk_offer), "walk not taken"
    await tb.run_until_idle(200)
    assert tb.counters["splice_held"] == n, "splice did not wait for the walk"
    for b in range(n):
        tb.to_splice[b].extend(held[b].values())
        held[b].clear()
    await tb.run_until_idle(200)

    dut._log.info("spliced at cycle %d", tb.cycle)

    # Long lists consume the free list at one hit per cycle, with walks of
    # the closed ones waiting while the prefetch queue runs short
    lists = [[] for _ in range(n)]

    def closed_long(closed):
        lists[closed.bank].append(closed)
        tb.walks[closed.bank].append(Walk(closed))

    tb.on_closed = closed_long
    tb.walk_rate = 1.0
    tb.splice_after_walk = False
    for b in range(n):
        for _ in range(BANK_CELLS // 40 - 1):
            queue_list(b, 40)
    await tb.run_until_idle(20000)
    clashes = tb.counters["row_clash"]

    # Hits that find the bank full wait for the next splice, then for its
    # cells to reach the prefetch queue
    for b in range(n):
        queue_list(b, tb.models[b].free_cells())
    await tb.run_until_idle(2000)
    assert all(m.free_cells() == 0 for m in tb.models)
    for b in range(n):
        queue_list(b, 6)
    for _ in range(10):
        await tb.step()
    for b in range(n):
        tb.to_splice[b].append(lists[b].pop(0))
    await tb.run_until_idle(2000)

    # Pop of the last free cell during a splice: with five free cells the
    # prefetch holds four and the free list one. A hit opening a list frees
    # a prefetch slot just as the splice taken one cycle later writes the
    # link of that last cell.
    for attempt in range(3):
        for b in range(n):
            extra = tb.models[b].free_cells() - 5
            while extra > 0:
                queue_list(b, min(40, extra))
                extra -= 40
        await tb.run_until_idle(2000)
        for b in range(n):
            while tb.models[b].free_cells() < 5:
                closed = lists[b].pop(0)
                tb.to_splice[b].append(closed)
                await tb.run_until_idle(2000)
                extra = tb.models[b].free_cells() - 5
                if extra > 0:
                    queue_list(b, extra)
                    await tb.run_until_idle(2000)
        assert all(m.free_cells() == 5 for m in tb.models)
        links = []
        for b in range(n):
            links.append((b - xing[b]) % n)
            tb.offer[b] = ("hit", links[b], xing[b] & 0xFFFF, tb.rng.getrandbits(HIT_W))
        await tb.step()
        assert all(o is None for o in tb.offer), "hit not taken"
        for b in range(n):
            tb.splice_offer[b] = lists[b].pop(0)
        await tb.step()
        assert all(o is None for o in tb.splice_offer), "splice not taken"
        for b in range(n):
            tb.words[b].append(("marker", links[b], xing[b] & 0xFFFF, 0))
            xing[b] += 1
        await tb.run_until_idle(2000)

    # Return everything
    for b in range(n):
        tb.to_splice[b].extend(lists[b])
        lists[b].clear()
    await tb.run_until_idle(20000)
    tb.check_quiet()
    tb.check_conserved()
    dut._log.info("cycles %d stored %d held %d counters %s", tb.cycle, tb.stats["stored"],
                  tb.held, tb.counters)
    assert clashes > 0, "no free-list read met a list append on one row"
    assert tb.counters["walk_held"] > 0, "no walk waited for a free-list read"
    assert tb.counters["wait_cell"] > 0 and tb.held > 0, "no hit waited for a cell"
    assert tb.counters["splice_empty"] > 0, "no splice into an empty free list"
    assert tb.counters["last_pop_splice"] >= 3 * n, "last free cell not popped during a splice"
    assert tb.counters["bypass"] >= tb.counters["last_pop_splice"]


async def quota_phases(tb, rounds, lists_per_round, max_hits, splice_share):
    """Traffic and splices in turn, so every release has landed before the
    next hit is decided and the model's quota state is exact."""
    n = tb.num_banks
    xing = [0x7FF0] * n
    closed_ready = [deque() for _ in range(n)]
    # No splice meets a hit here, so a hit may find the bank full
    tb.keep_free = -1

    def closed(closed_list):
        if closed_list.cells:
            closed_ready[closed_list.bank].append(closed_list)

    tb.on_closed = closed
    for _ in range(rounds):
        tb.traffic_on, tb.splices_on = True, False
        for b in range(n):
            lists = []
            for _ in range(lists_per_round):
                link = (b - xing[b]) % n
                lists.append((link, xing[b] & 0xFFFF, tb.rng.randint(0, max_hits),
                              tb.rng.choice([0, 0, 0, 5]), 0))
                xing[b] += 1
            tb.interleave(b, lists)
        await tb.run_while(lambda: any(tb.words) or any(o is not None for o in tb.offer), 20000,
                           "traffic phase")
        for _ in range(20):
            await tb.step()
        tb.check_quiet()
        tb.traffic_on, tb.splices_on = False, True
        for b in range(n):
            ready = list(closed_ready[b])
            tb.rng.shuffle(ready)
            for closed_list in ready[:int(len(ready) * splice_share)]:
                closed_ready[b].remove(closed_list)
                tb.to_splice[b].append(closed_list)
        await tb.run_while(lambda: any(tb.to_splice) or any(o is not None for o in tb.splice_offer),
                           5000, "splice phase")
        for _ in range(8):
            await tb.step()
    tb.traffic_on, tb.splices_on = False, True
    for b in range(n):
        tb.to_splice[b].extend(closed_ready[b])
        closed_ready[b].clear()
    await tb.run_until_idle(20000)


@cocotb.test()
async def test_quota(dut):
    """Reserve, cap and shared pool per bank, with sticky truncation."""
    tb = BankTb(dut)
    n = tb.num_banks
    # Reserves sum to half the bank; caps above, below and equal to them
    tb.reserve = [tb.rng.choice([0, 1, 2, 3]) * 32 * n for _ in range(n)]
    tb.reserve[0] = 0
    tb.cap = [tb.rng.choice([0, 48, 96, 200, 2048]) * n for _ in range(n)]
    tb.cap[1] = 0
    tb.reserve[1] = 0
    await tb.start()
    await quota_phases(tb, rounds=8, lists_per_round=24, max_hits=120, splice_share=0.5)
    tb.check_quiet()
    tb.check_conserved()
    dut._log.info("cycles %d stored %d dropped %d", tb.cycle, tb.stats["stored"],
                  tb.stats["drop"])
    assert tb.stats["drop"] > 0 and tb.stats["stored"] > 0
    assert tb.used_nonzero > 0, "used_cells never checked while cells were in use"


@cocotb.test()
async def test_shared_pool(dut):
    """No reserves and full caps: the banks fill up and every link drops."""
    tb = BankTb(dut)
    n = tb.num_banks
    tb.reserve = [0] * n
    tb.cap = [UNLIMITED * 2 - 1] * n
    await tb.start()
    await quota_phases(tb, rounds=4, lists_per_round=2 * n, max_hits=200, splice_share=0.3)
    tb.check_quiet()
    tb.check_conserved()
    dut._log.info("cycles %d stored %d dropped %d", tb.cycle, tb.stats["stored"],
                  tb.stats["drop"])
    assert tb.stats["drop"] > 0


@cocotb.test()
async def test_drop_saturation(dut):
    """A link with no quota: every hit dropped, counts saturate at 4095."""
    tb = BankTb(dut)
    n = tb.num_banks
    tb.reserve = [0] * n
    tb.cap = [0] * n
    tb.net_rate = 1.0
    await tb.start()
    tb.add_list(0, 0, n, 4100, dropped=3, flags=0x4)
    tb.add_list(1, 1, n, 200, dropped=4000, flags=0x2)
    tb.add_list(1, 2, n - 1, 0, dropped=4095, flags=0x8)
    await tb.run_until_idle(10000)
    tb.check_quiet()
    tb.check_conserved()
    assert tb.stats["drop"] == 4300


@cocotb.test()
async def test_masked_lists(dut):
    """Markers with the masked flag on empty, short, truncated and lost lists
    under a tight cap. The entry takes the marker's flag alone, whatever the
    bank drops."""
    tb = BankTb(dut)
    n = tb.num_banks
    tb.reserve = [0] * n
    tb.cap = [4 * n] * n
    await tb.start()
    closed = []
    tb.on_closed = closed.append
    # Four cells a link: the third list keeps two hits and the fourth none
    for b in range(n):
        link = b
        tb.add_list(b, link, n, 0, masked=1)
        tb.add_list(b, link, 2 * n, 2, masked=1)
        tb.add_list(b, link, 3 * n, 9, dropped=2, flags=0x1, masked=1)
        tb.add_list(b, link, 4 * n, 9)
        tb.add_list(b, link, 5 * n, 1, flags=0x8, masked=1)
    await tb.run_until_idle(5000)
    for b in range(n):
        entries = [c.entry for c in closed if c.bank == b]
        assert [entry["masked"] for entry in entries] == [1, 1, 1, 0, 1]
        assert [entry["flags"] & 0x1 for entry in entries] == [0, 0, 1, 1, 1]
        tb.to_splice[b].extend(c for c in closed if c.bank == b and c.cells)
    await tb.run_until_idle(2000)
    tb.check_quiet()
    tb.check_conserved()


@cocotb.test()
async def test_masked_random(dut):
    """Random lists of every link with the masked flag among other flags, walks
    and splices, no quota limit."""
    tb = BankTb(dut)
    await tb.start()
    masked = 0
    walk_or_splice = tb.on_closed

    def count(closed_list):
        nonlocal masked
        masked += closed_list.entry["masked"]
        walk_or_splice(closed_list)

    tb.on_closed = count
    for b in range(tb.num_banks):
        random_lists(tb, b, 0x100, rounds=8, max_hits=12, flag_rate=0.3, masked_rate=0.4)
    await tb.run_until_idle(40000)
    tb.check_quiet()
    tb.check_conserved()
    dut._log.info("lists %d, %d masked, walked %d, spliced %d", tb.closed_seen, masked, tb.walked,
                  tb.spliced)
    assert 0 < masked < tb.closed_seen


@cocotb.test()
async def test_sticky_truncation(dut):
    """A list that lost a hit to its quota drops the rest of its hits, even
    after a splice has given the quota back."""
    tb = BankTb(dut)
    n = tb.num_banks
    tb.reserve = [0] * n
    tb.cap = [6 * n] * n
    await tb.start()
    closed = [[] for _ in range(n)]
    tb.on_closed = lambda c: closed[c.bank].append(c)
    for b in range(n):
        link = b
        tb.add_list(b, link, n, 4)
        for _ in range(6):
            tb.words[b].append(("hit", link, 2 * n, tb.rng.getrandbits(HIT_W)))
        tb.add_list(b, (b + 1) % n, n - 1, 3)
    await tb.run_until_idle(2000)
    for b in range(n):
        tb.to_splice[b].extend(closed[b])
        closed[b].clear()
    await tb.run_until_idle(2000)
    before = tb.stats["drop"]
    for b in range(n):
        for _ in range(3):
            tb.words[b].append(("hit", b, 2 * n, tb.rng.getrandbits(HIT_W)))
        tb.words[b].append(("marker", b, 2 * n, 0))
        tb.add_list(b, (b + 1) % n, 2 * n - 1, 2)
    await tb.run_until_idle(2000)
    tb.check_quiet()
    assert tb.stats["drop"] - before == 3 * n
    for b in range(n):
        truncated = [c for c in closed[b] if c.link == b]
        assert truncated and truncated[0].entry["dropped"] == 7
    for b in range(n):
        tb.to_splice[b].extend(c for c in closed[b] if c.cells)
    await tb.run_until_idle(2000)
    tb.check_conserved()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with words, walks and splices in flight, then traffic from the
    first cycle after reset."""
    tb = BankTb(dut)
    await tb.start()
    for b in range(tb.num_banks):
        random_lists(tb, b, 40, rounds=6, max_hits=20)
    for _ in range(700):
        await tb.step()
    assert tb.stats["stored"] > 0
    tb.net_rate = 1.0

    def traffic():
        for b in range(tb.num_banks):
            random_lists(tb, b, 500, rounds=3, max_hits=10)

    await tb.reset(3, traffic)
    assert any(tb.net_shown), "no word offered in the first cycle after reset"
    await tb.run_until_idle(30000)
    tb.check_quiet()
    tb.check_conserved()


def model_lists(tb, bank, link, steps):
    """Cells of the lists that the bank model builds for `steps`, each a
    number of hits or "splice" of the oldest list still held."""
    model = BankModel(bank, tb.num_banks, tb.ring_depth, tb.reserve, tb.cap)
    held, counts = [], []
    for step in steps:
        if step == "splice":
            model.splice(held.pop(0))
            continue
        for _ in range(step):
            model.hit(link, 0)
        closed = model.marker(link, 0, 0, 0)
        held.append(closed)
        counts.append(len(closed.cells))
    return counts


@cocotb.test()
async def test_back_to_back_limits(dut):
    """Hits of one link on every cycle run into the reserve, then the cap,
    so each grant reads the count that the grant before it wrote."""
    tb = BankTb(dut)
    n = tb.num_banks
    # Per bank: reserve 3 and cap 5 for even links, reserve 4 and cap 2 for odd
    tb.reserve = [(3 if link % 2 == 0 else 4) * n for link in range(n)]
    tb.cap = [(5 if link % 2 == 0 else 2) * n for link in range(n)]
    tb.net_rate = 1.0
    tb.walk_rate = 0.0
    await tb.start()
    closed = [[] for _ in range(n)]
    tb.on_closed = lambda c: closed[c.bank].append(c)
    for b in range(n):
        tb.add_list(b, b, n, 9)
    await tb.run_until_idle(2000)
    tb.check_quiet()
    for b in range(n):
        counts = [len(c.cells) for c in closed[b]]
        expected = model_lists(tb, b, b, [9])
        assert counts == expected, f"bank {b}: lists of {counts} cells, model {expected}"
        tb.to_splice[b].extend(closed[b])
    await tb.run_until_idle(2000)
    tb.check_conserved()


@cocotb.test()
async def test_release_meets_grant(dut):
    """A list's cells return while hits of the same link are being granted,
    so a release and a grant of one link meet in one cycle. A lost or doubled
    count shows in how many hits the link stores afterwards."""
    tb = BankTb(dut)
    n = tb.num_banks
    # Per bank: reserve 4, cap 16; the pool is never the limit
    tb.reserve = [4 * n] * n
    tb.cap = [16 * n] * n
    tb.net_rate = 1.0
    tb.walk_rate = 0.0
    tb.splice_rate = 1.0
    tb.splices_on = False
    await tb.start()
    closed = [[] for _ in range(n)]
    tb.on_closed = lambda c: closed[c.bank].append(c)

    # First list of each bank holds 6 cells, two of them from the pool
    for b in range(n):
        tb.add_list(b, b, n, 6)
    await tb.run_until_idle(2000)
    tb.check_quiet()

    # A second list streams 10 hits, and the first is spliced a few cycles
    # into it, the delay differing from bank to bank
    for b in range(n):
        tb.add_list(b, b, 2 * n, 10)
    for delay in range(6):
        await tb.step()
        for b in range(n):
            if b % 6 == delay:
                tb.to_splice[b].append(closed[b][0])
        tb.splices_on = True
    await tb.run_until_idle(2000)
    tb.check_quiet()
    assert tb.counters["release_grant"] >= n, \
        f"a release met a grant of its link {tb.counters['release_grant']} times in {n} banks"

    # A third list fills the link up to its cap
    for b in range(n):
        tb.add_list(b, b, 3 * n, 12)
    await tb.run_until_idle(2000)
    tb.check_quiet()
    for b in range(n):
        counts = [len(c.cells) for c in closed[b]]
        expected = model_lists(tb, b, b, [6, 10, "splice", 12])
        assert counts == expected, f"bank {b}: lists of {counts} cells, model {expected}"
        tb.to_splice[b].extend(closed[b][1:])
    await tb.run_until_idle(2000)
    tb.check_conserved()
    dut._log.info("release met grant %d times, stored %d dropped %d",
                  tb.counters["release_grant"], tb.stats["stored"], tb.stats["drop"])
