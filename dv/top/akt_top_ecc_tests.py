"""Top-level tests of bank errors: injection, fragments, counters, capture and retired cells."""

import cocotb

from akt_ecc import (DATA, DATA_CODE, POINTER, POINTER_CODE, UNCORRECTABLE, inject_word, split_capture,
                     split_inject)
from akt_env import OKAY, PHYS, SLVERR, SPY, TestFailure
from akt_ecc_traffic import EccTraffic, accept_after, bank_error_plan, free_list_plan
from akt_regs import CTRL_COUNTER_CLEAR, bank_counter_addr, retired_cells_addr
from akt_scenario import Scenario
from akt_top_tests import configured, seed_of

CAPTURE_VALID = 1 << 31


def capture_fields(value):
    fields = split_capture(value)
    return {name: fields[name] for name in ("valid", "bank", "ram", "syndrome", "uncorrectable")}


def expected_capture(bank, ram, mask):
    code = DATA_CODE if ram == DATA else POINTER_CODE
    outcome, _, syndrome = code.decode(code.encode(0) ^ mask)
    return {"valid": 1, "bank": bank, "ram": ram, "syndrome": syndrome, "uncorrectable": int(outcome == UNCORRECTABLE)}


async def check_capture(env, want, what):
    value = await env.read("ECC_CAPTURE")
    fields = split_capture(value)
    if want is None:
        # the clear sets every field to 0, as does reset
        if value:
            env.problems.append(f"ECC_CAPTURE reads {value:#010x} {what}, expected 0")
        return value
    seen = capture_fields(value)
    if seen != want:
        env.problems.append(f"ECC_CAPTURE {value:#010x} {what}: {seen}, expected {want}")
    if fields["reserved"] or (want["ram"] == POINTER and fields["syndrome"] >> 5):
        env.problems.append(f"ECC_CAPTURE {value:#010x} {what} sets reserved bits")
    return value


async def arm(env, what, word, at_cycle):
    """Arm at a planned cycle and wait for the injection to be used."""
    if env.cycle > at_cycle:
        raise TestFailure(f"{env.name}: the arm for {what} is due in cycle {at_cycle}, the test is at {env.cycle}")
    await env.wait_until_cycle(at_cycle)
    await env.write("ECC_INJECT", word, expect=OKAY)
    value = await env.read("ECC_INJECT")
    if value != word:
        env.problems.append(f"ECC_INJECT reads {value:#010x} after arming {word:#010x} for {what}")
    await wait_used(env, what, 400)


async def wait_used(env, what, cycles):
    limit = env.cycle + cycles
    while env.cycle < limit:
        value = await env.read("ECC_INJECT")
        if not split_inject(value)["arm"]:
            return value
        await env.wait_cycles(8)
    env.problems.append(f"ECC_INJECT still armed {cycles} cycles after the arm for {what}")
    return None


async def wait_frames(env, cls, count):
    await env.wait_for(lambda: env.frames_seen(cls) >= count, f"{count} fragments on port {cls}")


async def clear_capture(env):
    await env.write("ECC_CAPTURE", CAPTURE_VALID, expect=OKAY)
    await check_capture(env, None, "after the clear")


@cocotb.test()
async def test_bank_errors_in_hits_and_list_pointers(dut):
    """Single and double errors injected into hits and list pointers during traffic, each outcome of the
    specification's rules once: early and late hits, early and late pointers (the specification's own
    example of lists of 5 and 100 hits), the link of a list's last cell, and corrected errors. Fragments,
    bank counters and the capture register are checked after each trigger."""
    links = len(dut.link_valid)
    if links != 16:
        raise TestFailure("this test plans its banks for 16 links")
    scenario, idle_arm, arms = bank_error_plan(links, seed_of(60))
    enable_cycle = scenario.bc0_cycle + 20
    env = await configured(dut, "bank_errors_in_hits_and_list_pointers", scenario, None)
    await env.write("ECC_INJECT", idle_arm, expect=OKAY)
    await env.enable(at_cycle=enable_cycle)
    if env.epoch.enable_xings[-1] != 3:
        raise TestFailure(f"{env.name}: enable crossing {env.epoch.enable_xings[-1]}, the plan needs 3")
    await wait_used(env, "the arm while idle", 2000)

    # the double hit error of crossing 3
    await check_capture(env, None, "before any list is read")
    await wait_frames(env, PHYS, 1)
    await check_capture(env, expected_capture(5, DATA, DATA_CODE.mask([0, 33])), "after the early hit error")
    before = await env.read("ECC_CAPTURE")
    await env.write("ECC_CAPTURE", 0, expect=OKAY)
    await env.write("ECC_CAPTURE", 1, expect=SLVERR)
    await env.write("ECC_CAPTURE", CAPTURE_VALID | (1 << 25), expect=SLVERR)
    if await env.read("ECC_CAPTURE") != before:
        env.problems.append("ECC_CAPTURE changed after a write of 0 or a refused write")
    await clear_capture(env)

    # early pointer, read by both ports
    pointer_double = POINTER_CODE.mask([3, 9])
    early, late, last, corrected, late_hit, pointer = arms
    early_bank = split_inject(early[1])["bank"]
    await arm(env, *early)
    await wait_frames(env, PHYS, 2)
    await wait_frames(env, SPY, 1)
    await check_capture(env, expected_capture(early_bank, POINTER, pointer_double), "after the early pointer")

    # late pointer; the capture still holds the early one
    await arm(env, *late)
    await wait_frames(env, PHYS, 3)
    await check_capture(env, expected_capture(early_bank, POINTER, pointer_double), "held over a later error")
    await clear_capture(env)

    for frames, (what, word, at_cycle) in enumerate((last, corrected, late_hit, pointer), start=4):
        await arm(env, what, word, at_cycle)
        await wait_frames(env, PHYS, frames)
        fields = split_inject(word)
        bits = [fields["bit0"]] + ([fields["bit1"]] if fields["double"] else [])
        code = DATA_CODE if fields["ram"] == DATA else POINTER_CODE
        last_capture = await check_capture(env, expected_capture(fields["bank"], fields["ram"], code.mask(bits)),
                                           f"after {what}")
        if what != pointer[0]:
            await clear_capture(env)

    await env.finish(final=False)
    if await env.read("ECC_CAPTURE") != last_capture:
        env.problems.append("ECC_CAPTURE changed across the drain")
    expect = env.last_expect
    taken = [injection.description for injection in expect.injections]
    env.log.info("injections: %s", taken)
    if len(taken) != 7 or not all(taken):
        env.problems.append(f"the model placed {len(taken)} injections: {taken}")
    outcomes = [(1 << 2, 0), (1 << 2, 101), (1 << 2, 0), (0, 0), (0, 0), (1 << 8, 0), (0, 0)]
    for index, (fragment, (mask, fillers)) in enumerate(zip(expect.fragments[PHYS], outcomes)):
        if (fragment.trailer_mask, fragment.fillers) != (mask, fillers):
            env.problems.append(f"the model gives physics fragment {index} trailer {fragment.trailer_mask:#x} and "
                                f"{fragment.fillers} fillers, the plan {mask:#x} and {fillers}")
    env.raise_problems()


@cocotb.test()
async def test_inject_register_rules(dut):
    """ECC_INJECT and ECC_CAPTURE writes: refused arms, read-back, a cancel, a pending injection kept through a
    drain and used after the next enable, and one cleared by reset. Unmapped bank words and read-only bank
    registers."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 4000, seed_of(61), orbit_len=300, latency=6, window=2, offset=0, late_margin=2,
                        bc0_xing=10, period=40)
    traffic = EccTraffic(scenario, first_xing=3, last_xing=40, background=3, hits_from=30)
    # the injection's write alone in its bank, the bank's next list a crossing later
    traffic.keep_quiet(30 % links, 31, 31)
    accept_after(scenario, 30, 32)
    traffic.build()
    env = await configured(dut, "inject_register_rules", scenario, None)

    # refused arms change nothing
    await env.write("ECC_INJECT", inject_word(1, DATA, 7, arm=False), expect=OKAY)
    refused = [inject_word(1, DATA, 39), inject_word(1, POINTER, 16), inject_word(1, DATA, 3, 3),
               inject_word(1, POINTER, 3, 16), inject_word(1, DATA, 3) | (1 << 7), inject_word(1, DATA, 3) | (1 << 17),
               inject_word(1, DATA, 3) | (1 << 28), inject_word(1, POINTER, 20, arm=False),
               inject_word(1, DATA, 5, 5, arm=False)]
    if links < 16:
        refused.append(inject_word(links, DATA, 3))
    for word in refused:
        await env.write("ECC_INJECT", word, expect=SLVERR)
    await env.write("ECC_INJECT", inject_word(1, DATA, 3), strb_bytes=2, expect=SLVERR)
    value = await env.read("ECC_INJECT")
    if value != inject_word(1, DATA, 7, arm=False):
        env.problems.append(f"ECC_INJECT reads {value:#010x} after refused writes")

    # arm, a second arm refused, cancel, arm again
    bank = links - 1
    first = inject_word(bank, POINTER, 15, 0)
    await env.write("ECC_INJECT", first, expect=OKAY)
    await env.write("ECC_INJECT", inject_word(0, DATA, 1), expect=SLVERR)
    if await env.read("ECC_INJECT") != first:
        env.problems.append("a refused second arm changed ECC_INJECT")
    cancel = inject_word(bank, DATA, 2, 4, arm=False)
    await env.write("ECC_INJECT", cancel, expect=OKAY)
    if await env.read("ECC_INJECT") != cancel:
        env.problems.append("ECC_INJECT does not read back the cancel as written")

    # bank words past the counters and RETIRED_CELLS are unmapped, the others read-only
    for addr in (0x414, 0x418, 0x41C, 0x414 + 32 * (links - 1)):
        value = await env.read(addr, expect_resp=SLVERR)
        if value:
            env.problems.append(f"unmapped {addr:#05x} reads {value:#x}")
    if links < 16:
        await env.read(bank_counter_addr(links, "DATA_CORRECTED"), expect_resp=SLVERR)
        await env.read(retired_cells_addr(links), expect_resp=SLVERR)
    await env.write(bank_counter_addr(0, "DATA_CORRECTED"), 0, expect=SLVERR)
    await env.write(retired_cells_addr(0), 0, expect=SLVERR)

    # armed while enabled with no hits stored, kept through the drain, used by the first hit after the
    # next enable: the first data write of the bank of link 0 in crossing 30, the first with hits
    target_bank = 30 % links
    await env.enable(at_cycle=scenario.bc0_cycle + 20)
    await env.wait_cycles(60)
    armed = inject_word(target_bank, DATA, 31, 32)
    await env.write("ECC_INJECT", armed, expect=OKAY)
    await env.disable_and_drain()
    if await env.read("ECC_INJECT") != armed:
        env.problems.append("the pending injection did not survive the drain")
    await env.enable(at_cycle=scenario.cycle_of(20))
    await wait_used(env, "the injection pending across a drain", 3000)
    await wait_frames(env, PHYS, 1)
    await check_capture(env, expected_capture(target_bank, DATA, DATA_CODE.mask([31, 32])), "after the drain")
    capture = await env.read("ECC_CAPTURE")
    counter = bank_counter_addr(target_bank, "DATA_UNCORRECTABLE")
    if await env.read(counter) != 1:
        env.problems.append(f"bank {target_bank} DATA_UNCORRECTABLE is not 1 after one read of the injected hit")
    await env.finish(final=False)

    # a drain and COUNTER_CLEAR keep the capture, and the clear zeroes the bank counters
    if await env.read("ECC_CAPTURE") != capture:
        env.problems.append("the drain changed ECC_CAPTURE")
    if await env.read(counter) != 1:
        env.problems.append("the drain changed a bank counter")
    await env.write("CTRL", CTRL_COUNTER_CLEAR, expect=OKAY)
    await env.wait_cycles(4)
    if await env.read("ECC_CAPTURE") != capture:
        env.problems.append("COUNTER_CLEAR changed ECC_CAPTURE")
    if await env.read(counter) != 0:
        env.problems.append("COUNTER_CLEAR left a bank counter")

    # reset clears a pending injection and the capture
    await env.write("ECC_INJECT", inject_word(0, POINTER, 1), expect=OKAY)
    await env.reset()
    for name in ("ECC_INJECT", "ECC_CAPTURE"):
        value = await env.read(name)
        if value:
            env.problems.append(f"{name} reads {value:#010x} after reset")
    env.raise_problems()


@cocotb.test()
async def test_free_list_pointer_retires_cells(dut):
    """A double error in the link of a list's first cell: the fragment over the list is cut after that hit,
    and once the list has gone to the free list its pop retires the bank's free cells. RETIRED_CELLS and
    USED_CELLS after traffic stops, after the drain, and a clean second run on the same bank."""
    links = len(dut.link_valid)
    scenario, bank, idle_arm, allocated, last_xing = free_list_plan(links, seed_of(62))
    env = await configured(dut, "free_list_pointer_retires_cells", scenario, None)
    await env.write("ECC_INJECT", idle_arm, expect=OKAY)
    await env.enable(at_cycle=scenario.bc0_cycle + 20)
    await wait_used(env, "the arm while idle", 1000)
    await wait_frames(env, PHYS, 1)
    await check_capture(env, expected_capture(bank, POINTER, POINTER_CODE.mask([2, 12])), "after the walk")
    await clear_capture(env)

    # the bank hands out 2048 cells and more: the pop of the first list's first cell has come
    await env.wait_until_cycle(scenario.cycle_of(allocated))
    retired = await env.read(retired_cells_addr(bank))
    if not 0 < retired <= 2048:
        env.problems.append(f"RETIRED_CELLS[{bank}] reads {retired} after the free list's bad link was popped")
    await check_capture(env, expected_capture(bank, POINTER, POINTER_CODE.mask([2, 12])), "after the pop")
    for other in range(links):
        if other != bank and await env.read(retired_cells_addr(other)):
            env.problems.append(f"RETIRED_CELLS[{other}] is not 0")

    # traffic stops and every crossing is collected: no cell is used, the retired ones stay retired
    await env.wait_until_cycle(scenario.cycle_of(last_xing + scenario.retention + 6))
    used = await env.read("USED_CELLS")
    still = await env.read(retired_cells_addr(bank))
    if used != 0:
        env.problems.append(f"USED_CELLS reads {used} after every crossing was collected")
    if still != retired:
        env.problems.append(f"RETIRED_CELLS[{bank}] went from {retired} to {still} with no drain")
    if used + still > 2048 * links:
        env.problems.append(f"USED_CELLS {used} and RETIRED_CELLS {still} exceed the cells of the block")
    # RETIRED_CELLS reads 0 from two cycles after IDLE, and the read below follows the read of IDLE
    await env.wait_fragments()
    await env.disable_and_drain()
    value = await env.read(retired_cells_addr(bank))
    if value:
        env.problems.append(f"RETIRED_CELLS[{bank}] reads {value} right after the drain")
    await env.finish(final=False)
    for other in range(links):
        value = await env.read(retired_cells_addr(other))
        if value:
            env.problems.append(f"RETIRED_CELLS[{other}] reads {value} after the drain")
    counted = await env.read(bank_counter_addr(bank, "POINTER_UNCORRECTABLE"))
    if counted != 2:
        env.problems.append(f"bank {bank} POINTER_UNCORRECTABLE reads {counted}, one walk and one pop expected")
    env.log.info("retired cells %d", retired)

    # a second run over the same bank stores and reads every hit again
    second = Scenario(links, 3000, seed_of(63), orbit_len=400, latency=6, window=2, offset=0, late_margin=2,
                      bc0_xing=10, period=scenario.timeline.period)
    again = EccTraffic(second, first_xing=3, last_xing=40, background=12, hits_from=12)
    for xing in range(13, 34, 3):
        accept_after(second, xing, xing + 3, PHYS if xing % 2 else SPY)
    again.build()
    await env.reset(scenario=second)
    env.budget = second.cycles
    await env.configure(second.orbit_len, second.latency, second.window, second.offset, second.late_margin)
    await env.enable(at_cycle=second.bc0_cycle + 20)
    await env.finish(final=False, expect_lossless=True)
    env.raise_problems()


@cocotb.test()
async def test_free_list_pointer_corrected(dut):
    """A single error in the link of the first cell of a bank's first list: corrected where the fragment reads
    it and again where the bank pops the cell from its free list, with every fragment unchanged."""
    links = len(dut.link_valid)
    # hits only in the bank under test and its neighbour, so that the run stays short at 16 links
    scenario, bank, idle_arm, allocated, _ = free_list_plan(links, seed_of(64), bits=(14,), background=14,
                                                            busy_banks=(1, 2))
    env = await configured(dut, "free_list_pointer_corrected", scenario, None)
    await env.write("ECC_INJECT", idle_arm, expect=OKAY)
    await env.enable(at_cycle=scenario.bc0_cycle + 20)
    await wait_used(env, "the arm while idle", 1000)
    await env.wait_until_cycle(scenario.cycle_of(allocated))
    counted = await env.read(bank_counter_addr(bank, "POINTER_CORRECTED"))
    if counted != 2:
        env.problems.append(f"bank {bank} POINTER_CORRECTED reads {counted} once the bank has handed out more "
                            f"than 2048 cells, one walk and one pop expected")
    await env.finish(final=False, expect_lossless=True)
    env.raise_problems()
