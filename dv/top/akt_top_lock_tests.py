"""Top-level tests of enable timing, the orbit counter, and link locking and closes."""

import cocotb

from akt_check import beats_to_words, split_fragment
from akt_env import OKAY, PHYS, SPY, STATUS_LOADED, TopEnv
from akt_model import WRITE_LAG
from akt_regs import ADDR, ERROR, TRUNCATED, flag_names, link_counter_addr, split_link_word
from akt_scenario import Scenario
from akt_top_tests import configured, knob, latency_for, seed_of
from akt_traffic import hit_word


def triggers_around(scenario, xings, cycle_after=3, classes=(PHYS, SPY)):
    """One accept for each crossing, sent LATENCY crossings after it."""
    for index, xing in enumerate(xings):
        scenario.accept(scenario.cycle_of(xing + scenario.latency) + cycle_after, xing,
                        classes[index % len(classes)])


async def read_horizon_every(env, cycles, until):
    while env.cycle < until:
        await env.read("HORIZON")
        await env.wait_cycles(cycles)


@cocotb.test()
async def test_enable_and_disable_take_effect_at_bvalid(dut):
    """Hits in every cycle around an enable and a disable: taken from B + 1 after the enable, up to B - 1 before the
    disable."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 5200, seed_of(21), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 40
    disable_cycle = 2600
    link = 0
    plan = scenario.plans[link]
    plan.delay = 0

    # every cycle from 12 before the enable write to 30 after it, and the same around the disable
    enable_xing = scenario.xing_at(enable_cycle)
    plan.silence(enable_xing - 3, enable_xing + 4)
    for cycle in range(enable_cycle - 12, enable_cycle + 30):
        plan.extra.append((cycle, 0, 0, hit_word(link, enable_xing, cycle - enable_cycle + 12)))
    disable_xing = scenario.xing_at(disable_cycle)
    plan.silence(disable_xing + 1, disable_xing + 5)
    plan.hit_counts[disable_xing] = 0
    for cycle in range(scenario.cycle_of(disable_xing) + 6, disable_cycle + 30):
        plan.extra.append((cycle, 0, 0, hit_word(link, disable_xing, cycle % 1000)))

    # an accept offered before the enable must wait for B + 1
    scenario.accept(enable_cycle - 30, enable_xing - 50, PHYS)
    scenario.poisson(scenario.trigger_start(enable_cycle), disable_cycle - 200, mean_spacing=250)
    for offset in (-2, -1):
        scenario.accept(disable_cycle - 15 + offset, disable_xing + offset, SPY if offset % 2 else PHYS)
    scenario.backpressure(ready_probability=1.0)
    scenario.build(hits_until_cycle=4000)
    env = await configured(dut, "enable_and_disable_take_effect_at_bvalid", scenario, None)

    env.watch_ready = True
    await env.enable(at_cycle=enable_cycle)
    await env.wait_until_cycle(disable_cycle)
    await env.write("CTRL", 0, expect=OKAY)
    await env.wait_cycles(20)
    env.watch_ready = False
    ready = env.epoch.ready_cycles
    writes = [write for write in env.epoch.record.writes if write[1] == ADDR["CTRL"]]
    for (_, _, data, _, b_cycle) in writes:
        seen = [value for cycle, value in ready if cycle == b_cycle]
        if not seen or seen[0]:
            env.problems.append(f"cmd_tready {seen} in cycle B {b_cycle} of the CTRL write of {data}")
        if data == 0:
            high = [cycle for cycle, value in ready if cycle >= b_cycle and value]
            if high:
                env.problems.append(f"cmd_tready high in cycle {high[0]}, after the disable's B {b_cycle}")
    first = env.epoch.transfers[0][0] if env.epoch.transfers else None
    if first is None or first > writes[0][4] + 40:
        env.problems.append(f"the accept offered before the enable was taken in cycle {first}, "
                            f"B was {writes[0][4]}")
    await env.wait_fragments()
    status = await env.read("STATUS")
    while status & 1 == 0:
        await env.wait_cycles(32)
        status = await env.read("STATUS")
    await env.enable(at_cycle=disable_cycle + 800)
    await env.finish(expect_lossless=[other for other in range(links) if other != link])


@cocotb.test()
async def test_orbit_len_written_after_first_bc0(dut):
    """BC0 runs every orbit; ORBIT_LEN is written after the first one, so links lock and accepts hold data only after
    the next BC0."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 5400, seed_of(22), orbit_len=100, latency=20, late_margin=8, bc0_xing=12,
                        max_delay=3)
    next_bc0 = scenario.timeline.first_bc0_xing(after=13)
    enable_cycle = scenario.bc0_cycle + 300
    # expired: the counter is not loaded between the write and the next BC0
    for cycle in range(enable_cycle + 100, scenario.cycle_of(next_bc0) - 20, 150):
        xing = scenario.xing_at(cycle) - scenario.latency
        scenario.accept(cycle, xing, PHYS if cycle % 300 else SPY)
    scenario.poisson(scenario.cycle_of(next_bc0 + scenario.latency + 8), 4000, mean_spacing=200)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=4200)
    env = TopEnv(dut, "orbit_len_written_after_first_bc0", seed=seed_of(22))
    env.budget = scenario.cycles
    await env.start(scenario)
    await env.wait_until_cycle(scenario.bc0_cycle + 40)
    status = await env.read("STATUS")
    if not status & STATUS_LOADED:
        env.problems.append(f"STATUS {status:#x} not LOADED after the first BC0")
    await env.configure(scenario.orbit_len, scenario.latency, scenario.window, scenario.offset,
                        scenario.late_margin)
    status = await env.read("STATUS")
    if status & STATUS_LOADED:
        env.problems.append(f"STATUS {status:#x} still LOADED after the write to ORBIT_LEN")
    await env.enable(at_cycle=enable_cycle)
    await env.wait_until_cycle(scenario.cycle_of(next_bc0) - 30)
    locked = await env.read("LOCKED")
    if locked:
        env.problems.append(f"LOCKED {locked:#x} before the BC0 that loads the counter")
    await env.wait_until_cycle(scenario.cycle_of(next_bc0 + 12))
    locked = await env.read("LOCKED")
    if locked != (1 << links) - 1:
        env.problems.append(f"LOCKED {locked:#x} ten crossings after the BC0 that loads the counter")
    bcid = await env.read("BCID")
    now_bcid = (env.cycle - scenario.cycle_of(next_bc0)) // 10
    if not now_bcid - 2 <= bcid <= now_bcid + 1:
        env.problems.append(f"BCID reads {bcid}, about {now_bcid} crossings after the BC0")
    await env.finish(expect_lossless=True)


@cocotb.test()
async def test_relock_after_link_error_carries_dropped_count(dut):
    """A link_error word in mid-crossing, the next header missing: both crossings close with error and truncated, the
    first with the hits lost while unlocked."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 4400, seed_of(23), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    delays = [plan.delay for plan in scenario.plans]
    cases = []
    for index, cycle in enumerate((1300, 2100)):
        # a link in the middle of the skew, then the slowest
        link = sorted(range(links), key=lambda other: delays[other])[links // 2] if index == 0 else \
            delays.index(max(delays))
        plan = scenario.plans[link]
        xing = scenario.xing_at(cycle)
        plan.hit_counts[xing] = 6
        plan.errors[xing] = [3]
        plan.hit_counts[xing + 1] = 3
        plan.headers_skipped.add(xing + 1)
        cases.append((link, xing))
        triggers_around(scenario, [xing + offset for offset in (-1, 0, 1, 2, 3)])
    scenario.poisson(scenario.trigger_start(enable_cycle), 3300, mean_spacing=400)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=3500)
    env = await configured(dut, "relock_after_link_error_carries_dropped_count", scenario, enable_cycle)
    await env.finish(expect_lossless=[other for other in range(links) if other not in {link for link, _ in cases}],
                     final=False)
    # the model gives these fragments exactly; name what a window over the error crossing must show
    expect = env.last_expect
    for link, xing in cases:
        for fragment in expect.fragments[PHYS] + expect.fragments[SPY]:
            trigger = fragment.trigger
            if fragment.must_expire or not trigger.first <= xing <= trigger.last:
                continue
            part = fragment.links[link]
            if not part.exact:
                env.problems.append(f"link {link} crossing {xing}: the model is not certain of "
                                    f"{trigger.describe()} ({part.note})")
    env.raise_problems()


@cocotb.test()
async def test_relock_refused_on_a_closed_crossing(dut):
    """The slowest link jumps five crossings ahead, then an order error unlocks it; headers for the crossings it
    skipped must not relock it."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 4400, seed_of(24), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    delays = [plan.delay for plan in scenario.plans]
    link = delays.index(max(delays))
    plan = scenario.plans[link]
    xing = scenario.xing_at(1500)
    plan.hit_counts[xing] = 0
    plan.header_bits[xing] = scenario.bcid(xing + 5) & 0xFF
    plan.header_bits[xing + 1] = scenario.bcid(xing + 40) & 0xFF
    plan.headers_skipped.add(xing + 5)
    for later in range(xing + 1, xing + 6):
        plan.hit_counts[later] = 2
    triggers_around(scenario, [xing + offset for offset in range(-1, 9)])
    scenario.poisson(scenario.trigger_start(enable_cycle), 3300, mean_spacing=400)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=3500)
    env = await configured(dut, "relock_refused_on_a_closed_crossing", scenario, enable_cycle)
    await env.wait_until_cycle(scenario.cycle_of(xing + plan.delay + 3) + 5)
    locked = await env.read("LOCKED")
    if locked >> link & 1:
        env.problems.append(f"link {link} is locked on a header for a crossing it has already closed")
    await env.wait_until_cycle(scenario.cycle_of(xing + plan.delay + 8))
    locked = await env.read("LOCKED")
    if not locked >> link & 1:
        env.problems.append(f"link {link} has not relocked on the first header after its skipped crossings")
    await env.finish(expect_lossless=[other for other in range(links) if other != link])


@cocotb.test()
async def test_hits_in_the_cycle_before_a_closing_strobe(dut):
    """A locked link stops sending headers, and its last hits come in the cycle before and the cycle of the strobe
    whose NOW - LATE_MARGIN passes their crossing; the strobe period of 11 cycles puts that strobe at every phase."""
    links = len(dut.link_valid)
    margin = 4
    period = 11
    repeats = 16
    scenario = Scenario(links, 5200, seed_of(25), orbit_len=300, latency=20, late_margin=margin, max_delay=1,
                        period=period)
    enable_cycle = scenario.bc0_cycle + 20
    start_xing = scenario.xing_at(scenario.trigger_start(enable_cycle)) + 4
    closes = []
    for repeat in range(repeats):
        link = (3 * repeat + 1) % links
        plan = scenario.plans[link]
        # 13 crossings of 11 cycles apart moves the strobe by 15 cycles modulo 16 each time
        xing = start_xing + repeat * (margin + 9)
        closing = scenario.cycle_of(xing + margin + 1)
        plan.hit_counts[xing] = 1
        plan.silence(xing + 1, xing + margin + 1 + plan.delay)
        plan.extra.append((closing - 1, 0, 0, hit_word(link, xing, 5)))
        plan.extra.append((closing, 0, 0, hit_word(link, xing, 6)))
        closes.append((link, xing, closing))
        triggers_around(scenario, [xing - 1, xing, xing + 1], cycle_after=5)
    scenario.poisson(scenario.trigger_start(enable_cycle), 4200, mean_spacing=500)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=4400)
    phases = sorted({closing % 16 for _, _, closing in closes})
    env = await configured(dut, "hits_in_the_cycle_before_a_closing_strobe", scenario, enable_cycle)
    await env.finish(final=False)
    if len(phases) < 16:
        env.problems.append(f"the closing strobes cover phases {phases} of 16 only")
    # the hit before the strobe is stored, the one with it stored or late, never both
    expect = env.last_expect
    for link, xing, closing in closes:
        lane_lists = [trigger.lanes[link].lists.get(xing) for trigger in expect.triggers
                      if trigger.lanes is not None and trigger.first is not None
                      and trigger.first <= xing <= trigger.last]
        hit_list = next((item for item in lane_lists if item is not None), None)
        if hit_list is None or hit_list.low_count() < 2:
            env.problems.append(f"link {link} crossing {xing}: the model does not require the hit of cycle "
                                f"{closing - 1} to be stored")
    env.raise_problems()


@cocotb.test()
async def test_relock_of_the_slowest_link_at_every_strobe_phase(dut):
    """The slowest link takes a link_error word and relocks on a header placed 0 to 9 cycles after a strobe; HORIZON is
    read all along and never moves back."""
    links = len(dut.link_valid)
    # The fragments of this run are large, and each link word waits for the
    # first words of its part, so the run needs more than its stimulus to drain
    scenario = Scenario(links, 5000, seed_of(26), orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    delays = [plan.delay for plan in scenario.plans]
    link = delays.index(max(delays))
    plan = scenario.plans[link]
    start_xing = scenario.xing_at(scenario.trigger_start(enable_cycle)) + 2
    for phase in range(10):
        xing = start_xing + 12 * phase
        # light crossings before, so that no word spills into the slot of the relock header
        for before in range(xing - 4, xing - 1):
            plan.hit_counts[before] = 1
        plan.hit_counts[xing - 1] = 1
        plan.errors[xing - 1] = [2]
        plan.headers_skipped.add(xing)
        plan.hit_counts[xing] = 0
        strobe = scenario.cycle_of(xing + plan.delay)
        plan.extra.append((strobe + phase, 1, 0, scenario.bcid(xing) & 0xFF))
        plan.extra.append((strobe + phase + 1, 0, 0, hit_word(link, xing, 0)))
        triggers_around(scenario, [xing - 2, xing - 1, xing, xing + 1])
    end_xing = start_xing + 12 * 10
    scenario.poisson(scenario.trigger_start(enable_cycle), 3600, mean_spacing=500)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=3700)
    env = await configured(dut, "relock_of_the_slowest_link_at_every_strobe_phase", scenario, enable_cycle)
    # the link word's hold delays the last fragments, and the drain and counter reads end past the stimulus
    env.budget = scenario.cycles + 400
    await read_horizon_every(env, 3, scenario.cycle_of(end_xing + 2))
    await env.finish(expect_lossless=[other for other in range(links) if other != link], final=False)
    horizon_reads = sum(1 for read in env.epoch.reads if read[2] == ADDR["HORIZON"])
    if horizon_reads < 100:
        env.problems.append(f"only {horizon_reads} reads of HORIZON")
    env.raise_problems()


@cocotb.test()
async def test_lock_refused_on_an_alias_near_now_after_enable(dut):
    """ORBIT_LEN 260, enabled one crossing after BC0 with h at e: the late links' headers of bcids 256 to 259, whose low
    bits match bcids 0 to 3 of the new orbit, lock nothing, and no link locks before bcid 4."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 3600, seed_of(27), orbit_len=260, latency=40, bc0_xing=40)
    bc0_xing = 40
    delays = sorted(range(links), key=lambda link: scenario.plans[link].delay)
    for link, delay in zip(delays[-4:], (5, 6, 7, 8)):
        scenario.plans[link].delay = delay
    triggers_around(scenario, [bc0_xing + offset for offset in range(1, 9)])
    scenario.poisson(scenario.cycle_of(bc0_xing + scenario.latency + 10), 2800, mean_spacing=300)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=3000)
    env = await configured(dut, "lock_refused_on_an_alias_near_now_after_enable", scenario, None)
    await env.enable(at_cycle=scenario.cycle_of(bc0_xing) + 2)
    if env.epoch.enable_xings[-1] != bc0_xing + 1:
        env.problems.append(f"the enable crossing is {env.epoch.enable_xings[-1]}, the test needs bcid 1 "
                            f"({bc0_xing + 1})")
    await env.wait_until_cycle(scenario.cycle_of(bc0_xing + 3) + 5)
    locked = await env.read("LOCKED")
    if locked:
        env.problems.append(f"LOCKED {locked:#x} before any header of bcid 4 or later")
    await env.finish(expect_lossless=True)


@cocotb.test()
async def test_unlocked_hits_with_crossings_closed_by_h(dut):
    """A link_error word, then twenty crossings of hits with no header: h closes the first crossings with the error
    flag alone, each carrying the hits dropped since the link's previous close, and the relock closes the rest with
    error and truncated, the first of them carrying the hits dropped since the last close by h. Over the span the
    dropped counts add up to UNLOCKED_DROPS."""
    links = len(dut.link_valid)
    # a window of one crossing shows each list on its own
    scenario = Scenario(links, 4000, seed_of(28), orbit_len=300, latency=40, window=1, offset=0)
    enable_cycle = scenario.bc0_cycle + 20
    delays = [plan.delay for plan in scenario.plans]
    link = sorted(range(links), key=lambda other: delays[other])[links // 3]
    plan = scenario.plans[link]
    xing = scenario.xing_at(1400)
    plan.hit_counts[xing] = 4
    plan.errors[xing] = [3]
    for later in range(xing + 1, xing + 20):
        plan.headers_skipped.add(later)
        plan.hit_counts[later] = 2
    triggers_around(scenario, [xing + offset for offset in range(-1, 22)])
    scenario.poisson(scenario.trigger_start(enable_cycle), 3000, mean_spacing=500)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=3200)
    env = await configured(dut, "unlocked_hits_with_crossings_closed_by_h", scenario, enable_cycle)
    # the words dropped before the first lock are counted too, so take the rise from here
    await env.wait_until_cycle(scenario.cycle_of(xing - 2))
    before = await env.read(link_counter_addr(link, "UNLOCKED_DROPS"))
    await env.finish(expect_lossless=[other for other in range(links) if other != link], final=False)

    # one fragment of one crossing for each crossing from the unlock to the relock
    span = range(xing, xing + 20)
    dropped = {}
    for cls in (PHYS, SPY):
        for (beats, _), fragment in zip(env.epoch.frames[cls], env.last_expect.fragments[cls]):
            trigger = fragment.trigger
            if trigger.first not in span:
                continue
            _, parts, _ = split_fragment(beats_to_words(beats)[0], links)
            if parts:
                dropped[trigger.first] = split_link_word(parts[link][0])["dropped"]
    missing = [other for other in span if other not in dropped]
    unlocked = env.last_counters[1][link]["UNLOCKED_DROPS"] - before
    if missing:
        env.problems.append(f"no fragment with data for crossings {missing}")
    elif sum(dropped.values()) != unlocked:
        env.problems.append(f"link {link} lists of crossings {xing} to {xing + 19} carry {sum(dropped.values())} "
                            f"dropped hits ({dropped}), UNLOCKED_DROPS rose by {unlocked}")
    env.raise_problems()


def unlock_and_relock(scenario, link, first_xing, kind, past_h, after=None):
    """Link unlocks in first_xing by a link_error word or an order error, sends three hits a crossing with no header,
    and nineteen crossings later relocks past_h crossings above h (NOW - LATE_MARGIN). The relock crossing gets two
    hits, and a header two cycles later moves the link on to NOW. Strobes are 20 cycles apart and every word the link
    drops while unlocked comes 10 or more cycles after a strobe, away from the closes by h, so that the model gives
    each list's dropped count exactly.

    after = "error" puts a link_error word after the first hit of the relock crossing instead, so that h closes it,
    and the link relocks on h + 1 four crossings later. after = "silent" sends no header after the relock, so that h
    closes the relock crossing late, and the link relocks on h + 1 in the next crossing. Returns the relock crossing,
    the number of its hits that are stored, and NOW at the last relock."""
    plan = scenario.plans[link]
    plan.delay = 0
    margin = scenario.late_margin
    for xing in range(first_xing - 2, first_xing):
        plan.hit_counts[xing] = 2
    relock_now = first_xing + margin + 3
    relock_xing = relock_now - margin + past_h
    last_now = relock_now + {None: 0, "error": 4, "silent": 1}[after]
    plan.silence(first_xing + 1, last_now)
    if kind == "error":
        plan.hit_counts[first_xing] = 5
        plan.errors[first_xing] = [3]
    else:
        plan.hit_counts[first_xing] = 2
        # a header for a crossing after NOW
        plan.extra.append((scenario.cycle_of(first_xing + 1) + 2, 1, 0, scenario.bcid(first_xing + 6) & 0xFF))

    def dropped(xing, phases):
        strobe = scenario.cycle_of(xing)
        for index, phase in enumerate(phases):
            plan.extra.append((strobe + phase, 0, 0, hit_word(link, xing, 20 + index)))

    def relock(now, target, hits=2, move_on=True):
        strobe = scenario.cycle_of(now)
        plan.extra.append((strobe + 14, 1, 0, scenario.bcid(target) & 0xFF))
        for index in range(hits):
            plan.extra.append((strobe + 15 + index, 0, 0, hit_word(link, target, index)))
        if move_on:
            plan.extra.append((strobe + 18, 1, 0, scenario.bcid(now) & 0xFF))

    for xing in range(first_xing + 1, relock_now):
        dropped(xing, (10, 12, 14))
    dropped(relock_now, (10, 12))
    if after is None:
        relock(relock_now, relock_xing)
        return relock_xing, 2, last_now
    if after == "error":
        relock(relock_now, relock_xing, hits=1, move_on=False)
        plan.extra.append((scenario.cycle_of(relock_now) + 16, 0, 1, 0))
        for xing in range(relock_now + 1, last_now):
            dropped(xing, (10, 12, 14))
        dropped(last_now, (10, 12))
        relock(last_now, last_now - margin + 1)
        return relock_xing, 1, last_now
    relock(relock_now, relock_xing, move_on=False)
    relock(last_now, last_now - margin + 1)
    return relock_xing, 2, last_now


async def read_drop_counters(env, links):
    names = ("UNLOCKED_DROPS", "QUOTA_DROPS", "POLICE_DROPS", "OVERFLOW_DROPS", "LATE_HITS")
    return {link: {name: await env.read(link_counter_addr(link, name)) for name in names} for link in links}


@cocotb.test()
async def test_relock_on_h_carries_unlocked_drops(dut):
    """Links unlock, by a link_error word or an order error, and relock once h has passed every crossing below their
    next header: on h itself, so that the relock closes no crossing and the next close of the relock crossing takes
    the hits dropped since the last close by h, and on h + 1, whose relock closes crossing h. At 8 and 16 links two
    more links relock on h and leave the relock crossing to h, after a new link_error word and as a late close.
    Accepts whose windows tile the period read every list once, and per link the dropped counts of the fragments, less
    the stored counts that the fragment format moves into them, add up to the rise of the drop counters."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    window = 4
    scenario = Scenario(links, 3600, seed_of(29), orbit_len=300, latency=latency_for(ring_depth, window=window),
                        window=window, offset=1, period=20)
    enable_cycle = scenario.bc0_cycle + 20
    first = scenario.xing_at(scenario.trigger_start(enable_cycle)) + 8
    episodes = []
    cases = [("error", 0, None), ("order", 0, None), ("error", 1, None), ("order", 1, None)]
    if links >= 8:
        # the carried count taken by a close by h, after a new unlock and as a late close
        cases += [("error", 0, "error"), ("order", 0, "silent")]
    for index, (kind, past_h, after) in enumerate(cases):
        link = (1 + index * links // len(cases)) % links
        relock_xing, stored, last_now = unlock_and_relock(scenario, link, first + index, kind, past_h, after)
        episodes.append((link, first + index, kind, past_h, after, relock_xing, stored, last_now))
    last = max(episode[-1] for episode in episodes) + 4

    # windows that tile the crossings from first - 4 to last, one accept each
    tiles = {}
    for start in range(first - 4, last + 1, window):
        t = start + scenario.offset
        tiles[scenario.next_id] = start
        scenario.accept(scenario.cycle_of(t + scenario.latency) + 3, t, PHYS if len(tiles) % 2 else SPY)
    scenario.poisson(scenario.trigger_start(enable_cycle), scenario.cycle_of(first) - 200, mean_spacing=300)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=2900)
    env = await configured(dut, "relock_on_h_carries_unlocked_drops", scenario, enable_cycle)
    watched = [episode[0] for episode in episodes]

    await env.wait_until_cycle(scenario.cycle_of(first - 14))
    counts_before = await read_drop_counters(env, watched)
    if env.cycle >= scenario.cycle_of(first):
        env.problems.append(f"the counter reads before the unlocks ran to cycle {env.cycle}")
    await env.wait_until_cycle(scenario.cycle_of(last + 2))
    counts_after = await read_drop_counters(env, watched)
    await env.finish(expect_lossless=[other for other in range(links) if other not in watched], final=False)

    # the tile fragments, by trigger id
    expect = env.last_expect
    parts = {}
    for cls in (PHYS, SPY):
        for (beats, _), fragment in zip(env.epoch.frames[cls], expect.fragments[cls]):
            trigger = fragment.trigger
            if trigger.trigger_id not in tiles:
                continue
            header, link_parts, _ = split_fragment(beats_to_words(beats)[0], links)
            if header is None or header["expired"] or not link_parts:
                env.problems.append(f"the tile fragment of {trigger.describe()} carries no data")
                continue
            parts[trigger.trigger_id] = (trigger, link_parts)
    if len(parts) != len(tiles):
        env.problems.append(f"{len(parts)} tile fragments with data, {len(tiles)} accepts were sent")

    for link, unlock_xing, kind, past_h, after, relock_xing, stored, last_now in episodes:
        listed = 0
        carried = None
        for trigger, link_parts in parts.values():
            fields = split_link_word(link_parts[link][0])
            lists = [trigger.lanes[link].lists.get(xing) for xing in range(trigger.first, trigger.last + 1)]
            if any(hit_list is None or not hit_list.exact for hit_list in lists):
                env.problems.append(f"link {link}: the model is not certain of the lists of {trigger.describe()}")
                continue
            # a link's part ends after its first flagged list, and the stored counts of later lists go to dropped
            flagged = next((index for index, hit_list in enumerate(lists) if hit_list.flags), len(lists))
            moved = sum(len(hit_list.stored) for hit_list in lists[flagged + 1:])
            listed += fields["dropped"] - moved
            if trigger.first <= relock_xing <= trigger.last:
                carried = lists[relock_xing - trigger.first]
        rise = {name: counts_after[link][name] - counts_before[link][name] for name in counts_after[link]}
        dropped = sum(value for name, value in rise.items() if name != "LATE_HITS")
        env.log.info("link %d (%s, relock on h + %d at crossing %d, then %s): lists carry %d dropped hits, counters "
                     "rose by %s", link, kind, past_h, relock_xing, after or "a header", listed, rise)
        if rise["LATE_HITS"]:
            env.problems.append(f"link {link}: {rise['LATE_HITS']} late hits, the test sends none")
        if rise["UNLOCKED_DROPS"] < 20:
            env.problems.append(f"link {link}: UNLOCKED_DROPS rose by only {rise['UNLOCKED_DROPS']}")
        if listed != dropped:
            env.problems.append(f"link {link} ({kind}, relock on h + {past_h}): the lists of crossings {first - 4} "
                                f"to {last} carry {listed} dropped hits, the drop counters rose by {dropped} {rise}")
        # the model must give the relock crossing on h the carried count, and nothing on h + 1
        if carried is None:
            env.problems.append(f"link {link}: no tile covers the relock crossing {relock_xing}")
        elif past_h == 0 and (carried.flags & (ERROR | TRUNCATED) != ERROR | TRUNCATED
                              or carried.dropped_options()[0] < 2 or len(carried.stored) != stored):
            env.problems.append(f"link {link}: the model gives the relock crossing {relock_xing} flags "
                                f"{carried.flags}, dropped {carried.dropped_options()} and "
                                f"{len(carried.stored)} stored hits")
        elif past_h == 1 and (carried.flags or carried.dropped_options() != [0]):
            env.problems.append(f"link {link}: the model gives the relock crossing {relock_xing} one past h flags "
                                f"{carried.flags} and dropped {carried.dropped_options()}")
    env.raise_problems()


def words_before_first_lock(words, link, b_cycle, lock_bits):
    """Words a link sends after cycle B and before its header with the low bcid bits of e, or None without one."""
    count = 0
    for cycle, word_link, header, _, data in words:
        if word_link != link or cycle <= b_cycle:
            continue
        if header and data & 0xFF == lock_bits:
            return count
        count += 1
    return None


def links_in_mid_crossing(words, links, b_cycle):
    """Links whose last word up to cycle B is of a crossing that still has hits to come."""
    middle = []
    for link in range(links):
        own = [word for word in words if word[1] == link]
        before = [word for word in own if word[0] <= b_cycle]
        after = [word for word in own if word[0] > b_cycle]
        if before and after and not after[0][2]:
            middle.append(link)
    return middle


@cocotb.test()
async def test_clean_start_with_skew_keeps_first_lists_clean(dut):
    """Links skewed by up to 8 crossings are enabled with three hits a crossing, so that most are in the middle of a
    crossing at cycle B. Each drops the rest of that crossing and every word of the crossings before e, then locks
    on e before it has closed any crossing. Those drops are counted in UNLOCKED_DROPS and go to no list, so the
    fragments of windows tiling e to e + 15 carry no flag and no dropped count."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    window = 4
    scenario = Scenario(links, 1800, seed_of(35), orbit_len=300, latency=latency_for(ring_depth, window=window),
                        window=window, offset=1)
    # the write starts a cycle after the strobe two crossings past BC0, so B lands early in the crossing
    enable_cycle = scenario.bc0_cycle + 2 * scenario.timeline.period + 1
    enable_xing = scenario.xing_at(enable_cycle) + 1
    for plan in scenario.plans:
        for xing in range(enable_xing - 12, enable_xing + 3):
            plan.hit_counts[xing] = 3

    # windows that tile e to e + 15, one accept each
    tiles = {}
    for start in range(enable_xing, enable_xing + 16, window):
        t = start + scenario.offset
        tiles[scenario.next_id] = start
        scenario.accept(scenario.cycle_of(t + scenario.latency) + 3, t, PHYS if len(tiles) % 2 else SPY)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=1500)
    env = await configured(dut, "clean_start_with_skew_keeps_first_lists_clean", scenario, enable_cycle)
    await env.finish(expect_lossless=True, final=False)

    # the enable and the state of every link at cycle B
    e = env.epoch.enable_xings[-1] if env.epoch.enable_xings else None
    if e != enable_xing:
        env.problems.append(f"the enable crossing is {e}, the tiles start at {enable_xing}")
    b_cycle = next(write[4] for write in env.epoch.record.writes if write[1] == ADDR["CTRL"] and write[2] == 1)
    words = scenario.stimulus.records()
    delays = [plan.delay for plan in scenario.plans]
    middle = links_in_mid_crossing(words, links, b_cycle)
    env.log.info("B in cycle %d, e %s, link delays %s, links in the middle of a crossing %s", b_cycle, e, delays,
                 middle)
    if max(delays) != 8 or not middle:
        env.problems.append(f"the stimulus misses its aim: delays {delays}, links in mid-crossing at B {middle}")

    # UNLOCKED_DROPS against the words each link sent before its lock on e
    unlocked = [values["UNLOCKED_DROPS"] for values in env.last_counters[1]]
    for link in range(links):
        before = words_before_first_lock(words, link, b_cycle, scenario.bcid(enable_xing) & 0xFF)
        if before is None:
            env.problems.append(f"link {link} sends no header of e after cycle B")
        elif unlocked[link] != before:
            env.problems.append(f"link {link} (delay {delays[link]}): UNLOCKED_DROPS {unlocked[link]}, it sent "
                                f"{before} words after B before its header of e")
        elif link in middle and before == 0:
            env.problems.append(f"link {link} is in mid-crossing at B and drops nothing")

    # the first lists of every link are clean in the model and in the fragments
    seen = 0
    for cls in (PHYS, SPY):
        for (beats, _), fragment in zip(env.epoch.frames[cls], env.last_expect.fragments[cls]):
            trigger = fragment.trigger
            if trigger.trigger_id not in tiles:
                continue
            header, link_parts, _ = split_fragment(beats_to_words(beats)[0], links)
            if header is None or header["expired"] or not link_parts:
                env.problems.append(f"the tile fragment of {trigger.describe()} carries no data")
                continue
            seen += 1
            for link in range(links):
                lists = [trigger.lanes[link].lists.get(xing) for xing in range(trigger.first, trigger.last + 1)]
                if any(hit_list is None or not hit_list.exact or hit_list.flags or hit_list.dropped_options() != [0]
                       for hit_list in lists):
                    env.problems.append(f"link {link}: the model gives a flag, a drop or no certain list in "
                                        f"{trigger.describe()}")
                    continue
                fields = split_link_word(link_parts[link][0])
                if fields["flags"] or fields["dropped"]:
                    # after a flagged list the format moves the stored counts of the later lists into dropped
                    later = sum(len(hit_list.stored) for hit_list in lists[1:])
                    env.problems.append(f"link {link} (delay {delays[link]}, "
                                        f"{'mid-crossing' if link in middle else 'between crossings'} at B): "
                                        f"crossings {trigger.first} to {trigger.last} carry flags "
                                        f"{fields['flags']:#x} and dropped {fields['dropped']}, the model gives "
                                        f"none (UNLOCKED_DROPS {unlocked[link]}, {later} hits stored after "
                                        f"crossing {trigger.first})")
    if seen != len(tiles):
        env.problems.append(f"{seen} tile fragments with data, {len(tiles)} accepts were sent")
    env.raise_problems()


def relock_on_e_words(scenario, link, enable_xing, case):
    """One link's words from the enable crossing e on. The link drops pre hits before its first header, which
    locks on e, stores stored hits, unlocks (by a link_error word, an order error or a RESYNC write that the test
    makes in cycle unlock - 1), drops hits while unlocked, relocks on e with a header sent four crossings later and
    stores two more hits. In the "clear" case it stores its hits and never unlocks. Every link then moves on to
    e + 4 before h can pass e. Returns the unlock cycle."""
    unlock, stored, pre, drops = case
    plan = scenario.plans[link]
    plan.delay = 0
    plan.silence(enable_xing - 6, enable_xing + 4)
    start = scenario.cycle_of(enable_xing)
    bits = scenario.bcid(enable_xing) & 0xFF
    words = [(start + 2 + 2 * index, 0, 0, hit_word(link, enable_xing - 1, index)) for index in range(pre)]
    words.append((start + 6, 1, 0, bits))
    words += [(start + 8 + 2 * index, 0, 0, hit_word(link, enable_xing, index)) for index in range(stored)]
    unlock_cycle = start + 14
    if unlock != "clear":
        if unlock == "error":
            words.append((unlock_cycle, 0, 1, 0))
        elif unlock == "order":
            # the successor of e with these bits is 40 crossings on, after NOW
            words.append((unlock_cycle, 1, 0, scenario.bcid(enable_xing + 40) & 0xFF))
        # a resync may land up to about ten cycles after its write, so the drops start well after that
        words += [(unlock_cycle + 16 + 2 * index, 0, 0, hit_word(link, enable_xing, 5 + index))
                  for index in range(drops)]
        relock = start + 40
        words += [(relock, 1, 0, bits), (relock + 2, 0, 0, hit_word(link, enable_xing, 10)),
                  (relock + 4, 0, 0, hit_word(link, enable_xing, 11))]
    words.append((start + 48, 1, 0, scenario.bcid(enable_xing + 4) & 0xFF))
    plan.extra += words
    return unlock_cycle


@cocotb.test()
async def test_relock_on_e_carries_the_drops_since_the_unlock(dut):
    """Links lock on e with their first header, some after dropping hits, store hits, unlock by a link_error word, an
    order error or RESYNC, drop hits and relock on e before h passes it. Each list of e keeps its hits, gets the
    error and truncated flags and takes the hits dropped since the unlock, while the drops before the first lock go
    to no list. One link locks the same way and never unlocks, and its list of e stays clean. UNLOCKED_DROPS counts
    every drop. Windows tiling e to e + 15 read every list."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    window = 4
    scenario = Scenario(links, 1800, seed_of(36), orbit_len=300, latency=latency_for(ring_depth, window=window),
                        window=window, offset=1)
    enable_cycle = scenario.bc0_cycle + 2 * scenario.timeline.period + 1
    enable_xing = scenario.xing_at(enable_cycle) + 1
    # (unlock, hits stored before it, hits dropped before the first lock, hits dropped while unlocked)
    cases = [("error", 3, 0, 2), ("order", 0, 0, 3), ("resync", 2, 0, 4), ("clear", 3, 2, 0)]
    if links >= 8:
        cases += [("error", 0, 2, 3), ("order", 3, 2, 2), ("resync", 0, 0, 3)]
    placed = []
    for index, case in enumerate(cases):
        link = (1 + index * links // len(cases)) % links
        placed.append((link, case, relock_on_e_words(scenario, link, enable_xing, case)))
    resync_mask = sum(1 << link for link, case, _ in placed if case[0] == "resync")
    unlock_cycle = placed[0][2]

    tiles = {}
    for first in range(enable_xing, enable_xing + 16, window):
        t = first + scenario.offset
        tiles[scenario.next_id] = first
        scenario.accept(scenario.cycle_of(t + scenario.latency) + 3, t, PHYS if len(tiles) % 2 else SPY)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=1500)
    env = await configured(dut, "relock_on_e_carries_the_drops_since_the_unlock", scenario, enable_cycle)
    watched = [link for link, _, _ in placed]

    await env.wait_until_cycle(unlock_cycle - 1)
    await env.write("RESYNC", resync_mask, expect=OKAY)
    await env.wait_until_cycle(unlock_cycle + 10)
    unlocked = await env.read("LOCKED")
    await env.wait_until_cycle(scenario.cycle_of(enable_xing) + 43)
    relocked = await env.read("LOCKED")
    await env.finish(expect_lossless=[other for other in range(links) if other not in watched], final=False)

    # the stimulus must hit its aim: e as planned, and only the planned words before each first lock
    e = env.epoch.enable_xings[-1] if env.epoch.enable_xings else None
    if e != enable_xing:
        env.problems.append(f"the enable crossing is {e}, the test planned {enable_xing}")
    b_cycle = next(write[4] for write in env.epoch.record.writes if write[1] == ADDR["CTRL"] and write[2] == 1)
    resync_cycle = next(write[0] for write in env.epoch.record.writes if write[1] == ADDR["RESYNC"])
    words = scenario.stimulus.records()
    if resync_cycle + 1 + WRITE_LAG >= unlock_cycle + 16:
        env.problems.append(f"the RESYNC write was taken in cycle {resync_cycle}, too late for the drops from cycle "
                            f"{unlock_cycle + 16}")
    for link, (unlock, _, pre, _), _ in placed:
        before = words_before_first_lock(words, link, b_cycle, scenario.bcid(enable_xing) & 0xFF)
        if before != pre:
            env.problems.append(f"link {link} ({unlock}) sends {before} words between B ({b_cycle}) and its first "
                                f"header of e, the test planned {pre}")

    # the tile over e, by link
    firsts = {}
    for cls in (PHYS, SPY):
        for (beats, _), fragment in zip(env.epoch.frames[cls], env.last_expect.fragments[cls]):
            trigger = fragment.trigger
            if trigger.trigger_id not in tiles:
                continue
            header, link_parts, _ = split_fragment(beats_to_words(beats)[0], links)
            if header is None or header["expired"] or not link_parts:
                env.problems.append(f"the tile fragment of {trigger.describe()} carries no data")
            elif trigger.first == enable_xing:
                firsts = {link: (trigger, link_parts[link][0]) for link in range(links)}
    if not firsts:
        env.problems.append(f"no tile fragment with data covers e ({enable_xing})")

    counters = env.last_counters[1]
    for link, (unlock, stored, pre, drops), _ in placed:
        label = f"link {link} ({unlock}, {stored} stored, {pre} dropped before the lock, {drops} while unlocked)"
        relock = unlock != "clear"
        want_flags = ERROR | TRUNCATED if relock else 0
        want_stored = stored + 2 if relock else stored
        if counters[link]["UNLOCKED_DROPS"] != pre + drops:
            env.problems.append(f"{label}: UNLOCKED_DROPS reads {counters[link]['UNLOCKED_DROPS']}, the link "
                                f"dropped {pre + drops}")
        if (unlocked >> link & 1) == relock:
            env.problems.append(f"{label}: LOCKED {unlocked:#x} after the unlock")
        if not relocked >> link & 1:
            env.problems.append(f"{label}: LOCKED {relocked:#x} after the relock on e")
        if link not in firsts:
            continue
        trigger, word = firsts[link]
        hit_list = trigger.lanes[link].lists.get(enable_xing)
        if (hit_list is None or not hit_list.exact or hit_list.flags != want_flags
                or hit_list.dropped_options() != [drops] or len(hit_list.stored) != want_stored):
            env.problems.append(f"{label}: the model gives the list of e flags "
                                f"{None if hit_list is None else flag_names(hit_list.flags)}, dropped "
                                f"{None if hit_list is None else hit_list.dropped_options()} and "
                                f"{None if hit_list is None else len(hit_list.stored)} stored hits, the "
                                f"specification {flag_names(want_flags)}, {drops} and {want_stored}")
        fields = split_link_word(word)
        if fields["flags"] != want_flags or fields["dropped"] != drops or fields["count"] != want_stored:
            env.problems.append(f"{label}: link word of {trigger.describe()} has {flag_names(fields['flags'])}, "
                                f"dropped {fields['dropped']}, count {fields['count']}, expected "
                                f"{flag_names(want_flags)}, dropped {drops}, count {want_stored}")
    env.raise_problems()


@cocotb.test()
async def test_relock_after_late_close_across_the_orbit_wrap(dut):
    """Links 0 and 1 fall silent for 17 crossings, so that h closes their open crossing late and unlocks them. Each
    then sends a header of the crossing just after the orbit wrap (low bits 9), one and three cycles after its
    strobe, and 48 hits one a cycle. The lists around the relock and the counters must match the model."""
    links = len(dut.link_valid)
    bc0_xing = 30
    scenario = Scenario(links, 4400, seed_of(30), orbit_len=300, latency=40, max_delay=2, bc0_xing=bc0_xing)
    enable_cycle = scenario.bc0_cycle + 80
    burst_xing = bc0_xing + scenario.orbit_len + 9
    quiet_from = burst_xing - scenario.late_margin
    hits = 48
    bursts = {}
    for link, phase in ((0, 1), (1, 3)):
        plan = scenario.plans[link]
        plan.delay = 0
        # the normal words resume with the header of the first crossing after the burst
        plan.silence(quiet_from, burst_xing + 4)
        start = scenario.cycle_of(burst_xing) + phase
        plan.extra.append((start, 1, 0, scenario.bcid(burst_xing) & 0xFF))
        plan.extra += [(start + 1 + index, 0, 0, hit_word(link, burst_xing, index)) for index in range(hits)]
        bursts[link] = start
    triggers_around(scenario, range(quiet_from - 2, burst_xing + 7))
    scenario.poisson(scenario.trigger_start(enable_cycle), scenario.cycle_of(quiet_from), mean_spacing=400)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=3900)
    env = await configured(dut, "relock_after_late_close_across_the_orbit_wrap", scenario, enable_cycle)
    await env.wait_until_cycle(bursts[1] + hits + 4)
    locked = await env.read("LOCKED")
    await env.finish(expect_lossless=[other for other in range(links) if other not in bursts], final=False)

    # The headers come within the lag of the late close, so the model must allow either order of the two. Either
    # way the burst's crossing holds all its hits with no flag.
    if scenario.bcid(burst_xing) != 9:
        env.problems.append(f"crossing {burst_xing} has bcid {scenario.bcid(burst_xing)}, the test needs 9")
    env.log.info("LOCKED %#x after the bursts", locked)
    for link in bursts:
        lists = env.last_model.lanes[link].lists
        late_list = lists.get(quiet_from - 1)
        if late_list is None or late_list.header_first is None:
            env.problems.append(f"link {link}: the model saw no header race with the late close of crossing "
                                f"{quiet_from - 1}")
        burst_list = lists.get(burst_xing)
        if (burst_list is None or not burst_list.exact or burst_list.flags or burst_list.dropped_options() != [0]
                or len(burst_list.stored) != hits):
            env.problems.append(f"link {link}: the model does not give the list of crossing {burst_xing} all "
                                f"{hits} hits with no flag and no drop")
    env.raise_problems()


@cocotb.test()
async def test_late_closes_in_a_row_raced_by_headers(dut):
    """Links 0 and 1 fall LATE_MARGIN crossings behind and stay there for eight crossings, so that every strobe
    takes h past the crossing they are in. Each sends the header of its next crossing one or six cycles after that
    strobe, in turn, and two hits after it. Each header may beat h to its late close or not, whatever the one
    before did, so a window can end at any of them. Every fragment must match the model."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 3600, seed_of(31), orbit_len=300, latency=40, max_delay=2)
    enable_cycle = scenario.bc0_cycle + 80
    margin = scenario.late_margin
    first_xing = scenario.xing_at(enable_cycle) + 60
    raced = range(first_xing, first_xing + 8)
    resume_xing = raced[-1] + margin + 3
    for link, phases in ((0, (1, 6)), (1, (6, 1))):
        plan = scenario.plans[link]
        plan.delay = 0
        plan.silence(first_xing, resume_xing - 1)
        for index, xing in enumerate(raced):
            start = scenario.cycle_of(xing + margin) + phases[index % 2]
            plan.extra.append((start, 1, 0, scenario.bcid(xing) & 0xFF))
            plan.extra += [(start + 1 + count, 0, 0, hit_word(link, xing, count)) for count in range(2)]
    triggers_around(scenario, range(first_xing - 2, raced[-1] + 3))
    scenario.poisson(scenario.trigger_start(enable_cycle), scenario.cycle_of(first_xing), mean_spacing=400)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=3100)
    env = await configured(dut, "late_closes_in_a_row_raced_by_headers", scenario, enable_cycle)
    await env.finish(expect_lossless=[link for link in range(links) if link > 1], final=False)

    # every raced header must have met a late close in the model, or the case is not exercised
    for link in (0, 1):
        lists = env.last_model.lanes[link].lists
        missed = [xing - 1 for xing in raced if lists.get(xing - 1) is None or lists[xing - 1].header_first is None]
        if missed:
            env.problems.append(f"link {link}: the model saw no header race with the late close of crossings "
                                f"{missed}")
    env.raise_problems()

