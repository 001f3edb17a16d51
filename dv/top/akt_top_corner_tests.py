"""Top-level corner tests: the last enabled cycle, the drain's end, short orbits and a stalled trigger's pin."""

import cocotb

from akt_check import beats_to_words, split_fragment
from akt_env import OKAY, PHYS, SPY, STATUS_IDLE
from akt_regs import ADDR, STATUS_BUSY, link_counter_addr
from akt_scenario import Scenario
from akt_top_tests import configured, knob, latency_for, seed_of


async def wait_idle(env):
    while not (await env.read("STATUS")) & STATUS_IDLE:
        await env.wait_cycles(32)


async def link_counters(env, links):
    return [[await env.read(link_counter_addr(link, name)) for name in ("HITS_STORED", "QUOTA_DROPS", "POLICE_DROPS",
                                                                        "OVERFLOW_DROPS", "LATE_HITS", "ERRORS",
                                                                        "UNLOCKED_DROPS")]
            for link in range(links)]


@cocotb.test()
async def test_accept_in_the_last_cycle_before_a_disable(dut):
    """Accepts offered back to back across a disable: the one in cycle B - 1 is taken and gets its fragment, the one
    in cycle B is not."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 5000, seed_of(41), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    disable_cycle = 2400
    reenable_cycle = 3400
    scenario.poisson(scenario.trigger_start(enable_cycle), disable_cycle - 300, mean_spacing=300)

    # one accept ready in every cycle from a few before the write until well after B
    for cycle in range(disable_cycle - 3, disable_cycle + 14):
        xing = scenario.xing_at(cycle) - scenario.latency - (cycle - disable_cycle) % 3
        scenario.accept(cycle, xing, SPY if cycle % 2 else PHYS)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=4000)
    env = await configured(dut, "accept_in_the_last_cycle_before_a_disable", scenario, enable_cycle)

    env.watch_ready = True
    await env.wait_until_cycle(disable_cycle)
    await env.write("CTRL", 0, expect=OKAY)
    await env.wait_cycles(4)
    env.watch_ready = False
    b_cycle = [write[4] for write in env.epoch.record.writes if write[1] == ADDR["CTRL"] and write[2] == 0][-1]
    taken = [cycle for cycle, word in env.epoch.transfers if cycle >= disable_cycle - 3]
    ready = dict(env.epoch.ready_cycles)
    if b_cycle - 1 not in taken:
        env.problems.append(f"no accept taken in cycle B - 1 = {b_cycle - 1} (B {b_cycle}, taken {taken}, "
                            f"cmd_tready {ready.get(b_cycle - 1)})")
    late = [cycle for cycle in taken if cycle >= b_cycle]
    if late:
        env.problems.append(f"accepts taken in cycles {late}, at or after B {b_cycle}")
    waiting = env.commands[0][0] if env.commands else None
    if waiting is None or waiting > b_cycle:
        env.problems.append(f"no accept was offered in cycle B {b_cycle} (next one from cycle {waiting})")

    # The accepts refused from B on stay offered, because a source must hold tvalid, and
    # are taken after the next enable, expired.
    await env.wait_fragments(all_commands=False)
    await wait_idle(env)
    await env.enable(at_cycle=reenable_cycle)
    await env.finish(final=False)
    last = [trigger for trigger in env.last_expect.triggers if trigger.cycle == b_cycle - 1]
    if not last:
        env.problems.append(f"the model has no trigger taken in cycle {b_cycle - 1}")
    elif last[0].expired:
        env.problems.append(f"the model expires the accept of cycle B - 1, {last[0].describe()}, so its window "
                            f"does not test the fragment")
    env.raise_problems()


@cocotb.test()
async def test_header_bits_past_a_short_orbit_are_order_errors(dut):
    """ORBIT_LEN 100: locked links send headers with low bits 100, 200 and 255; each is an order error, counted in
    ERRORS, and the link relocks on its next header."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 4600, seed_of(42), orbit_len=100, latency=20, late_margin=8, bc0_xing=12,
                        max_delay=3)
    enable_cycle = scenario.bc0_cycle + 20
    cases = []
    for index, (cycle, bits) in enumerate(((1300, 100), (1900, 200), (2500, 255))):
        link = (3 * index + 1) % links
        xing = scenario.xing_at(cycle)
        scenario.plans[link].header_bits[xing] = bits
        scenario.plans[link].hit_counts[xing] = 2
        cases.append((link, xing, bits))
        for offset in (-1, 0, 1, 3):
            scenario.accept(scenario.cycle_of(xing + offset + scenario.latency) + 3, xing + offset,
                            SPY if offset % 2 else PHYS)
    # the same bits at the wrap on a fourth link, where the successor would step into the next orbit
    wrap_xing = scenario.timeline.first_bc0_xing(after=scenario.xing_at(3000))
    wrap_link = (cases[-1][0] + 2) % links
    scenario.plans[wrap_link].header_bits[wrap_xing] = 150
    cases.append((wrap_link, wrap_xing, 150))
    scenario.poisson(scenario.trigger_start(enable_cycle), 3600, mean_spacing=300)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=3800)
    env = await configured(dut, "header_bits_past_a_short_orbit_are_order_errors", scenario, enable_cycle)

    for link, xing, bits in cases:
        plan = scenario.plans[link]
        header_cycle = scenario.cycle_of(xing + plan.delay) + 1 + plan.phase
        errors_before = await env.read(link_counter_addr(link, "ERRORS"))
        await env.wait_until_cycle(header_cycle + 6)
        locked = await env.read("LOCKED")
        errors = await env.read(link_counter_addr(link, "ERRORS"))
        if locked >> link & 1:
            env.problems.append(f"link {link} still locked after a header with low bits {bits} in cycle "
                                f"{header_cycle}")
        if errors != errors_before + 1:
            env.problems.append(f"link {link} ERRORS went from {errors_before} to {errors} on a header with "
                                f"low bits {bits}")
        await env.wait_until_cycle(scenario.cycle_of(xing + plan.delay + 3))
        locked = await env.read("LOCKED")
        if not locked >> link & 1:
            env.problems.append(f"link {link} not relocked two crossings after its order error")
    await env.finish(expect_lossless=[link for link in range(links) if link not in [case[0] for case in cases]])


@cocotb.test()
async def test_hits_queued_when_a_drain_ends_are_discarded(dut):
    """A disable while a stalled port holds the ring and the queues are full: the queued hits are counted nowhere,
    appear in no fragment, and the next enable starts clean."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    latency = latency_for(ring_depth)
    stall_start = 1400
    stall_end = stall_start + 10 * (ring_depth + 40)
    disable_cycle = stall_end - 100
    reenable_cycle = stall_end + 1200
    cycles = reenable_cycle + 2600
    scenario = Scenario(links, cycles, seed_of(43), orbit_len=4000, latency=latency)
    enable_cycle = scenario.bc0_cycle + 20
    held_xing = scenario.xing_at(stall_start + 10) - scenario.latency
    scenario.poisson(scenario.trigger_start(enable_cycle), stall_start - 200, mean_spacing=300)
    scenario.accept(stall_start + 10, held_xing, PHYS)
    scenario.poisson(scenario.trigger_start(reenable_cycle), cycles - 900, mean_spacing=200)
    scenario.backpressure(ready_probability=0.9, phys_stalls=[(stall_start, stall_end)])
    scenario.build(hits_until_cycle=cycles - 700)
    env = await configured(dut, "hits_queued_when_a_drain_ends_are_discarded", scenario, enable_cycle)

    await env.wait_until_cycle(disable_cycle)
    await env.write("CTRL", 0, expect=OKAY)
    await wait_idle(env)
    if env.cycle < stall_end:
        env.problems.append(f"the drain ended in cycle {env.cycle}, before the stalled port was released")

    # links keep sending while idle, and nothing may be counted for them or for what was discarded
    idle_counters = await link_counters(env, links)
    used = await env.read("USED_CELLS")
    if used:
        env.problems.append(f"USED_CELLS reads {used} after the drain")
    await env.wait_cycles(300)
    later = await link_counters(env, links)
    for link in range(links):
        if later[link] != idle_counters[link]:
            env.problems.append(f"link {link} counters moved while idle: {idle_counters[link]} to {later[link]}")

    # Every word sent before B is counted at most once, and some hits were counted nowhere.
    # A refused header counts as an unlocked drop, so it only hides discarded hits here.
    b_cycle = [write[4] for write in env.epoch.record.writes if write[1] == ADDR["CTRL"] and write[2] == 0][-1]
    sent = [0] * links
    headers = [0] * links
    for cycle, link, header, error, _ in env.stimulus.words:
        if cycle < b_cycle and not error:
            if header:
                headers[link] += 1
            else:
                sent[link] += 1
    accounted = [sum(values) - values[5] for values in idle_counters]
    over = [link for link in range(links) if accounted[link] > sent[link] + headers[link]]
    if over:
        env.problems.append(f"links {over} count more words than they sent before B")
    discarded = sum(sent) - sum(accounted)
    env.log.info("hits sent before B %d, counted %d, discarded %d", sum(sent), sum(accounted), discarded)
    if discarded <= 0:
        env.problems.append("no hit was left in a queue when the drain ended, so the discard was not exercised")

    await env.enable(at_cycle=reenable_cycle)
    await env.finish()


@cocotb.test()
async def test_stalled_trigger_keeps_its_crossings(dut):
    """A stalled port holds one trigger in flight past its retention: COLLECT stays at its window, and busy rises
    once g + R is before NOW."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    latency = latency_for(ring_depth)
    stall_start = 1400
    stall_end = stall_start + 10 * (ring_depth + 40)
    cycles = stall_end + 2400
    scenario = Scenario(links, cycles, seed_of(44), orbit_len=4000, latency=latency)
    enable_cycle = scenario.bc0_cycle + 20
    held_xing = scenario.xing_at(stall_start + 10) - scenario.latency
    scenario.accept(stall_start + 10, held_xing, SPY)
    scenario.backpressure(ready_probability=1.0, spy_stalls=[(stall_start, stall_end)])
    scenario.build(hits_until_cycle=cycles - 700)
    env = await configured(dut, "stalled_trigger_keeps_its_crossings", scenario, enable_cycle)

    first = held_xing - scenario.offset
    retention = scenario.retention
    await env.wait_until_cycle(stall_start + 200)
    past_collect = []
    busy_missing = []
    polls = []
    while env.cycle < stall_end - 100:
        in_flight = await env.read("IN_FLIGHT")
        collect = await env.read("COLLECT")
        now = await env.read("NOW")
        status = await env.read("STATUS")
        polls.append((env.cycle, in_flight, collect, now, int(bool(status & STATUS_BUSY))))
        if in_flight and collect > first:
            past_collect.append((env.cycle, collect, now))
        # the pin holds g; allow the few crossings the reads and the busy path take
        if in_flight and collect <= first and now > collect + retention + 4 and not status & STATUS_BUSY:
            busy_missing.append((env.cycle, collect, now))
        await env.wait_cycles(50)
    env.log.info("first crossing %d, retention %d; polls (cycle, in flight, COLLECT, NOW, busy): %s ... %s",
                 first, retention, polls[:4], polls[-2:])
    if past_collect:
        cycle, collect, now = past_collect[0]
        env.problems.append(f"COLLECT {collect} passed the held trigger's first crossing {first} in cycle {cycle} "
                            f"(NOW {now}) while its fragment was stalled")
    if busy_missing:
        cycle, collect, now = busy_missing[0]
        env.problems.append(f"STATUS.BUSY clear in cycle {cycle} with COLLECT {collect}, NOW {now} and retention "
                            f"{retention}")
    await env.finish()


async def overflow_total(env, links):
    return sum([await env.read(link_counter_addr(link, "OVERFLOW_DROPS")) for link in range(links)])


async def watch_stalled_window(env, scenario, label, first, stall_start, stall_end):
    """Poll COLLECT, NOW and the overflow drops through one port stall, then after it; return what went wrong."""
    links = env.num_links
    retention = scenario.retention
    problems = []
    base = await overflow_total(env, links)
    env.watch_busy = True
    busy_from = len(env.epoch.busy_cycles)
    await env.wait_until_cycle(stall_start + 20)
    polls = []
    while env.cycle < stall_end - 40:
        start = env.cycle
        collect = await env.read("COLLECT")
        now = await env.read("NOW")
        drops = await overflow_total(env, links) - base if len(polls) % 3 == 2 else None
        polls.append((start, collect, now, drops))
        await env.wait_cycles(30)
    env.watch_busy = False
    samples = env.epoch.busy_cycles[busy_from:]
    first_busy = next((cycle for cycle, value in samples if value), None)
    first_drop = next((start for start, _, _, drops in polls if drops), None)
    env.log.info("%s stall: window from crossing %d, retention %d, busy from cycle %s, first poll with overflow "
                 "drops at %s; polls (cycle, COLLECT, NOW, drops): %s ... %s", label, first, retention, first_busy,
                 first_drop, polls[:3], polls[-3:])

    # g stops at the window's first crossing and stays there while the port is stalled
    past = [(start, collect, now) for start, collect, now, _ in polls if collect > first]
    if past:
        problems.append(f"{label} stall: COLLECT {past[0][1]} passed the stalled trigger's first crossing {first} in "
                        f"cycle {past[0][0]} (NOW {past[0][2]})")
    held_polls = [(start, collect, now) for start, collect, now, _ in polls if now > first + retention + 4]
    short = [poll for poll in held_polls if poll[1] < first]
    if not held_polls:
        problems.append(f"{label} stall: NOW never passed the retention of crossing {first}")
    elif short:
        problems.append(f"{label} stall: COLLECT {short[0][1]} in cycle {short[0][0]}, below the stalled window's "
                        f"first crossing {first} with NOW {short[0][2]}")

    # busy first, then storage stops and the queues overflow
    if first_busy is None:
        problems.append(f"{label} stall: busy never rose")
    busy = dict(samples)
    low = [start for start, collect, now, _ in polls
           if collect <= first and now > collect + retention + 4 and not busy.get(start + 8, 1)]
    if low:
        problems.append(f"{label} stall: busy low in cycle {low[0] + 8} while the pin held g past its retention")
    if first_drop is None:
        problems.append(f"{label} stall: no overflow drop, so storage never stopped")
    elif first_busy is not None and first_busy > first_drop:
        problems.append(f"{label} stall: busy rose in cycle {first_busy}, after the poll of cycle {first_drop} had "
                        f"seen overflow drops")

    # once the port moves, collection passes the window and storage resumes
    await env.wait_until_cycle(stall_end + 300)
    collect = await env.read("COLLECT")
    if collect <= first:
        problems.append(f"{label} stall: COLLECT {collect} still at the window 300 cycles after the port moved")
    previous = [collect for _, collect, _, _ in polls]
    if any(later < earlier for earlier, later in zip(previous, previous[1:] + [collect])):
        problems.append(f"{label} stall: COLLECT moved back: {previous + [collect]}")
    await env.wait_until_cycle(stall_end + 1000)
    settled = await overflow_total(env, links)
    await env.wait_cycles(300)
    if await overflow_total(env, links) != settled:
        problems.append(f"{label} stall: overflow drops still rising 1000 cycles after the port moved")
    return problems


@cocotb.test()
async def test_stalled_port_narrow_trigger_keeps_its_window(dut):
    """A trigger whose window has hits on links 0 and 1 only, so that its lists come first and its fragment is short,
    is held by a stall of its port (physics, then spy) for RING_DEPTH + 60 crossings: busy rises, storage stops,
    COLLECT stays at the window's first crossing until the last beat leaves, and then collection and storage
    resume."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    latency = 10
    stall_cycles = 10 * (ring_depth + 60)
    stalls = {PHYS: 1400}
    stalls[SPY] = stalls[PHYS] + stall_cycles + 1700
    cycles = stalls[SPY] + stall_cycles + 2200
    scenario = Scenario(links, cycles, seed_of(45), orbit_len=4000, latency=latency)
    enable_cycle = scenario.bc0_cycle + 20
    narrow_links = [0, 1]
    held = {}
    for cls in (PHYS, SPY):
        start = stalls[cls]
        t = scenario.xing_at(start + 10) - latency
        first = t - scenario.offset
        for plan in scenario.plans:
            for xing in range(first, first + scenario.window):
                plan.hit_counts[xing] = 2 + xing % 2 if plan.link in narrow_links else 0
        held[cls] = (first, scenario.next_id)
        scenario.accept(start + 10, t, cls)
        # the other port runs on, and neither has an older fragment waiting
        other = 1.0 if cls == PHYS else 0.0
        scenario.poisson(start + 40, start + stall_cycles + 600, mean_spacing=150, spy_fraction=other)
    scenario.poisson(scenario.trigger_start(enable_cycle), stalls[PHYS] - 300, mean_spacing=300)
    scenario.poisson(stalls[PHYS] + stall_cycles + 800, stalls[SPY] - 300, mean_spacing=300)
    scenario.poisson(stalls[SPY] + stall_cycles + 800, cycles - 1000, mean_spacing=300)
    scenario.backpressure(ready_probability=0.9,
                          phys_stalls=[(stalls[PHYS], stalls[PHYS] + stall_cycles)],
                          spy_stalls=[(stalls[SPY], stalls[SPY] + stall_cycles)])
    scenario.build(hits_until_cycle=cycles - 800)
    env = await configured(dut, "stalled_port_narrow_trigger_keeps_its_window", scenario, enable_cycle)
    # The backlog of both stalls drains after the stimulus, and each link word
    # waits for the first words of its part, so the watchdog allows for it
    env.budget = cycles + 1500

    for cls, label in ((PHYS, "physics"), (SPY, "spy")):
        first, _ = held[cls]
        env.problems += await watch_stalled_window(env, scenario, label, first, stalls[cls],
                                                   stalls[cls] + stall_cycles)
    await env.finish(final=False)

    # hits dropped while storage was stopped are flagged in the fragments that cover them
    truncated = 0
    for cls in (PHYS, SPY):
        for beats, _ in env.epoch.frames[cls]:
            _, parts, _ = split_fragment(beats_to_words(beats)[0], links)
            truncated += sum(1 for word, _ in parts or () if (word >> 24) & 0x9)
    if not truncated:
        env.problems.append("no link part of any fragment carries the truncated or lost flag")

    # the held fragments carry their hits, and leave after the stall
    for cls, label in ((PHYS, "physics"), (SPY, "spy")):
        first, trigger_id = held[cls]
        index, fragment = next(((index, fragment) for index, fragment in enumerate(env.last_expect.fragments[cls])
                                if fragment.trigger.trigger_id == trigger_id), (None, None))
        if fragment is None or index >= len(env.epoch.frames[cls]):
            env.problems.append(f"no {label} fragment for the held trigger")
            continue
        trigger = fragment.trigger
        if fragment.must_expire or fragment.may_expire:
            env.problems.append(f"the model may expire the held {label} trigger: {trigger.notes}")
        beats, end_cycle = env.epoch.frames[cls][index]
        header, parts, _ = split_fragment(beats_to_words(beats)[0], links)
        stored = [len(hits) for _, hits in parts] if parts else []
        if not parts or not all(stored[link] for link in narrow_links) or any(
                count for link, count in enumerate(stored) if link not in narrow_links):
            env.problems.append(f"the held {label} fragment has hit counts {stored}, the window has hits on links "
                                f"{narrow_links} only")
        if end_cycle is None or end_cycle < stalls[cls] + stall_cycles:
            env.problems.append(f"the held {label} fragment ended in cycle {end_cycle}, before the stall did")
    env.raise_problems()


@cocotb.test()
async def test_both_classes_wait_for_one_window(dut):
    """A physics and a spy accept for the current crossing, whose window runs past NOW, wait together until it is
    sealed and are handed to the matcher in the same cycle; both fragments match the model."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    latency = latency_for(ring_depth)
    cycles = 3000
    scenario = Scenario(links, cycles, seed_of(45), orbit_len=300, latency=latency)
    enable_cycle = scenario.bc0_cycle + 20
    start = scenario.trigger_start(enable_cycle) + 200
    for index in range(3):
        cycle = start + 400 * index
        now = scenario.xing_at(cycle)
        scenario.accept(cycle, now, PHYS)
        scenario.accept(cycle, now, SPY)
    scenario.backpressure(ready_probability=1.0)
    scenario.build(hits_until_cycle=cycles - 1000)
    env = await configured(dut, "both_classes_wait_for_one_window", scenario, enable_cycle)
    await env.finish(expect_lossless=True)
