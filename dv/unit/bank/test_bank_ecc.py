"""Unit tests of error correction on the banks: injected single and double
errors in the data and link RAM words, the void rule of walk reads, and the
retire of free cells behind an uncorrectable free-list link."""
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from bank_model import BANK_CELLS
from secded import CLEAN, CORRECTED, DATA, LINK, UNCORRECTABLE
from test_bank import CELL_W, HIT_W, TAG_W, BankTb, pack, unpack

SOURCE_SLOT, SOURCE_LINK, SOURCE_NEXT = 0, 1, 2
RAM_DATA, RAM_POINTER = 0, 1
RETIRED_W = 12

# Cycles a bank may take to accept a walk read or a splice it is offered
READ_CYCLES = 100
SPLICE_CYCLES = 1000


class Read:
    """One walk read offered by the test, and what the model expects of it."""

    def __init__(self, bank, cell, tag, source):
        self.bank = bank
        self.cell = cell
        self.tag = tag
        self.source = source
        self.accepted = None
        self.void = None
        self.answer = None


class EccTb(BankTb):
    def __init__(self, dut):
        super().__init__(dut)
        self.walk_rate = 0.0
        self.splice_rate = 0.0
        self.on_closed = self.keep_closed
        self.reset_ecc()

    def reset_ecc(self):
        self.held_lists = [[] for _ in range(self.num_banks)]
        # Stored words as the model expects them, check bits and flips included
        self.data_words = [{} for _ in range(self.num_banks)]
        self.link_words = [{} for _ in range(self.num_banks)]
        self.offers = {}
        self.history = [[] for _ in range(self.num_banks)]
        self.due = [[] for _ in range(self.num_banks)]
        self.answers = []
        self.data_events = []
        self.pointer_events = []
        self.inject_used_cycles = []
        self.inject = None
        self.inject_mask = 0
        self.refused_chases = 0

    def reset_state(self):
        super().reset_state()
        if hasattr(self, "held_lists"):
            self.reset_ecc()

    def keep_closed(self, closed):
        self.held_lists[closed.bank].append(closed)

    # Injection, held as the register block holds it, until the used pulse
    def arm(self, bank, ram, bits):
        mask = 0
        for bit in bits:
            mask |= 1 << bit
        self.inject = (bank, ram, mask)
        self.inject_mask = mask

    def expect_lists(self, bank, lists, first_data=None, first_link=None):
        """Model of the stored words of closed lists: the hit and the link of
        every cell. The injected mask lands on the first written word of its
        RAM, which the test names."""
        for closed in lists:
            for i, cell in enumerate(closed.cells):
                word = DATA.encode(closed.hits[i])
                if first_data == cell:
                    word ^= self.inject_mask
                self.data_words[bank][cell] = word
                pointer = closed.cells[i + 1] if i + 1 < len(closed.cells) else cell
                word = LINK.encode(pointer)
                if first_link == cell:
                    word ^= self.inject_mask & 0xFFFF
                self.link_words[bank][cell] = word

    # One cycle
    def drive(self):
        super().drive()
        dut, n = self.dut, self.num_banks
        valid, cells, tags, sources = [0] * n, [0] * n, [0] * n, [0] * n
        for b, read in self.offers.items():
            valid[b], cells[b], tags[b], sources[b] = 1, read.cell, read.tag, read.source
        dut.walk_req_valid.value = pack(valid, 1)
        dut.walk_req_cell.value = pack(cells, CELL_W)
        dut.walk_req_tag.value = pack(tags, TAG_W)
        dut.walk_req_source.value = pack(sources, 2)
        if self.inject is not None:
            bank, ram, mask = self.inject
            dut.inject_valid.value = 1
            dut.inject_bank.value = bank
            dut.inject_ram.value = ram
            dut.inject_mask.value = mask
        else:
            dut.inject_valid.value = 0

    def sample(self):
        dut, n = self.dut, self.num_banks
        ready = unpack(dut.walk_req_ready, 1, n)
        super().sample()
        used = unpack(dut.inject_used, 1, n)
        if any(used):
            self.inject_used_cycles.append((self.cycle, used.index(1)))
            self.inject = None
        data_status = unpack(dut.data_status, 2, n)
        data_cell = unpack(dut.data_cell, CELL_W, n)
        data_syndrome = unpack(dut.data_syndrome, 7, n)
        pointer_status = unpack(dut.pointer_status, 2, n)
        pointer_cell = unpack(dut.pointer_cell, CELL_W, n)
        pointer_syndrome = unpack(dut.pointer_syndrome, 5, n)
        for b in range(n):
            assert data_status[b] is not None and pointer_status[b] is not None
            if data_status[b] != CLEAN:
                self.data_events.append((self.cycle, b, data_status[b], data_cell[b],
                                         data_syndrome[b]))
            if pointer_status[b] != CLEAN:
                self.pointer_events.append((self.cycle, b, pointer_status[b], pointer_cell[b],
                                            pointer_syndrome[b]))
        # Accepted reads, with the void rule worked out from the model
        for b in range(n):
            read = self.offers.get(b)
            if read is None or not ready[b]:
                self.history[b].append((self.cycle, None))
                continue
            read.accepted = self.cycle
            read.void = self.expect_void(b, read)
            self.history[b].append((self.cycle, read))
            self.due[b].append(read)
            del self.offers[b]

    def accepted_at(self, bank, cycle):
        for seen, read in reversed(self.history[bank]):
            if seen == cycle:
                return read
            if seen < cycle:
                break
        return None

    def expect_void(self, bank, read):
        if read.source == SOURCE_SLOT:
            return False
        if read.source == SOURCE_LINK:
            before = self.accepted_at(bank, read.accepted - 1)
            if before is None or before.tag != read.tag:
                self.refused_chases += 1
                return True
            return before.void or LINK.syndrome(self.link_words[bank][before.cell]) != 0
        answer = self.accepted_at(bank, read.accepted - 2)
        assert answer is not None and answer.tag == read.tag, "chase from rsp_next with no answer"
        status = LINK.decode(self.link_words[bank][answer.cell])[2]
        return answer.void or status == UNCORRECTABLE

    def check_walks(self, rsp_valid):
        dut, n = self.dut, self.num_banks
        hits = unpack(dut.walk_rsp_hit, HIT_W, n)
        nexts = unpack(dut.walk_rsp_next, CELL_W, n)
        tags = unpack(dut.walk_rsp_tag, TAG_W, n)
        voids = unpack(dut.walk_rsp_void, 1, n)
        errors = unpack(dut.walk_rsp_hit_error, 1, n)
        statuses = unpack(dut.walk_rsp_next_status, 2, n)
        for b in range(n):
            if not rsp_valid[b]:
                continue
            assert self.due[b], f"bank {b}: answer with no read at cycle {self.cycle}"
            read = self.due[b].pop(0)
            assert read.accepted + 2 == self.cycle, f"bank {b}: answer late"
            assert tags[b] == read.tag
            seen = (hits[b], nexts[b], voids[b], errors[b], statuses[b])
            if read.void:
                expected = (0, 0, 1, 0, CLEAN)
            else:
                hit, _, hit_status = DATA.decode(self.data_words[b][read.cell])
                pointer, _, status = LINK.decode(self.link_words[b][read.cell])
                expected = (hit, pointer, 0, int(hit_status == UNCORRECTABLE), status)
            assert seen == expected, \
                f"bank {b} cycle {self.cycle} cell {read.cell} source {read.source}: " \
                f"(hit, next, void, hit error, next status) {seen}, model {expected}"
            read.answer = seen
            self.answers.append(read)

    def check_rsp_link(self, bank, read):
        """rsp_link, a cycle after an accepted read, is the raw stored pointer"""
        if read.void:
            return
        raw = unpack(self.dut.walk_rsp_link, CELL_W, self.num_banks)[bank]
        assert raw == self.link_words[bank][read.cell] & 0x7FF, \
            f"bank {bank}: rsp_link {raw}, model {self.link_words[bank][read.cell] & 0x7FF}"

    async def read(self, bank, cell, tag, source=SOURCE_SLOT, limit=READ_CYCLES):
        """Offer one read until the bank takes it, then wait for its answer."""
        read = Read(bank, cell, tag, source)
        self.offers[bank] = read
        for _ in range(limit):
            await self.step()
            if read.accepted is not None:
                break
        assert read.accepted is not None, "walk read not taken"
        await self.step()
        self.check_rsp_link(bank, read)
        await self.step()
        assert read.answer is not None
        return read

    async def settle(self, cycles=8):
        for _ in range(cycles):
            await self.step()

    def cell_totals(self, bank):
        n = self.num_banks
        free = unpack(self.dut.free_count, 12, n)[bank]
        never = unpack(self.dut.never_used, 12, n)[bank]
        prefetch = unpack(self.dut.prefetch_count, 3, n)[bank]
        retired = unpack(self.dut.retired, RETIRED_W, n)[bank]
        return free, BANK_CELLS - never, prefetch, retired

    def held_cells(self, bank):
        return sum(self.models[bank].quota.used)


def expected_events(tb, reads, ram):
    """Check outcomes the model expects for the non-void reads, in order"""
    events = []
    for read in reads:
        if read.void:
            continue
        words = tb.data_words if ram == RAM_DATA else tb.link_words
        code = DATA if ram == RAM_DATA else LINK
        _, syndrome, status = code.decode(words[read.bank][read.cell])
        if status != CLEAN:
            events.append((read.accepted + 2, read.bank, status, read.cell, syndrome))
    return events


async def store_list(tb, bank, link, hits):
    tb.add_list(bank, link, 0x100, hits)
    await tb.run_until_idle(2000)
    return tb.held_lists[bank][-1]


async def walk_by_slot(tb, closed, tag):
    reads = []
    for cell in closed.cells:
        reads.append(await tb.read(closed.bank, cell, tag))
    return reads


def random_bits(rng, width, count):
    return rng.sample(range(width), count)


@cocotb.test()
async def test_data_errors_single_and_double(dut):
    """A data word stored with one flipped bit is read corrected, and with two
    flipped bits is read as stored with rsp_hit_error and an uncorrectable
    outcome. Only the first data write after the arm is flipped."""
    tb = EccTb(dut)
    await tb.start()
    rng = tb.rng
    cases = [1] * 8 + [2] * 8 + [1, 2]
    for index, flips in enumerate(cases):
        bank = rng.randrange(tb.num_banks)
        bits = random_bits(rng, 39, flips)
        if index >= 16:
            bits = [38] if flips == 1 else [0, 38]
        await tb.reset(2)
        tb.arm(bank, RAM_DATA, bits)
        closed = await store_list(tb, bank, rng.randrange(tb.num_banks), 5)
        assert len(tb.inject_used_cycles) == 1 and tb.inject_used_cycles[0][1] == bank, \
            f"inject_used {tb.inject_used_cycles}"
        tb.expect_lists(bank, [closed], first_data=closed.cells[0])
        # A second list after the used pulse is stored clean
        second = await store_list(tb, bank, 0, 3)
        tb.expect_lists(bank, [second])
        reads = await walk_by_slot(tb, closed, 1) + await walk_by_slot(tb, second, 2)
        await tb.settle(2)
        assert tb.data_events == expected_events(tb, reads, RAM_DATA), \
            f"bits {bits}: data events {tb.data_events}, model {expected_events(tb, reads, RAM_DATA)}"
        assert len(tb.data_events) == 1
        assert tb.pointer_events == []
        status = tb.data_events[0][2]
        assert status == (CORRECTED if flips == 1 else UNCORRECTABLE)
        assert len(tb.inject_used_cycles) == 1


@cocotb.test()
async def test_pointer_errors_single_and_double(dut):
    """A link word stored with one flipped bit gives the corrected rsp_next,
    and with two an uncorrectable status. A chase from the raw rsp_link of a
    pointer that fails its check is void, and so is every chase from it."""
    tb = EccTb(dut)
    await tb.start()
    rng = tb.rng
    cases = [1] * 8 + [2] * 8 + [1, 1]
    for index, flips in enumerate(cases):
        bank = rng.randrange(tb.num_banks)
        bits = random_bits(rng, 16, flips)
        if index >= 16:
            bits = [15] if index == 16 else [0]
        await tb.reset(2)
        tb.arm(bank, RAM_POINTER, bits)
        closed = await store_list(tb, bank, rng.randrange(tb.num_banks), 4)
        assert len(tb.inject_used_cycles) == 1
        # The first link written is the append behind the first hit
        tb.expect_lists(bank, [closed], first_link=closed.cells[0])
        reads = await walk_by_slot(tb, closed, 3)

        # The same list chased from rsp_link, one read a cycle
        chase = []
        cell = closed.cells[0]
        for i in range(len(closed.cells)):
            read = Read(bank, cell, 4, SOURCE_SLOT if i == 0 else SOURCE_LINK)
            tb.offers[bank] = read
            await tb.step()
            assert read.accepted is not None
            chase.append(read)
            cell = tb.link_words[bank].get(cell, 0) & 0x7FF
        await tb.settle(3)
        raw = tb.link_words[bank][closed.cells[0]] & 0x7FF
        bad = LINK.syndrome(tb.link_words[bank][closed.cells[0]]) != 0
        assert [r.void for r in chase] == [False] + [bad] * (len(closed.cells) - 1)
        if raw == closed.cells[1]:
            assert all(r.answer[0] == closed.hits[i] for i, r in enumerate(chase) if not r.void)

        # A chase from rsp_next of an answer: void only when it is uncorrectable
        first = Read(bank, closed.cells[0], 5, SOURCE_SLOT)
        tb.offers[bank] = first
        await tb.step()
        await tb.step()
        nxt = Read(bank, LINK.decode(tb.link_words[bank][first.cell])[0], 5, SOURCE_NEXT)
        tb.offers[bank] = nxt
        await tb.settle(4)
        assert nxt.accepted == first.accepted + 2 and nxt.answer is not None
        assert nxt.void == (flips == 2)
        reads += chase + [first, nxt]
        assert tb.pointer_events == expected_events(tb, reads, RAM_POINTER), \
            f"bits {bits}: {tb.pointer_events}, model {expected_events(tb, reads, RAM_POINTER)}"
        assert tb.data_events == []


@cocotb.test()
async def test_chase_after_refused_offer_is_void(dut):
    """A slot chases its list from rsp_link and keeps its offer when the bank
    refuses it, as a walker that chose its cell a cycle ahead would. The
    chase taken after a refused cycle is void, whatever the cell, and the
    walk goes on from the slot's own register."""
    tb = EccTb(dut)
    tb.net_rate = 1.0
    await tb.start()
    bank = 1
    closed = await store_list(tb, bank, 2, 40)
    tb.expect_lists(bank, [closed])
    # Other links keep the write stage busy at random, so offers are refused
    tb.net_rate = 0.5
    for link in (0, 3):
        for xing in range(40):
            tb.add_list(bank, link, 0x200 + xing, 6)
    reads = []
    for tag in range(8, 14):
        index, source = 0, SOURCE_SLOT
        read = None
        while index < len(closed.cells):
            if read is None:
                read = Read(bank, closed.cells[index], tag, source)
                tb.offers[bank] = read
                offered = tb.cycle
            await tb.step()
            if read.accepted is None:
                # Refused: the offer stays, with the source it was chosen with
                assert tb.cycle - offered < READ_CYCLES, f"walk read not taken in {READ_CYCLES} cycles"
                continue
            reads.append(read)
            if read.void:
                source = SOURCE_SLOT
            else:
                index += 1
                source = SOURCE_LINK
            read = None
    await tb.run_until_idle(5000)
    await tb.settle(4)
    voids = [r for r in reads if r.void]
    assert tb.refused_chases >= 10 and len(voids) == tb.refused_chases, \
        f"chases after a refused offer {tb.refused_chases}, void reads {len(voids)}"
    for read in reads:
        assert read.answer is not None
        if read.void:
            assert read.answer == (0, 0, 1, 0, CLEAN)
    delivered = [r.cell for r in reads if not r.void]
    assert delivered == closed.cells * 6, "walks did not read every cell in order"
    assert tb.data_events == [] and tb.pointer_events == []
    dut._log.info("reads %d, void %d, chases after a refused offer %d",
                  len(reads), len(voids), tb.refused_chases)


async def fill_bank(tb, bank, lists):
    """Store the given lists of (link, hits), then one-hit lists until every
    cell is used"""
    n = tb.num_banks
    xing = 0
    for link, hits in lists:
        tb.add_list(bank, link, xing & 0xFFFF, hits)
        xing += 1
    used = sum(hits for _, hits in lists)
    for _ in range(BANK_CELLS - used):
        tb.add_list(bank, xing % n, xing & 0xFFFF, 1)
        xing += 1
    await tb.run_until_idle(20000)
    free, unused, prefetch, retired = tb.cell_totals(bank)
    assert unused == 0 and free == 0 and prefetch == 0 and retired == 0
    return tb.held_lists[bank]


async def splice_lists(tb, bank, lists, gap=0):
    for closed in lists:
        tb.to_splice[bank].append(closed)
        tb.splice_rate = 1.0
        await tb.run_while(lambda: tb.to_splice[bank] or tb.splice_offer[bank] is not None,
                           SPLICE_CYCLES, "splice")
        for _ in range(gap):
            await tb.step()
    tb.splice_rate = 0.0


def model_retire(tb, bank, cells):
    free = tb.models[bank].free
    for cell in cells:
        free.remove(cell)


@cocotb.test()
async def test_stuck_pointer_error_retires_cell_once(dut):
    """A double error in the link of one cell in the free list retires that
    cell and the free cells chained behind it once. The bank goes on with
    the lists spliced later, never hands out a retired cell, and finds no
    further error over two more turns of its cells."""
    tb = EccTb(dut)
    tb.net_rate = 1.0
    await tb.start()
    bank = 2
    tb.arm(bank, RAM_POINTER, [3, 12])
    held = await fill_bank(tb, bank, [(1, 3)])
    bad = held[0]
    assert len(tb.inject_used_cycles) == 1
    stuck = bad.cells[0]
    word = LINK.encode(bad.cells[1]) ^ (1 << 3 | 1 << 12)
    _, syndrome, status = LINK.decode(word)
    assert status == UNCORRECTABLE

    # The bad list alone into the empty free list, with a hit right behind
    # it. The hit waits for the popped cell, which is never confirmed, and
    # is dropped once the list is retired and no cell is left.
    await splice_lists(tb, bank, [bad])
    model_retire(tb, bank, bad.cells)
    tb.keep_free = -1
    tb.add_list(bank, 1, 0x300, 1)
    await tb.run_until_idle(2000)
    tb.keep_free = 0
    assert tb.stats["drop"] == 1 and tb.stats["stored"] == BANK_CELLS, f"stats {tb.stats}"
    assert [(e[1], e[2], e[3], e[4]) for e in tb.pointer_events] == \
        [(bank, UNCORRECTABLE, stuck, syndrome)], f"pointer events {tb.pointer_events}"
    free, unused, prefetch, retired = tb.cell_totals(bank)
    assert retired == len(bad.cells), f"retired {retired}"
    assert free + unused + prefetch + retired + tb.held_cells(bank) == BANK_CELLS

    # Two turns: splice every other list back, store as many hits again
    retired_cells = set(bad.cells)
    for turn in range(2):
        rest = [c for c in tb.held_lists[bank] if c is not bad and c.cells]
        tb.held_lists[bank] = []
        await splice_lists(tb, bank, rest)
        await tb.settle(8)
        for xing in range(len(rest) // 4):
            tb.add_list(bank, xing % tb.num_banks, (0x400 + 0x100 * turn + xing) & 0xFFFF, 4)
        await tb.run_until_idle(20000)
        for closed in tb.held_lists[bank]:
            assert not retired_cells & set(closed.cells), "a retired cell was handed out"
        free, unused, prefetch, retired = tb.cell_totals(bank)
        assert retired == len(bad.cells) and free + unused + prefetch + retired + tb.held_cells(bank) == BANK_CELLS
    assert len(tb.pointer_events) == 1, f"pointer events {tb.pointer_events}"
    tb.check_quiet()


@cocotb.test()
async def test_retire_count_with_splice_pending(dut):
    """A 10-cell splice written between the pop that reads an uncorrectable
    link and the cycle its outcome arrives is retired with the free list. A
    splice written in that cycle or later starts the new free list."""
    tb = EccTb(dut)
    tb.net_rate = 1.0
    await tb.start()
    for gap in range(5):
        await tb.reset(2)
        bank = gap % tb.num_banks
        tb.arm(bank, RAM_POINTER, [0, 1])
        held = await fill_bank(tb, bank, [(1, 3), (2, 10)])
        bad, ten = held[0], held[1]
        assert len(ten.cells) == 10
        splice_cycles = []
        for closed, wait in ((bad, gap), (ten, 0)):
            tb.to_splice[bank].append(closed)
            tb.splice_rate = 1.0
            await tb.run_while(lambda: tb.to_splice[bank] or tb.splice_offer[bank] is not None,
                               SPLICE_CYCLES, "splice")
            # The offer was taken at the edge after this cycle
            splice_cycles.append(tb.cycle)
            for _ in range(wait):
                await tb.step()
        tb.splice_rate = 0.0
        await tb.settle(12)
        assert len(tb.pointer_events) == 1, f"gap {gap}: pointer events {tb.pointer_events}"
        outcome = tb.pointer_events[0][0]
        # With the bank otherwise idle a splice is written in the cycle after
        # it is taken. It is retired when written before the outcome's cycle.
        written = splice_cycles[1] + 1
        expected = len(bad.cells) + (len(ten.cells) if written < outcome else 0)
        free, unused, prefetch, retired = tb.cell_totals(bank)
        dut._log.info("gap %d: outcome at %d, 10-cell splice written at %d, retired %d",
                      gap, outcome, written, retired)
        assert retired == expected, f"gap {gap}: retired {retired}, expected {expected}"
        assert free + unused + prefetch + retired + tb.held_cells(bank) == BANK_CELLS
        assert free + prefetch == len(ten.cells) - (expected - len(bad.cells))


@cocotb.test()
async def test_injection_used_across_data_path_reset(dut):
    """A data write injected in the last cycle before the data path resets
    still returns its used pulse, because the injection state lives on the
    block reset, and the arm injects no later write."""
    tb = EccTb(dut)
    tb.net_rate = 1.0
    await tb.start()
    bank = 3
    tb.arm(bank, RAM_DATA, [5, 20])
    tb.add_list(bank, 0, 0x10, 1)
    # Find the decide-stage store, so that the data path resets in the cycle
    # of its write
    for _ in range(50):
        await tb.step()
        if unpack(dut.event_store, 1, tb.num_banks)[bank]:
            break
    else:
        raise AssertionError("hit not stored")
    # Reset from the write's cycle on, so that the edge that ends it resets
    used = []
    for _ in range(4):
        await RisingEdge(dut.clk)
        tb.cycle += 1
        tb.drive()
        dut.rst.value = 1
        await FallingEdge(dut.clk)
        used.append(unpack(dut.inject_used, 1, tb.num_banks)[bank])
        if used[-1]:
            tb.inject = None
    assert used == [0, 1, 0, 0], \
        f"inject_used in reset {used}, before it {tb.inject_used_cycles} at cycle {tb.cycle}"

    # The data path comes back with the block still armed for nothing
    await tb.reset(2, block=False)
    tb.net_rate = 1.0
    closed = await store_list(tb, bank, 1, 3)
    tb.expect_lists(bank, [closed])
    reads = await walk_by_slot(tb, closed, 6)
    await tb.settle(2)
    assert all(r.answer[3] == 0 and r.answer[4] == CLEAN for r in reads)
    assert tb.data_events == [] and tb.inject_used_cycles == []
