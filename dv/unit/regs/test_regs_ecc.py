"""Bank error registers: ECC_INJECT, ECC_CAPTURE, the bank counters and RETIRED_CELLS."""
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from test_regs import SLVERR, Env

# Check outcomes as the banks report them
CLEAN = 0
CORRECTED = 1
UNCORRECTABLE = 2

DATA = 0
POINTER = 1
CELL_W = 11
DATA_SYNDROME_W = 7
POINTER_SYNDROME_W = 5
RETIRED_W = 12


def inject_value(h, bit0, bit1=0, double=False, ram=DATA, bank=0, arm=True):
    return ((bit0 << h["AKT_ECC_INJECT_BIT0_SHIFT"]) | (bit1 << h["AKT_ECC_INJECT_BIT1_SHIFT"])
            | (int(double) << h["AKT_ECC_INJECT_DOUBLE_SHIFT"])
            | (ram << h["AKT_ECC_INJECT_RAM_SHIFT"]) | (bank << h["AKT_ECC_INJECT_BANK_SHIFT"])
            | (int(arm) << h["AKT_ECC_INJECT_ARM_SHIFT"]))


def capture_fields(h, value):
    def get(name):
        return (value & h[f"AKT_ECC_CAPTURE_{name}_MASK"]) >> h[f"AKT_ECC_CAPTURE_{name}_SHIFT"]
    return {name: get(name) for name in ("SYNDROME", "CELL", "BANK", "RAM", "UNCORRECTABLE",
                                         "VALID")}


class Banks:
    """Drives the banks' side of the error interface, one outcome per bank and RAM."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.links = env.num_links

    def _pack(self, values, width):
        word = 0
        for index, value in enumerate(values):
            word |= (value & ((1 << width) - 1)) << (width * index)
        return word

    async def report(self, events, cycles=1):
        """events: list of (bank, ram, status, cell, syndrome), shown for the given cycles."""
        data = [(CLEAN, 0, 0)] * self.links
        pointer = [(CLEAN, 0, 0)] * self.links
        for bank, ram, status, cell, syndrome in events:
            if ram == DATA:
                data[bank] = (status, cell, syndrome)
            else:
                pointer[bank] = (status, cell, syndrome)
        await FallingEdge(self.dut.clk)
        dut = self.dut
        dut.ecc_data_status.value = self._pack([entry[0] for entry in data], 2)
        dut.ecc_data_cell.value = self._pack([entry[1] for entry in data], CELL_W)
        dut.ecc_data_syndrome.value = self._pack([entry[2] for entry in data], DATA_SYNDROME_W)
        dut.ecc_pointer_status.value = self._pack([entry[0] for entry in pointer], 2)
        dut.ecc_pointer_cell.value = self._pack([entry[1] for entry in pointer], CELL_W)
        dut.ecc_pointer_syndrome.value = self._pack([entry[2] for entry in pointer],
                                                    POINTER_SYNDROME_W)
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.ecc_data_status.value = 0
        dut.ecc_pointer_status.value = 0

    async def used(self, bank):
        await FallingEdge(self.dut.clk)
        self.dut.ecc_inject_used.value = 1 << bank
        await FallingEdge(self.dut.clk)
        self.dut.ecc_inject_used.value = 0


def mask_of(bit0, bit1=None):
    mask = 1 << bit0
    if bit1 is not None:
        mask |= 1 << bit1
    return mask


@cocotb.test()
async def test_ecc_inject_register_rules(dut):
    """ECC_INJECT arms, refuses, cancels and clears itself as the specification says."""
    env = Env(dut)
    await env.start()
    h = env.h
    banks = Banks(env)
    address = env.offset("ECC_INJECT")
    data_bits = h["AKT_ECC_DATA_BITS"]
    pointer_bits = h["AKT_ECC_POINTER_BITS"]
    last_bank = env.num_links - 1

    assert await env.read_ok(address) == 0
    assert int(dut.ecc_inject_valid.value) == 0

    # Refused whatever ARM says: fields out of range or reserved bits
    refused = [
        inject_value(h, data_bits, bank=0),
        inject_value(h, data_bits, bank=0, arm=False),
        inject_value(h, pointer_bits, ram=POINTER),
        inject_value(h, 3, 3, double=True),
        inject_value(h, 3, data_bits, double=True),
        inject_value(h, 2, pointer_bits, double=True, ram=POINTER, arm=False),
        inject_value(h, 1) | (1 << 7),
        inject_value(h, 1) | (1 << 30),
    ]
    if env.num_links < 16:
        refused.append(inject_value(h, 1, bank=env.num_links))
        refused.append(inject_value(h, 1, bank=env.num_links, arm=False))
    for value in refused:
        assert await env.write(address, value) == SLVERR, f"{value:#010x}"
        assert await env.read_ok(address) == 0, f"{value:#010x} changed the register"
    assert int(dut.ecc_inject_valid.value) == 0

    # Arm a double error in the data RAM of the last bank
    armed = inject_value(h, 38, 0, double=True, ram=DATA, bank=last_bank)
    await env.write_ok(address, armed)
    assert await env.read_ok(address) == armed
    assert int(dut.ecc_inject_valid.value) == 1
    assert int(dut.ecc_inject_bank.value) == last_bank
    assert int(dut.ecc_inject_ram.value) == DATA
    assert int(dut.ecc_inject_mask.value) == mask_of(38, 0)

    # A second arm is refused, and so is a cancel with a field out of range
    assert await env.write(address, inject_value(h, 4, bank=0)) == SLVERR
    assert await env.write(address, inject_value(h, data_bits, arm=False)) == SLVERR
    assert await env.read_ok(address) == armed

    # A cancel in range clears ARM and keeps the fields written with it
    cancel = inject_value(h, 7, ram=POINTER, bank=0, arm=False)
    await env.write_ok(address, cancel)
    assert await env.read_ok(address) == cancel
    assert int(dut.ecc_inject_valid.value) == 0

    # A single pointer error, used by its bank: ARM clears itself
    single = inject_value(h, pointer_bits - 1, 9, double=False, ram=POINTER, bank=0)
    await env.write_ok(address, single)
    assert int(dut.ecc_inject_mask.value) == mask_of(pointer_bits - 1)
    assert int(dut.ecc_inject_ram.value) == POINTER
    await banks.used(0)
    await ClockCycles(dut.clk, 2)
    assert int(dut.ecc_inject_valid.value) == 0
    assert await env.read_ok(address) == single & ~h["AKT_ECC_INJECT_ARM_MASK"]

    # Arm again once it has cleared, then reset clears it
    again = inject_value(h, 0, 1, double=True, ram=DATA, bank=last_bank)
    await env.write_ok(address, again)
    assert await env.read_ok(address) == again
    dut.rst.value = 1
    await ClockCycles(dut.clk, 3)
    dut.rst.value = 0
    await RisingEdge(dut.clk)
    assert int(dut.ecc_inject_valid.value) == 0
    assert await env.read_ok(address) == 0


@cocotb.test()
async def test_ecc_capture_holds_first_error(dut):
    """ECC_CAPTURE takes the first error, keeps it, and is cleared by writing VALID."""
    env = Env(dut)
    await env.start()
    h = env.h
    banks = Banks(env)
    address = env.offset("ECC_CAPTURE")
    valid = h["AKT_ECC_CAPTURE_VALID_MASK"]
    last_bank = env.num_links - 1

    assert await env.read_ok(address) == 0

    # Several banks in one cycle: lowest bank wins, data RAM ahead of pointer RAM
    await banks.report([(last_bank, DATA, CORRECTED, 5, 0x0B),
                        (1, POINTER, UNCORRECTABLE, 0x7FF, 0x03),
                        (1, DATA, UNCORRECTABLE, 0x123, 0x0C)])
    await ClockCycles(dut.clk, 3)
    seen = capture_fields(h, await env.read_ok(address))
    assert seen == {"SYNDROME": 0x0C, "CELL": 0x123, "BANK": 1, "RAM": DATA,
                    "UNCORRECTABLE": 1, "VALID": 1}, seen

    # A later error is only counted
    await banks.report([(0, POINTER, CORRECTED, 9, 0x13)])
    await ClockCycles(dut.clk, 3)
    assert capture_fields(h, await env.read_ok(address))["CELL"] == 0x123

    # Writes other than VALID are refused, a write of 0 changes nothing
    assert await env.write(address, valid | 1) == SLVERR
    assert await env.write(address, 1 << 8) == SLVERR
    await env.write_ok(address, 0)
    assert capture_fields(h, await env.read_ok(address))["VALID"] == 1

    # Clear, then the next error is taken
    await env.write_ok(address, valid)
    assert await env.read_ok(address) == 0
    await banks.report([(last_bank, POINTER, CORRECTED, 0x2AA, 0x1F)])
    await ClockCycles(dut.clk, 3)
    seen = capture_fields(h, await env.read_ok(address))
    assert seen == {"SYNDROME": 0x1F, "CELL": 0x2AA, "BANK": last_bank, "RAM": POINTER,
                    "UNCORRECTABLE": 0, "VALID": 1}, seen

    # An error reported through a clear is captured after it
    holder = cocotb.start_soon(banks.report([(0, DATA, CORRECTED, 0x44, 0x07)], cycles=40))
    await ClockCycles(dut.clk, 4)
    await env.write_ok(address, valid)
    await holder
    await ClockCycles(dut.clk, 3)
    seen = capture_fields(h, await env.read_ok(address))
    assert seen["VALID"] == 1 and seen["CELL"] == 0x44 and seen["BANK"] == 0, seen

    # COUNTER_CLEAR leaves the capture alone
    await env.write_ok(env.offset("CTRL"), h["AKT_CTRL_COUNTER_CLEAR_MASK"])
    assert capture_fields(h, await env.read_ok(address))["VALID"] == 1


@cocotb.test()
async def test_ecc_bank_counters_and_retired(dut):
    """Each bank counts its four outcomes apart, COUNTER_CLEAR clears them, RETIRED_CELLS follows."""
    env = Env(dut)
    await env.start()
    h = env.h
    banks = Banks(env)
    rng = random.Random(11)
    names = ["DATA_CORRECTED", "DATA_UNCORRECTABLE", "POINTER_CORRECTED",
             "POINTER_UNCORRECTABLE"]
    kinds = [(DATA, CORRECTED), (DATA, UNCORRECTABLE), (POINTER, CORRECTED),
             (POINTER, UNCORRECTABLE)]
    expected = {(bank, index): 0 for bank in range(env.num_links) for index in range(4)}

    for _ in range(12):
        events = []
        used = set()
        for bank in rng.sample(range(env.num_links), min(4, env.num_links)):
            index = rng.randrange(4)
            ram, status = kinds[index]
            if (bank, ram) in used:
                continue
            used.add((bank, ram))
            events.append((bank, ram, status, rng.randrange(1 << CELL_W), 1))
        cycles = rng.randint(1, 3)
        await banks.report(events, cycles)
        for bank, ram, status, _, _ in events:
            expected[(bank, kinds.index((ram, status)))] += cycles
    await ClockCycles(dut.clk, 3)

    for bank in range(env.num_links):
        for index, name in enumerate(names):
            value = await env.read_ok(env.offset(f"BANK{bank}_CNT_{name}"))
            assert value == expected[(bank, index)], f"bank {bank} {name}: {value}"

    # Retired cells are a level, untouched by COUNTER_CLEAR
    retired = [rng.randrange(2049) for _ in range(env.num_links)]
    word = 0
    for bank, value in enumerate(retired):
        word |= value << (RETIRED_W * bank)
    dut.ecc_retired.value = word
    await ClockCycles(dut.clk, 2)
    await env.write_ok(env.offset("CTRL"), h["AKT_CTRL_COUNTER_CLEAR_MASK"])
    for bank in range(env.num_links):
        assert await env.read_ok(env.offset(f"RETIRED_CELLS{bank}")) == retired[bank]
        for name in names:
            assert await env.read_ok(env.offset(f"BANK{bank}_CNT_{name}")) == 0, name

    # Events staged at the clear's edge are not counted after it
    holder = cocotb.start_soon(banks.report([(0, DATA, CORRECTED, 1, 1)], cycles=30))
    await ClockCycles(dut.clk, 5)
    await env.write_ok(env.offset("CTRL"), h["AKT_CTRL_COUNTER_CLEAR_MASK"])
    await holder
    await ClockCycles(dut.clk, 3)
    after = await env.read_ok(env.offset("BANK0_CNT_DATA_CORRECTED"))
    assert 0 < after < 30, after
