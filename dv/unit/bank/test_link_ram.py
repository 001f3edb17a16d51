"""Unit test of the packed link RAM: lanes, masks, codes and the same-cell bypass."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from secded import LINK

CELLS = 2048
ROWS = 512


def row(cell):
    return cell % ROWS


class LinkRamTb:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(cocotb.RANDOM_SEED))
        self.mem = {}
        self.expect = None
        self.checked = 0
        self.bypassed = 0

    async def cycle(self, read=None, write=None, inject=0):
        """One cycle with an optional read cell and (cell, pointer) write. The
        stored word is the pointer's code word with the inject mask flipped."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.re.value = int(read is not None)
        dut.raddr.value = read or 0
        dut.we.value = int(write is not None)
        dut.waddr.value = write[0] if write else 0
        dut.wdata.value = write[1] if write else 0
        dut.winject.value = inject
        if write is not None:
            write = (write[0], LINK.encode(write[1]) ^ inject)
        await FallingEdge(dut.clk)
        if self.expect is not None:
            cell, value = self.expect
            seen = dut.rdata.value
            assert seen.is_resolvable and int(seen) == value, \
                f"read of cell {cell}: {seen}, expected {value}"
            self.checked += 1
        self.expect = None
        if read is not None:
            if write is not None and write[0] == read:
                self.expect = (read, write[1])
                self.bypassed += 1
            else:
                assert write is None or row(write[0]) != row(read)
                self.expect = (read, self.mem[read])
        if write is not None:
            self.mem[write[0]] = write[1]


@cocotb.test()
async def test_lanes_and_bypass(dut):
    tb = LinkRamTb(dut)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.re.value = 0
    dut.we.value = 0
    dut.winject.value = 0

    # The four lanes of one row, written one per cycle, then read back while
    # another row is written
    for base in (0, 7, 300, 511):
        lanes = [base + ROWS * lane for lane in range(4)]
        for cell in lanes:
            await tb.cycle(write=(cell, tb.rng.getrandbits(11)))
        for cell in lanes:
            await tb.cycle(read=cell, write=((base + 1) % ROWS, tb.rng.getrandbits(11)))

    # A row written on one lane and read on another in the next cycle
    for _ in range(200):
        cell = tb.rng.randrange(CELLS)
        other = row(cell) + ROWS * tb.rng.choice([x for x in range(4) if x != cell // ROWS])
        await tb.cycle(write=(other, tb.rng.getrandbits(11)))
        await tb.cycle(write=(cell, tb.rng.getrandbits(11)))
        await tb.cycle(read=other)

    # Random traffic, with reads meeting a write of the same cell
    for _ in range(5000):
        read = write = None
        if tb.mem and tb.rng.random() < 0.8:
            read = tb.rng.choice(list(tb.mem))
        if tb.rng.random() < 0.7:
            if read is not None and tb.rng.random() < 0.3:
                cell = read
            else:
                cell = tb.rng.randrange(CELLS)
                while read is not None and row(cell) == row(read) and cell != read:
                    cell = tb.rng.randrange(CELLS)
            write = (cell, tb.rng.getrandbits(11))
        inject = 0
        if write is not None and tb.rng.random() < 0.1:
            inject = 1 << tb.rng.randrange(16)
        await tb.cycle(read, write, inject)
    await tb.cycle()
    dut._log.info("reads checked %d, bypassed %d", tb.checked, tb.bypassed)
    assert tb.checked > 3000 and tb.bypassed > 500
