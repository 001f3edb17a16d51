"""Top-level tests of region-of-interest accepts and command errors, each checked against the reference model."""

import cocotb

from akt_check import beats_to_words
from akt_env import PHYS, SPY
from akt_regs import OPCODE_ROI_ACCEPT, STATUS_CMD_HELD, STATUS_IDLE, STATUS_LOADED, command_word
from akt_scenario import Scenario
from akt_top_tests import configured, knob, seed_of

ROI = 1 << 23


def roi_accept(scenario, cycle, xing, mask, trigger_class=PHYS, bcid=None, trigger_id=None):
    """A region-of-interest accept for crossing t = xing, both beats presented from cycle."""
    bcid = scenario.bcid(xing) if bcid is None else bcid
    if trigger_id is None:
        trigger_id = scenario.next_id
        scenario.next_id += 1
    scenario.triggers.roi_accept(cycle, trigger_id, bcid, mask, trigger_class)


def roi_word(scenario, bcid, trigger_class=PHYS):
    word = command_word(scenario.next_id, bcid, trigger_class, OPCODE_ROI_ACCEPT)
    scenario.next_id += 1
    return word


def random_mask(rng, links):
    return rng.randrange(1, 1 << links)


def counter(env, name):
    values, _ = env.last_counters
    return values[name]


def expect_counter(env, name, want):
    seen = counter(env, name)
    if seen != want:
        env.problems.append(f"{name} reads {seen}, the test sent {want}")


@cocotb.test()
async def test_roi_random_masks_mixed_with_accepts(dut):
    """Region-of-interest accepts with random masks among accepts, both classes, both ports stalled at random."""
    links = len(dut.link_valid)
    cycles = knob("AKT_ROI_CYCLES", 6000)
    scenario = Scenario(links, cycles, seed_of(101), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    rng = scenario.rng
    cycle = scenario.trigger_start(enable_cycle)
    traffic_end = cycles - 1500
    sent = 0
    while True:
        cycle += max(1, int(rng.expovariate(1.0 / 90)))
        if cycle >= traffic_end - 300:
            break
        xing = scenario.xing_at(cycle) - scenario.latency - rng.randint(0, 2)
        trigger_class = SPY if rng.random() < 0.3 else PHYS
        if rng.random() < 0.6:
            roi_accept(scenario, cycle, xing, random_mask(rng, links), trigger_class)
            sent += 1
        else:
            scenario.accept(cycle, xing, trigger_class)
    scenario.backpressure(ready_probability=0.6)
    scenario.build(hits_until_cycle=traffic_end)
    env = await configured(dut, "roi_random_masks_mixed_with_accepts", scenario, enable_cycle)
    await env.finish(expect_lossless=True, final=False)
    expect_counter(env, "ROI_ACCEPTS", sent)
    env.raise_problems()


@cocotb.test()
async def test_roi_one_link_and_every_link(dut):
    """A mask of each single link in turn, and pairs of an accept and a mask of every link for one crossing,
    whose fragments must be equal apart from the flag and the mask word."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 3000 + 120 * links, seed_of(102), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    cycle = scenario.trigger_start(enable_cycle)
    for link in range(links):
        xing = scenario.xing_at(cycle) - scenario.latency
        roi_accept(scenario, cycle, xing, 1 << link, SPY if link % 4 == 3 else PHYS)
        cycle += 37
    pairs = []
    for index in range(6):
        xing = scenario.xing_at(cycle) - scenario.latency - index % 2
        trigger_class = SPY if index % 3 == 2 else PHYS
        # one trigger id for both
        scenario.accept(cycle, xing, trigger_class)
        roi_accept(scenario, cycle, xing, (1 << links) - 1, trigger_class, trigger_id=scenario.next_id - 1)
        pairs.append(trigger_class)
        cycle += 71
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=cycle + 600)
    env = await configured(dut, "roi_one_link_and_every_link", scenario, enable_cycle)
    await env.finish(expect_lossless=True, final=False)
    expect_counter(env, "ROI_ACCEPTS", links + len(pairs))

    # each pair is consecutive on its port
    for cls in (PHYS, SPY):
        frames = [beats_to_words(beats)[0] for beats, _ in env.epoch.frames[cls]]
        single = sum(1 for link in range(links) if (SPY if link % 4 == 3 else PHYS) == cls)
        rest = frames[single:]
        for index in range(0, len(rest) - 1, 2):
            plain, roi = rest[index], rest[index + 1]
            want = [plain[0] | ROI] + plain[1:4] + [(1 << links) - 1] + plain[4:]
            if roi != want:
                first = next((place for place, (seen, wanted) in enumerate(zip(roi, want)) if seen != wanted),
                             min(len(roi), len(want)))
                env.problems.append(f"{'spy' if cls else 'physics'} pair {index // 2}: the fragment of a mask of "
                                    f"every link ({len(roi)} words) differs from the accept's ({len(plain)} words) "
                                    f"beyond the flag and the mask word, first at word {first}: "
                                    f"{[f'{word:#010x}' for word in roi[:first + 1]]} against "
                                    f"{[f'{word:#010x}' for word in want[:first + 1]]}")
    env.raise_problems()


@cocotb.test()
async def test_roi_overlapping_windows_different_masks(dut):
    """Bursts of accepts whose windows of 5 share crossings, with masks that overlap, are disjoint or name every
    link, mixed with accepts."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 5000, seed_of(103), orbit_len=300, latency=40, window=5, offset=2)
    enable_cycle = scenario.bc0_cycle + 20
    rng = scenario.rng
    full = (1 << links) - 1
    low_half = (1 << (links // 2)) - 1
    start = scenario.trigger_start(enable_cycle)
    for burst, cycle in enumerate(range(start, start + 2400, 400)):
        base = scenario.xing_at(cycle) - scenario.latency
        masks = [low_half, full & ~low_half, full, None, random_mask(rng, links), 0x5555 & full, 0x3 & full]
        for index, mask in enumerate(masks):
            xing = base + (0, 1, 2, 1, 0, -1, 3)[index]
            trigger_class = SPY if (index + burst) % 3 == 1 else PHYS
            if mask is None:
                scenario.accept(cycle, xing, trigger_class)
            else:
                roi_accept(scenario, cycle, xing, mask, trigger_class)
    scenario.backpressure(ready_probability=0.7)
    scenario.build(hits_until_cycle=start + 2700)
    env = await configured(dut, "roi_overlapping_windows_different_masks", scenario, enable_cycle)
    await env.finish(expect_lossless=True)


@cocotb.test()
async def test_roi_expired(dut):
    """Region-of-interest accepts taken before the counter is loaded, and for windows already collected, are
    expired with their mask word. An erroneous mask before the counter is loaded is a command error too."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 4000, seed_of(104), orbit_len=300, latency=40)
    retention = scenario.retention
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle - 60
    # before the first BC0 the counter is not loaded
    for index in range(3):
        cycle = enable_cycle + 20 + 9 * index
        roi_accept(scenario, cycle, 0, random_mask(rng, links), SPY if index == 1 else PHYS, bcid=5 + index)
    roi_accept(scenario, enable_cycle + 45, 0, 0, PHYS, bcid=8)
    scenario.accept(enable_cycle + 50, 0, PHYS, bcid=9)
    cycle = scenario.trigger_start(scenario.bc0_cycle + 20) + 200
    for _ in range(4):
        now = scenario.xing_at(cycle)
        # collected well before its transfer, and one still in the ring
        roi_accept(scenario, cycle, now - retention - 8, random_mask(rng, links), PHYS)
        roi_accept(scenario, cycle, now - scenario.latency, random_mask(rng, links), SPY)
        roi_accept(scenario, cycle, now - retention - 20, (1 << links) - 1, SPY)
        cycle += 400
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=cycle + 300)
    env = await configured(dut, "roi_expired", scenario, enable_cycle)
    await env.finish(final=False)
    expired = sum(1 for trigger in env.last_expect.triggers if trigger.expired)
    if expired < 13:
        env.problems.append(f"only {expired} triggers are certainly expired in the model, the test aims at 13")
    expect_counter(env, "CMD_ERRORS", 1)
    env.raise_problems()


@cocotb.test()
async def test_bcid_past_the_orbit_before_the_counter_loads(dut):
    """Accepts and region-of-interest accepts with a bcid of ORBIT_LEN or more, taken before the first BC0 loads the
    counter, are command errors as they are once it is loaded, and an erroneous mask with such a bcid counts once.
    Erroneous masks after the load carry the orbit of t in header word 2."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 3600, seed_of(112), orbit_len=100, latency=20, late_margin=4, max_delay=3)
    enable_cycle = scenario.bc0_cycle - 60
    orbit_len = scenario.orbit_len
    bad_mask = 1 << links
    # (cycle, bcid, class, mask or None, command error)
    commands = [(enable_cycle + 20, orbit_len, PHYS, None, True),
                (enable_cycle + 25, 4095, SPY, None, True),
                (enable_cycle + 30, 40, PHYS, None, False),
                (enable_cycle + 35, orbit_len + 50, SPY, 0b0011, True),
                (enable_cycle + 40, 7, PHYS, 0, True),
                (enable_cycle + 45, 2 * orbit_len, SPY, bad_mask, True)]
    # after the load, in the second and third orbits
    for cycle in (1500, 2300):
        now = scenario.xing_at(cycle)
        commands += [(cycle, orbit_len, PHYS, None, True),
                     (cycle + 10, scenario.bcid(now - scenario.latency), SPY, 0, True),
                     (cycle + 20, scenario.bcid(now - 10), PHYS, 1 << 63, True)]
    special = {}
    for cycle, bcid, trigger_class, mask, error in commands:
        special[scenario.next_id] = (cycle, bcid, mask, error)
        if mask is None:
            scenario.accept(cycle, 0, trigger_class, bcid=bcid)
        else:
            roi_accept(scenario, cycle, 0, mask, trigger_class, bcid=bcid)
    scenario.poisson(scenario.cycle_of(12 + scenario.latency + 8), 2300, mean_spacing=250)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=2500)
    env = await configured(dut, "bcid_past_the_orbit_before_the_counter_loads", scenario, enable_cycle)
    await env.wait_until_cycle(scenario.bc0_cycle - 2)
    if len(env.epoch.transfers) != 9:
        env.problems.append(f"{len(env.epoch.transfers)} beats taken before the first BC0, the test sends 9")
    await env.finish(final=False)

    expect = env.last_expect
    frames = {}
    for cls in (PHYS, SPY):
        for (beats, _), fragment in zip(env.epoch.frames[cls], expect.fragments[cls]):
            frames[fragment.trigger.trigger_id] = (beats_to_words(beats)[0], fragment)
    for trigger_id, (cycle, bcid, mask, error) in special.items():
        label = f"the accept of bcid {bcid}{'' if mask is None else f' mask {mask:#x}'} sent in cycle {cycle}"
        if trigger_id not in frames:
            env.problems.append(f"{label}: no fragment")
            continue
        words, fragment = frames[trigger_id]
        trigger = fragment.trigger
        loaded = cycle > scenario.bc0_cycle
        if not trigger.expired or trigger.cmd_error != error:
            env.problems.append(f"{label}: the model gives expired {trigger.expired}, command error "
                                f"{trigger.cmd_error} ({'; '.join(trigger.notes)})")
        if loaded and bcid < orbit_len and not trigger.orbit:
            env.problems.append(f"{label}: the model gives orbit 0 after the load, so header word 2 tells nothing")
        flags = (words[0] >> 21) & 0x3
        if flags != (0x3 if error else 0x1):
            env.problems.append(f"{label}: header word 0 {words[0]:#010x} has command error and expired "
                                f"{flags:#04b}, expected {0x3 if error else 0x1:#04b}")
        if words[2] != (trigger.orbit if loaded and bcid < orbit_len else 0):
            env.problems.append(f"{label}: header word 2 is {words[2]}, the model gives {trigger.orbit}")
    values, _ = env.last_counters
    errors = sum(1 for _, _, _, error in special.values() if error)
    if values["CMD_ERRORS"] != errors:
        env.problems.append(f"CMD_ERRORS reads {values['CMD_ERRORS']}, the test sent {errors} command errors")
    if values["EXPIRED"] not in expect.global_counters["EXPIRED"] or values["EXPIRED"] < len(special):
        env.problems.append(f"EXPIRED reads {values['EXPIRED']}, the model gives "
                            f"{expect.global_counters['EXPIRED']} and the test sent {len(special)} expired accepts")
    env.raise_problems()


@cocotb.test()
async def test_roi_erroneous_masks(dut):
    """Masks of each erroneous kind among good commands: a zero mask, a bit at NUM_LINKS, bit 63, a bit between,
    and a command word in the mask beat's place."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 4000, seed_of(105), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    rng = scenario.rng
    cycle = scenario.trigger_start(enable_cycle)
    bad = [0, 1 << links, 1 << 63, (1 << rng.randrange(links, 63)) | 1, (1 << 64) - 1]
    errors = 0
    for index, mask in enumerate(bad):
        xing = scenario.xing_at(cycle) - scenario.latency
        trigger_class = SPY if index % 2 else PHYS
        scenario.accept(cycle, xing, PHYS if index % 2 else SPY)
        roi_accept(scenario, cycle, xing, mask, trigger_class)
        roi_accept(scenario, cycle, xing - 1, random_mask(rng, links), trigger_class)
        errors += 1
        cycle += 150
    # command words where mask beats belong: an accept's, and another region-of-interest command word's, after
    # which the next beat is a command word again
    for trigger_class in (PHYS, SPY):
        xing = scenario.xing_at(cycle) - scenario.latency
        roi_accept(scenario, cycle, xing, command_word(0x77, scenario.bcid(xing), PHYS), trigger_class)
        scenario.triggers.add(cycle, roi_word(scenario, scenario.bcid(xing), SPY))
        scenario.triggers.add(cycle, roi_word(scenario, scenario.bcid(xing), PHYS))
        scenario.accept(cycle, xing, trigger_class)
        errors += 2
        cycle += 150
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=cycle + 400)
    env = await configured(dut, "roi_erroneous_masks", scenario, enable_cycle)
    await env.finish(expect_lossless=True, final=False)
    expect_counter(env, "CMD_ERRORS", errors)
    expect_counter(env, "EXPIRED", errors)
    expect_counter(env, "ROI_ACCEPTS", 2 * len(bad) + 4)
    expect_counter(env, "CMD_UNKNOWN", 0)
    env.raise_problems()


@cocotb.test()
async def test_roi_reset_between_beats(dut):
    """Reset after a command word: the word is discarded with STATUS.CMD_HELD, and the next beat taken is a
    command word."""
    links = len(dut.link_valid)
    first = Scenario(links, 2000, seed_of(106), orbit_len=300, latency=40)
    enable_cycle = first.bc0_cycle + 20
    first.build()
    env = await configured(dut, "roi_reset_between_beats", first, enable_cycle)
    held = env.cycle + 20
    env.add_commands([(held, roi_word(first, first.bcid(first.xing_at(held) - 40)))])
    await env.wait_for(lambda: env.epoch.transfers, "the command word", poll=1)
    await env.wait_cycles(30)
    status = await env.read("STATUS")
    if not status & STATUS_CMD_HELD:
        env.problems.append(f"STATUS {status:#x} without CMD_HELD after a command word")

    second = Scenario(links, 3500, seed_of(107), orbit_len=300, latency=40)
    enable_cycle = second.bc0_cycle + 20
    start = second.trigger_start(enable_cycle)
    # the mask beat the first command word waited for comes first, and is an unknown command
    second.triggers.add(start, 0b1001 & ((1 << links) - 1) or 1)
    roi_accept(second, start + 40, second.xing_at(start + 40) - second.latency, random_mask(second.rng, links))
    second.accept(start + 80, second.xing_at(start + 80) - second.latency, SPY)
    second.build(hits_until_cycle=start + 700)
    env.budget = 0
    await env.reset(4, second)
    env.budget = second.cycles
    env.check_epoch(env.epochs[-1], None, None, drained=False, partial=True)
    status = await env.read("STATUS")
    if status & STATUS_CMD_HELD:
        env.problems.append(f"STATUS {status:#x} shows CMD_HELD after reset")
    await env.configure(second.orbit_len, second.latency, second.window, second.offset, second.late_margin)
    await env.enable(at_cycle=enable_cycle)
    await env.finish(expect_lossless=True, final=False)
    expect_counter(env, "CMD_UNKNOWN", 1)
    expect_counter(env, "ROI_ACCEPTS", 1)
    expect_counter(env, "ACCEPTS", 2)
    env.raise_problems()


async def disable_between_beats(env, scenario, mask, off_strobes, mask_first):
    """Two accepts still in flight, a command word, a disable and its drain, and an enable after off_strobes
    strobes. The mask beat is presented during the disable when mask_first is set, so that it is taken in the
    first cycle of cmd_tready and carries the whole stall count, and else 600 cycles after the enable for a window
    after the enable crossing. Returns the triggers in flight at the disable."""
    word_cycle = env.cycle + 5
    enable_cycle = word_cycle + 10 * off_strobes
    mask_cycle = enable_cycle - 100 if mask_first else enable_cycle + 600
    xing = scenario.xing_at(mask_cycle) - scenario.latency
    recent = scenario.xing_at(word_cycle) - 2
    taken = len(env.epoch.transfers)
    env.add_commands([(word_cycle, command_word(scenario.next_id, scenario.bcid(recent), PHYS)),
                      (word_cycle, command_word(scenario.next_id + 1, scenario.bcid(recent), SPY))])
    scenario.next_id += 2
    env.add_commands([(word_cycle, roi_word(scenario, scenario.bcid(xing)))])
    await env.wait_for(lambda: len(env.epoch.transfers) > taken + 2, "the command word", poll=1)
    in_flight = env.accepts_sent(PHYS) + env.accepts_sent(SPY) - env.frames_seen(PHYS) - env.frames_seen(SPY)
    status = await env.disable_and_drain()
    if status & ~STATUS_LOADED != STATUS_IDLE | STATUS_CMD_HELD:
        env.problems.append(f"STATUS {status:#x} after a drain with a command word held")
    env.add_commands([(mask_cycle, mask)])
    await env.wait_until_cycle(enable_cycle)
    await env.enable()
    await env.wait_for(lambda: len(env.epoch.transfers) > taken + 3, "the mask beat", poll=1)
    status = await env.read("STATUS")
    if status & STATUS_CMD_HELD:
        env.problems.append(f"STATUS {status:#x} still shows CMD_HELD after the mask beat")
    return in_flight


@cocotb.test()
async def test_roi_disable_between_beats(dut):
    """A disable after a command word: the drain runs with triggers in flight and STATUS.CMD_HELD set, and the mask
    beat after the next enable completes the command, which is expired. The second one also passes the stall
    limit. Commands after them are taken as usual."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 9000, seed_of(108), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    start = scenario.trigger_start(enable_cycle)
    scenario.poisson(start, start + 600, mean_spacing=80)
    scenario.backpressure(ready_probability=0.5)
    scenario.build(hits_until_cycle=8000)
    env = await configured(dut, "roi_disable_between_beats", scenario, enable_cycle)
    await env.wait_until_cycle(start + 620)
    limit = scenario.orbit_len - scenario.latency
    for off_strobes, mask, mask_first in ((120, 0b0110, False), (limit + 30, 0b1, True)):
        in_flight = await disable_between_beats(env, scenario, mask, off_strobes, mask_first)
        if not in_flight:
            env.problems.append("no trigger in flight at the disable, so the drain was not exercised")
    # clear of the enable crossing
    cycle = env.cycle + 10 * (scenario.latency + 20)
    xing = scenario.xing_at(cycle) - scenario.latency
    env.add_commands([(cycle, roi_word(scenario, scenario.bcid(xing), SPY)), (cycle, 0b1010),
                      (cycle, command_word(scenario.next_id, scenario.bcid(xing), PHYS))])
    await env.finish(final=False)
    triggers = [trigger for trigger in env.last_expect.triggers if trigger.mask is not None]
    outcome = [(trigger.expired, trigger.notes[:1]) for trigger in triggers]
    if outcome != [(True, ["command word kept through a disable"]), (True, ["cmd_tready low too long"]),
                   (False, [])]:
        env.problems.append("the model does not see the planned outcome: "
                            + "; ".join(f"{trigger.describe()} {trigger.notes}" for trigger in triggers))
    expect_counter(env, "ROI_ACCEPTS", 3)
    env.raise_problems()


@cocotb.test()
async def test_roi_mask_beat_held_back(dut):
    """The master holds the mask beat back for 500 cycles: the extension and the collection test are those of the
    mask beat's transfer, so a bcid taken at the command word finds a collected window. Held back for more than
    ORBIT_LEN - LATENCY strobes, the command is expired by the stall rule, and for a few strobes fewer it is not."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 6200, seed_of(109), orbit_len=100, latency=20, late_margin=4, max_delay=3)
    enable_cycle = scenario.bc0_cycle + 20
    rng = scenario.rng
    latency = scenario.latency
    start = scenario.trigger_start(enable_cycle)
    cycle = start
    for _ in range(2):
        late = cycle + 500
        # for the crossing LATENCY before the mask beat, and for the one LATENCY before the command word
        scenario.triggers.add(cycle, roi_word(scenario, scenario.bcid(scenario.xing_at(late) - latency)))
        scenario.triggers.add(late, random_mask(rng, links))
        scenario.triggers.add(late + 1, roi_word(scenario, scenario.bcid(scenario.xing_at(late + 1) - latency), SPY))
        scenario.triggers.add(late + 501, random_mask(rng, links))
        scenario.accept(late + 520, scenario.xing_at(late + 520) - latency, PHYS)
        cycle = late + 600
    # a strobe every 10 cycles puts limit + 1 or limit + 2 strobes, and then limit - 3 or limit - 2, between
    # the two transfers, clear of the model's band at the limit
    limit = scenario.orbit_len - latency
    for strobes in (limit + 1, limit - 3):
        late = cycle + 10 * strobes + 5
        scenario.triggers.add(cycle, roi_word(scenario, scenario.bcid(scenario.xing_at(late) - latency)))
        scenario.triggers.add(late, random_mask(rng, links))
        scenario.accept(late + 20, scenario.xing_at(late + 20) - latency, SPY)
        cycle = late + 100
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=cycle + 300)
    env = await configured(dut, "roi_mask_beat_held_back", scenario, enable_cycle)
    await env.wait_for(lambda: env.epoch.transfers, "the first command word", poll=1)
    status = await env.read("STATUS")
    if not status & STATUS_CMD_HELD:
        env.problems.append(f"STATUS {status:#x} without CMD_HELD while the mask beat is held back")
    # at LATE_MARGIN 4 a link's late close leaves some parts uncertain in the model
    await env.finish(final=False)
    model = [trigger for trigger in env.last_expect.triggers if trigger.mask is not None]
    outcome = [(trigger.expired, trigger.notes[:1]) for trigger in model]
    if outcome != [(False, []), (True, ["window collected"])] * 2 + [(True, ["cmd_tready low too long"]), (False, [])]:
        env.problems.append("the model does not see the planned outcome: "
                            + "; ".join(f"{trigger.describe()} {trigger.notes}" for trigger in model))
    env.raise_problems()


@cocotb.test()
async def test_roi_at_the_trigger_limit(dut):
    """The command word taken with MAX_TRIG - 1 triggers in flight: the mask beat is still taken, and then
    cmd_tready stays low and busy is high until a fragment leaves."""
    links = len(dut.link_valid)
    max_trig = knob("AKT_MAX_TRIG", 16)
    scenario = Scenario(links, 4000, seed_of(110), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    start = scenario.trigger_start(enable_cycle)
    stall_end = start + 700
    xing = scenario.xing_at(start) - scenario.latency
    for index in range(max_trig - 1):
        scenario.accept(start, xing - index % 3, SPY if index % 4 == 3 else PHYS)
    roi_accept(scenario, start, xing, random_mask(scenario.rng, links), PHYS)
    scenario.accept(start, xing - 1, SPY)
    roi_accept(scenario, start, xing - 2, random_mask(scenario.rng, links), SPY)
    scenario.backpressure(ready_probability=0.9, phys_stalls=[(start - 10, stall_end)],
                          spy_stalls=[(start - 10, stall_end)])
    scenario.build(hits_until_cycle=stall_end + 600)
    env = await configured(dut, "roi_at_the_trigger_limit", scenario, enable_cycle)
    env.watch_ready = True
    env.watch_busy = True
    await env.wait_until_cycle(stall_end - 10)
    env.watch_ready = False
    env.watch_busy = False
    # busy counts a region-of-interest trigger as any other
    env.check_busy_for_triggers(max_trig)
    transfers = env.epoch.transfers
    if len(transfers) != max_trig + 1:
        env.problems.append(f"{len(transfers)} beats taken with both ports stalled, expected {max_trig - 1} "
                            f"accepts and both beats of the region-of-interest accept")
    else:
        mask_cycle = transfers[-1][0]
        high = [cycle for cycle, ready in env.epoch.ready_cycles if ready and cycle > mask_cycle]
        if high:
            env.problems.append(f"cmd_tready high in {len(high)} cycles after the mask beat brought {max_trig} "
                                f"triggers in flight, first {high[0]}")
    await env.finish(expect_lossless=True)


@cocotb.test()
async def test_roi_command_word_after_long_stall(dut):
    """A command word waiting at a full set of triggers for ORBIT_LEN - LATENCY strobes and more, followed at
    once by its mask beat: the held word keeps its stall count, so the command is expired."""
    links = len(dut.link_valid)
    max_trig = knob("AKT_MAX_TRIG", 16)
    scenario = Scenario(links, 5000, seed_of(111), orbit_len=100, latency=20, late_margin=4, max_delay=3)
    enable_cycle = scenario.bc0_cycle + 20
    start = scenario.trigger_start(enable_cycle)
    stall_start = start + 20
    stall_end = stall_start + 10 * (scenario.orbit_len - scenario.latency + 12)
    xing = scenario.xing_at(stall_start) - scenario.latency
    for index in range(max_trig):
        scenario.accept(stall_start, xing - index % 3, PHYS)
    # its crossing is recent when the stall ends, so only the stall rule could expire it
    roi_accept(scenario, stall_start + 1, scenario.xing_at(stall_end) - 15, random_mask(scenario.rng, links), PHYS)
    scenario.accept(stall_end + 300, scenario.xing_at(stall_end + 300) - scenario.latency, PHYS)
    scenario.backpressure(ready_probability=0.9, phys_stalls=[(stall_start, stall_end)])
    scenario.build(hits_until_cycle=4000)
    env = await configured(dut, "roi_command_word_after_long_stall", scenario, enable_cycle)
    await env.finish(final=False)
    roi = [trigger for trigger in env.last_expect.triggers if trigger.mask is not None]
    if len(roi) != 1 or roi[0].notes[:1] != ["cmd_tready low too long"]:
        env.problems.append("the model does not expire the command by the stall rule: "
                            + "; ".join(f"{trigger.describe()} {trigger.low_strobes} {trigger.notes}"
                                        for trigger in roi))
    env.raise_problems()
