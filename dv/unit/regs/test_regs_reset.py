"""Events around a reset: the counters and ECC_CAPTURE keep nothing from before it."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from test_regs import Env

CELL_W = 11
DATA_SYNDROME_W = 7
POINTER_SYNDROME_W = 5
CORRECTED = 1
UNCORRECTABLE = 2
DATA_SYNDROME = 0x17
POINTER_SYNDROME = 0x03
LINK_IDX_W = 4
MONITOR_COUNTERS = 6

SINGLE_EVENTS = ["stat_accept", "stat_roi_accept", "stat_expired", "stat_cmd_error",
                 "stat_cmd_unknown", "stat_orbit_error"]
LINK_EVENTS = ["stat_late_hit", "stat_police_drop", "stat_unlocked_drop", "stat_link_error",
               "stat_overflow_drop", "stat_cluster_sent", "stat_split_full", "stat_split_size"]

# Counters that the driven outcomes never step: every bank reports an
# uncorrectable data error and a corrected pointer error
NEVER_STEPPED = ("_CNT_DATA_CORRECTED", "_CNT_POINTER_UNCORRECTABLE")


def packed(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (width * index)
    return word


def drive_events(env, on, cell=0):
    """Every event of the data path and the monitors at once, or none."""
    dut = env.dut
    links = env.num_links
    every_link = (1 << links) - 1 if on else 0
    banks = range(links)
    for name in SINGLE_EVENTS:
        getattr(dut, name).value = int(on)
    dut.stat_fragment.value = 3 if on else 0
    for name in LINK_EVENTS:
        getattr(dut, name).value = every_link

    # Bank b reports link b
    dut.stat_stored.value = every_link
    dut.stat_stored_link.value = packed(banks, LINK_IDX_W)
    dut.stat_quota_drop.value = every_link
    dut.stat_quota_drop_link.value = packed(banks, LINK_IDX_W)

    # Bank error outcomes
    dut.ecc_data_status.value = packed([UNCORRECTABLE if on else 0] * links, 2)
    dut.ecc_pointer_status.value = packed([CORRECTED if on else 0] * links, 2)
    dut.ecc_data_cell.value = packed([cell] * links, CELL_W)
    dut.ecc_pointer_cell.value = packed([cell] * links, CELL_W)
    dut.ecc_data_syndrome.value = packed([DATA_SYNDROME] * links, DATA_SYNDROME_W)
    dut.ecc_pointer_syndrome.value = packed([POINTER_SYNDROME] * links, POINTER_SYNDROME_W)

    dut.mon_counter_step.value = (1 << (MONITOR_COUNTERS * links)) - 1 if on else 0


def capture_expected(h, cell):
    """ECC_CAPTURE after an uncorrectable data error of bank 0 at the given cell."""
    return ((DATA_SYNDROME << h["AKT_ECC_CAPTURE_SYNDROME_SHIFT"])
            | (cell << h["AKT_ECC_CAPTURE_CELL_SHIFT"])
            | (0 << h["AKT_ECC_CAPTURE_BANK_SHIFT"])
            | (0 << h["AKT_ECC_CAPTURE_RAM_SHIFT"])
            | (1 << h["AKT_ECC_CAPTURE_UNCORRECTABLE_SHIFT"])
            | (1 << h["AKT_ECC_CAPTURE_VALID_SHIFT"]))


@cocotb.test()
async def reset_drops_events_in_flight(dut):
    """Events arrive in every cycle up to a reset, through it, and in the cycle after it, in which
    the data path still shows its state from before the reset. None of them may be counted or
    captured. Events from the second cycle after the reset on are counted and captured in full."""
    env = Env(dut)
    await env.start()
    h = env.h
    counters = [reg for reg in env.table if reg.family.endswith("COUNTER")]
    old_cell = 0x5A5
    new_cell = 0x0C3

    # (cycles of rst, cycles of events after the stale one)
    for length, later in [(1, 0), (2, 0), (3, 0), (1, 1), (1, 4), (2, 3)]:
        drive_events(env, True, old_cell)
        await ClockCycles(dut.clk, 6)
        dut.rst.value = 1
        await ClockCycles(dut.clk, length)
        dut.rst.value = 0
        await RisingEdge(dut.clk)
        drive_events(env, later > 0, new_cell)
        await ClockCycles(dut.clk, later)
        drive_events(env, False)
        await ClockCycles(dut.clk, 4)

        case = f"rst for {length} cycles, {later} cycles of events after"
        for reg in counters:
            expected = 0 if reg.name.endswith(NEVER_STEPPED) else later
            value = await env.read_ok(reg.offset)
            assert value == expected, f"{case}: {reg.name} reads {value}, expected {expected}"
        capture = await env.read_ok(env.offset("ECC_CAPTURE"))
        expected = capture_expected(h, new_cell) if later else 0
        assert capture == expected, f"{case}: ECC_CAPTURE reads {capture:#010x}, expected {expected:#010x}"
