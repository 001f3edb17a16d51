"""Port stalls long enough that NOW - g passes 2^16 crossings or the lag limit, and the recovery from them."""

import cocotb

from akt_check import beats_to_words, split_fragment
from akt_env import PHYS, SPY, TestFailure
from akt_regs import command_word, split_link_word
from akt_scenario import Scenario
from akt_top_tests import configured, knob, latency_for, seed_of
from akt_traffic import Timeline

ALIAS = 1 << 16


@cocotb.test()
async def test_stall_past_16_bit_crossing_counts(dut):
    """The physics port stalls for 65,600 crossings with a trigger's window pinned, so that NOW - g passes 2^16. The
    strobe comes every five cycles and the links send headers alone during the stall, which keeps the run near
    600,000 cycles. g must hold and busy stay high across the 2^16 point, then the collector must free every crossing
    held back and come back to its retention, and accepts after that get every hit of their windows."""
    links = len(dut.link_valid)
    period = 5
    stall_xings = knob("AKT_STALL_XINGS", ALIAS + 64)
    recovery_cycles = knob("AKT_RECOVERY_CYCLES", 400000)
    stall_start = 2000
    stall_end = stall_start + period * stall_xings
    cycles = stall_end + recovery_cycles + 8000
    scenario = Scenario(links, cycles, seed_of(18), orbit_len=4000, latency=40, period=period, mean_hits=0.0,
                        gap_probability=0.0)
    enable_cycle = scenario.bc0_cycle + 20
    stall_first = scenario.xing_at(stall_start)
    stall_last = scenario.xing_at(stall_end)
    for plan in scenario.plans:
        for xing in range(1, scenario.xing_at(cycles) + 2):
            if not stall_first - 20 <= xing <= stall_last + 20:
                plan.hit_counts[xing] = 1
    held_xing = scenario.xing_at(stall_start + 10) - scenario.latency
    held_first = held_xing - scenario.offset
    scenario.poisson(scenario.trigger_start(enable_cycle), stall_start - 200, mean_spacing=300, spy_fraction=0.5)
    scenario.accept(stall_start + 10, held_xing, PHYS)
    scenario.backpressure(ready_probability=0.9, phys_stalls=[(stall_start, stall_end)])
    scenario.build()
    env = await configured(dut, "stall_past_16_bit_crossing_counts", scenario, enable_cycle)
    retention = scenario.retention

    # across NOW - g = 2^16 the pin must still hold g, and busy must say so
    alias_cycle = scenario.cycle_of(held_first + ALIAS)
    await env.wait_until_cycle(alias_cycle - 40 * period)
    env.watch_busy = True
    busy_from = len(env.epoch.busy_cycles)
    await env.wait_until_cycle(alias_cycle + (retention + 40) * period)
    env.watch_busy = False
    low = [cycle for cycle, value in env.epoch.busy_cycles[busy_from:] if not value]
    if low:
        env.problems.append(f"busy low in {len(low)} cycles around NOW - g = 2^16, first {low[0]}")
    collect = await env.read("COLLECT")
    now = await env.read("NOW")
    if collect != held_first or (now - collect) & 0xFFFFFFFF <= ALIAS:
        env.problems.append(f"COLLECT {collect} and NOW {now} past the 2^16 point, the pin holds {held_first}")

    # after the stall the collector must come back to its retention
    await env.wait_until_cycle(stall_end)
    recovered = None
    while env.cycle < stall_end + recovery_cycles:
        await env.wait_cycles(2000)
        collect = await env.read("COLLECT")
        now = await env.read("NOW")
        if (now - collect) & 0xFFFFFFFF <= retention + 8:
            recovered = env.cycle
            break
    if recovered is None:
        env.problems.append(f"COLLECT {collect} still {(now - collect) & 0xFFFFFFFF} crossings behind NOW "
                            f"{recovery_cycles} cycles after the stall")
        await env.finish()
        return
    env.log.info("collector back at its retention %d cycles after the stall", recovered - stall_end)

    # accepts once the queues have caught up, each for the crossing LATENCY back
    start = recovered + 1000
    accepts = []
    for index in range(12):
        cycle = start + 300 * index
        xing = scenario.xing_at(cycle) - scenario.latency
        word = command_word(scenario.next_id, scenario.bcid(xing), SPY if index % 2 else PHYS)
        scenario.next_id += 1
        accepts.append(word & 0xFFFFFFFF)
        env.add_commands([(cycle, word)])
    await env.wait_until_cycle(start + 300 * 12 + 1000)
    await env.finish(final=False)

    whole = 0
    for cls in (PHYS, SPY):
        for (beats, _), fragment in zip(env.epoch.frames[cls], env.last_expect.fragments[cls]):
            trigger = fragment.trigger
            if trigger.trigger_id not in accepts:
                continue
            _, parts, _ = split_fragment(beats_to_words(beats)[0], links)
            if trigger.expired or not parts:
                env.problems.append(f"{trigger.describe()}: expired or malformed after the recovery")
                continue
            for link, ((word, hits), expectation) in enumerate(zip(parts, fragment.links)):
                fields = split_link_word(word)
                if fields["flags"] or expectation.sent is None or hits != expectation.sent:
                    env.problems.append(f"{trigger.describe()}: link {link} word {word:#010x} with "
                                        f"{len(hits)} hits after the recovery")
            whole += 1
    if whole != len(accepts):
        env.problems.append(f"{whole} of {len(accepts)} accepts after the recovery checked")
    env.raise_problems()


@cocotb.test()
async def test_crossings_past_two_to_the_16(dut):
    """No stall: NOW simply runs past crossing 65,536, with a strobe every five cycles and the links sending headers
    alone until a little before it. Accepts on both sides of 65,536 must get every hit of their windows with no
    flag."""
    links = len(dut.link_valid)
    period = 5
    cycles = period * (ALIAS + 1400) + 4000
    scenario = Scenario(links, cycles, seed_of(19), orbit_len=4000, latency=40, period=period, mean_hits=0.0,
                        gap_probability=0.0)
    enable_cycle = scenario.bc0_cycle + 20
    quiet_until = ALIAS - 600
    for plan in scenario.plans:
        for xing in range(1, scenario.xing_at(cycles) + 2):
            if xing < 200 or xing > quiet_until:
                plan.hit_counts[xing] = 1
    for xing in (ALIAS - 300, ALIAS - 2, ALIAS, ALIAS + 1, ALIAS + 300, ALIAS + 900):
        scenario.accept(scenario.cycle_of(xing + scenario.latency) + 2, xing, PHYS if xing % 2 else SPY)
    scenario.backpressure(ready_probability=0.9)
    scenario.build()
    env = await configured(dut, "crossings_past_two_to_the_16", scenario, enable_cycle)
    await env.wait_until_cycle(scenario.cycle_of(ALIAS + 900 + scenario.latency) + 1000)
    await env.finish(expect_lossless=True)


@cocotb.test()
async def test_accepts_past_the_lag_limit_expire(dut):
    """The physics port stalls with a trigger's window pinned until the lag of NOW over g has passed
    2^(w-1) - 16 crossings, w being the build's crossing width (AKT_XING_W). Accepts of both classes at the limit
    and past it must come back expired, g must stay on the pinned window throughout, and after the stall that
    window's fragment must carry every hit. At 16-bit crossings this takes about 100,000 cycles with a strobe
    every three cycles, which is as close as the links' words allow."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    width = knob("AKT_XING_W", 32)
    if width > 20:
        raise TestFailure(f"a stall to the lag limit of {width}-bit crossings cannot be simulated")
    limit = (1 << (width - 1)) - 16
    period = knob("AKT_LAG_PERIOD", 3)
    latency = latency_for(ring_depth)
    stall_start = 2000
    timeline = Timeline(300, period=period)
    held_xing = timeline.now_at(stall_start + 10) - latency
    held_first = held_xing - 1
    stall_end = timeline.strobe_cycle(held_first + limit + 80)
    scenario = Scenario(links, stall_end + 6000, seed_of(26), orbit_len=300, latency=latency, period=period,
                        mean_hits=0.0, gap_probability=0.0)

    # one hit every sixth crossing before the stall keeps the links within their word rate, and the pinned
    # window gets a hit on each of its crossings
    window = range(held_first, held_first + scenario.window)
    for plan in scenario.plans:
        for xing in range(1, held_first - 20):
            if xing % 6 == 0:
                plan.hit_counts[xing] = 1
        for xing in window:
            plan.hit_counts[xing] = 1
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.trigger_start(enable_cycle), stall_start - 700, mean_spacing=200, spy_fraction=0.5)
    held_id = scenario.next_id
    scenario.accept(stall_start + 10, held_xing, PHYS)

    # accepts in the middle of the crossing at which NOW - g reaches each lag
    late_ids = []
    for lag, trigger_class in ((limit, SPY), (limit + 1, SPY), (limit + 20, PHYS), (limit + 40, SPY)):
        now = held_first + lag
        late_ids.append(scenario.next_id)
        scenario.accept(scenario.cycle_of(now) + 2, now - latency, trigger_class)
    scenario.backpressure(ready_probability=0.9, phys_stalls=[(stall_start, stall_end)])
    scenario.build()
    env = await configured(dut, "accepts_past_the_lag_limit_expire", scenario, enable_cycle,
                           model_options={"xing_width": width})

    # g stays on the pinned window past the limit
    await env.wait_until_cycle(scenario.cycle_of(held_first + limit + 60))
    collect = await env.read("COLLECT")
    now = await env.read("NOW")
    if collect != held_first or now - collect < limit:
        env.problems.append(f"COLLECT {collect} and NOW {now} past the lag limit, the pin holds {held_first}")
    await env.wait_until_cycle(stall_end)
    await env.finish(final=False)

    seen = set()
    for cls in (PHYS, SPY):
        for (beats, _), fragment in zip(env.epoch.frames[cls], env.last_expect.fragments[cls]):
            trigger = fragment.trigger
            seen.add(trigger.trigger_id)
            _, parts, _ = split_fragment(beats_to_words(beats)[0], links)
            if trigger.trigger_id in late_ids:
                # the model must see the limit, and the block must answer with an expired fragment
                if not fragment.must_expire or not any("lag" in note for note in trigger.notes):
                    env.problems.append(f"{trigger.describe()}: the model does not expire it at the lag limit "
                                        f"({', '.join(trigger.notes)})")
                if parts is None or parts:
                    env.problems.append(f"{trigger.describe()}: not an expired fragment")
            elif trigger.trigger_id == held_id:
                if trigger.expired or fragment.may_expire or not parts:
                    env.problems.append(f"{trigger.describe()}: the pinned window is expired or malformed")
                    continue
                for link, ((word, hits), expectation) in enumerate(zip(parts, fragment.links)):
                    fields = split_link_word(word)
                    if fields["flags"] or expectation.sent is None or hits != expectation.sent or not hits:
                        env.problems.append(f"{trigger.describe()}: link {link} word {word:#010x} with "
                                            f"{len(hits)} hits after the stall")
    missing = [f"{value:#x}" for value in [held_id] + late_ids if value not in seen]
    if missing:
        env.problems.append(f"no fragment checked for ids {', '.join(missing)}")
    env.raise_problems()
