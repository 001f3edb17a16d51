"""Top-level tests of clustered links, each checked against the reference model."""

import random

import cocotb

from akt_check import beats_to_words, split_fragment
from akt_cluster import LANE_HIT, ClusterFinder, is_origin, split_size
from akt_ecc import DATA, DATA_CODE, POINTER, POINTER_CODE, inject_word
from akt_env import OKAY, PHYS, SLVERR, SPY, TestFailure, TopEnv
from akt_model import CLUSTER_COUNTER_BASE, CLUSTER_COUNTER_STRIDE, CLUSTER_COUNTERS, CLUSTER_ENABLE_ADDR
from akt_regs import (CLUSTER_BIT, ERROR, LATE, LINK_CAP_BASE, LINK_COUNTERS, LINK_RESERVE_BASE, LOST, ROI_BIT,
                      STATUS_IDLE, TRUNCATED, split_link_word)
from akt_scenario import Scenario
from akt_top_ecc_tests import check_capture, expected_capture, wait_used
from akt_top_measure_tests import write_measure
from akt_top_tests import knob, seed_of
from akt_traffic import (ClusterTraffic, add_babbler, build_strobes, cluster_plans, pixel_hit, poisson_triggers)

EXCUSING = LATE | ERROR | LOST


def cluster_counter_addr(link, name):
    return CLUSTER_COUNTER_BASE + CLUSTER_COUNTER_STRIDE * link + 4 * CLUSTER_COUNTERS.index(name)


def link_mask(links):
    return sum(1 << link for link in links)


def mixed_links(links):
    """Two links of every three clustered, link 0 among them."""
    return {link for link in range(links) if link % 3 != 1}


async def configured_clusters(dut, name, scenario, enable_cycle, clustered, extra=(), model_options=None):
    """Start, write the geometry and CLUSTER_ENABLE before the first BC0, and enable at enable_cycle."""
    env = TopEnv(dut, name, seed=scenario.rng.randrange(1 << 30))
    env.budget = scenario.cycles
    env.model_options = {"cluster_links": set(clustered), "cluster_register": True, **(model_options or {})}
    await env.start(scenario)
    await env.configure(scenario.orbit_len, scenario.latency, scenario.window, scenario.offset,
                        scenario.late_margin, ((CLUSTER_ENABLE_ADDR, link_mask(clustered)),) + tuple(extra))
    if env.cycle >= scenario.bc0_cycle:
        raise TestFailure(f"{name}: configuration ran to cycle {env.cycle}, past the first BC0")
    if enable_cycle is not None:
        await env.enable(at_cycle=enable_cycle)
    return env


async def finish_clustered(env, accounting=True, **options):
    """The usual end of a test, then the cluster counters and the pixel accounting."""
    await env.finish(final=False, **options)
    await check_cluster_counters(env)
    if accounting:
        check_pixel_accounting(env)


async def check_cluster_counters(env):
    # three reads a link after the budget the scenario set
    env.budget = max(env.budget, env.cycle) + 8 * len(CLUSTER_COUNTERS) * env.num_links if env.budget else 0
    expected = env.last_expect.cluster_counters
    values = []
    for link in range(env.num_links):
        seen = {name: await env.read(cluster_counter_addr(link, name)) for name in CLUSTER_COUNTERS}
        values.append(seen)
        for name in CLUSTER_COUNTERS:
            if seen[name] not in expected[link][name]:
                env.problems.append(f"link {link} {name} reads {seen[name]}, the model gives {expected[link][name]}")
    env.cluster_values = values
    return values


def finder_words(hits):
    """The finder's words for a list's hits, each with the cluster it belongs to."""
    finder = ClusterFinder()
    for hit in hits:
        finder.hit(0, hit)
    finder.close(0, 0)
    return [(word.data, word.cluster) for word in finder.out if word.kind == LANE_HIT]


def reader_pixels(words):
    """Pixels of whole clusters by the reader's rule, or None when an origin word has no size word."""
    pixels = 0
    index = 0
    while index < len(words):
        if is_origin(words[index]):
            if index + 1 == len(words):
                return None
            pixels += split_size(words[index + 1])["pixels"]
            index += 2
        else:
            pixels += 1
            index += 1
    return pixels


def account_list(hit_list, delivered):
    """Find k hits at the finder and s words stored that give the delivered words as a whole-cluster prefix, and
    return (s, delivered pixels, pixels of the dropped words, hits dropped before the finder), or None."""
    sent = len(hit_list.sent)
    for taken in range(len(hit_list.stored), hit_list.low_count() - 1, -1):
        words = finder_words(hit_list.stored[:taken])
        ends = [0]
        for index, (_, cluster) in enumerate(words):
            if index + 1 == len(words) or words[index + 1][1] is not cluster:
                ends.append(index + 1)
        for stored in sorted(ends, reverse=True):
            if [word for word, _ in words[:stored]] != delivered[:stored]:
                continue
            pixels = reader_pixels(delivered[:stored])
            if pixels is None:
                continue
            left = {id(cluster): cluster.pixels for _, cluster in words[stored:]}
            return stored, taken, pixels, sum(left.values()), sent - taken
    return None


def check_pixel_accounting(env):
    """Per clustered link and crossing of every unexpired fragment: the pixels of the delivered clusters, the
    pixels of the words dropped after the finder and the hits dropped before it add up to the hits the list
    took. Lists with a late, error or lost flag, whose counts are not their own crossing's, end the check of a
    part."""
    expect = env.last_expect
    clustered = set(expect.cluster_links)
    checked = 0
    for cls, label in ((PHYS, "physics"), (SPY, "spy")):
        for index, ((beats, _), fragment) in enumerate(zip(env.epoch.frames[cls], expect.fragments[cls])):
            trigger = fragment.trigger
            if trigger.expired or fragment.fillers or fragment.trailer_mask:
                continue
            _, parts, _ = split_fragment(beats_to_words(beats)[0], env.num_links)
            if not parts:
                continue
            for (word, delivered), part in zip(parts, fragment.links):
                link = part.link
                if link not in clustered or part.corrupted or link in env.unchecked_invariants:
                    continue
                lane = trigger.lanes[link]
                position = 0
                for xing in range(trigger.first, trigger.last + 1):
                    hit_list = lane.lists.get(xing)
                    if (hit_list is None or not hit_list.closed
                            or (hit_list.flags | hit_list.flags_opt) & EXCUSING
                            or (lane.diverged_from is not None and xing >= lane.diverged_from)):
                        break
                    found = account_list(hit_list, delivered[position:])
                    if found is None:
                        env.problems.append(f"{label} fragment {index} link {link} crossing {xing}: the words from "
                                            f"{position} on are no whole-cluster prefix of the list's clusters")
                        break
                    stored, taken, pixels, dropped_pixels, before = found
                    checked += 1
                    if pixels + dropped_pixels + before != len(hit_list.sent):
                        env.problems.append(f"{label} fragment {index} link {link} crossing {xing}: {pixels} "
                                            f"pixels delivered, {dropped_pixels} in dropped words and {before} "
                                            f"hits dropped before the finder, {len(hit_list.sent)} hits taken")
                    position += stored
                    if stored < len(finder_words(hit_list.stored[:taken])) or hit_list.flags:
                        break
    env.log.info("pixel accounting checked %d lists of clustered links", checked)
    if not checked:
        env.problems.append("the pixel accounting found no list of a clustered link to check")
    return checked


def clustered_headers(env):
    """Unexpired fragments with header bit 24 set and with it clear, with the cluster mask words seen."""
    with_bit = without = 0
    masks = set()
    for cls in (PHYS, SPY):
        for beats, _ in env.epoch.frames[cls]:
            words, _ = beats_to_words(beats)
            if not words or (words[0] >> 21) & 1:
                continue
            if (words[0] >> CLUSTER_BIT) & 1:
                with_bit += 1
                masks.add(words[4 + ((words[0] >> ROI_BIT) & 1)])
            else:
                without += 1
    return with_bit, without, masks


def flagged_parts(env, links, flag_mask):
    count = 0
    for cls in (PHYS, SPY):
        for (beats, _), fragment in zip(env.epoch.frames[cls], env.last_expect.fragments[cls]):
            if fragment.trigger.expired:
                continue
            _, parts, _ = split_fragment(beats_to_words(beats)[0], env.num_links)
            for (word, _), part in zip(parts or (), fragment.links):
                if part.link in links and split_link_word(word)["flags"] & flag_mask:
                    count += 1
    return count


@cocotb.test()
async def test_cluster_mixed_links_with_roi_accepts(dut):
    """Two links of three clustered, clusters of 1 to 6 pixels on them and single hits on the others, accepts and
    region-of-interest accepts of both classes, both ports stalled at random: every fragment as the model gives
    it, nothing lost, header bit 24 and the cluster mask word, the cluster counters and the pixel accounting."""
    links = len(dut.link_valid)
    cycles = knob("AKT_CLUSTER_CYCLES", 6000)
    clustered = mixed_links(links)
    plain = set(range(links)) - clustered
    scenario = Scenario(links, cycles, seed_of(70), orbit_len=300, latency=40)
    cluster_plans(scenario.plans, clustered)
    enable_cycle = scenario.bc0_cycle + 20
    start = scenario.trigger_start(enable_cycle)
    traffic_end = cycles - 1500
    scenario.next_id = poisson_triggers(scenario.triggers, scenario.timeline, scenario.rng, start, traffic_end - 300,
                                        mean_spacing=150, latency=scenario.latency, spy_fraction=0.3,
                                        id_base=scenario.next_id, spread=2, roi_fraction=0.4, num_links=links)

    # masks of plain links only, clustered links only, and one of each
    for index, mask in enumerate((link_mask(plain), link_mask(clustered), 0b11)):
        cycle = start + 200 + 300 * index
        xing = scenario.xing_at(cycle) - scenario.latency
        scenario.triggers.roi_accept(cycle, scenario.next_id, scenario.bcid(xing), mask, SPY if index == 1 else PHYS)
        scenario.next_id += 1
    scenario.backpressure(ready_probability=0.7)
    scenario.build(hits_until_cycle=traffic_end)
    env = await configured_clusters(dut, "cluster_mixed_links_with_roi_accepts", scenario, enable_cycle, clustered)
    await finish_clustered(env, expect_lossless=True)

    with_bit, without, masks = clustered_headers(env)
    env.log.info("fragments with header bit 24: %d, without: %d, cluster masks %s", with_bit, without, masks)
    if not with_bit or not without:
        env.problems.append(f"{with_bit} fragments with header bit 24 and {without} without, both kinds expected")
    if masks - {link_mask(clustered)}:
        env.problems.append(f"cluster mask words {sorted(masks)}, CLUSTER_ENABLE is {link_mask(clustered):#x}")
    sent = sum(env.cluster_values[link]["CLUSTERS_SENT"] for link in clustered)
    if sent < 100:
        env.problems.append(f"only {sent} clusters sent over the clustered links")
    env.raise_problems()


@cocotb.test()
async def test_cluster_quota_drops_and_truncation(dut):
    """Small LINK_RESERVE and LINK_CAP on three clustered links at a heavier load: pairs dropped together as
    quota drops, parts truncated and flagged and still whole clusters, the other links lossless."""
    links = len(dut.link_valid)
    cycles = max(knob("AKT_CLUSTER_CYCLES", 6000) - 1400, 3100)
    scenario = Scenario(links, cycles, seed_of(71), orbit_len=300, latency=37, max_delay=1)
    quota_links = {2 % links: (0, 4), 9 % links: (2, 5), 13 % links: (3, 3)}
    clustered = mixed_links(links) | set(quota_links)
    cluster_plans(scenario.plans, clustered)
    cluster_plans(scenario.plans, quota_links, mean_hits=3.5, traffic=ClusterTraffic(interleave=0.5))
    # The quota links run at the full word rate of a link. What would put a header past LATE_MARGIN is held back,
    # because a link that falls behind h unlocks and drops its hits before they reach the quota.
    for link in quota_links:
        scenario.plans[link].gap_probability = 0.0
        scenario.plans[link].max_lag = scenario.late_margin - 2
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.trigger_start(enable_cycle), cycles - 800, mean_spacing=150, lead=3)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=cycles - 600)
    extra = []
    for link, (reserve, cap) in quota_links.items():
        extra += [(LINK_RESERVE_BASE + 4 * link, reserve * links), (LINK_CAP_BASE + 4 * link, cap * links)]
    env = await configured_clusters(dut, "cluster_quota_drops_and_truncation", scenario, enable_cycle, clustered,
                                    extra=extra, model_options={"arrival_xings": 4})
    # the link counter reads at the end take about 600 cycles at 16 links
    env.budget += 6 * len(LINK_COUNTERS) * links
    await finish_clustered(env, expect_lossless=[link for link in range(links) if link not in quota_links])
    counters = env.last_counters[1]
    for link in quota_links:
        if counters[link]["QUOTA_DROPS"] < 30:
            env.problems.append(f"link {link}: only {counters[link]['QUOTA_DROPS']} quota drops")
    truncated = flagged_parts(env, set(quota_links), 0x1)
    env.log.info("quota links: %s quota drops, %d truncated parts",
                 [counters[link]["QUOTA_DROPS"] for link in quota_links], truncated)
    if truncated < 10:
        env.problems.append(f"only {truncated} truncated parts of the quota links")
    env.raise_problems()


@cocotb.test()
async def test_cluster_queue_overflow_behind_stalled_port(dut):
    """The physics port stalls past RING_DEPTH - retention crossings while clustered links keep sending: storage
    stops, the queues fill, pairs are dropped together as overflow drops and flagged, and everything after the
    stall is as the model gives it."""
    links = len(dut.link_valid)
    ring_depth = knob("AKT_RING_DEPTH", 512)
    stall_start = 1400
    # The queues start to fill once NOW is RING_DEPTH crossings past the held window, about 470 crossings into
    # the stall. At this load a queue with its finder and network takes 60 to 80 crossings to fill, so the stall
    # runs 100 crossings past RING_DEPTH.
    stall_end = stall_start + 10 * (ring_depth + 100)
    cycles = stall_end + 2600
    scenario = Scenario(links, cycles, seed_of(72), orbit_len=4000, latency=40)
    clustered = mixed_links(links)
    cluster_plans(scenario.plans, clustered, mean_hits=3.0)
    # At 3 pixels a crossing the clustered links run at a link's full word rate. The hits that would put them
    # past LATE_MARGIN are held back, so that the links stay locked and their hits reach the full queues.
    for link in clustered:
        scenario.plans[link].max_lag = scenario.late_margin - 2
    enable_cycle = scenario.bc0_cycle + 20
    held_xing = scenario.xing_at(stall_start + 10) - scenario.latency
    scenario.accept(stall_start + 10, held_xing, PHYS)
    # spy accepts over the last crossings of the stall, when the queues are full
    for back in (50, 30, 10):
        xing = scenario.xing_at(stall_end) - back
        scenario.accept(scenario.cycle_of(xing + scenario.latency) + 5, xing, SPY)
    scenario.poisson(scenario.trigger_start(enable_cycle), stall_end + 800, mean_spacing=600, spy_fraction=0.7)
    scenario.backpressure(ready_probability=0.9, phys_stalls=[(stall_start, stall_end)])
    scenario.build(hits_until_cycle=stall_end + 1000)
    env = await configured_clusters(dut, "cluster_queue_overflow_behind_stalled_port", scenario, enable_cycle,
                                    clustered)
    await env.wait_until_cycle(stall_end + 1800)
    await finish_clustered(env)
    counters = env.last_counters[1]
    overflow = {link: counters[link]["OVERFLOW_DROPS"] for link in clustered}
    env.log.info("overflow drops of the clustered links: %s", overflow)
    if sum(1 for value in overflow.values() if value) < len(clustered) // 2:
        env.problems.append(f"few clustered links overflowed their queues: {overflow}")
    if not flagged_parts(env, clustered, 0x1 | 0x8):
        env.problems.append("no part of a clustered link carries the truncated or lost flag")
    env.raise_problems()


@cocotb.test()
async def test_cluster_babbling_link(dut):
    """A clustered link at full rate on random recent crossings with far-off headers that unlock it, its hits of
    each crossing in one touching run: the other links lose nothing, and the babbling link's parts, counters and
    cluster counters are as the model gives them."""
    links = len(dut.link_valid)
    cycles = knob("AKT_CLUSTER_CYCLES", 6000)
    babbler = min(5, links - 1)
    clustered = mixed_links(links) | {babbler}
    scenario = Scenario(links, cycles, seed_of(73), orbit_len=300, latency=40)
    cluster_plans(scenario.plans, clustered)
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.trigger_start(enable_cycle), cycles - 1500, mean_spacing=200, spy_fraction=0.3)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=cycles - 1200)
    scenario.stimulus.clear_link(babbler)
    add_babbler(scenario.stimulus, scenario.timeline, babbler, random.Random(seed_of(74)), enable_cycle + 300,
                cycles - 1200)
    env = await configured_clusters(dut, "cluster_babbling_link", scenario, enable_cycle, clustered)
    env.unchecked_invariants = {babbler}
    await finish_clustered(env, expect_lossless=[link for link in range(links) if link != babbler])
    values = env.cluster_values[babbler]
    counters = env.last_counters[1][babbler]
    env.log.info("babbling link %d: %s, %s", babbler, counters, values)
    if counters["ERRORS"] < 3 or counters["UNLOCKED_DROPS"] < 20 or values["CLUSTERS_SENT"] < 20:
        env.problems.append(f"link {babbler} did not babble as planned: {counters}, {values}")
    env.raise_problems()


@cocotb.test()
async def test_cluster_order_error_in_strobe_cycle(dut):
    """A locked link's header in the cycle of a strobe, naming the crossing that strobe starts, on a clustered link
    and on one that is not: NOW as it stands in that cycle is the crossing before, so both count an order error,
    unlock, and relock on the next header."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 2600, seed_of(81), orbit_len=300, latency=40, max_delay=0)
    clustered = {0}
    for plan in scenario.plans:
        plan.fixed_hits = 0
    enable_cycle = scenario.bc0_cycle + 20
    xing = scenario.xing_at(enable_cycle) + 20
    for link in (0, 1):
        plan = scenario.plans[link]
        # the strobe of this cycle takes NOW from xing - 1 to xing
        plan.extra.append((scenario.cycle_of(xing), 1, 0, 0x5A5A00 << 8 | (scenario.bcid(xing) & 0xFF)))
        plan.headers_skipped.add(xing)
    scenario.accept(scenario.cycle_of(xing + scenario.latency) + 5, xing, PHYS)
    scenario.build(hits_until_cycle=2000)
    env = await configured_clusters(dut, "cluster_order_error_in_strobe_cycle", scenario, enable_cycle, clustered)
    await finish_clustered(env, accounting=False)
    # UNLOCKED_DROPS is checked against the model with every other counter. A link can also count a header of a
    # crossing before e that it sends after the enable, so only ERRORS has a fixed value here.
    counters = env.last_counters[1]
    for link in (0, 1):
        if counters[link]["ERRORS"] != 1:
            env.problems.append(f"link {link} counts ERRORS {counters[link]['ERRORS']}, the order error gives 1")
    parts = None
    if env.epoch.frames[PHYS]:
        _, parts, _ = split_fragment(beats_to_words(env.epoch.frames[PHYS][0][0])[0], links)
    for link in (0, 1):
        flags = split_link_word(parts[link][0])["flags"] if parts else None
        if flags != ERROR | TRUNCATED:
            env.problems.append(f"link {link} word flags {flags}, the unlock and relock give error and truncated")
    env.raise_problems()


def ecc_scenario(links, seed, lists, period):
    """Headers on every link every crossing, and only link 0's planned lists of hits. Returns the scenario and the
    enable crossing, with hits from crossing e + 2 on."""
    # the register reads at the end take about 800 cycles at 16 links
    scenario = Scenario(links, 17 * period + 1600, seed, orbit_len=400, latency=6, window=2, offset=0, late_margin=2,
                        bc0_xing=10, period=period)
    enable_cycle = scenario.bc0_cycle + 20
    first = scenario.xing_at(enable_cycle) + 1
    last_xing = scenario.xing_at(scenario.cycles) - 2
    stimulus = scenario.stimulus
    timeline = scenario.timeline
    build_strobes(stimulus, timeline)
    for link in range(links):
        for xing in range(first - 2, last_xing + 1):
            start = timeline.strobe_cycle(xing) + 3
            stimulus.add_word(start, link, 1, 0, (scenario.rng.getrandbits(24) << 8) | (timeline.bcid(xing) & 0xFF))
            hits = lists.get((link, xing - first), ())
            cycle = start + 2
            for index, hit in enumerate(hits):
                stimulus.add_word(cycle, link, 0, 0, hit)
                stimulus.sent_hits[link] += 1
                cycle += 2 + index % 2
            if cycle > timeline.strobe_cycle(xing + 1) + 3:
                raise TestFailure(f"link {link} crossing {xing}: {len(hits)} hits do not fit the period")
    scenario.built = True
    return scenario, enable_cycle, first


def pair_lists():
    """A three-pixel cluster, a lone hit and a two-pixel cluster, then a lone hit a crossing later."""
    first = [pixel_hit(2, 10, 20, 3), pixel_hit(2, 11, 21, 4), pixel_hit(2, 12, 20, 5), pixel_hit(3, 40, 40, 7),
             pixel_hit(4, 100, 7, 1), pixel_hit(4, 100, 8, 2)]
    return {(0, 2): first, (0, 3): [pixel_hit(5, 300, 600, 9)]}


def long_lists():
    """48 lone hits, so that the next crossing's first cluster has its origin word at place 48."""
    lone = [pixel_hit(1, 4 * index, 10 + 3 * (index % 2), 1 + index % 14) for index in range(48)]
    return {(0, 2): lone, (0, 3): [pixel_hit(6, 20, 30, 4), pixel_hit(6, 21, 30, 6), pixel_hit(7, 1, 1, 2)]}


@cocotb.test()
async def test_cluster_bank_errors_on_pairs(dut):
    """Double errors injected while idle into the first write of a bank after enable, on link 0's cluster words:
    the data of an early origin word, the link of an early origin word's cell (the part ends before the pair),
    and the link and data of an origin word at place 48 (late). Fragments, bank counters and ECC_CAPTURE."""
    links = len(dut.link_valid)
    # the 48 lone hits need a longer crossing period
    cases = [
        ("early origin data", pair_lists(), 40, 2, DATA, (12, 33), (1, 0)),
        ("early origin pointer", pair_lists(), 40, 2, POINTER, (3, 9), (1, 6)),
        ("late origin pointer", long_lists(), 140, 3, POINTER, (3, 9), (1, 0)),
        ("late origin data", long_lists(), 140, 3, DATA, (20, 35), (1, 0)),
    ]
    clustered = {0, 1 % links}
    env = None
    for index, (what, lists, period, offset, ram, bits, (trailer, fillers)) in enumerate(cases):
        scenario, enable_cycle, first = ecc_scenario(links, seed_of(75 + index), lists, period)
        xing = first + 2
        scenario.accept(scenario.cycle_of(xing + 4) + 20, xing, PHYS)
        bank = (first + offset) % links
        word = inject_word(bank, ram, *bits)
        name = f"cluster_bank_errors_{what.replace(' ', '_')}"
        if env is None:
            env = await configured_clusters(dut, name, scenario, None, clustered)
        else:
            await env.next_round(name, scenario, ((CLUSTER_ENABLE_ADDR, link_mask(clustered)),))
        await env.write("ECC_INJECT", word, expect=OKAY)
        await env.enable(at_cycle=enable_cycle)
        if env.epoch.enable_xings[-1] != first:
            raise TestFailure(f"{name}: enable crossing {env.epoch.enable_xings[-1]}, the plan needs {first}")
        await wait_used(env, f"the arm for the {what}", 2000)
        await env.wait_for(lambda: env.frames_seen(PHYS) >= 1, "the fragment over the injected list")
        code = DATA_CODE if ram == DATA else POINTER_CODE
        await check_capture(env, expected_capture(bank, ram, code.mask(list(bits))), f"after the {what}")
        # the pixel accounting leaves out parts with bank errors, which are all of these
        await finish_clustered(env, accounting=False)
        fragment = env.last_expect.fragments[PHYS][0]
        placed = [injection.description for injection in env.last_expect.injections]
        if fragment.trailer_mask != trailer or fragment.fillers != fillers or not all(placed):
            env.problems.append(f"the model places the {what} at {placed} with trailer {fragment.trailer_mask:#x} "
                                f"and {fragment.fillers} filler words, the plan {trailer:#x} and {fillers}")
        env.raise_problems()


@cocotb.test()
async def test_cluster_reset_in_mid_traffic_and_first_cycle(dut):
    """Reset with clusters held and fragments in flight, a read of CLUSTER_ENABLE and a link word in the first cycle
    after it, clustered traffic again, and a write of CLUSTER_ENABLE in the first cycle after a second reset."""
    links = len(dut.link_valid)
    clustered = mixed_links(links)
    first = Scenario(links, 3000, seed_of(76), orbit_len=300, latency=40)
    cluster_plans(first.plans, clustered, mean_hits=3.0)
    enable_cycle = first.bc0_cycle + 20
    first.poisson(first.trigger_start(enable_cycle), 2800, mean_spacing=100)
    first.backpressure(ready_probability=0.4)
    first.build()
    env = await configured_clusters(dut, "cluster_reset_in_mid_traffic", first, enable_cycle, clustered)
    await env.wait_for(lambda: env.frames_seen(PHYS) + env.frames_seen(SPY) >= 2 and env.sinks[PHYS].active,
                       "a fragment in flight", poll=1)

    second = Scenario(links, 3800, seed_of(77), orbit_len=300, latency=40)
    cluster_plans(second.plans, clustered)
    # a hit and a header of a clustered link in the first two cycles, ignored while the block is idle
    second.plans[0].extra += [(0, 0, 0, pixel_hit(1, 5, 5, 3)), (1, 1, 0, 0x17)]
    enable_cycle = second.bc0_cycle + 20
    second.poisson(second.trigger_start(enable_cycle), 2200, mean_spacing=150)
    second.backpressure(ready_probability=0.7)
    second.build(hits_until_cycle=2400)
    env.request_first_access("read", CLUSTER_ENABLE_ADDR)
    env.budget = 0
    env.rename("cluster_after_reset")
    await env.reset(3, second)
    env.budget = second.cycles
    env.check_epoch(env.epochs[-1], None, None, drained=False, partial=True)

    access, value, resp = await env.first_access_response()
    if access["ar"] != 0:
        env.problems.append(f"the read presented in the first cycle after reset was taken in cycle {access['ar']}")
    if value != 0 or resp != OKAY:
        env.problems.append(f"first-cycle read of CLUSTER_ENABLE returned {value:#x} with response {resp}")
    await env.configure(second.orbit_len, second.latency, second.window, second.offset, second.late_margin,
                        ((CLUSTER_ENABLE_ADDR, link_mask(clustered)),))
    await env.enable(at_cycle=enable_cycle)
    # the model ignores the words of the first two cycles, so its counters catch any count of them
    await finish_clustered(env, expect_lossless=True)

    env.request_first_access("write", CLUSTER_ENABLE_ADDR, 0x5 & ((1 << links) - 1))
    await env.reset(3)
    env.budget = 400
    access, _, resp = await env.first_access_response()
    if access["aw"] != 0 or access["w"] != 0 or resp != OKAY:
        env.problems.append(f"the first-cycle write of CLUSTER_ENABLE was taken in cycles {access['aw']} and "
                            f"{access['w']} with response {resp}")
    value = await env.read(CLUSTER_ENABLE_ADDR)
    if value != 0x5 & ((1 << links) - 1):
        env.problems.append(f"CLUSTER_ENABLE reads {value:#x} after the first-cycle write")
    env.raise_problems()


@cocotb.test()
async def test_cluster_disable_with_clusters_open(dut):
    """A disable in the middle of a crossing in which every clustered link holds several clusters, the drain, a
    refused write of CLUSTER_ENABLE during it, and a second enable with the same links clustered."""
    links = len(dut.link_valid)
    clustered = mixed_links(links)
    scenario = Scenario(links, 5000, seed_of(78), orbit_len=300, latency=40, max_delay=2)
    cluster_plans(scenario.plans, clustered, mean_hits=2.0, traffic=ClusterTraffic(interleave=0.6))
    enable_cycle = scenario.bc0_cycle + 20
    disable_xing = scenario.xing_at(1800)
    for link in clustered:
        plan = scenario.plans[link]
        for xing in range(disable_xing - plan.delay - 2, disable_xing - plan.delay + 2):
            plan.hit_counts[xing] = 2
    # the middle of the crossing of the links with no delay
    disable_cycle = scenario.cycle_of(disable_xing) + 7
    reenable_cycle = 2500
    scenario.poisson(scenario.trigger_start(enable_cycle), disable_cycle - 20, mean_spacing=120, spy_fraction=0.4)
    scenario.poisson(scenario.trigger_start(reenable_cycle), 3600, mean_spacing=150)
    scenario.backpressure(ready_probability=0.7)
    scenario.build(hits_until_cycle=3800)
    env = await configured_clusters(dut, "cluster_disable_with_clusters_open", scenario, enable_cycle, clustered)
    await env.wait_until_cycle(disable_cycle - 3)
    await env.write("CTRL", 0, expect=OKAY)
    await env.write(CLUSTER_ENABLE_ADDR, 0, expect=SLVERR)
    while not (await env.read("STATUS")) & STATUS_IDLE:
        await env.wait_cycles(32)
    if await env.read(CLUSTER_ENABLE_ADDR) != link_mask(clustered):
        env.problems.append("CLUSTER_ENABLE changed across the drain")
    await env.enable(at_cycle=reenable_cycle)
    await finish_clustered(env, expect_lossless=True)
    env.raise_problems()


def directed_crossings():
    """Hand-made crossings: five apart on one chip (the table full), a run of 70 touching pixels (the size
    limit), the lone hit with ToT 15 and every flag, and the worked example of the specification."""
    apart = [pixel_hit(9, 20 * index, 500, 5) for index in range(6)]
    run = [pixel_hit(4, 100 + index % 35, 200 + index // 35, 15) for index in range(70)]
    lone = [pixel_hit(15, 511, 1023, 15, 0x1F)]
    example = [pixel_hit(2, 10, 20, 3), pixel_hit(2, 11, 21, 4), pixel_hit(2, 13, 20, 2), pixel_hit(2, 12, 20, 5)]
    return [apart, run, lone, example]


@cocotb.test()
async def test_cluster_counters_and_register(dut):
    """CLUSTER_ENABLE's reset value, range and geometry rule, the cluster counters read-only and the words past
    them unmapped, and the counters of every link against the model after crossings that fill the table, reach
    the size limit, send the lone all-ones hit with ToT 14, and repeat the worked example."""
    links = len(dut.link_valid)
    clustered = {0, links - 1}
    scenario = Scenario(links, 4400, seed_of(79), orbit_len=300, latency=20, period=40, max_delay=1)
    cluster_plans(scenario.plans, clustered, mean_hits=1.5)
    enable_cycle = scenario.bc0_cycle + 20
    start_xing = scenario.xing_at(enable_cycle) + 4
    for link in clustered:
        plan = scenario.plans[link]
        for index, hits in enumerate(directed_crossings()):
            xing = start_xing + 6 * index
            # the run of 70 takes more than four periods, so the link skips the headers it spans
            for skipped in range(xing, xing + 6):
                plan.hit_counts[skipped] = 0
                if skipped > xing and skipped < xing + 5:
                    plan.headers_skipped.add(skipped)
            plan.extra += [(scenario.cycle_of(xing + plan.delay) + 12 + (5 * position) // 2, 0, 0, hit)
                           for position, hit in enumerate(hits)]
    for index in range(len(directed_crossings())):
        xing = start_xing + 6 * index
        scenario.accept(scenario.cycle_of(xing + scenario.latency + 1) + 5, xing, PHYS if index % 2 else SPY)
    scenario.poisson(scenario.trigger_start(enable_cycle), 3800, mean_spacing=400)
    scenario.build(hits_until_cycle=4000)
    env = TopEnv(dut, "cluster_counters_and_register", seed=seed_of(79))
    env.budget = scenario.cycles
    env.model_options = {"cluster_links": clustered, "cluster_register": True}
    await env.start(scenario)

    # register rules
    value = await env.read(CLUSTER_ENABLE_ADDR)
    if value:
        env.problems.append(f"CLUSTER_ENABLE reads {value:#x} after reset")
    if links < 32:
        await env.write(CLUSTER_ENABLE_ADDR, 1 << links, expect=SLVERR)
    await env.write(CLUSTER_ENABLE_ADDR, link_mask(clustered), strb_bytes=2, expect=SLVERR)
    for address in (cluster_counter_addr(0, "CLUSTERS_SENT"), cluster_counter_addr(links - 1, "SPLITS_SIZE")):
        await env.write(address, 0, expect=SLVERR)
    for address in (CLUSTER_COUNTER_BASE + 0x0C, CLUSTER_COUNTER_BASE + 0x1C,
                    CLUSTER_COUNTER_BASE + CLUSTER_COUNTER_STRIDE * (links - 1) + 0x10):
        seen = await env.read(address, expect_resp=SLVERR)
        if seen:
            env.problems.append(f"unmapped {address:#05x} reads {seen:#x}")
    if links < 16:
        await env.read(cluster_counter_addr(links, "CLUSTERS_SENT"), expect_resp=SLVERR)
    await env.configure(scenario.orbit_len, scenario.latency, scenario.window, scenario.offset, scenario.late_margin,
                        ((CLUSTER_ENABLE_ADDR, link_mask(clustered)),))
    value = await env.read(CLUSTER_ENABLE_ADDR)
    if value != link_mask(clustered):
        env.problems.append(f"CLUSTER_ENABLE reads {value:#x} after a write of {link_mask(clustered):#x}")
    await env.enable(at_cycle=enable_cycle)
    await env.write(CLUSTER_ENABLE_ADDR, 1, expect=SLVERR)
    await finish_clustered(env, expect_lossless=True)

    expected = env.last_expect.cluster_counters
    for link in clustered:
        for name in ("SPLITS_FULL", "SPLITS_SIZE"):
            if expected[link][name].lo < 1:
                env.problems.append(f"the model gives link {link} {name} {expected[link][name]}, the crossings "
                                    f"were planned to make at least one")
    for link in set(range(links)) - clustered:
        if any(env.cluster_values[link].values()):
            env.problems.append(f"link {link} is not clustered and counts {env.cluster_values[link]}")
    env.raise_problems()


def cluster_readout_scenario(links, cycles, seed):
    """The lossless run with clustering on every link: clusters of 1 to 6 pixels at two pixels a crossing, latency
    400, window 3, up to 8 crossings of skew, and accepts at 1 MHz for the given cycles from the first crossing
    that a window can reach. Returns the scenario, the enable cycle and the end of the accepts."""
    scenario = Scenario(links, cycles + 9000, seed, orbit_len=3564, latency=400, bc0_xing=12)
    cluster_plans(scenario.plans, set(range(links)))
    # A burst of large clusters on a link with 8 crossings of skew can put its next header past LATE_MARGIN, and
    # h then closes the crossing late. The hits that would do so are held back at the link to keep the run lossless.
    for plan in scenario.plans:
        plan.max_lag = scenario.late_margin - 2
    enable_cycle = scenario.bc0_cycle + 20
    start = scenario.trigger_start(enable_cycle, margin=2)
    scenario.next_id = poisson_triggers(scenario.triggers, scenario.timeline, scenario.rng, start, start + cycles,
                                        mean_spacing=400, latency=scenario.latency, spy_fraction=0.25,
                                        id_base=scenario.next_id, spread=0)
    scenario.build(hits_until_cycle=start + cycles + 600)
    return scenario, enable_cycle, start + cycles


async def cluster_readout(dut, cycles, name):
    links = len(dut.link_valid)
    scenario, enable_cycle, last_accept = cluster_readout_scenario(links, cycles, seed_of(80))
    env = await configured_clusters(dut, name, scenario, enable_cycle, range(links))
    await env.wait_until_cycle(last_accept)
    await finish_clustered(env, expect_lossless=True)
    readout = env.last_report["readout"]
    pixels = sum(scenario.stimulus.sent_hits)
    sent = sum(values["CLUSTERS_SENT"] for values in env.cluster_values)
    write_measure(env, f"clustered readout ({cycles} cycles, every link clustered): {env.last_report['fragments']} "
                       f"fragments, {pixels} pixels in {sent} clusters ({pixels / max(sent, 1):.2f} a cluster), "
                       f"{sum(scenario.stimulus.held_back)} pixels held back at the links to stay on time, hits "
                       f"lost {sum(env.last_report['hits_lost'].values())}, readout p50 {readout.get('p50')} p99.9 "
                       f"{readout.get('p99.9')} max {readout.get('max')} cycles (target under 600)")
    if env.last_report["expired"]:
        env.problems.append(f"{env.last_report['expired']} triggers expired, every window of this run fits the ring")
    if readout.get("count", 0) < cycles // 1000 or readout["p99.9"] >= 600:
        env.problems.append(f"readout time p99.9 {readout.get('p99.9')} cycles over {readout.get('count')} "
                            f"fragments, the target is under 600")
    env.raise_problems()


@cocotb.test()
async def test_cluster_readout_shortened(dut):
    """Clustering on every link at the lossless run's load, with accepts over about 10,000 cycles: no loss, every
    fragment as the model gives it, readout p99.9 under 600 cycles."""
    await cluster_readout(dut, knob("AKT_CLUSTER_SHORT_CYCLES", 10000), "cluster_readout_shortened")


@cocotb.test()
async def test_cluster_readout_100k_cycles(dut):
    """The same over 100,000 cycles."""
    await cluster_readout(dut, knob("AKT_LONG_CYCLES", 100000), "cluster_readout_100k_cycles")
