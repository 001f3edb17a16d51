"""Top-level tests of the policer, the buffer quota, busy and a stalled spy port."""

import cocotb

from akt_env import PHYS, SPY
from akt_regs import LINK_CAP_BASE, LINK_RESERVE_BASE, link_counter_addr
from akt_scenario import Scenario
from akt_top_tests import configured, knob, latency_for, seed_of


def burst_pattern(scenario, first_xing, last_xing, pattern, links=None):
    """Give each link a repeating hit-count pattern, shifted by its link number."""
    for plan in scenario.plans if links is None else [scenario.plans[link] for link in links]:
        for xing in range(first_xing, last_xing + 1):
            plan.hit_counts[xing] = pattern[(xing + 3 * plan.link) % len(pattern)]


def exact_share(expect, links):
    """Fraction of the link parts of unexpired fragments that the model predicts exactly."""
    total = exact = 0
    for fragment in expect.fragments[PHYS] + expect.fragments[SPY]:
        for part in fragment.links:
            if part.link in links:
                total += 1
                exact += part.exact
    return exact / total if total else 0.0


def flagged_parts(env, frames, link, flag_mask):
    """Link parts of delivered fragments that carry one of the flags."""
    from akt_check import beats_to_words, split_fragment
    count = 0
    for cls in (PHYS, SPY):
        for beats, _ in frames[cls]:
            words, _ = beats_to_words(beats)
            _, parts, _ = split_fragment(words, env.num_links)
            if parts and (parts[link][0] >> 24) & flag_mask:
                count += 1
    return count


@cocotb.test()
async def test_policer_drops_counted_and_flagged(dut):
    """POLICE_RATE 32 and POLICE_BURST 4 against bursts of ten hits: drops counted, lists truncated and flagged, prefix
    rule across each window."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 4600, seed_of(31), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    start = scenario.xing_at(enable_cycle) + 2
    last = scenario.xing_at(3800)
    burst_pattern(scenario, start, last, (10, 1, 1, 0, 0, 0, 0))
    scenario.poisson(scenario.trigger_start(enable_cycle), 3400, mean_spacing=250)
    # windows that start on a burst, so that a truncated first list is followed by stored ones
    for xing in range(start + 60, last - 60, 40):
        burst = xing - (xing + 3 * 2) % 7
        scenario.accept(scenario.cycle_of(burst + 1 + scenario.latency) + 2, burst + 1, PHYS)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=3800)
    env = await configured(dut, "policer_drops_counted_and_flagged", scenario, enable_cycle,
                           extra=(("POLICE_RATE", 32), ("POLICE_BURST", 4)))
    await env.finish(final=False)
    counters = env.last_counters
    drops = sum(values["POLICE_DROPS"] for values in counters[1])
    if drops < 100:
        env.problems.append(f"only {drops} policer drops; the test needs the bucket to run dry")
    truncated = sum(flagged_parts(env, env.epoch.frames, link, 0x1) for link in range(links))
    if truncated < 20:
        env.problems.append(f"only {truncated} truncated link parts in the fragments")
    share = exact_share(env.last_expect, set(range(links)))
    env.log.info("policer: %d drops, %d truncated parts, %.0f %% of parts exact in the model", drops, truncated,
                 100 * share)
    env.raise_problems()


@cocotb.test()
async def test_quota_drops_counted_and_flagged(dut):
    """LINK_RESERVE and LINK_CAP of three links below their load: drops counted as quota drops, flagged, prefix rule;
    the others lose nothing."""
    links = len(dut.link_valid)
    # retention 56 keeps three same-bank crossings of a link and frees the fourth, well clear of the edges
    scenario = Scenario(links, 4600, seed_of(32), orbit_len=300, latency=37, max_delay=1)
    enable_cycle = scenario.bc0_cycle + 20
    quota_links = {2 % links: (0, 4), 9 % links: (2, 5), 13 % links: (3, 3)}
    for link in quota_links:
        scenario.plans[link].gap_probability = 0.0
    # early accepts, so that no pin holds a crossing past its retention
    scenario.poisson(scenario.trigger_start(enable_cycle), 3800, mean_spacing=150, lead=3)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=4000)
    extra = []
    for link, (reserve, cap) in quota_links.items():
        extra += [(LINK_RESERVE_BASE + 4 * link, reserve * links), (LINK_CAP_BASE + 4 * link, cap * links)]
    env = await configured(dut, "quota_drops_counted_and_flagged", scenario, enable_cycle, extra=extra,
                           model_options={"arrival_xings": 4})
    await env.finish(expect_lossless=[link for link in range(links) if link not in quota_links], final=False)
    counters = env.last_counters
    for link in quota_links:
        drops = counters[1][link]["QUOTA_DROPS"]
        if drops < 50:
            env.problems.append(f"link {link}: only {drops} quota drops")
    truncated = sum(flagged_parts(env, env.epoch.frames, link, 0x1) for link in quota_links)
    share = exact_share(env.last_expect, set(quota_links))
    env.log.info("quota: %s drops, %d truncated parts, %.0f %% of quota-link parts exact in the model",
                 [counters[1][link]["QUOTA_DROPS"] for link in quota_links], truncated, 100 * share)
    if truncated < 20:
        env.problems.append(f"only {truncated} truncated link parts of the quota links")
    if share < 0.5:
        env.problems.append(f"the model is exact for only {100 * share:.0f} % of the quota links' parts")
    env.raise_problems()


@cocotb.test()
async def test_busy_from_buffer_level(dut):
    """BUF_BUSY_LEVEL between the cells held at light and at heavy load: busy follows USED_CELLS, which stays within
    the model's bounds."""
    links = len(dut.link_valid)
    latency = 60
    scenario = Scenario(links, 5600, seed_of(33), orbit_len=600, latency=latency, max_delay=4)
    enable_cycle = scenario.bc0_cycle + 20
    first = scenario.xing_at(enable_cycle)
    heavy = (first + 110, first + 250)
    for plan in scenario.plans:
        plan.gap_probability = 0.0
        for xing in range(first, scenario.xing_at(5000)):
            plan.hit_counts[xing] = 3 if heavy[0] <= xing < heavy[1] else (1 if xing % 2 else 0)
    retention = scenario.retention
    light_cells = links * retention // 2
    heavy_cells = 3 * links * retention
    level = (light_cells + heavy_cells) // 2
    scenario.poisson(scenario.trigger_start(enable_cycle), 4400, mean_spacing=600, lead=6)
    scenario.backpressure(ready_probability=1.0)
    scenario.build(hits_until_cycle=4600)
    env = await configured(dut, "busy_from_buffer_level", scenario, enable_cycle,
                           extra=(("BUF_BUSY_LEVEL", level),), model_options={"arrival_xings": 8})
    env.watch_busy = True
    reads = []
    while env.cycle < 4600:
        start = env.cycle
        value = await env.read("USED_CELLS")
        reads.append((start, env.cycle, value))
        await env.wait_cycles(40)
    env.watch_busy = False
    await env.finish(expect_lossless=True, final=False)

    # busy must agree with USED_CELLS away from the level, and USED_CELLS with the model
    busy = dict(env.epoch.busy_cycles)
    model = env.last_model
    high = low = 0
    for start, end, value in reads:
        near = [busy.get(cycle) for cycle in range(start - 4, end + 6)]
        if value >= level + 64:
            high += 1
            if not all(near[6:]):
                env.problems.append(f"busy low around cycle {start} with USED_CELLS {value}, level {level}")
        elif value < level - 64:
            low += 1
            if any(near[6:]):
                env.problems.append(f"busy high around cycle {start} with USED_CELLS {value}, level {level}")
        bound_low, bound_high = model.used_cell_bounds(start, end, arrival_cycles=80)
        if not bound_low <= value <= bound_high:
            env.problems.append(f"USED_CELLS read {value} in cycles {start} to {end}, the model gives "
                                f"{bound_low}..{bound_high}")
    if high < 5 or low < 5:
        env.problems.append(f"USED_CELLS was above the level in {high} reads and below it in {low}")
    env.raise_problems()


@cocotb.test()
async def test_spy_stall_alone(dut):
    """The spy port stalls past RING_DEPTH - retention crossings with one spy trigger held: busy rises before the first
    drop, every drop is flagged, and physics runs on until storage stops."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    latency = latency_for(ring_depth)
    stall_start = 1400
    stall_xings = ring_depth + 60
    stall_end = stall_start + 10 * stall_xings
    cycles = stall_end + 3000
    scenario = Scenario(links, cycles, seed_of(34), orbit_len=4000, latency=latency)
    enable_cycle = scenario.bc0_cycle + 20
    held_xing = scenario.xing_at(stall_start + 10) - scenario.latency
    scenario.poisson(scenario.trigger_start(enable_cycle), stall_start - 200, mean_spacing=300, spy_fraction=0.3)
    scenario.accept(stall_start + 10, held_xing, SPY)
    scenario.poisson(stall_start + 20, stall_end + 800, mean_spacing=120, spy_fraction=0.0)
    scenario.backpressure(ready_probability=0.9, spy_stalls=[(stall_start, stall_end)])
    scenario.build(hits_until_cycle=stall_end + 1000)
    env = await configured(dut, "spy_stall_alone", scenario, enable_cycle)
    env.watch_busy = True
    busy_start = len(env.epoch.busy_cycles)

    # poll the drop counters until the stall ends
    polls = []
    await env.wait_until_cycle(stall_start)
    while env.cycle < stall_end - 40:
        start = env.cycle
        total = 0
        for link in range(links):
            for name in ("OVERFLOW_DROPS", "QUOTA_DROPS"):
                total += await env.read(link_counter_addr(link, name))
        polls.append((start, env.cycle, total))
        await env.wait_cycles(20)
    env.watch_busy = False
    samples = env.epoch.busy_cycles[busy_start:]
    first_busy = next((cycle for cycle, value in samples if value), None)
    last_clean = max((start for start, _, total in polls if total == 0), default=None)
    first_dirty = min((start for start, _, total in polls if total), default=None)
    env.log.info("spy stall: busy from cycle %s, last poll without drops at %s, first with drops at %s",
                 first_busy, last_clean, first_dirty)
    if first_busy is None:
        env.problems.append("busy never rose while the spy port was stalled")
    elif first_dirty is None:
        env.problems.append("no drop during the stall, so storage never stopped")
    elif last_clean is None or first_busy > last_clean - 2:
        env.problems.append(f"busy rose in cycle {first_busy}, and the last poll that saw no drop began in "
                            f"cycle {last_clean}")

    await env.finish(final=False)
    # physics fragments whose windows lie below where storage stops leave during the stall
    expect = env.last_expect
    spy_held = [trigger for trigger in expect.triggers
                if trigger.trigger_class == SPY and not trigger.expired
                and (trigger.end_cycle is None or trigger.end_cycle > stall_start)]
    if not spy_held:
        env.problems.append("no spy fragment was held by the stall")
    else:
        stop_xing = min(trigger.first for trigger in spy_held) + ring_depth - 3
        late = [trigger for trigger in expect.triggers
                if trigger.trigger_class == PHYS and not trigger.expired and trigger.last is not None
                and trigger.cycle > stall_start and trigger.last <= stop_xing
                and trigger.cycle < stall_end - 400
                and (trigger.end_cycle is None or trigger.end_cycle > stall_end)]
        if late:
            env.problems.append(f"{len(late)} physics fragments below the storage stop waited for the spy port, "
                                f"first {late[0].describe()}")
        flowing = sum(1 for trigger in expect.triggers if trigger.trigger_class == PHYS and trigger.end_cycle
                      and stall_start < trigger.end_cycle < stall_end)
        if flowing < 5:
            env.problems.append(f"only {flowing} physics fragments left during the stall")
    env.raise_problems()
