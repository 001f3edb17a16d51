"""Unit tests of the matcher and fragment builder against the fragment model."""

import collections
import math
import random

import cocotb
from cocotb.triggers import FallingEdge

import fragment_model as model
from matcher_env import ImageBuilder, MatcherEnv, read

# About 96 hits in a window of 3 crossings at 16 links
TYPICAL_LIST_HITS = 2.0

# akt_pkg's MaxTrig, the triggers in flight over both classes
MAX_TRIG = 16


def geometry(dut):
    # The build's parameters, so the tags the model writes match the ring the
    # design was built for
    num_links = int(dut.NUM_LINKS.value)
    ring_depth = int(dut.RING_DEPTH.value)
    assert num_links == len(dut.walk_req_valid)
    return num_links, ring_depth


def make_rng(offset):
    return random.Random(cocotb.RANDOM_SEED * 7919 + offset)


def fill_random(builder, rng, base, span, mean_hits=2.0, flag_rate=0.0, stale_rate=0.0,
                big_rate=0.0, masked_rate=0.0):
    """Lists for every link of crossings base .. base + span - 1."""
    image = builder.image
    for index in range(span):
        xing = (base + index) & model.XING_MASK
        for link in range(image.num_links):
            count = poisson(rng, mean_hits)
            if rng.random() < big_rate:
                count = rng.randrange(8, 40)
            flags = 0
            dropped = 0
            if rng.random() < flag_rate:
                flags = rng.choice([model.TRUNCATED, model.LATE, model.ERROR, model.LOST,
                                    model.TRUNCATED | model.LOST])
                dropped = rng.randrange(0, 50) if flags & model.TRUNCATED else 0
            stale = rng.random() < stale_rate
            masked = masked_rate > 0 and rng.random() < masked_rate
            bank = (xing + link) % image.num_links
            count = min(count, builder.cells_left(bank) - 64)
            builder.put_list(xing, link, max(count, 0), dropped, flags, stale, masked=masked)


def poisson(rng, mean):
    limit = math.exp(-mean)
    count = 0
    product = rng.random()
    while product > limit:
        count += 1
        product *= rng.random()
    return count


def random_trigger(rng, trig_id, base, span, max_window=6, expired_rate=0.1, spy_rate=0.5):
    window = rng.randrange(1, max_window + 1)
    first = base + rng.randrange(0, span - window + 1)
    expired = rng.random() < expired_rate
    return model.Trigger(trig_id=trig_id, trig_class=int(rng.random() < spy_rate),
                         first=first, window=window, offset=rng.randrange(0, window),
                         bcid=rng.randrange(4096), orbit=rng.getrandbits(32),
                         expired=expired, cmd_error=expired and rng.random() < 0.3)


def link_words(words, num_links):
    found = []
    index = 4
    for _ in range(num_links):
        found.append(words[index])
        index += 1 + (words[index] & 0xFFF)
    return found


async def run_error_triggers(dut, image, rng, triggers):
    """Triggers over banks with errors, under backpressure on every side."""
    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=0.8, bank_ready=0.7,
                     port_ready=(0.8, 0.6), spy_weight=4)
    await env.start()
    release = 0
    for trigger in triggers:
        release += rng.choice([0, 10, 60])
        env.add_trigger(trigger, release)
    await env.run(200000)
    dut._log.info(f"{len(env.done)} fragments, {env.checked_beats} beats checked")
    check_clean(env)
    assert len(env.done) == len(triggers)


def check_clean(env):
    assert not env.errors, f"{len(env.errors)} errors, first: {env.errors[0]}"
    assert env.outstanding() == 0, "fragments still missing at the end"
    assert not env.read_done_needed, "read_done missing at the end"
    assert read(env.dut.port_idle) == 3, "ports not idle at the end"


def percentile(values, fraction):
    ordered = sorted(values)
    index = min(len(ordered) - 1, math.ceil(fraction * len(ordered)) - 1)
    return ordered[index]


@cocotb.test()
async def test_random_traffic(dut):
    """Random lists, flags, stale tags, both classes, expired triggers, backpressure."""
    rng = make_rng(1)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = (1 << 32) - 40
    span = 90
    fill_random(builder, rng, base, span, mean_hits=2.0, flag_rate=0.08, stale_rate=0.02,
                big_rate=0.03)

    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=0.7, bank_ready=0.6,
                     port_ready=(0.7, 0.5), spy_weight=4)
    await env.start()
    release = 0
    for trig_id in range(160):
        release += rng.choice([0, 0, 5, 30, 120])
        env.add_trigger(random_trigger(rng, 1000 + trig_id, base, span, max_window=8),
                        release)
    await env.run(200000)
    dut._log.info(f"{len(env.done)} fragments, {env.checked_beats} beats checked, "
                  f"{env.cycle} cycles, {env.order_checks} banks with lists waiting together")
    check_clean(env)
    assert len(env.done) == 160
    assert env.order_checks > 0, "no two lists waited for one bank"


@cocotb.test()
async def test_truncation_cases(dut):
    """First list truncated, middle list late, error and lost, stale tag, widest window."""
    rng = make_rng(2)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 5000
    fill_random(builder, rng, base, 40, mean_hits=2.5)

    # Link 0: first list truncated with drops, later lists cut
    builder.put_list(base, 0, 3, dropped=7, flags=model.TRUNCATED)
    builder.put_list(base + 1, 0, 4)
    builder.put_list(base + 2, 0, 2, dropped=1)
    # Link 1: middle list late
    builder.put_list(base, 1, 2)
    builder.put_list(base + 1, 1, 3, flags=model.LATE)
    builder.put_list(base + 2, 1, 5)
    # Link 2: last list with error, earlier complete
    builder.put_list(base, 2, 1)
    builder.put_list(base + 1, 2, 0)
    builder.put_list(base + 2, 2, 6, flags=model.ERROR)
    # Link 3: empty first list with lost flag
    builder.put_list(base, 3, 0, flags=model.LOST)
    builder.put_list(base + 1, 3, 3)
    if num_links >= 8:
        # Link 4: stale middle entry
        builder.put_list(base + 1, 4, 3, stale=True)
        # Link 5: flagged lists with nothing after them, drops saturate
        builder.put_list(base + 2, 5, 2, dropped=4095, flags=model.TRUNCATED)
        builder.put_list(base + 1, 5, 0, dropped=4000, flags=model.TRUNCATED)
    else:
        builder.put_list(base + 1, 3, 3, stale=True)

    # A directory latency past the read credits
    env = MatcherEnv(dut, image, rng, dir_latency=11, port_ready=(0.8, 0.8))
    await env.start()
    triggers = [
        model.Trigger(1, 0, base, 3, offset=1, bcid=17, orbit=3),
        model.Trigger(2, 1, base, 3, offset=2, bcid=18, orbit=3),
        model.Trigger(3, 0, base + 1, 1, offset=0, bcid=19, orbit=3),
        model.Trigger(4, 0, base, 15, offset=7, bcid=20, orbit=3),
        model.Trigger(5, 1, base + 20, 15, offset=14, bcid=21, orbit=4),
        model.Trigger(6, 0, base, 3, expired=True, cmd_error=True, bcid=4095),
        model.Trigger(7, 1, base + 2, 2, offset=1, bcid=22, orbit=4),
    ]
    for trigger in triggers:
        env.add_trigger(trigger)
    await env.run(20000)
    check_clean(env)
    assert len(env.done) == len(triggers)

    # The model's own view of the directed cases
    words, _ = model.fragment_words(image, triggers[0])
    found = link_words(words, num_links)
    assert found[0] & 0xFFF == 3 and (found[0] >> 12) & 0xFFF == 7 + 1 + 4 + 2
    assert found[1] & 0xFFF == 5 and (found[1] >> 24) & 0xF == model.LATE | model.TRUNCATED
    assert found[2] & 0xFFF == 7 and (found[2] >> 24) & 0xF == model.ERROR


@cocotb.test()
async def test_hit_cap(dut):
    """A link's part stops at 4095 hits, the rest counted as dropped."""
    rng = make_rng(3)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 70000
    fill_random(builder, rng, base, 4, mean_hits=1.0)
    builder.put_list(base, 1, 2000)
    builder.put_list(base + 1, 1, 2000, dropped=3)
    builder.put_list(base + 2, 1, 500)
    if num_links >= 8:
        # Exactly 4095 hits: no cut, no truncated flag
        builder.put_list(base + 1, 4, 1900)
        builder.put_list(base + 2, 4, 1900)
        builder.put_list(base + 3, 4, 295)

    env = MatcherEnv(dut, image, rng, dir_latency=1, bank_ready=0.9, port_ready=(0.9, 0.9))
    await env.start()
    env.add_trigger(model.Trigger(11, 0, base, 3, offset=1, bcid=100))
    env.add_trigger(model.Trigger(12, 1, base + 1, 3, offset=1, bcid=101))
    env.add_trigger(model.Trigger(13, 0, base + 1, 2, offset=0, bcid=102))
    await env.run(60000)
    check_clean(env)
    words, _ = model.fragment_words(image, model.Trigger(11, 0, base, 3))
    link_word = link_words(words, num_links)[1]
    assert link_word & 0xFFF == 4095 and (link_word >> 12) & 0xFFF == 405 + 3
    assert (link_word >> 24) & model.TRUNCATED
    if num_links >= 8:
        words, _ = model.fragment_words(image, model.Trigger(14, 0, base + 1, 3))
        link_word = link_words(words, num_links)[4]
        assert link_word & 0xFFF == 4095 and (link_word >> 12) & 0xFFF == 0
        assert not (link_word >> 24) & model.TRUNCATED
        env.add_trigger(model.Trigger(14, 0, base + 1, 3, offset=0, bcid=103))
        await env.run(30000)
        check_clean(env)


@cocotb.test()
async def test_readout_time(dut):
    """Readout time at about 96 hits a fragment and a trigger every 400 cycles."""
    rng = make_rng(4)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 123456
    span = 200
    fill_random(builder, rng, base, span, mean_hits=TYPICAL_LIST_HITS)

    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=0.8, bank_ready=0.6,
                     port_ready=(1.0, 1.0), spy_weight=2)
    await env.start()
    triggers = int(cocotb.plusargs.get("READOUT_TRIGGERS", 400))
    release = 0
    for trig_id in range(triggers):
        release += max(1, round(rng.expovariate(1 / 400)))
        first = base + rng.randrange(0, span - 3)
        env.add_trigger(model.Trigger(trig_id, 0, first, 3, offset=1, bcid=trig_id % 3564),
                        release)
    await env.run(release + 20000)
    check_clean(env)
    latencies = [end - start + 1 for _, start, end, _ in env.done]
    overheads = [end - start + 1 - beats for _, start, end, beats in env.done]
    beats = [count for _, _, _, count in env.done]
    first_beats = [trigger.first_beat - start for trigger, start, _, _ in env.done]
    p999 = percentile(latencies, 0.999)
    dut._log.info(
        f"readout over {len(latencies)} fragments (mean {sum(beats) / len(beats):.1f} beats): "
        f"median {percentile(latencies, 0.5)}, 99th {percentile(latencies, 0.99)}, "
        f"99.9th {p999}, max {max(latencies)} cycles; overhead above the beat count "
        f"min {min(overheads)}, median {percentile(overheads, 0.5)}; first beat after "
        f"min {min(first_beats)}, median {percentile(first_beats, 0.5)} cycles")
    assert p999 < 600, f"99.9th percentile readout {p999} cycles"


@cocotb.test()
async def test_output_rate(dut):
    """Back-to-back fragments come out at two words a cycle once the first has left."""
    num_links, ring_depth = geometry(dut)
    for bank_ready in (1.0, 0.75, 0.6):
        rng = make_rng(5)
        image = model.BufferImage(num_links, ring_depth)
        builder = ImageBuilder(image, rng)
        base = 900
        span = 60
        fill_random(builder, rng, base, span, mean_hits=TYPICAL_LIST_HITS)
        env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=1.0, bank_ready=bank_ready,
                         port_ready=(1.0, 1.0))
        await env.start()
        for trig_id in range(40):
            env.add_trigger(model.Trigger(trig_id, 0, base + rng.randrange(0, span - 3), 3,
                                          offset=1))
        await env.run(20000)
        check_clean(env)
        last = max(end for _, _, end, _ in env.done)
        first_end = min(end for _, _, end, _ in env.done)
        words = sum(2 * count for _, _, end, count in env.done if end > first_end)
        rate = words / (last - first_end)
        dut._log.info(f"banks ready {bank_ready}: {rate:.2f} words a cycle after the first "
                      f"fragment")
        if bank_ready == 1.0:
            assert rate > 1.9, f"steady-state rate {rate:.2f} words a cycle"


@cocotb.test()
async def test_long_lists(dut):
    """Lists of a slot's hit buffer and longer, with the banks answering every cycle."""
    num_links, ring_depth = geometry(dut)
    rates = {}
    for list_hits in (8, 20):
        rng = make_rng(8)
        image = model.BufferImage(num_links, ring_depth)
        builder = ImageBuilder(image, rng)
        base = 2000
        span = 20
        for index in range(span):
            for link in range(num_links):
                builder.put_list(base + index, link, list_hits)
        env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=1.0, bank_ready=1.0,
                         port_ready=(1.0, 1.0))
        await env.start()
        for trig_id in range(6):
            env.add_trigger(model.Trigger(trig_id, 0, base + rng.randrange(0, span - 3), 3,
                                          offset=1))
        await env.run(40000)
        check_clean(env)
        last = max(end for _, _, end, _ in env.done)
        first_end = min(end for _, _, end, _ in env.done)
        words = sum(2 * count for _, _, end, count in env.done if end > first_end)
        rates[list_hits] = words / (last - first_end)
        dut._log.info(f"lists of {list_hits} hits: {rates[list_hits]:.2f} words a cycle "
                      f"after the first fragment")
    assert rates[8] > 1.9, f"rate {rates[8]:.2f} words a cycle with lists of 8 hits"
    assert rates[20] >= 1.8, f"rate {rates[20]:.2f} words a cycle with lists of 20 hits"


@cocotb.test()
async def test_empty_fragment(dut):
    """Triggers whose windows hold no hits still get read_done and a fragment."""
    num_links, ring_depth = geometry(dut)
    rng = make_rng(11)
    image = model.BufferImage(num_links, ring_depth)
    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=1.0, bank_ready=1.0,
                     port_ready=(1.0, 1.0))
    await env.start()
    for trig_id, (trig_class, window) in enumerate(((0, 1), (1, 3), (0, 3), (1, 1))):
        env.add_trigger(model.Trigger(trig_id, trig_class, 5000 + 7 * trig_id, window, offset=0))
    await env.run(5000)
    check_clean(env)
    assert len(env.done) == 4, f"{len(env.done)} of 4 fragments"


@cocotb.test()
async def test_lists_past_credit(dut):
    """Lists of 200 hits, more than a slot's 64-hit read-ahead, one per bank."""
    num_links, ring_depth = geometry(dut)
    rng = make_rng(10)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 2500
    span = 4
    for index in range(span):
        for link in range(num_links):
            builder.put_list(base + index, link, 200)
    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=1.0, bank_ready=1.0,
                     port_ready=(1.0, 1.0))
    await env.start()
    for trig_id in range(3):
        env.add_trigger(model.Trigger(trig_id, 0, base + trig_id, 1, offset=0))
    await env.run(60000)
    check_clean(env)
    last = max(end for _, _, end, _ in env.done)
    first_end = min(end for _, _, end, _ in env.done)
    words = sum(2 * count for _, _, end, count in env.done if end > first_end)
    rate = words / (last - first_end)
    dut._log.info(f"lists of 200 hits, window 1: {rate:.2f} words a cycle after the first "
                  f"fragment")
    # Once a list's buffered hits are gone it arrives at one hit a cycle
    assert rate >= 1.0, f"rate {rate:.2f} words a cycle with lists of 200 hits"


@cocotb.test()
async def test_single_list_rate(dut):
    """One list alone in its bank, the bank taking a read every cycle."""
    num_links, ring_depth = geometry(dut)
    rng = make_rng(9)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    xing = 3000
    list_hits = 300
    builder.put_list(xing, 0, list_hits)
    bank = xing % num_links
    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=1.0, bank_ready=1.0,
                     port_ready=(1.0, 1.0))
    await env.start()
    env.add_trigger(model.Trigger(0, 0, xing, 1, offset=0))
    accepts = []
    for _ in range(5000):
        await FallingEdge(dut.clk)
        valid = read(dut.walk_req_valid)
        env.step()
        if (valid >> bank) & 1:
            accepts.append(env.cycle)
        if env.outstanding() == 0 and not env.read_done_needed:
            break
    await env.run(10)
    check_clean(env)
    assert len(accepts) == list_hits, f"{len(accepts)} reads for {list_hits} hits"
    rate = (len(accepts) - 1) / (accepts[-1] - accepts[0])
    dut._log.info(f"one list of {list_hits} hits: {rate:.2f} hits a cycle")
    assert rate > 0.99, f"single list read at {rate:.2f} hits a cycle"


@cocotb.test()
async def test_spy_weight(dut):
    """Spy takes at most SPY_WEIGHT of 16 contended cycles, and every fragment is right."""
    num_links, ring_depth = geometry(dut)
    for weight in (2, 0, 16):
        rng = make_rng(60 + weight)
        image = model.BufferImage(num_links, ring_depth)
        builder = ImageBuilder(image, rng)
        base = 40000
        span = 40
        fill_random(builder, rng, base, span, mean_hits=3.0)
        env = MatcherEnv(dut, image, rng, bank_ready=0.7, port_ready=(1.0, 1.0),
                         spy_weight=weight)
        await env.start()
        for trig_id in range(24):
            first = base + rng.randrange(0, span - 4)
            env.add_trigger(model.Trigger(trig_id, trig_id % 2, first, 4, offset=1))
        contended = spy = 0
        for _ in range(20000):
            await FallingEdge(dut.clk)
            env.step()
            has_work = read(dut.u_matcher.has_work)
            if has_work == 3:
                contended += 1
                valid = read(dut.walk_req_valid)
                tags = read(dut.walk_req_tag)
                bank = (valid & -valid).bit_length() - 1
                spy += (tags >> (6 * bank + 5)) & 1
            if env.outstanding() == 0 and not env.read_done_needed:
                break
        await env.run(10)
        check_clean(env)
        share = spy / contended if contended else 0.0
        dut._log.info(f"SPY_WEIGHT {weight}: spy issued in {spy} of {contended} contended "
                      f"cycles ({share:.3f})")
        assert contended > 100
        assert spy <= weight * math.ceil(contended / 16)
        if weight == 16:
            assert share > 0.5


@cocotb.test()
async def test_spy_weight_lowered(dut):
    """SPY_WEIGHT lowered while both contexts have reads ready, after both ports stalled."""
    num_links, ring_depth = geometry(dut)
    # Weight before and after the write, and contended cycles after the stall
    # before the write
    cases = ((8, 4, 0), (8, 7, 3), (12, 2, 1), (16, 8, 5), (16, 0, 2), (10, 9, 7))
    stall_cycles = 100
    window = 5
    exposed = 0
    for index, (high, low, wait) in enumerate(cases):
        rng = make_rng(80 + index)
        image = model.BufferImage(num_links, ring_depth)
        builder = ImageBuilder(image, rng)
        base = 52000 + 16 * index
        fill_random(builder, rng, base, window, mean_hits=4.0)
        env = MatcherEnv(dut, image, rng, bank_ready=0.7, port_ready=(1.0, 1.0),
                         spy_weight=high)
        await env.start()
        for trig_id in range(MAX_TRIG):
            env.add_trigger(model.Trigger(trig_id, trig_id % 2, base, window, offset=2))
        env.port_ready = [0.0, 0.0]

        # A weight put at a falling edge is taken at the next rising edge, but
        # the scheduler compares a cycle ahead, so the old weight still
        # governs the cycle that edge closes. The new one governs from the
        # cycle after.
        history = collections.deque(maxlen=15)
        weight = high
        written = None
        contended = after_stall = spy = 0
        for _ in range(20000):
            await FallingEdge(dut.clk)
            has_work = read(dut.u_matcher.has_work)
            valid = read(dut.walk_req_valid)
            tags = read(dut.walk_req_tag)
            env.step()
            if written is not None and env.cycle == written + 1:
                weight = low

            # Stall, then the write
            if env.cycle == stall_cycles:
                env.port_ready = [1.0, 1.0]
            if env.cycle > stall_cycles and written is None and has_work == 3:
                if after_stall == wait:
                    env.put("spy_weight", low)
                    written = env.cycle
                after_stall += 1

            # Share rule
            if has_work == 3 and not valid:
                env.error(f"no walk request in contended cycle {env.cycle}")
            elif has_work == 3:
                contended += 1
                bank = (valid & -valid).bit_length() - 1
                issued = (tags >> (6 * bank + 5)) & 1
                recent = sum(history)
                if issued and recent >= weight:
                    env.error(f"spy issued in cycle {env.cycle} after {recent} of the last "
                              f"15 contended cycles, SPY_WEIGHT {weight}")
                if issued and env.cycle == written and recent >= low:
                    exposed += 1
                history.append(issued)
                spy += issued
            if env.outstanding() == 0 and not env.read_done_needed:
                break
        await env.run(10)
        check_clean(env)
        dut._log.info(f"SPY_WEIGHT {high} to {low} in cycle {written}: spy issued in {spy} "
                      f"of {contended} contended cycles")
        assert written is not None, "both contexts never had reads ready after the stall"
        assert len(env.done) == MAX_TRIG
    # Writes that meet spy issuing on the old weight over the new one
    dut._log.info(f"{exposed} of {len(cases)} writes came as spy issued over the new weight")
    assert exposed > 0, "no write came in a cycle in which spy issued over the new weight"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic, then a trigger in the first cycle after reset."""
    rng = make_rng(7)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 300
    span = 50
    fill_random(builder, rng, base, span, mean_hits=3.0, flag_rate=0.05)

    env = MatcherEnv(dut, image, rng, dir_latency=2, port_ready=(0.5, 0.5))
    await env.start()
    for trig_id in range(30):
        env.add_trigger(random_trigger(rng, trig_id, base, span))
    await env.run(rng.randrange(300, 600), until_idle=False)
    assert env.outstanding() > 0, "reset should meet traffic in flight"
    await env.reset(3)

    # First cycle after reset: the trigger is offered at once
    first = model.Trigger(500, 0, base + 3, 3, offset=1)
    second = model.Trigger(501, 1, base + 7, 4, offset=2)
    env.add_trigger(first)
    env.add_trigger(second)
    await env.run(5000)
    check_clean(env)
    assert [trigger.trig_id for trigger, _, _, _ in env.done[-2:]] in ([500, 501], [501, 500])
    assert first.accepted == env.reset_end + 1, "trigger not taken in the first cycle"


def add_faults(image, rng, rate):
    """Random check outcomes on the cells of every list of the image."""
    kinds = [(True, model.CLEAN), (False, model.CORRECTED), (False, model.UNCORRECTABLE),
             (True, model.UNCORRECTABLE), (True, model.CORRECTED)]
    for (_, bank), entry in image.entries.items():
        for cell in getattr(entry, "cells", []):
            if rng.random() < rate:
                image.faults[(bank, cell)] = rng.choice(kinds)


def error_outcomes(image, triggers):
    """Counts of the outcomes the model gives the triggers: early cuts, filler
    in place, early hit errors and trailers."""
    found = {"early_cut": 0, "filler": 0, "early_hit": 0, "trailer": 0}
    for trigger in triggers:
        if trigger.expired:
            continue
        words, _ = model.fragment_words(image, trigger)
        if words[-1] >> 28 == model.TRAILER_MAGIC and len(words) > 4 + image.num_links:
            found["trailer"] += 1
        for link in range(image.num_links):
            word, part, pad, _, _ = model.link_part(image, trigger, link)
            found["early_cut"] += int(pad > 0)
            found["filler"] += int(model.FILLER in part[model.EARLY_WORDS:])
            found["early_hit"] += int(pad == 0 and (word >> model.DATA_ERROR_BIT) & 1 == 1)
    return found


@cocotb.test()
async def test_bank_errors(dut):
    """Corrected and uncorrectable pointers and hits, early and late in a part, with
    banks refusing reads: void answers, pauses, cuts, filler words and trailers."""
    rng = make_rng(12)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 5000
    span = 24
    fill_random(builder, rng, base, span, mean_hits=4.0, big_rate=0.1)
    long_lists = []
    for link in range(0, num_links, 3):
        xing = base + rng.randrange(span)
        builder.put_list(xing, link, rng.randrange(60, 130))
        long_lists.append((xing, link))
    add_faults(image, rng, 0.04)

    # A late pointer cut and a late hit error in every long list, so that
    # each build sees filler words in place
    for xing, link in long_lists:
        bank = (xing + link) % num_links
        cells = image.entries[(xing & model.XING_MASK, bank)].cells
        image.faults[(bank, cells[56])] = (True, model.CLEAN)
        image.faults[(bank, cells[58])] = (False, model.UNCORRECTABLE)
        for cell in cells[:58]:
            if image.faults.get((bank, cell), (False, model.CLEAN))[1] == model.UNCORRECTABLE:
                del image.faults[(bank, cell)]

    triggers = []
    for trig_id in range(60):
        trigger = random_trigger(rng, 3000 + trig_id, base, span, max_window=4,
                                 expired_rate=0.05)
        triggers.append(trigger)
    outcomes = error_outcomes(image, triggers)
    dut._log.info(f"outcomes the model gives: {outcomes}")
    for name, count in outcomes.items():
        assert count > 0, f"no {name} among the triggers"

    await run_error_triggers(dut, image, rng, triggers)


def random_mask(rng, num_links):
    """A mask of one link, of every link, or of a random set."""
    every = (1 << num_links) - 1
    kind = rng.random()
    if kind < 0.3:
        return 1 << rng.randrange(num_links)
    if kind < 0.45:
        return every
    return rng.randrange(1, every + 1)


def roi_trigger(rng, trig_id, base, span, num_links, max_window=6, expired_rate=0.1,
                spy_rate=0.5):
    """A region-of-interest trigger. An expired one may carry an erroneous mask:
    zero, or with bits above NUM_LINKS."""
    trigger = random_trigger(rng, trig_id, base, span, max_window, expired_rate, spy_rate)
    trigger.roi = True
    trigger.links = random_mask(rng, num_links)
    if trigger.expired and rng.random() < 0.6:
        trigger.cmd_error = True
        if rng.random() < 0.5:
            trigger.links = 0
        elif num_links < model.MAX_LINKS:
            trigger.links |= 1 << rng.randrange(num_links, model.MAX_LINKS)
    return trigger


def mixed_triggers(rng, count, first_id, base, span, num_links, roi_rate=0.5, **options):
    triggers = []
    for index in range(count):
        if rng.random() < roi_rate:
            triggers.append(roi_trigger(rng, first_id + index, base, span, num_links, **options))
        else:
            triggers.append(random_trigger(rng, first_id + index, base, span, **options))
    return triggers


def mask_kinds(triggers, num_links):
    """Counts of the region-of-interest cases among the triggers."""
    every = (1 << num_links) - 1
    kinds = {"plain": 0, "one_link": 0, "every_link": 0, "some_links": 0, "expired": 0}
    for trigger in triggers:
        if not trigger.roi:
            kinds["plain"] += 1
        elif trigger.expired:
            kinds["expired"] += 1
        elif bin(trigger.links).count("1") == 1:
            kinds["one_link"] += 1
        elif trigger.links == every:
            kinds["every_link"] += 1
        else:
            kinds["some_links"] += 1
    return kinds


@cocotb.test()
async def test_roi_mixed(dut):
    """Region-of-interest triggers mixed with accepts: random masks, masks of one link
    and of every link, expired ones with erroneous masks, both classes, backpressure."""
    rng = make_rng(20)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = (1 << 32) - 30
    span = 70
    fill_random(builder, rng, base, span, mean_hits=2.0, flag_rate=0.06, stale_rate=0.02,
                big_rate=0.03)
    triggers = mixed_triggers(rng, 160, 2000, base, span, num_links, max_window=6)
    kinds = mask_kinds(triggers, num_links)
    dut._log.info(f"triggers: {kinds}")
    for name, count in kinds.items():
        assert count > 0, f"no {name} trigger"

    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=0.7, bank_ready=0.6,
                     port_ready=(0.7, 0.5), spy_weight=4)
    await env.start()
    release = 0
    for trigger in triggers:
        release += rng.choice([0, 0, 3, 20, 100])
        env.add_trigger(trigger, release)
    await env.run(200000)
    dut._log.info(f"{len(env.done)} fragments, {env.checked_beats} beats checked, "
                  f"{env.cycle} cycles")
    check_clean(env)
    assert len(env.done) == len(triggers)


@cocotb.test()
async def test_roi_masks(dut):
    """Directed masks: each single link, every link, the first and last links, an
    empty and an out-of-range mask on expired triggers, back to back with accepts."""
    rng = make_rng(21)
    num_links, ring_depth = geometry(dut)
    every = (1 << num_links) - 1
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 7000
    fill_random(builder, rng, base, 12, mean_hits=3.0)
    # Link 1 ends after a late list, so its link word carries the flags
    builder.put_list(base + 1, 1, 3, flags=model.LATE)

    def roi(trig_id, trig_class, links, **options):
        return model.Trigger(trig_id, trig_class, base + 1, 3, offset=1, bcid=trig_id,
                             orbit=9, roi=True, links=links, **options)

    triggers = []
    trig_id = 100
    for link in range(num_links):
        triggers.append(roi(trig_id, link % 2, 1 << link))
        trig_id += 1
    triggers += [
        roi(trig_id, 0, every),
        model.Trigger(trig_id + 1, 0, base + 1, 3, offset=1, bcid=trig_id, orbit=9),
        roi(trig_id + 2, 1, 1 | (1 << (num_links - 1))),
        roi(trig_id + 3, 0, 0, expired=True, cmd_error=True),
        roi(trig_id + 4, 1, (1 << num_links) | 0x2, expired=True, cmd_error=True),
        roi(trig_id + 5, 0, 0x6, expired=True),
        roi(trig_id + 6, 1, every),
    ]
    # Windows with no hits at all: one link word, or every link word, and no list
    for index, links in enumerate((0x4, every)):
        triggers.append(model.Trigger(trig_id + 7 + index, index, base + 20, 3, offset=1,
                                      roi=True, links=links))

    # The model's own view: a mask of every link gives the accept's fragment
    # with the flag and the mask word added, and an expired one is the header
    plain, _ = model.fragment_words(image, triggers[num_links + 1])
    full, _ = model.fragment_words(image, triggers[num_links])
    assert full[0] == plain[0] | (1 << model.ROI_BIT) and full[4] == every
    assert full[1] == trig_id and full[2:4] == plain[2:4] and full[5:] == plain[4:]
    words, _ = model.fragment_words(image, triggers[num_links + 4])
    assert len(words) == 5 and words[4] == 0x2
    words, _ = model.fragment_words(image, triggers[1])
    assert words[4] == 0x2 and words[5] >> 28 == 1 and len(words) == 6 + (words[5] & 0xFFF)

    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=0.9, bank_ready=0.8,
                     port_ready=(0.9, 0.8))
    await env.start()
    for trigger in triggers:
        env.add_trigger(trigger)
    await env.run(40000)
    check_clean(env)
    assert len(env.done) == len(triggers)


@cocotb.test()
async def test_roi_bank_errors(dut):
    """Bank errors under region-of-interest triggers: cuts, filler and trailers on
    masked links, and errors on links left out of the mask that must not show."""
    rng = make_rng(22)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 9000
    span = 20
    fill_random(builder, rng, base, span, mean_hits=4.0, big_rate=0.1)
    for link in range(0, num_links, 3):
        builder.put_list(base + rng.randrange(span), link, rng.randrange(60, 130))
    add_faults(image, rng, 0.05)

    triggers = []
    for trig_id in range(60):
        trigger = roi_trigger(rng, 4000 + trig_id, base, span, num_links, max_window=4,
                              expired_rate=0.05)
        if trig_id % 4 == 3:
            trigger = random_trigger(rng, 4000 + trig_id, base, span, max_window=4,
                                     expired_rate=0.05)
        triggers.append(trigger)

    # Errors that act on a masked fragment, and errors that only the links
    # left out would have seen
    acted = hidden = 0
    for trigger in triggers:
        if not trigger.roi or trigger.expired:
            continue
        for link in range(num_links):
            _, _, _, error, _ = model.link_part(image, trigger, link)
            if error and (trigger.links >> link) & 1:
                acted += 1
            elif error:
                hidden += 1
    outcomes = error_outcomes(image, [trigger for trigger in triggers if not trigger.roi])
    dut._log.info(f"errors on masked links {acted}, on links left out {hidden}; "
                  f"accepts: {outcomes}")
    assert acted > 0 and hidden > 0

    await run_error_triggers(dut, image, rng, triggers)


@cocotb.test()
async def test_roi_one_link_rate(dut):
    """A stream of one-link region-of-interest triggers, all waiting from the start,
    against the same stream of accepts: fragments a cycle at the physics port."""
    num_links, ring_depth = geometry(dut)
    rates = {}
    for kind in ("one link", "accept"):
        rng = make_rng(23)
        image = model.BufferImage(num_links, ring_depth)
        builder = ImageBuilder(image, rng)
        base = 11000
        span = 60
        fill_random(builder, rng, base, span, mean_hits=TYPICAL_LIST_HITS)
        env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=1.0, bank_ready=1.0,
                         port_ready=(1.0, 1.0))
        await env.start()
        count = 60
        for trig_id in range(count):
            first = base + rng.randrange(0, span - 3)
            trigger = model.Trigger(trig_id, 0, first, 3, offset=1)
            if kind == "one link":
                trigger.roi = True
                trigger.links = 1 << rng.randrange(num_links)
            env.add_trigger(trigger)
        await env.run(40000)
        check_clean(env)
        assert len(env.done) == count
        ends = sorted(end for _, _, end, _ in env.done)
        rates[kind] = (len(ends) - 1) / (ends[-1] - ends[0])
        dut._log.info(f"{kind}: {rates[kind]:.3f} fragments a cycle "
                      f"({1 / rates[kind]:.1f} cycles a fragment), window 3")
    assert rates["one link"] > rates["accept"], "one-link fragments no faster than accepts"


@cocotb.test()
async def test_roi_reset_in_traffic(dut):
    """Reset with region-of-interest fragments in flight, then a one-link trigger in
    the first cycle after reset and a masked spy trigger behind it."""
    rng = make_rng(24)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 600
    span = 50
    fill_random(builder, rng, base, span, mean_hits=3.0, flag_rate=0.05)

    env = MatcherEnv(dut, image, rng, dir_latency=2, port_ready=(0.5, 0.5))
    await env.start()
    release = 0
    for trigger in mixed_triggers(rng, 30, 0, base, span, num_links, roi_rate=0.7):
        release += rng.choice([0, 10, 30])
        env.add_trigger(trigger, release)
    await env.run(rng.randrange(150, 300), until_idle=False)
    assert env.outstanding() > 0, "reset should meet traffic in flight"
    await env.reset(3)

    first = model.Trigger(500, 0, base + 3, 3, offset=1, roi=True,
                          links=1 << (num_links - 1))
    second = model.Trigger(501, 1, base + 7, 4, offset=2, roi=True, links=0x5)
    env.add_trigger(first)
    env.add_trigger(second)
    await env.run(5000)
    check_clean(env)
    assert [trigger.trig_id for trigger, _, _, _ in env.done[-2:]] in ([500, 501], [501, 500])
    assert first.accepted == env.reset_end + 1, "trigger not taken in the first cycle"


# Clustered links


def single_hit(rng):
    while True:
        hit = rng.getrandbits(32)
        if hit & model.CLUSTER_CODE != model.CLUSTER_CODE:
            return hit


def cluster_pair(rng):
    """An origin word and its size word. A third of the size words carry the
    code in bits 8:0, which the finder never sends, so that a matcher that
    framed by code rather than by place would be caught."""
    size = rng.getrandbits(32)
    if rng.random() < 0.33:
        size |= model.CLUSTER_CODE
    return [rng.getrandbits(32) | model.CLUSTER_CODE, size]


def clustered_hits(rng, length, origins=(), pair_rate=0.3):
    """Words of a clustered list of the given length, with an origin word at
    each index in origins and others at random."""
    origins = set(origins)
    words = []
    while len(words) < length:
        index = len(words)
        forced = index in origins
        pair = forced or (rng.random() < pair_rate and index + 1 not in origins
                          and index + 1 < length)
        words += cluster_pair(rng) if pair else [single_hit(rng)]
    assert len(words) == length, "an origin word at the last index"
    return words


def fill_clustered(builder, rng, base, span, enable, mean_hits=2.0, big_rate=0.0):
    """Lists for every link, in cluster words on the links set in enable."""
    image = builder.image
    for index in range(span):
        xing = (base + index) & model.XING_MASK
        for link in range(image.num_links):
            count = poisson(rng, mean_hits)
            if rng.random() < big_rate:
                count = rng.randrange(8, 40)
            bank = (xing + link) % image.num_links
            count = max(min(count, builder.cells_left(bank) - 64), 0)
            if (enable >> link) & 1:
                # A list ends between clusters
                builder.put_list(xing, link, 0, hits=clustered_hits(rng, count, pair_rate=0.4)
                                 if count != 1 else [single_hit(rng)])
            else:
                builder.put_list(xing, link, count)


def list_cells(image, xing, link):
    bank = (xing + link) % image.num_links
    return bank, image.entries[(xing & model.XING_MASK, bank)].cells


@cocotb.test()
async def test_cluster_pointer_errors(dut):
    """Pairs across the 48-word place, early and late pointer errors in an
    origin word's cell, errors in a size word's cell, and a list cut before
    its first word."""
    rng = make_rng(20)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 9000
    image.cluster_enable = ((1 << num_links) - 1) & 0x7F
    bad_pointer = (False, model.UNCORRECTABLE)

    # Link 0: origin word at place 47 with a bad pointer, cut before it
    builder.put_list(base, 0, 0, hits=clustered_hits(rng, 40, origins=[38]))
    builder.put_list(base + 1, 0, 0, hits=clustered_hits(rng, 30, origins=[7]))
    bank, cells = list_cells(image, base + 1, 0)
    image.faults[(bank, cells[7])] = bad_pointer

    # Link 1: the second list starts at place 47 with an origin word whose
    # pointer is bad, so the list is dropped whole
    builder.put_list(base, 1, 0, hits=clustered_hits(rng, 47, origins=[45]))
    builder.put_list(base + 1, 1, 0, hits=clustered_hits(rng, 20, origins=[0]))
    bank, cells = list_cells(image, base + 1, 1)
    image.faults[(bank, cells[0])] = bad_pointer

    # Link 2: bad pointer in the size word at place 48, early with its origin
    builder.put_list(base, 2, 0, hits=clustered_hits(rng, 80, origins=[47]))
    bank, cells = list_cells(image, base, 2)
    image.faults[(bank, cells[48])] = bad_pointer

    # Link 3: bad hit in the size word at place 48, and a late bad pointer in
    # the origin word at place 60
    builder.put_list(base, 3, 0, hits=clustered_hits(rng, 80, origins=[47, 60]))
    bank, cells = list_cells(image, base, 3)
    image.faults[(bank, cells[48])] = (True, model.CLEAN)
    image.faults[(bank, cells[60])] = bad_pointer

    expected = {
        0: (47, 23, model.TRUNCATED, 1),
        1: (47, 20, model.TRUNCATED, 1),
        2: (49, 31, model.TRUNCATED, 1),
        3: (80, 0, 0, 1),
    }
    if num_links >= 8:
        # Link 4: origin word at place 46, bad pointer there
        builder.put_list(base, 4, 0, hits=clustered_hits(rng, 60, origins=[46]))
        bank, cells = list_cells(image, base, 4)
        image.faults[(bank, cells[46])] = bad_pointer
        # Link 5: origin word inside the first list, bad pointer there
        builder.put_list(base, 5, 0, hits=clustered_hits(rng, 10, origins=[3]))
        builder.put_list(base + 1, 5, 0, hits=clustered_hits(rng, 12))
        bank, cells = list_cells(image, base, 5)
        image.faults[(bank, cells[3])] = bad_pointer
        # Link 6: a clean pair across place 47, read while banks refuse reads
        builder.put_list(base, 6, 0, hits=clustered_hits(rng, 70, origins=[47]))
        # Link 7 is not clustered: a word with the code at place 47 is a hit,
        # and a bad pointer there cuts after it
        builder.put_list(base, 7, 0, hits=clustered_hits(rng, 70, origins=[47]))
        bank, cells = list_cells(image, base, 7)
        image.faults[(bank, cells[47])] = bad_pointer
        expected.update({
            4: (46, 14, model.TRUNCATED, 1),
            5: (3, 7 + 12, model.TRUNCATED, 1),
            6: (70, 0, 0, 0),
            7: (48, 22, model.TRUNCATED, 1),
        })

    triggers = [
        model.Trigger(1, 0, base, 2, offset=1, bcid=30, orbit=5),
        model.Trigger(2, 1, base, 2, offset=1, bcid=31, orbit=5),
        model.Trigger(3, 0, base, 1, offset=0, bcid=32, orbit=5),
        model.Trigger(4, 1, base, 2, offset=0, bcid=33, orbit=5, roi=True, links=0b1011),
    ]

    # The model's own view, against counts worked out by hand
    words, _ = model.fragment_words(image, triggers[0])
    assert (words[0] >> model.CLUSTERED_BIT) & 1
    assert words[4] == image.cluster_enable
    found = link_words(words[1:], num_links)
    for link, (count, pad, flags, data_error) in expected.items():
        word = found[link]
        assert word & 0xFFF == count, f"link {link}: count {word & 0xFFF}, not {count}"
        assert (word >> 12) & 0x7FF == pad, f"link {link}: dropped {(word >> 12) & 0x7FF}"
        assert (word >> 24) & model.TRUNCATED == flags, f"link {link}: flags"
        assert (word >> model.DATA_ERROR_BIT) & 1 == data_error, f"link {link}: data error"
    trailer = words[-1]
    assert trailer >> 28 == model.TRAILER_MAGIC
    assert trailer & 0xF == 0xF

    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=0.8, bank_ready=0.5,
                     port_ready=(0.8, 0.7), spy_weight=4)
    await env.start()
    for trigger in triggers:
        env.add_trigger(trigger)
    await env.run(40000)
    check_clean(env)
    assert len(env.done) == len(triggers)


@cocotb.test()
async def test_cluster_list_boundary(dut):
    """A clustered list that would take the part past 4095 words is left out
    whole, where a list of a link that is not clustered is cut to the room."""
    rng = make_rng(21)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 72000 - 72000 % num_links
    # A bank holds one long list, so each link's long lists go to banks of
    # their own: link l's list of crossing base + x is in bank l + x
    image.cluster_enable = 0b10 | (0b110000 if num_links >= 8 else 0)
    fill_clustered(builder, rng, base, 8, image.cluster_enable, mean_hits=1.0)
    builder.put_list(base, 1, 0, hits=clustered_hits(rng, 2000))
    builder.put_list(base + 1, 1, 0, hits=clustered_hits(rng, 2000), dropped=3)
    builder.put_list(base + 2, 1, 0, hits=clustered_hits(rng, 500))
    if num_links >= 8:
        # Exactly 4095 words fit
        builder.put_list(base + 1, 4, 0, hits=clustered_hits(rng, 1900))
        builder.put_list(base + 2, 4, 0, hits=clustered_hits(rng, 1900))
        builder.put_list(base + 3, 4, 0, hits=clustered_hits(rng, 295))
    if num_links >= 16:
        # One word more leaves the third list out, and the same lists on a
        # link that is not clustered are cut to the room
        builder.put_list(base + 4, 5, 0, hits=clustered_hits(rng, 1900))
        builder.put_list(base + 5, 5, 0, hits=clustered_hits(rng, 1900))
        builder.put_list(base + 6, 5, 0, hits=clustered_hits(rng, 296))
        builder.put_list(base, 12, 0, hits=clustered_hits(rng, 2000))
        builder.put_list(base + 1, 12, 0, hits=clustered_hits(rng, 2000), dropped=3)
        builder.put_list(base + 2, 12, 0, hits=clustered_hits(rng, 500))

    triggers = [
        model.Trigger(21, 0, base, 3, offset=1, bcid=200),
        model.Trigger(22, 1, base + 1, 3, offset=1, bcid=201),
        model.Trigger(23, 0, base, 4, offset=0, bcid=202, roi=True, links=0b11),
    ]
    words, _ = model.fragment_words(image, triggers[0])
    found = link_words(words[1:], num_links)
    assert found[1] & 0xFFF == 4000 and (found[1] >> 12) & 0x7FF == 500 + 3
    assert (found[1] >> 24) & model.TRUNCATED
    if num_links >= 8:
        triggers.append(model.Trigger(24, 1, base + 1, 3, offset=0, bcid=203))
        words, _ = model.fragment_words(image, triggers[-1])
        found = link_words(words[1:], num_links)
        assert found[4] & 0xFFF == 4095 and not (found[4] >> 24) & model.TRUNCATED
    if num_links >= 16:
        words, _ = model.fragment_words(image, triggers[0])
        found = link_words(words[1:], num_links)
        assert found[12] & 0xFFF == 4095 and (found[12] >> 12) & 0x7FF == 405 + 3
        triggers.append(model.Trigger(25, 0, base + 4, 3, offset=0, bcid=204))
        words, _ = model.fragment_words(image, triggers[-1])
        found = link_words(words[1:], num_links)
        assert found[5] & 0xFFF == 3800 and (found[5] >> 12) & 0x7FF == 296
        assert (found[5] >> 24) & model.TRUNCATED

    env = MatcherEnv(dut, image, rng, dir_latency=1, bank_ready=0.9, port_ready=(0.9, 0.9))
    await env.start()
    for trigger in triggers:
        env.add_trigger(trigger)
    await env.run(120000)
    check_clean(env)
    assert len(env.done) == len(triggers)


@cocotb.test()
async def test_cluster_mask_word(dut):
    """Header bit 24 and the cluster mask word, with and without a
    region-of-interest mask word, and none for an expired fragment or a mask
    without a clustered link."""
    rng = make_rng(22)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 12000
    clustered = 1 << (num_links - 1) | 0b0100
    image.cluster_enable = clustered
    fill_clustered(builder, rng, base, 12, clustered, mean_hits=3.0)
    others = ((1 << num_links) - 1) & ~clustered
    triggers = [
        model.Trigger(1, 0, base, 3, bcid=1, orbit=2),
        model.Trigger(2, 1, base + 1, 2, bcid=2, orbit=2, roi=True, links=0b0110),
        model.Trigger(3, 0, base + 2, 2, bcid=3, orbit=2, roi=True, links=others),
        model.Trigger(4, 1, base + 3, 1, bcid=4, orbit=2, roi=True, links=0b0100),
        model.Trigger(5, 0, base + 4, 3, bcid=5, expired=True),
        model.Trigger(6, 1, base + 4, 3, bcid=6, expired=True, cmd_error=True, roi=True,
                      links=0),
        model.Trigger(7, 0, base + 5, 2, bcid=7, expired=True, roi=True, links=clustered),
        model.Trigger(8, 1, base + 6, 0, bcid=8),
    ]
    expected_bits = [1, 1, 0, 1, 0, 0, 0, 1]
    for trigger, bit in zip(triggers, expected_bits):
        words, _ = model.fragment_words(image, trigger)
        assert (words[0] >> model.CLUSTERED_BIT) & 1 == bit
        if bit:
            assert words[5 if trigger.roi else 4] == clustered
    env = MatcherEnv(dut, image, rng, dir_latency=2, port_ready=(0.7, 0.9))
    await env.start()
    release = 0
    for trigger in triggers:
        env.add_trigger(trigger, release)
        release += rng.choice([0, 20])
    await env.run(20000)
    check_clean(env)
    assert len(env.done) == len(triggers)


@cocotb.test()
async def test_cluster_random_errors(dut):
    """Clustered and plain links side by side under random bank errors, with
    pairs across place 47 in the long lists, and mixed region-of-interest
    triggers."""
    rng = make_rng(23)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 15000
    span = 24
    image.cluster_enable = rng.randrange(1, 1 << num_links) | 1
    fill_clustered(builder, rng, base, span, image.cluster_enable, mean_hits=4.0,
                   big_rate=0.1)
    for link in range(0, num_links, 2):
        xing = base + rng.randrange(span)
        length = rng.randrange(60, 130)
        if (image.cluster_enable >> link) & 1:
            builder.put_list(xing, link, 0, hits=clustered_hits(
                rng, length, origins=[rng.choice([45, 46, 47])]))
        else:
            builder.put_list(xing, link, length)
    add_faults(image, rng, 0.04)
    triggers = mixed_triggers(rng, 60, 4000, base, span, num_links, roi_rate=0.3,
                              max_window=4, expired_rate=0.05)
    await run_error_triggers(dut, image, rng, triggers)


@cocotb.test()
async def test_cluster_first_origin_pointer_errors(dut):
    """A bad pointer in the cell of an origin word that opens its list: at the
    part's first place and at place 47 (early, the list and those after it
    are dropped) and at place 48 (late, the list becomes filler words)."""
    rng = make_rng(24)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 20000
    image.cluster_enable = 0b1111 | (0b1100000 if num_links >= 8 else 0)
    bad_pointer = (False, model.UNCORRECTABLE)

    def fault_first(xing, link, fault=bad_pointer):
        bank, cells = list_cells(image, xing, link)
        image.faults[(bank, cells[0])] = fault

    # Link 0: the first list opens with a bad origin at place 0
    builder.put_list(base, 0, 0, hits=clustered_hits(rng, 12, origins=[0]))
    builder.put_list(base + 1, 0, 0, hits=clustered_hits(rng, 5))
    fault_first(base, 0)

    # Link 1: the second list opens with a bad origin at place 47
    builder.put_list(base, 1, 0, hits=clustered_hits(rng, 47, origins=[20]))
    builder.put_list(base + 1, 1, 0, hits=clustered_hits(rng, 10, origins=[0]))
    builder.put_list(base + 2, 1, 0, hits=clustered_hits(rng, 6))
    fault_first(base + 1, 1)

    # Link 2: the second list opens with a bad origin at place 48
    builder.put_list(base, 2, 0, hits=clustered_hits(rng, 48, origins=[46]))
    builder.put_list(base + 1, 2, 0, hits=clustered_hits(rng, 9, origins=[0]))
    builder.put_list(base + 2, 2, 0, hits=clustered_hits(rng, 4))
    fault_first(base + 1, 2)

    # Link 3: an empty list, then a lone pair at place 0 with a bad origin
    builder.put_list(base, 3, 0)
    builder.put_list(base + 1, 3, 0, hits=clustered_hits(rng, 2, origins=[0]))
    builder.put_list(base + 2, 3, 0, hits=clustered_hits(rng, 3))
    fault_first(base + 1, 3)

    # Link word, count, dropped, truncated and data error, and filler words
    # in place after the first 48 words
    expected = {
        0: (0, 17, model.TRUNCATED, 1, 0),
        1: (47, 16, model.TRUNCATED, 1, 0),
        2: (61, 0, 0, 0, 9),
        3: (0, 5, model.TRUNCATED, 1, 0),
    }
    trailer_mask = 0b1111
    if num_links >= 8:
        # Link 4 is not clustered: a word with the code at place 0 is a hit,
        # and the cut comes after it
        builder.put_list(base, 4, 0, hits=clustered_hits(rng, 8, origins=[0]))
        fault_first(base, 4)
        # Link 5: a bad origin word, not pointer, at place 0 is delivered
        builder.put_list(base, 5, 0, hits=clustered_hits(rng, 6, origins=[0]))
        fault_first(base, 5, (True, model.CLEAN))
        # Link 6: a bad origin at place 0 of the window's only list, a pair
        builder.put_list(base + 2, 6, 0, hits=clustered_hits(rng, 2, origins=[0]))
        fault_first(base + 2, 6)
        expected.update({
            4: (1, 7, model.TRUNCATED, 1, 0),
            5: (6, 0, 0, 1, 0),
            6: (0, 2, model.TRUNCATED, 1, 0),
        })
        trailer_mask |= 0b1110000

    triggers = [
        model.Trigger(1, 0, base, 3, offset=1, bcid=40, orbit=6),
        model.Trigger(2, 1, base, 3, offset=0, bcid=41, orbit=6),
        model.Trigger(3, 0, base + 1, 2, offset=0, bcid=42, orbit=6),
        model.Trigger(4, 1, base, 3, offset=2, bcid=43, orbit=6, roi=True, links=0b1101),
        model.Trigger(5, 0, base, 1, offset=0, bcid=44, orbit=6, roi=True, links=0b0001),
        model.Trigger(6, 1, base + 2, 1, offset=0, bcid=45, orbit=6),
    ]

    # The model against counts worked out by hand
    words, _ = model.fragment_words(image, triggers[0])
    found = link_words(words[1:], num_links)
    index = 5
    for link in range(num_links):
        word = found[link]
        part = words[index + 1:index + 1 + (word & 0xFFF)]
        index += 1 + (word & 0xFFF)
        if link not in expected:
            continue
        count, dropped, flags, data_error, fillers = expected[link]
        assert word & 0xFFF == count, f"link {link}: count {word & 0xFFF}, not {count}"
        assert (word >> 12) & 0x7FF == dropped, f"link {link}: dropped {(word >> 12) & 0x7FF}"
        assert (word >> 24) & model.TRUNCATED == flags, f"link {link}: flags"
        assert (word >> model.DATA_ERROR_BIT) & 1 == data_error, f"link {link}: data error"
        assert part[model.EARLY_WORDS:].count(model.FILLER) == fillers, f"link {link}: fillers"
    # Every drop here comes from an early cut, so it is padded
    pad = sum(dropped for _, dropped, flags, _, _ in expected.values() if flags)
    assert words[-1] == (model.TRAILER_MAGIC << 28) | trailer_mask
    assert words[-1 - pad:-1] == [model.FILLER] * pad

    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=0.8, bank_ready=0.6,
                     port_ready=(0.8, 0.7), spy_weight=4)
    await env.start()
    release = 0
    for trigger in triggers:
        env.add_trigger(trigger, release)
        release += rng.choice([0, 40])
    await env.run(40000)
    check_clean(env)
    assert len(env.done) == len(triggers)


def extra_words(words, trigger):
    """Header words after header word 3, taken from the flags of header word 0."""
    count = int(trigger.roi) + ((words[0] >> model.CLUSTERED_BIT) & 1) + \
        ((words[0] >> model.MASKED_BIT) & 1)
    return words[4:4 + count]


def unmasked_copy(image):
    """The same lists with no masked flag, for the fragment as it was before."""
    copy = model.BufferImage(image.num_links, image.ring_depth)
    copy.cells = image.cells
    copy.cluster_enable = image.cluster_enable
    copy.faults = image.faults
    for key, entry in image.entries.items():
        copy.entries[key] = model.DirEntry(entry.head, entry.tail, entry.count, entry.dropped,
                                           entry.flags, entry.tag)
    return copy


def check_masked_model(image, triggers, expected):
    """The model against the masked-links words worked out by hand: bit 25 and
    the word after the other extra header words, the rest of the fragment as
    it is with no masked list, header word 3 included."""
    plain_image = unmasked_copy(image)
    for trigger, (links, extras) in zip(triggers, expected):
        words, _ = model.fragment_words(image, trigger)
        plain, _ = model.fragment_words(plain_image, trigger)
        assert (words[0] >> model.MASKED_BIT) & 1 == int(links != 0), f"trigger {trigger.trig_id}"
        assert extra_words(words, trigger) == extras, f"trigger {trigger.trig_id}"
        if links:
            place = 4 + len(extras) - 1
            assert words[place] == links
            assert words[0] == plain[0] | (1 << model.MASKED_BIT)
            assert words[1:place] == plain[1:place] and words[place + 1:] == plain[place:]
        else:
            assert words == plain


@cocotb.test()
async def test_masked_links_word(dut):
    """Lists with the masked flag in the middle, at the first and at the last
    crossing of a window, an empty one, one before a truncated list and one
    after it, a stale one, and ones outside the window or the mask."""
    rng = make_rng(30)
    num_links, ring_depth = geometry(dut)
    wide = num_links >= 8
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 15000
    fill_random(builder, rng, base, 10, mean_hits=3.0)
    builder.put_list(base + 3, 0, 4, masked=True)
    builder.put_list(base + 2, 1, 0, masked=True)
    builder.put_list(base + 5, 1, 2, masked=True)
    builder.put_list(base + 4, 2, 3, masked=True)
    builder.put_list(base + 1, 2, 1, masked=True)
    builder.put_list(base + 2, 3, 3, masked=True)
    builder.put_list(base + 3, 3, 2, dropped=5, flags=model.TRUNCATED)
    builder.put_list(base + 6, 0, 2, stale=True, masked=True)
    if wide:
        builder.put_list(base + 2, 5, 2, dropped=1, flags=model.TRUNCATED)
        builder.put_list(base + 4, 5, 3, masked=True)
    five = 1 << 5 if wide else 0

    def accept(trig_id, first, window, **options):
        return model.Trigger(trig_id, trig_id % 2, base + first, window, bcid=trig_id,
                             orbit=3, **options)

    triggers = [
        accept(1, 2, 3),
        accept(2, 2, 3, roi=True, links=0b0101),
        accept(3, 4, 1, roi=True, links=0b1000),
        accept(4, 4, 1),
        accept(5, 3, 1),
        accept(6, 2, 3, expired=True),
        accept(7, 2, 3, expired=True, roi=True, links=0b0101),
        accept(8, 2, 0),
        accept(9, 5, 2),
        accept(10, 0, 2),
        accept(11, 1, 4, roi=True, links=0b1001),
    ]
    expected = [
        (0b1111 | five, [0b1111 | five]),
        (0b0101, [0b0101, 0b0101]),
        (0, [0b1000]),
        (0b0100 | five, [0b0100 | five]),
        (0b0001, [0b0001]),
        (0, []),
        (0, [0b0101]),
        (0, []),
        (0b0010, [0b0010]),
        (0b0100, [0b0100]),
        (0b1001, [0b1001, 0b1001]),
    ]
    check_masked_model(image, triggers, expected)

    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=0.8, bank_ready=0.7,
                     port_ready=(0.8, 0.7))
    await env.start()
    release = 0
    for trigger in triggers:
        env.add_trigger(trigger, release)
        release += rng.choice([0, 30])
    await env.run(40000)
    check_clean(env)
    assert len(env.done) == len(triggers)


@cocotb.test()
async def test_masked_with_cluster_words(dut):
    """The masked-links word after the mask word and the cluster mask word,
    on a clustered link and beside it, and a masked list of a clustered link
    outside the window."""
    rng = make_rng(31)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = 16000
    clustered = 0b0010
    image.cluster_enable = clustered
    fill_clustered(builder, rng, base, 8, clustered, mean_hits=3.0)
    builder.put_list(base + 3, 1, 0, hits=clustered_hits(rng, 5, pair_rate=0.5), masked=True)
    builder.put_list(base + 2, 0, 3, masked=True)
    builder.put_list(base + 2, 2, 2, dropped=3, flags=model.TRUNCATED)
    builder.put_list(base + 4, 2, 4, masked=True)

    def accept(trig_id, first, window, **options):
        return model.Trigger(trig_id, trig_id % 2, base + first, window, bcid=trig_id,
                             orbit=4, **options)

    triggers = [
        accept(1, 2, 3),
        accept(2, 2, 3, roi=True, links=0b0110),
        accept(3, 2, 3, roi=True, links=0b0001),
        accept(4, 2, 1, roi=True, links=0b0010),
        accept(5, 2, 3, roi=True, links=0b0111, expired=True),
        accept(6, 3, 2, roi=True, links=0b1010),
    ]
    expected = [
        (0b0111, [clustered, 0b0111]),
        (0b0110, [0b0110, clustered, 0b0110]),
        (0b0001, [0b0001, 0b0001]),
        (0, [0b0010, clustered]),
        (0, [0b0111]),
        (0b0010, [0b1010, clustered, 0b0010]),
    ]
    check_masked_model(image, triggers, expected)

    env = MatcherEnv(dut, image, rng, dir_latency=2, dir_ready=0.8, bank_ready=0.7,
                     port_ready=(0.6, 0.9))
    await env.start()
    release = 0
    for trigger in triggers:
        env.add_trigger(trigger, release)
        release += rng.choice([0, 25])
    await env.run(40000)
    check_clean(env)
    assert len(env.done) == len(triggers)


@cocotb.test()
async def test_masked_random(dut):
    """Random masked lists among flagged, stale and long ones, under accepts and
    region-of-interest triggers, with backpressure."""
    rng = make_rng(32)
    num_links, ring_depth = geometry(dut)
    image = model.BufferImage(num_links, ring_depth)
    builder = ImageBuilder(image, rng)
    base = (1 << 32) - 20
    span = 60
    fill_random(builder, rng, base, span, mean_hits=2.0, flag_rate=0.06, stale_rate=0.02,
                big_rate=0.02, masked_rate=0.08)
    triggers = mixed_triggers(rng, 120, 3000, base, span, num_links, max_window=6)
    masked = sum(1 for trigger in triggers
                 if (model.fragment_words(image, trigger)[0][0] >> model.MASKED_BIT) & 1)
    dut._log.info(f"{masked} of {len(triggers)} fragments with masked lists")
    assert 0 < masked < len(triggers)

    env = MatcherEnv(dut, image, rng, dir_latency=3, dir_ready=0.7, bank_ready=0.6,
                     port_ready=(0.7, 0.5), spy_weight=4)
    await env.start()
    release = 0
    for trigger in triggers:
        release += rng.choice([0, 0, 3, 20, 100])
        env.add_trigger(trigger, release)
    await env.run(200000)
    check_clean(env)
    assert len(env.done) == len(triggers)
