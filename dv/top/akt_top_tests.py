"""Top-level tests of akt_top, each checked against the reference model.

The test modules pick which of these run on a build.
"""

import os

import cocotb

from akt_env import OKAY, PHYS, SLVERR, SPY, STATUS_DRAINING, STATUS_IDLE, STATUS_LOADED, TestFailure, TopEnv
from akt_regs import ADDR, BLOCK_ID, command_word, global_counter_addr
from akt_scenario import Scenario
from akt_traffic import hit_word


def seed_of(offset):
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + offset


def knob(name, default):
    """A run option, from a plusarg or else the environment."""
    return int(cocotb.plusargs.get(name, os.environ.get(name, default)))


def latency_for(ring_depth, late_margin=16, window=3):
    return min(40, ring_depth - 8 - late_margin - window - 2)


async def configured(dut, name, scenario, enable_cycle, extra=(), model_options=None):
    """Start, configure before the first BC0 and enable at enable_cycle (None leaves it disabled)."""
    env = TopEnv(dut, name, seed=scenario.rng.randrange(1 << 30))
    env.budget = scenario.cycles
    env.model_options = dict(model_options or {})
    await env.start(scenario)
    await env.configure(scenario.orbit_len, scenario.latency, scenario.window, scenario.offset,
                        scenario.late_margin, extra)
    if env.cycle >= scenario.bc0_cycle:
        raise TestFailure(f"{name}: configuration ran to cycle {env.cycle}, past the first BC0")
    if enable_cycle is not None:
        await env.enable(at_cycle=enable_cycle)
    return env


@cocotb.test()
async def test_main_path_skew_backpressure(dut):
    """All links at 75 % load, up to 8 crossings of skew, Poisson triggers of both classes, both ports stalled at random."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    cycles = knob("AKT_MAIN_CYCLES", 7000)
    scenario = Scenario(links, cycles, seed_of(1), orbit_len=300, latency=latency_for(ring_depth))
    enable_cycle = scenario.bc0_cycle + 20
    traffic_end = cycles - 1500
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300,
                     mean_spacing=knob("AKT_TRIGGER_SPACING", 120), spy_fraction=0.3)
    scenario.backpressure(ready_probability=0.6)
    scenario.build(hits_until_cycle=traffic_end)
    env = await configured(dut, "main_path_skew_backpressure", scenario, enable_cycle)
    # a short ring can fill while a stalled fragment holds the collector, so there
    # loss is allowed where the model cannot rule it out, and must be flagged
    await env.finish(expect_lossless=ring_depth >= 128)


@cocotb.test()
async def test_orbit_wrap_non_power_of_two(dut):
    """Windows across the wrap of a 300-crossing orbit, and a link that skips headers across it."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 5200, seed_of(2), orbit_len=300, latency=40, bc0_xing=12)
    wrap_xing = scenario.timeline.first_bc0_xing(after=13)
    enable_cycle = scenario.bc0_cycle + 20
    skipper = scenario.plans[min(3, links - 1)]
    for xing in (wrap_xing - 6, wrap_xing - 5, wrap_xing, wrap_xing + 7):
        skipper.headers_skipped.add(xing)
        skipper.hit_counts[xing] = 0
    for index, xing in enumerate(range(wrap_xing - 3, wrap_xing + 4)):
        cycle = scenario.cycle_of(xing + scenario.latency) + 4
        scenario.accept(cycle, xing, SPY if index % 2 else PHYS)
    # one accept long after its crossing, extended into the previous orbit
    scenario.accept(scenario.cycle_of(wrap_xing + 30) + 4, wrap_xing - 2, PHYS)
    scenario.poisson(scenario.trigger_start(enable_cycle), 3800, mean_spacing=300)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=4000)
    env = await configured(dut, "orbit_wrap_non_power_of_two", scenario, enable_cycle)
    await env.finish(expect_lossless=True)


@cocotb.test()
async def test_back_to_back_triggers_sharing_crossings(dut):
    """Bursts of accepts in consecutive cycles whose windows of 5 share crossings, past MAX_TRIG in flight."""
    links = len(dut.link_valid)
    max_trig = knob("AKT_MAX_TRIG", 16)
    scenario = Scenario(links, 6000, seed_of(3), orbit_len=300, latency=40, window=5, offset=2)
    enable_cycle = scenario.bc0_cycle + 20
    start = scenario.trigger_start(enable_cycle)
    for burst, cycle in enumerate(range(start, start + 2100, 700)):
        base = scenario.xing_at(cycle) - scenario.latency
        size = max_trig + 4 if burst == 1 else 7
        for index in range(size):
            xing = base + (0, 0, 1, 2, 1, -1, 3)[index % 7]
            scenario.accept(cycle, xing, SPY if index % 3 == 1 else PHYS)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=start + 2400)
    env = await configured(dut, "back_to_back_triggers_sharing_crossings", scenario, enable_cycle)
    env.watch_busy = True
    await env.wait_fragments()
    env.watch_busy = False
    env.check_busy_for_triggers(max_trig)
    await env.finish(expect_lossless=True)


@cocotb.test()
async def test_trigger_after_collection_expires(dut):
    """Accepts for crossings already collected give expired, empty fragments; one a ring lap back gets nothing of the newer crossing."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    latency = latency_for(ring_depth)
    cycles = 4000 if ring_depth <= 128 else 3000
    scenario = Scenario(links, cycles, seed_of(4), orbit_len=300, latency=latency)
    enable_cycle = scenario.bc0_cycle + 20
    retention = scenario.retention
    cycle = scenario.cycle_of(scenario.xing_at(scenario.trigger_start(enable_cycle) + 200))
    while cycle < cycles - 1800:
        # alone and early in its crossing, so that NOW cannot move before it is admitted:
        # its first crossing is still retained, f + R = NOW + 1
        now = scenario.xing_at(cycle + 2)
        scenario.accept(cycle + 2, now - retention + scenario.offset + 1, PHYS)
        # the same, taken behind three other accepts: it is in flight from its
        # transfer, so its first crossing still may not be collected
        later = cycle + 202
        now = scenario.xing_at(later)
        scenario.accept(later, now - retention - 6, PHYS)
        scenario.accept(later, now - latency, SPY)
        if ring_depth + 30 < scenario.orbit_len and now - ring_depth - 2 > 20:
            scenario.accept(later, now - ring_depth - 2, SPY)
        else:
            scenario.accept(later, now - latency - 1, SPY)
        scenario.accept(later, now - retention + scenario.offset + 1, PHYS)
        cycle += 400
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=cycles - 1600)
    env = await configured(dut, "trigger_after_collection_expires", scenario, enable_cycle)
    await env.finish(expect_lossless=ring_depth >= 128)


@cocotb.test()
async def test_hit_after_its_crossing_was_read_is_late(dut):
    """A link falls silent past LATE_MARGIN, sends two more hits of its old crossing, then relocks."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 5000, seed_of(5), orbit_len=300, latency=40, late_margin=16)
    enable_cycle = scenario.bc0_cycle + 20
    margin = scenario.late_margin
    link = 1 % links
    plan = scenario.plans[link]
    old = scenario.xing_at(1500)
    plan.hit_counts[old] = 3
    plan.silence(old + 1, old + margin + 4)
    late_cycle = scenario.cycle_of(old + plan.delay + margin + 3) + 5
    plan.extra.append((late_cycle, 0, 0, hit_word(link, old, 3)))
    plan.extra.append((late_cycle + 2, 0, 0, hit_word(link, old, 4)))
    for offset in (-1, 0, 1, 3, margin + 7, margin + 9):
        xing = old + offset
        scenario.accept(scenario.cycle_of(xing + scenario.latency) + 3, xing, PHYS if offset % 2 else SPY)
    scenario.poisson(scenario.trigger_start(enable_cycle), 3400, mean_spacing=350)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=3600)
    env = await configured(dut, "hit_after_its_crossing_was_read_is_late", scenario, enable_cycle)
    others = [other for other in range(links) if other != link]
    await env.finish(expect_lossless=others)


@cocotb.test()
async def test_link_relock_while_others_run(dut):
    """A link error on the slowest link, a resync of a fast link and an order error on a third; each relocks on its next header."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 5200, seed_of(6), orbit_len=300, latency=latency_for(knob("AKT_RING_DEPTH", 512)))
    enable_cycle = scenario.bc0_cycle + 20
    delays = [plan.delay for plan in scenario.plans]
    slow = delays.index(max(delays))
    fast = delays.index(min(delays))
    third = next(link for link in range(links) if link not in (slow, fast))

    error_xing = scenario.xing_at(1300)
    scenario.plans[slow].hit_counts[error_xing] = 3
    scenario.plans[slow].errors[error_xing] = [2]

    resync_xing = scenario.xing_at(1800)
    fast_plan = scenario.plans[fast]
    fast_plan.hit_counts[resync_xing - 1] = 0
    fast_plan.hit_counts[resync_xing] = 1
    fast_plan.hit_counts[resync_xing + 1] = 0
    fast_plan.headers_skipped.add(resync_xing + 1)
    resync_cycle = scenario.cycle_of(resync_xing + fast_plan.delay) + 1 + fast_plan.phase + 3

    order_xing = scenario.xing_at(2300)
    scenario.plans[third].header_bits[order_xing] = scenario.bcid(order_xing + 12) & 0xFF

    for special, link in ((error_xing, slow), (resync_xing, fast), (order_xing, third)):
        for offset in (-1, 0, 1, 2, 4):
            xing = special + offset
            scenario.accept(scenario.cycle_of(xing + scenario.latency) + 3 + offset, xing,
                            SPY if offset % 2 else PHYS)
    scenario.poisson(scenario.trigger_start(enable_cycle), 3500, mean_spacing=400)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=3700)
    env = await configured(dut, "link_relock_while_others_run", scenario, enable_cycle)
    await env.wait_until_cycle(resync_cycle)
    await env.write("RESYNC", 1 << fast, expect=OKAY)
    others = [link for link in range(links) if link not in (slow, fast, third)]
    await env.finish(expect_lossless=others)


@cocotb.test()
async def test_reset_in_mid_traffic_and_first_cycle_access(dut):
    """Reset with fragments in flight, a read in the first cycle after it, traffic again, and a write in the first cycle after a second reset."""
    links = len(dut.link_valid)
    first = Scenario(links, 3000, seed_of(7), orbit_len=300, latency=40)
    enable_cycle = first.bc0_cycle + 20
    first.poisson(first.trigger_start(enable_cycle), 2800, mean_spacing=100)
    first.backpressure(ready_probability=0.4)
    first.build()
    env = await configured(dut, "reset_in_mid_traffic_and_first_cycle_access", first, enable_cycle)
    await env.wait_for(lambda: env.frames_seen(PHYS) + env.frames_seen(SPY) >= 2 and
                       env.sinks[PHYS].active, "a fragment in flight", poll=1)

    second = Scenario(links, 4600, seed_of(8), orbit_len=300, latency=40)
    enable_cycle = second.bc0_cycle + 20
    second.poisson(second.trigger_start(enable_cycle), 2800, mean_spacing=150)
    second.backpressure(ready_probability=0.7)
    second.build(hits_until_cycle=3000)
    env.request_first_access("read", ADDR["ID"])
    env.budget = 0
    await env.reset(3, second)
    env.budget = second.cycles
    env.check_epoch(env.epochs[-1], None, None, drained=False, partial=True)

    access, value, resp = await env.first_access_response()
    if access["ar"] != 0:
        env.problems.append(f"the read presented in the first cycle after reset was taken in cycle {access['ar']}")
    if value != BLOCK_ID or resp != OKAY:
        env.problems.append(f"first-cycle read of ID returned {value:#x} with response {resp}")
    await env.configure(second.orbit_len, second.latency, second.window, second.offset, second.late_margin)
    await env.enable(at_cycle=enable_cycle)
    await env.finish(expect_lossless=True, final=False)

    # unaligned, to show that the low two address bits are ignored
    env.request_first_access("write", ADDR["LATENCY"] + 2, 37)
    await env.reset(3)
    env.budget = 400
    access, _, resp = await env.first_access_response()
    if access["aw"] != 0 or access["w"] != 0:
        env.problems.append(f"the write presented in the first cycle after reset was taken in cycles "
                            f"{access['aw']} and {access['w']}")
    if resp != OKAY:
        env.problems.append(f"first-cycle write of LATENCY got response {resp}")
    latency = await env.read("LATENCY")
    if latency != 37:
        env.problems.append(f"LATENCY reads {latency} after the first-cycle write of 37")
    status = await env.read("STATUS")
    if status != STATUS_IDLE:
        env.problems.append(f"STATUS reads {status:#x} after reset")
    env.raise_problems()


@cocotb.test()
async def test_disable_drains_fragments_in_flight(dut):
    """Disable with the spy port stalled and fragments in flight, refused writes during the drain, then enable again."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 7000, seed_of(9), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    disable_cycle = 2400
    reenable_cycle = 3300
    scenario.poisson(scenario.trigger_start(enable_cycle), disable_cycle - 20, mean_spacing=90, spy_fraction=0.5)
    scenario.poisson(scenario.trigger_start(reenable_cycle), 5000, mean_spacing=150)
    scenario.backpressure(ready_probability=0.7, spy_stalls=[(disable_cycle - 300, disable_cycle + 400)])
    scenario.build(hits_until_cycle=5300)
    env = await configured(dut, "disable_drains_fragments_in_flight", scenario, enable_cycle)

    await env.wait_until_cycle(disable_cycle)
    in_flight = env.accepts_sent(PHYS) + env.accepts_sent(SPY) - env.frames_seen(PHYS) - env.frames_seen(SPY)
    await env.write("CTRL", 0, expect=OKAY)
    disabled_at = env.cycle
    status = await env.read("STATUS")
    if not status & STATUS_DRAINING or status & STATUS_IDLE:
        env.problems.append(f"STATUS {status:#x} just after disable with {in_flight} triggers in flight")
    await env.write("LATENCY", 41, expect=SLVERR)
    await env.write("CTRL", 1, expect=SLVERR)
    while not (await env.read("STATUS")) & STATUS_IDLE:
        await env.wait_cycles(32)
    if env.cycle < disable_cycle + 400:
        env.problems.append(f"the drain ended in cycle {env.cycle}, before the stalled spy port was released")
    late = [cycle for cycle, word in env.epoch.transfers if cycle > disabled_at + 1 and cycle < reenable_cycle]
    if late:
        env.problems.append(f"commands taken during the drain in cycles {late[:4]}")
    if in_flight == 0:
        env.problems.append("no trigger was in flight at disable, so the drain was not exercised")
    await env.enable(at_cycle=reenable_cycle)
    await env.finish(expect_lossless=True)


@cocotb.test()
async def test_bc0_and_enable_at_any_orbit_phase(dut):
    """Enable before the first BC0, a misplaced BC0, then enables at every strobe phase and several orbit phases."""
    links = len(dut.link_valid)
    cycles = 9000
    scenario = Scenario(links, cycles, seed_of(10), orbit_len=100, latency=20, late_margin=4, bc0_xing=30,
                        max_delay=3)
    scenario.accept(150, 5, PHYS)
    phases = []
    cycle = 700
    for phase in range(10):
        start = scenario.cycle_of(scenario.xing_at(cycle) + 1) + phase
        trigger_cycle = scenario.cycle_of(scenario.xing_at(start) + scenario.latency + 6) + 2
        for index in range(2):
            xing = scenario.xing_at(trigger_cycle) - scenario.latency - index
            scenario.accept(trigger_cycle + index, xing, SPY if (phase + index) % 2 else PHYS)
        phases.append((start, trigger_cycle + 4))
        cycle = trigger_cycle + 200 + 37 * phase
    misplaced = scenario.xing_at(phases[3][0]) + 17
    scenario.build(extra_bc0=(misplaced,))
    env = TopEnv(dut, "bc0_and_enable_at_any_orbit_phase", seed=seed_of(10))
    env.budget = cycles
    await env.start(scenario)
    await env.configure(scenario.orbit_len, scenario.latency, scenario.window, scenario.offset,
                        scenario.late_margin)
    await env.enable(at_cycle=100)
    status = await env.read("STATUS")
    if status & STATUS_LOADED:
        env.problems.append(f"STATUS {status:#x} shows LOADED before the first BC0")
    await env.wait_until_cycle(400)
    await env.disable_and_drain()
    for index, (start, settle) in enumerate(phases):
        if index == 5:
            await env.write("CTRL", 2, expect=OKAY)
        await env.wait_until_cycle(start)
        await env.enable()
        await env.wait_until_cycle(settle)
        await env.wait_fragments(all_commands=False)
        await env.disable_and_drain()
    await env.write("ORBIT_LEN", scenario.orbit_len, expect=OKAY)
    status = await env.read("STATUS")
    if status & STATUS_LOADED:
        env.problems.append(f"STATUS {status:#x} still LOADED after a write to ORBIT_LEN")
    await env.finish(drain=False)


@cocotb.test()
async def test_stalled_port_with_triggers_arriving(dut):
    """The physics port stalls past RING_DEPTH - retention crossings while accepts keep coming; busy rises first, nothing hangs."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    latency = latency_for(ring_depth)
    stall_xings = knob("AKT_STALL_XINGS", ring_depth + 40)
    stall_start = 1400
    stall_end = stall_start + 10 * stall_xings
    cycles = stall_end + 3600
    scenario = Scenario(links, cycles, seed_of(11), orbit_len=4000, latency=latency)
    enable_cycle = scenario.bc0_cycle + 20
    held_xing = scenario.xing_at(stall_start + 10) - scenario.latency
    scenario.accept(stall_start + 10, held_xing, PHYS)
    scenario.poisson(scenario.trigger_start(enable_cycle), stall_end + 800, mean_spacing=600, spy_fraction=0.7)
    scenario.backpressure(ready_probability=0.9, phys_stalls=[(stall_start, stall_end)])
    scenario.build(hits_until_cycle=stall_end + 1000)
    env = await configured(dut, "stalled_port_with_triggers_arriving", scenario, enable_cycle,
                           extra=(("TRIG_BUSY_LEVEL", knob("AKT_MAX_TRIG", 16)),))
    env.watch_busy = True
    busy_start = len(env.epoch.busy_cycles)
    await env.wait_until_cycle(stall_end)
    env.watch_busy = False
    samples = env.epoch.busy_cycles[busy_start:]
    first_busy = next((cycle for cycle, value in samples if value), None)
    # the held accept pins crossing held_xing - OFFSET, and the ring guard stops storage a lap later
    storage_stop = scenario.cycle_of(held_xing - scenario.offset + ring_depth - 2)
    if first_busy is None:
        env.problems.append("busy never rose while the physics port was stalled")
    elif first_busy > storage_stop:
        env.problems.append(f"busy rose in cycle {first_busy}, after storage stops near cycle {storage_stop}")
    # let the collector catch up and the queues drain before the disable, so that few hits are left
    # in a queue when the drain ends
    await env.wait_until_cycle(stall_end + 2400)
    await env.finish()


@cocotb.test()
async def test_late_margin_24_with_silent_link(dut):
    """LATE_MARGIN 25 is refused; at 24 a silent link holds h back and the others, at full rate, lose nothing."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 5000, seed_of(12), orbit_len=300, latency=40, late_margin=24)
    silent = links // 2
    for plan in scenario.plans:
        plan.fixed_hits = 3
        plan.gap_probability = 0.0
    scenario.plans[silent].silence(0, 1 << 20)
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.trigger_start(enable_cycle), 3600, mean_spacing=250)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=3800)
    env = TopEnv(dut, "late_margin_24_with_silent_link", seed=seed_of(12))
    env.budget = scenario.cycles
    await env.start(scenario)
    await env.write("LATE_MARGIN", 25, expect=SLVERR)
    await env.configure(scenario.orbit_len, scenario.latency, scenario.window, scenario.offset, 24)
    margin = await env.read("LATE_MARGIN")
    if margin != 24:
        env.problems.append(f"LATE_MARGIN reads {margin}")
    await env.enable(at_cycle=enable_cycle)
    await env.finish(expect_lossless=[link for link in range(links) if link != silent])


@cocotb.test()
async def test_accept_after_long_backpressure_expires(dut):
    """An accept that waits while cmd_tready is low for ORBIT_LEN - LATENCY strobes is expired, the others are not,
    and so is one held across a disable and the next enable."""
    links = len(dut.link_valid)
    max_trig = knob("AKT_MAX_TRIG", 16)
    scenario = Scenario(links, 5000, seed_of(15), orbit_len=100, latency=20, late_margin=4, max_delay=3)
    enable_cycle = scenario.bc0_cycle + 20
    start = scenario.trigger_start(enable_cycle)
    stall_start = start + 20
    stall_end = stall_start + 10 * (scenario.orbit_len - scenario.latency + 12)
    for index in range(max_trig + 2):
        xing = scenario.xing_at(stall_start) - scenario.latency - index % 3
        scenario.accept(stall_start + index, xing, PHYS)
    # one taken just after the stall, well inside the limit
    scenario.accept(stall_end + 200, scenario.xing_at(stall_end + 200) - scenario.latency, SPY)
    scenario.backpressure(ready_probability=0.9, phys_stalls=[(stall_start, stall_end)])
    scenario.build(hits_until_cycle=4000)
    env = await configured(dut, "accept_after_long_backpressure_expires", scenario, enable_cycle)
    await env.wait_fragments()
    await env.disable_and_drain()

    # the count of strobes with cmd_tready low runs on while the block is disabled
    held = env.cycle + 10
    env.add_commands([(held, command_word(0x5A5A, scenario.bcid(scenario.xing_at(held) - 2), PHYS))])
    await env.wait_until_cycle(held + 10 * (scenario.orbit_len - scenario.latency + 8))
    await env.enable()
    await env.wait_cycles(300)
    later = env.cycle
    env.add_commands([(later, command_word(0x5A5B, scenario.bcid(scenario.xing_at(later) - scenario.latency),
                                           SPY))])
    await env.finish()
    taken = [word for _, word in env.epoch.transfers]
    if len(taken) < max_trig + 4:
        env.problems.append(f"only {len(taken)} commands were taken")
    env.raise_problems()


@cocotb.test()
async def test_lock_refused_while_header_bits_are_ambiguous(dut):
    """ORBIT_LEN 260: a link resynced at the orbit end cannot lock on bcids 0 to 3, whose low bits also match 4 crossings back."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 4600, seed_of(16), orbit_len=260, latency=40, max_delay=6)
    enable_cycle = scenario.bc0_cycle + 20
    wrap_xing = scenario.timeline.first_bc0_xing(after=13)
    delays = [plan.delay for plan in scenario.plans]
    link = delays.index(min(delays))
    plan = scenario.plans[link]
    resync_xing = wrap_xing - 2
    plan.hit_counts[resync_xing - 1] = 0
    plan.hit_counts[resync_xing] = 1
    plan.hit_counts[resync_xing + 1] = 0
    plan.headers_skipped.add(resync_xing + 1)
    resync_cycle = scenario.cycle_of(resync_xing + plan.delay) + 1 + plan.phase + 3
    for offset in (-2, 0, 2, 4, 6, 8):
        xing = wrap_xing + offset
        scenario.accept(scenario.cycle_of(xing + scenario.latency) + 3, xing, SPY if offset % 4 else PHYS)
    scenario.poisson(scenario.trigger_start(enable_cycle), 3800, mean_spacing=400)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=4000)
    env = await configured(dut, "lock_refused_while_header_bits_are_ambiguous", scenario, enable_cycle)
    await env.wait_until_cycle(resync_cycle)
    await env.write("RESYNC", 1 << link, expect=OKAY)
    await env.wait_until_cycle(scenario.cycle_of(wrap_xing + plan.delay + 2) + 1 + plan.phase)
    locked = await env.read("LOCKED")
    if locked >> link & 1:
        env.problems.append(f"link {link} is locked on a header with ambiguous low bits (bcid 1 of an orbit of 260)")
    await env.wait_until_cycle(scenario.cycle_of(wrap_xing + plan.delay + 6))
    locked = await env.read("LOCKED")
    if not locked >> link & 1:
        env.problems.append(f"link {link} has not locked on bcid 4 or 5")
    await env.finish(expect_lossless=[other for other in range(links) if other != link])


@cocotb.test()
async def test_register_map_rules(dut):
    """Reset values, read back, refused writes (strobes, read-only, unmapped, out of range) and the enable checks."""
    links = len(dut.link_valid)
    max_trig = knob("AKT_MAX_TRIG", 16)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    scenario = Scenario(links, 3000, seed_of(14), orbit_len=300, latency=40, bc0_xing=40)
    scenario.build(hits_until_cycle=0)
    env = TopEnv(dut, "register_map_rules", seed=seed_of(14))
    env.budget = scenario.cycles
    await env.start(scenario)

    resets = {"ID": BLOCK_ID, "BUILD": links | (max_trig << 8) | (ring_depth << 16), "CTRL": 0, "RESYNC": 0,
              "STATUS": STATUS_IDLE, "LOCKED": 0, "ORBIT_LEN": 3564, "LATENCY": 400, "WINDOW": 0x103,
              "LATE_MARGIN": 16, "SPY_WEIGHT": 2, "POLICE_RATE": 256, "POLICE_BURST": 64,
              "TRIG_BUSY_LEVEL": max_trig, "BUF_BUSY_LEVEL": 1536 * links, "IN_FLIGHT": 0, "USED_CELLS": 0,
              "ECC_INJECT": 0, "ECC_CAPTURE": 0}
    for name, value in resets.items():
        seen = await env.read(name)
        if seen != value:
            env.problems.append(f"{name} reads {seen:#x} after reset, the specification gives {value:#x}")
    for link in (0, links - 1):
        for base, value in ((0x080, 1024), (0x0C0, 4096)):
            seen = await env.read(base + 4 * link)
            if seen != value:
                env.problems.append(f"register {base + 4 * link:#05x} reads {seen} after reset, expected {value}")
    for address in (0x06C, 0x100, 0x118, 0x11C, 0x200 + 32 * (links - 1) + 24, 0x400, 0x40C + 32 * (links - 1),
                    0x410, 0x410 + 32 * (links - 1), 0x600, 0x608 + 32 * (links - 1)):
        seen = await env.read(address)
        if seen:
            env.problems.append(f"counter {address:#05x} reads {seen} after reset")

    unmapped = [0x03C, 0x070, 0x07C, 0x120, 0x41C, 0x60C, 0x61C + 32 * (links - 1)]
    if links < 16:
        # at 16 links the bank blocks end where the cluster counters begin,
        # and the cluster counters where the monitor counters begin
        unmapped += [0x400 + 32 * links, 0x600 + 32 * links]
    for address in unmapped:
        seen = await env.read(address, expect_resp=SLVERR)
        if seen:
            env.problems.append(f"unmapped {address:#05x} read returned {seen:#x} with SLVERR")
        await env.write(address, 5, expect=SLVERR)
    for name in ("ID", "STATUS", "NOW", "ENABLE_XING", "IN_FLIGHT"):
        await env.write(name, 1, expect=SLVERR)
    await env.write(0x100, 1, expect=SLVERR)
    await env.write("SPY_WEIGHT", 4, strb_bytes=2, expect=SLVERR)
    refused = (("SPY_WEIGHT", 17), ("POLICE_RATE", 257), ("POLICE_BURST", 0), ("TRIG_BUSY_LEVEL", max_trig + 1),
               ("BUF_BUSY_LEVEL", 2048 * links + 1), ("WINDOW", 0x100), ("ORBIT_LEN", 0), ("LATENCY", 0),
               ("LATE_MARGIN", 25), (0x080, 32769), (0x0C0 + 4 * (links - 1), 40000))
    for name, value in refused:
        await env.write(name, value, expect=SLVERR)
    for name, value in resets.items():
        if name in ("SPY_WEIGHT", "POLICE_RATE", "POLICE_BURST", "TRIG_BUSY_LEVEL", "BUF_BUSY_LEVEL", "WINDOW",
                    "ORBIT_LEN", "LATENCY", "LATE_MARGIN"):
            seen = await env.read(name)
            if seen != value:
                env.problems.append(f"{name} reads {seen:#x} after refused writes, expected {value:#x}")

    accepted = (("SPY_WEIGHT", 16), ("POLICE_RATE", 200), ("POLICE_BURST", 4095), ("TRIG_BUSY_LEVEL", 0),
                ("BUF_BUSY_LEVEL", 2048 * links), ("POLICE_RATE", 256), ("TRIG_BUSY_LEVEL", max_trig))
    for name, value in accepted:
        await env.write(name, value, expect=OKAY)
        seen = await env.read(name)
        if seen != value:
            env.problems.append(f"{name} reads {seen} after a write of {value}")

    # the low two address bits are ignored (a read of the upper bytes puts the unaligned address on
    # araddr), and a bit outside a register's fields is refused
    for name, value in (("WINDOW", 0x103), ("BUF_BUSY_LEVEL", 2048 * links)):
        for offset in (1, 2, 3):
            seen = await env.read_bytes(ADDR[name] + offset, 4 - offset)
            if seen != value >> (8 * offset):
                env.problems.append(f"a read at {ADDR[name] + offset:#05x} gave bytes {seen:#x}, {name} holds "
                                    f"{value:#x}")
    outside = [("WINDOW", 0x113), ("WINDOW", 0x1103), ("CTRL", 0x4), ("SPY_WEIGHT", 1 << 31)]
    if links < 32:
        outside.append(("RESYNC", 1 << links))
        outside.append((0x06C, 1 << links))
    for name, value in outside:
        await env.write(name, value, expect=SLVERR)
    seen = await env.read("WINDOW")
    if seen != 0x103:
        env.problems.append(f"WINDOW reads {seen:#x} after refused writes")
    seen = await env.read(0x200 + 28, expect_resp=SLVERR)
    if seen:
        env.problems.append(f"unmapped link counter 7 read returned {seen:#x} with SLVERR")

    # each inconsistent set is refused at enable and leaves the block idle
    retention_limit = ring_depth - 8
    inconsistent = (
        (("WINDOW", 0x303),),
        (("LATENCY", 2), ("WINDOW", 0x003)),
        (("LATENCY", retention_limit - 3 - 16 + 1),),
        (("ORBIT_LEN", 59),),
        ((0x080, 2048 * links), (0x084, 1)),
    )
    for writes in inconsistent:
        await env.configure(300, 40, 3, 1, 16, extra=((0x080, 1024), (0x084, 1024)))
        for name, value in writes:
            await env.write(name, value, expect=OKAY)
        await env.write("CTRL", 1, expect=SLVERR)
        status = await env.read("STATUS")
        if status & STATUS_IDLE == 0 or await env.read("CTRL"):
            env.problems.append(f"enable after {writes} left STATUS {status:#x}")
    await env.configure(300, 40, 3, 1, 16, extra=((0x080, 1024), (0x084, 1024)))
    await env.write("CTRL", 0, expect=OKAY)
    await env.enable()
    for name, value in (("LATENCY", 41), ("WINDOW", 0x103), ("LATE_MARGIN", 10), ("ORBIT_LEN", 300), (0x080, 1)):
        await env.write(name, value, expect=SLVERR)
    await env.write("CTRL", 1, expect=OKAY)
    if not await env.read("CTRL") & 1:
        env.problems.append("CTRL.ENABLE reads 0 while enabled")

    # a counter read shows the command transfers up to three cycles before it samples the counter,
    # and a refused write clears nothing
    env.add_commands([(env.cycle, command_word(0x77, 5, PHYS, opcode=3))])
    await env.wait_for(lambda: env.epoch.transfers, "the unknown command", poll=1)
    await env.wait_until_cycle(env.epoch.transfers[-1][0] + 3)
    unknown = global_counter_addr("CMD_UNKNOWN")
    seen = await env.read(unknown)
    if seen != 1:
        env.problems.append(f"CMD_UNKNOWN reads {seen} three cycles after an unknown command")
    await env.write("CTRL", 0x7, expect=SLVERR)
    await env.write("CTRL", 0x3, strb_bytes=2, expect=SLVERR)
    seen = await env.read(unknown)
    if seen != 1:
        env.problems.append(f"CMD_UNKNOWN reads {seen} after refused writes of COUNTER_CLEAR")
    await env.write("CTRL", 0x3, expect=OKAY)
    seen = await env.read(unknown)
    if seen != 0:
        env.problems.append(f"CMD_UNKNOWN reads {seen} after COUNTER_CLEAR")
    await env.finish()


@cocotb.test()
async def test_lossless_100k_cycles_readout_time(dut):
    """100,000 cycles at 75 % load, latency 400, window 3, 8 crossings of skew and triggers at 1 MHz: no loss, and the readout time."""
    links = len(dut.link_valid)
    cycles = knob("AKT_LONG_CYCLES", 100000)
    scenario = Scenario(links, cycles + 9000, seed_of(13), orbit_len=3564, latency=400, bc0_xing=12)
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.trigger_start(enable_cycle, margin=2), enable_cycle + cycles, mean_spacing=400,
                     spy_fraction=0.25, spread=0)
    scenario.build(hits_until_cycle=enable_cycle + cycles + 600)
    env = await configured(dut, "lossless_100k_cycles_readout_time", scenario, enable_cycle)
    await env.finish(expect_lossless=True)
    readout = env.last_report["readout"]
    if readout.get("count", 0) < 100 or readout["p99.9"] >= 600:
        raise TestFailure(f"readout time p99.9 {readout.get('p99.9')} cycles over {readout.get('count')} "
                          f"fragments, the target is under 600")
