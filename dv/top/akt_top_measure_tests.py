"""Long top-level runs that measure the targets: isolation from a babbling link, and fair sharing."""

import random

import cocotb

from akt_check import SentRuns, beats_to_words, split_fragment, unflagged_part_problems
from akt_env import PHYS, SPY, TestFailure, percentiles
from akt_model import readout_cycles
from akt_regs import OPCODE_ACCEPT, OPCODE_ROI_ACCEPT, link_counter_addr, split_link_word
from akt_scenario import Scenario
from akt_top_tests import configured, knob, seed_of
from akt_traffic import add_babbler, add_wild_babbler, poisson_triggers

BABBLER = 5


def lossless_scenario(links, cycles, roi_fraction=0.0):
    """The lossless run: 75 % load, up to 8 crossings of skew, latency 400, window 3, accepts at 1 MHz."""
    scenario = Scenario(links, cycles + 9000, seed_of(13), orbit_len=3564, latency=400, bc0_xing=12)
    enable_cycle = scenario.bc0_cycle + 20
    scenario.next_id = poisson_triggers(scenario.triggers, scenario.timeline, scenario.rng,
                                        scenario.trigger_start(enable_cycle, margin=2), enable_cycle + cycles,
                                        mean_spacing=400, latency=scenario.latency, spy_fraction=0.25,
                                        id_base=scenario.next_id, spread=0, roi_fraction=roi_fraction,
                                        num_links=links)
    scenario.build(hits_until_cycle=enable_cycle + cycles + 600)
    return scenario, enable_cycle


def write_measure(env, line):
    with open(env.report_dir / "readout_report.txt", "a") as report:
        report.write(line + "\n")
    env.log.info("%s", line)


@cocotb.test()
async def test_isolation_babbling_link(dut):
    """The lossless run, then the same twice with one link babbling at full rate on random crossings: the others
    lose nothing, their readout p99.9 rises at most 10 %, and every part of the babbling link without a flag holds
    all the hits of each header it carries."""
    links = len(dut.link_valid)
    cycles = knob("AKT_LONG_CYCLES", 100000)
    scenario, enable_cycle = lossless_scenario(links, cycles)
    env = await configured(dut, "isolation_baseline", scenario, enable_cycle)
    await env.finish(expect_lossless=True, final=False)
    baseline = env.last_report["readout"]

    env.unchecked_invariants = {BABBLER}
    babbled = await babbling_epoch(env, links, cycles, "isolation_babbling_link", add_babbler, 14)
    report(env, "recent crossings", baseline, cycles)
    check_unflagged_losses(env)
    check_babbler_parts(env, babbled, "recent crossings")

    # the same once more, with headers of random low bits in no order, which the model follows
    # only until the first lock decided at a bound
    env.model_options = {"wild_links": {BABBLER}}
    wild = await babbling_epoch(env, links, cycles, "isolation_wild_babbling_link", add_wild_babbler, 15)
    report(env, "random low bits", baseline, cycles)
    check_babbler_parts(env, wild, "random low bits", need_hits=False)
    env.raise_problems()


async def babbling_epoch(env, links, cycles, name, add, seed):
    """The lossless scenario once more, with the babbler that add builds in place of link BABBLER. The other links
    must lose nothing."""
    scenario, enable_cycle = lossless_scenario(links, cycles)
    scenario.stimulus.clear_link(BABBLER)
    add(scenario.stimulus, scenario.timeline, BABBLER, random.Random(seed_of(seed)), enable_cycle + 400,
        enable_cycle + cycles + 600)
    await env.next_round(name, scenario)
    await env.enable(at_cycle=enable_cycle)
    await env.finish(expect_lossless=[link for link in range(links) if link != BABBLER], final=False)
    return scenario


def report(env, kind, baseline, cycles):
    babbling = env.last_report["readout"]
    counters = env.last_counters[1][BABBLER]
    if not baseline.get("count") or not babbling.get("count"):
        env.problems.append(f"no readout time to compare ({kind}): {baseline}, {babbling}")
        return
    rise = babbling["p99.9"] / baseline["p99.9"] - 1
    write_measure(env, f"isolation ({kind}): readout p99.9 {baseline['p99.9']} cycles without and "
                       f"{babbling['p99.9']} with link {BABBLER} babbling ({100 * rise:+.1f} %, target at most "
                       f"+10 %); babbling link: {counters['HITS_STORED']} stored, {counters['UNLOCKED_DROPS']} "
                       f"unlocked drops, {counters['ERRORS']} errors, {counters['QUOTA_DROPS']} quota drops, "
                       f"{counters['LATE_HITS']} late; model lost track of links {env.last_expect.diverged}")
    if (counters["ERRORS"] < cycles // 1000 or counters["HITS_STORED"] < cycles // 500
            or counters["UNLOCKED_DROPS"] < cycles // 100):
        env.problems.append(f"link {BABBLER} did not babble as planned ({kind}): {counters}")
    if rise > 0.10:
        env.problems.append(f"readout p99.9 rose by {100 * rise:.1f} % with a babbling link ({kind}), "
                            f"the target is 10 %")


@cocotb.test()
async def test_fair_sharing_pool_exhausted(dut):
    """Every link at full rate with retention 919 on the 1024-crossing ring, so the shared pool runs out; each link's
    stored hits over the exhausted span within 5 % of every other's."""
    await fair_sharing(dut, knob("AKT_FAIR_CYCLES", 30000), "fair_sharing_pool_exhausted")


@cocotb.test()
async def test_fair_sharing_shortened(dut):
    """The fair-sharing run shortened to 20,000 cycles for CI. It measures from about cycle 9,900 to cycle 18,500, in
    which every link meets the exhausted pool."""
    await fair_sharing(dut, knob("AKT_FAIR_SHORT_CYCLES", 20000), "fair_sharing_shortened")


@cocotb.test()
async def test_lossless_and_isolation_shortened(dut):
    """The lossless run and the babbling-link runs on recent crossings and on headers of random low bits,
    shortened to 10,000 cycles each for CI, 12 fragments each: no hit lost and every fragment as the model gives
    it, readout p99.9 under 600 cycles, and with link 5 babbling the others lose nothing, every loss of link 5 is
    flagged and the others' p99.9 rises at most 10 %."""
    links = len(dut.link_valid)
    cycles = knob("AKT_SHORT_CYCLES", 10000)
    scenario, enable_cycle = lossless_scenario(links, cycles)
    env = await configured(dut, "lossless_shortened", scenario, enable_cycle)
    await env.finish(expect_lossless=True, final=False)
    baseline = env.last_report["readout"]
    write_measure(env, f"lossless ({cycles} cycles): {env.last_report['fragments']} fragments, hits lost "
                       f"{sum(env.last_report['hits_lost'].values())}, readout p50 {baseline.get('p50')} p99.9 "
                       f"{baseline.get('p99.9')} cycles (target under 600)")
    if baseline.get("count", 0) < cycles // 1000 or baseline["p99.9"] >= 600:
        env.problems.append(f"readout time p99.9 {baseline.get('p99.9')} cycles over {baseline.get('count')} "
                            f"fragments, the target is under 600")

    env.unchecked_invariants = {BABBLER}
    babbled = await babbling_epoch(env, links, cycles, "isolation_shortened", add_babbler, 14)
    report(env, f"recent crossings, {cycles} cycles", baseline, cycles)
    check_unflagged_losses(env)
    check_babbler_parts(env, babbled, f"recent crossings, {cycles} cycles")

    # headers of random low bits, which the model stops following
    env.model_options = {"wild_links": {BABBLER}}
    wild = await babbling_epoch(env, links, cycles, "isolation_wild_shortened", add_wild_babbler, 15)
    report(env, f"random low bits, {cycles} cycles", baseline, cycles)
    check_babbler_parts(env, wild, f"random low bits, {cycles} cycles", need_hits=False)
    env.raise_problems()


@cocotb.test()
async def test_roi_accepts_100k_cycles_readout_time(dut):
    """The 100,000-cycle lossless run with half of the accepts region-of-interest accepts, each with a random
    non-empty mask: no hit lost, every fragment as the model gives it, readout p99.9 under 600 cycles."""
    await roi_accepts(dut, knob("AKT_LONG_CYCLES", 100000), "roi_accepts_100k_cycles_readout_time")


@cocotb.test()
async def test_roi_accepts_readout_time_shortened(dut):
    """The masked lossless run shortened for CI to 20,000 cycles, about 40 fragments."""
    await roi_accepts(dut, knob("AKT_ROI_SHORT_CYCLES", 20000), "roi_accepts_readout_time_shortened")


async def roi_accepts(dut, cycles, name):
    links = len(dut.link_valid)
    scenario, enable_cycle = lossless_scenario(links, cycles, roi_fraction=0.5)
    planned = sum(1 for _, word in scenario.triggers.items if word >> 60 == OPCODE_ROI_ACCEPT)
    accepts = sum(1 for _, word in scenario.triggers.items if word >> 60 in (OPCODE_ACCEPT, OPCODE_ROI_ACCEPT))
    env = await configured(dut, name, scenario, enable_cycle)

    # run the full span of traffic even when the last accept comes early
    await env.wait_until_cycle(enable_cycle + cycles)
    await env.finish(expect_lossless=True, final=False)
    readout = env.last_report["readout"]
    lost = sum(env.last_report["hits_lost"].values())
    taken = env.last_counters[0]["ROI_ACCEPTS"]
    kinds = {}
    for kind, masked in (("masked", True), ("plain", False)):
        times = sorted(readout_cycles(trigger) for trigger in env.last_expect.triggers
                       if (trigger.mask is not None) == masked and not trigger.expired
                       and readout_cycles(trigger) is not None)
        kinds[kind] = percentiles(times)
    write_measure(env, f"region-of-interest accepts ({cycles} cycles): {env.last_report['fragments']} fragments, "
                       f"{planned} of {accepts} accepts masked, ROI_ACCEPTS {taken}, hits lost {lost}, readout "
                       f"p50 {readout.get('p50')} p99.9 {readout.get('p99.9')} max {readout.get('max')} cycles "
                       f"(target under 600); masked p50 {kinds['masked'].get('p50')} max "
                       f"{kinds['masked'].get('max')}, plain p50 {kinds['plain'].get('p50')} max "
                       f"{kinds['plain'].get('max')}")

    # a draw of the masks that leaves a class of accept out measures nothing new
    if not 0 < planned < accepts:
        env.problems.append(f"{planned} of {accepts} accepts are region-of-interest accepts")
    if env.last_report["expired"]:
        env.problems.append(f"{env.last_report['expired']} triggers expired, every window of this run fits the ring")
    if taken != planned:
        env.problems.append(f"ROI_ACCEPTS reads {taken}, {planned} region-of-interest accepts were sent")
    if readout.get("count", 0) < cycles // 1000 or readout["p99.9"] >= 600:
        env.problems.append(f"readout time p99.9 {readout.get('p99.9')} cycles over {readout.get('count')} "
                            f"fragments, the target is under 600")
    env.raise_problems()


def unflagged_losses(env, link):
    """Fragments in which the link delivered fewer hits than it sent in the window with no flag set."""
    found = []
    for cls in (PHYS, SPY):
        for (beats, _), fragment in zip(env.epoch.frames[cls], env.last_expect.fragments[cls]):
            if fragment.trigger.expired:
                continue
            _, parts, _ = split_fragment(beats_to_words(beats)[0], env.num_links)
            if not parts:
                continue
            word, hits = parts[link]
            sent = fragment.links[link].sent
            if sent is not None and len(hits) < len(sent) and not split_link_word(word)["flags"]:
                found.append(fragment.trigger.describe())
    return found


def check_unflagged_losses(env):
    """Hold the babbling link's parts against the hits the model knows it sent in each window."""
    unflagged = unflagged_losses(env, BABBLER)
    if unflagged:
        env.problems.append(f"link {BABBLER} lost hits with no flag in {len(unflagged)} fragments, first "
                            f"{unflagged[0]}")


def check_babbler_parts(env, scenario, kind, need_hits=True):
    """Hold every part of the babbling link against the runs of hits it sent after each header, with no model of
    its crossings. A part without the lost, error, late and truncated flags must carry whole runs. need_hits asks
    for at least one such part with hits. We leave it off for the babbler on random low bits, which is locked too
    seldom for all the lists of a window to close without a flag."""
    timeline = scenario.timeline
    sent = SentRuns([(timeline.now_at(cycle), header, error, data)
                     for cycle, link, header, error, data in scenario.stimulus.records() if link == BABBLER])
    checked = flagged = carrying = hits_checked = 0
    losses = []
    for cls in (PHYS, SPY):
        for index, ((beats, _), fragment) in enumerate(zip(env.epoch.frames[cls], env.last_expect.fragments[cls])):
            trigger = fragment.trigger
            header, parts, errors = split_fragment(beats_to_words(beats)[0], env.num_links, tail=[])
            if header is None or (parts is None and not header["expired"]):
                env.problems.append(f"babbling link ({kind}): fragment {index} of port {cls} cannot be split "
                                    f"into parts: {errors}")
                continue
            if header["expired"]:
                continue
            order = [link for link in range(env.num_links) if header["mask"] is None or header["mask"] >> link & 1]
            if BABBLER not in order:
                continue
            word, hits = parts[order.index(BABBLER)]
            if header["cluster_mask"] is not None and header["cluster_mask"] >> BABBLER & 1:
                env.problems.append(f"babbling link ({kind}): {trigger.describe()} carries cluster words, which "
                                    f"are not hits")
                continue
            # MASK_LINKS stays 0 in these runs, so a masked part can only be a fault
            masked = header["masked_links"] is not None and bool(header["masked_links"] >> BABBLER & 1)
            if masked:
                env.problems.append(f"babbling link ({kind}): {trigger.describe()} marks the link masked with "
                                    f"MASK_LINKS at 0")
            checked += 1
            problems = unflagged_part_problems(word, hits, sent, trigger.first, trigger.last, masked)
            if problems is None:
                flagged += 1
                continue
            carrying += bool(hits)
            hits_checked += len(hits)
            if problems:
                losses.append(f"{trigger.describe()}, link word {word:#010x}: {'; '.join(problems)}")

    unflagged = checked - flagged
    write_measure(env, f"babbling link {BABBLER} parts ({kind}): {checked} checked, {flagged} flagged, {unflagged} "
                       f"unflagged ({carrying} of them with {hits_checked} hits), {len(losses)} unflagged losses "
                       f"(target 0)")
    for line in losses[:20]:
        env.log.error("unflagged loss: %s", line)
    if losses:
        env.problems.append(f"link {BABBLER} lost hits with no flag in {len(losses)} parts ({kind}), first "
                            f"{losses[0]}")
    if not checked:
        env.problems.append(f"no part of link {BABBLER} was checked ({kind})")
    elif need_hits and not carrying:
        env.problems.append(f"no part of link {BABBLER} without a flag carried hits ({kind}), so no run was checked")


async def fair_sharing(dut, cycles, name):
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 1024)
    late_margin = 16
    latency = ring_depth - 8 - late_margin - 3 - 97
    scenario = Scenario(links, cycles, seed_of(41), orbit_len=3564, latency=latency, gap_probability=0.0)
    for plan in scenario.plans:
        plan.fixed_hits = 3
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.cycle_of(scenario.xing_at(enable_cycle) + latency + 8), cycles - 1500,
                     mean_spacing=400, spy_fraction=0.25, spread=0)
    scenario.build(hits_until_cycle=cycles - 1200)
    retention = scenario.retention
    per_bank = 3 * retention / links
    if per_bank <= 128:
        raise TestFailure(f"retention {retention} holds {per_bank:.0f} cells of each link per bank, "
                          f"which leaves the pool unexhausted")
    env = await configured(dut, name, scenario, enable_cycle)

    async def snapshot():
        values = []
        for link in range(links):
            values.append((await env.read(link_counter_addr(link, "HITS_STORED")),
                           await env.read(link_counter_addr(link, "QUOTA_DROPS"))))
        return values

    # the pool is full after about 2048 / 3 crossings; measure well past that
    first_cycle = enable_cycle + 10 * (2048 // 3 + 300)
    last_cycle = cycles - 1500
    await env.wait_until_cycle(first_cycle)
    before = await snapshot()
    await env.wait_until_cycle(last_cycle)
    after = await snapshot()
    await env.finish(final=False)

    stored = [after[link][0] - before[link][0] for link in range(links)]
    dropped = [after[link][1] - before[link][1] for link in range(links)]
    spread = max(stored) / min(stored) - 1 if min(stored) else float("inf")
    write_measure(env, f"fair sharing: cycles {first_cycle} to {last_cycle}, retention {retention}, stored hits "
                       f"per link {min(stored)} to {max(stored)} (spread {100 * spread:.2f} %, target within 5 %), "
                       f"quota drops per link {min(dropped)} to {max(dropped)}")
    if min(dropped) == 0:
        env.problems.append(f"a link had no quota drop in the measured span, so the pool was not exhausted: "
                            f"{dropped}")
    if spread > 0.05:
        env.problems.append(f"stored hits per link range from {min(stored)} to {max(stored)}, "
                            f"{100 * spread:.2f} % apart, the target is 5 %")
    env.raise_problems()
