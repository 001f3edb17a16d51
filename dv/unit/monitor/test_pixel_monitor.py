"""Pixel monitor unit tests against the monitor model."""
import inspect
import zlib

import cocotb

from monitor_bench import Bench
from monitor_model import (CANDIDATES, CONFIRM_LIMIT, HOT_INTERVAL_RESET, HOT_NOMINATE_RESET, HOT_THRESHOLD_RESET, ENTRY_COUNT_MAX, HOT_MASKED, MAP_MISSED, MAP_READ_WAIT, MASK_ENTRIES,
                           MASK_FULL, MASKED_HITS, NOMINATIONS, NOMINATIONS_LOST, READ_MAP, READ_MASK,
                           READ_MASK_COUNT, REGIONS, TAP_LAG, XING_MASK, make_pixel, pixel_in_region, region_of)

# Cycle budget of one test, for the watchdog
TEST_CYCLES = 1_500_000


async def new_bench(dut, now=0):
    """A bench seeded by the run's seed and the calling test's name, so a test replays alone."""
    name = inspect.stack()[1].function
    bench = Bench(dut, cocotb.RANDOM_SEED * 1000003 + zlib.crc32(name.encode()), name)
    # The whole test runs under one deadline, left open until the test ends
    bench.watchdog.deadline(TEST_CYCLES, "test").__enter__()
    await bench.start(now)
    return bench


def finish(dut, bench):
    dut._log.info(bench.summary())


async def registers(bench, **levels):
    """Settings written as the register block writes them. HOT_INTERVAL, HOT_NOMINATE and HOT_THRESHOLD
    restart every candidate, and MASK_LINKS and AUTO_LINKS restart them when the link's bit changes."""
    restart = any(name in levels for name in ("hot_interval", "hot_nominate", "hot_threshold"))
    restart = restart or any(name in levels and levels[name] != bench.levels[name]
                             for name in ("mask_link", "auto_link"))
    await bench.step(restart=int(restart), **levels)


async def end_interval(bench, extra=CONFIRM_LIMIT + 4):
    """Strobe until every candidate's end crossing has passed, then let the confirmations finish."""
    ends = [candidate.end for candidate in bench.model.candidates if candidate is not None]
    strobes = max(((end - bench.now) & XING_MASK for end in ends), default=0)
    for _ in range(strobes):
        await bench.step(strobe=1)
    await bench.idle(extra)


async def strobe_until(bench, xing):
    while bench.now != xing & XING_MASK:
        await bench.step(strobe=1)


async def read_all_regions(bench, regions=range(REGIONS)):
    values = {}
    for region in regions:
        values[region] = await bench.read_map(region)
    return values


# Table writes and reads

@cocotb.test()
async def table_writes_and_reads(dut):
    bench = await new_bench(dut)
    pixels = [make_pixel(chip, 17 * chip + 3, 100 + chip) for chip in range(MASK_ENTRIES)]
    for index, pixel in enumerate(pixels):
        assert not await bench.write(index, 1, pixel)
    for index in range(MASK_ENTRIES):
        await bench.read(READ_MASK, index)
        await bench.read(READ_MASK_COUNT, index)
    assert not await bench.write(4, 0, 0)
    assert await bench.write(5, 0, 0x1234), "a free with a pixel must be refused"
    assert not await bench.write(4, 1, make_pixel(15, 511, 1023))
    assert not await bench.write(6, 1, pixels[6])
    # reads of the index's high bits are ignored for entries
    await bench.read(READ_MASK, 0x70 | 4)
    for index in range(MASK_ENTRIES):
        await bench.read(READ_MASK, index)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def duplicate_write_refused(dut):
    bench = await new_bench(dut)
    pixel = make_pixel(3, 200, 300)
    assert not await bench.write(3, 1, pixel)
    assert await bench.write(7, 1, pixel)
    assert not await bench.write(3, 1, pixel), "the pixel that the entry holds may be written again"
    assert not await bench.write(3, 0, 0)
    assert not await bench.write(7, 1, pixel)
    assert await bench.write(0, 1, pixel)
    assert await bench.write(15, 1, pixel)
    # back-to-back writes at the port's closest spacing
    await bench.step(write=(1, 1, pixel + 1))
    await bench.step()
    await bench.step(write=(2, 1, pixel + 1))
    await bench.step()
    await bench.step(write=(2, 1, pixel + 2))
    await bench.idle(3)
    for index in range(MASK_ENTRIES):
        await bench.read(READ_MASK, index)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def masked_hit_counts(dut):
    bench = await new_bench(dut)
    pixels = [make_pixel(1, 10 + index, 20) for index in range(4)]
    for index, pixel in enumerate(pixels):
        await bench.write(index, 1, pixel)
    await registers(bench, mask_link=1)
    await bench.step()
    for round_number in range(5):
        for index, pixel in enumerate(pixels[: round_number + 1]):
            await bench.step(hit=pixel)
        await bench.step(hit=make_pixel(1, 10, 21))
    for index in range(4):
        await bench.read(READ_MASK_COUNT, index)
    # a write clears the count, also against a masked hit at the same edge
    for offset in range(-1, 5):
        await bench.step(write=(1, 1, pixels[1]))
        for cycle in range(4):
            await bench.step(hit=pixels[1] if cycle == offset or offset < 0 else None)
        await bench.read(READ_MASK_COUNT, 1)
    # the mask applies from the cycle after MASK_LINKS changes
    for cycle in range(12):
        if cycle in (3, 7):
            await registers(bench, mask_link=int(not bench.levels["mask_link"]), hit=pixels[2])
        else:
            await bench.step(hit=pixels[2])
    await bench.read(READ_MASK_COUNT, 2)
    await bench.read_map(region_of(pixels[2]))
    await bench.settle()
    assert bench.totals[MASKED_HITS] > 20
    finish(dut, bench)


@cocotb.test()
async def masked_count_saturates(dut):
    bench = await new_bench(dut)
    pixel = make_pixel(9, 300, 700)
    await bench.write(11, 1, pixel)
    await registers(bench, mask_link=1)
    await bench.step()
    await bench.hold(ENTRY_COUNT_MAX + 10, hit=pixel)
    await bench.step()
    assert await bench.read(READ_MASK_COUNT, 11) == ENTRY_COUNT_MAX
    await bench.step(hit=pixel)
    await bench.step(hit=pixel)
    await bench.read(READ_MASK_COUNT, 11)
    await bench.write(11, 1, pixel)
    await bench.step()
    await bench.step(hit=pixel)
    await bench.idle(2)
    assert await bench.read(READ_MASK_COUNT, 11) == 1
    await bench.settle()
    assert bench.totals[MASKED_HITS] == ENTRY_COUNT_MAX + 13
    finish(dut, bench)


# Map

@cocotb.test()
async def forwarding_distances(dut):
    """Hits of one region back to back and 2 to 6 cycles apart, alone and with other regions between."""
    bench = await new_bench(dut)
    await registers(bench, auto_link=1, hot_nominate=3, hot_interval=8)
    region = 37
    for distance in range(1, 7):
        for filler in (False, True):
            for hit in range(7):
                await bench.step(hit=pixel_in_region(region, distance * 16 + hit))
                for gap in range(distance - 1):
                    other = (region + 1 + gap) % REGIONS if filler else None
                    await bench.step(hit=pixel_in_region(other, hit) if other is not None else None)
            await bench.read_map(region)
        await bench.idle(6)
    # two regions alternating, and a pixel repeated, at every distance
    for distance in range(1, 6):
        for hit in range(12):
            await bench.step(hit=pixel_in_region(90 + hit % 2, distance))
            await bench.idle(distance - 1)
    values = await read_all_regions(bench)
    assert values[region] == 6 * 2 * 7
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def map_clear_every_phase(dut):
    """MAP_CLEAR in every cycle from two before a burst of one region to four after it."""
    bench = await new_bench(dut)
    region = 5
    burst = 6
    await registers(bench, auto_link=1, hot_nominate=3, hot_threshold=1000, hot_interval=8)
    for spacing in (1, 2):
        for phase in range(-2, burst * spacing + 4):
            start = bench.cycle + 2
            clear_at = start + phase
            last = start + burst * spacing + 4
            hits = 0
            while bench.cycle < max(clear_at, last) + 1:
                offset = bench.cycle - start
                hit = None
                if 0 <= offset < burst * spacing and offset % spacing == 0:
                    hit = pixel_in_region(region, hits)
                    hits += 1
                await bench.step(hit=hit, map_clear=int(bench.cycle == clear_at))
            await bench.read_map(region)
    # a clear in the cycle in which a read takes the port
    for _ in range(3):
        await bench.step(hit=pixel_in_region(region, 1))
    await bench.step(read=(READ_MAP, region))
    await bench.step(map_clear=1)
    await bench.idle(4)
    await bench.read_map(region)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def nomination_across_map_clear(dut):
    """HOT_NOMINATE 2 and two hits of one pixel around a MAP_CLEAR presented in cycle B. A word before B
    counts in the old interval count, so its hit nominates the pixel when it is the second, while from the
    word of B on the count starts again. The bench's hit of cycle c is the word of c - 1."""
    bench = await new_bench(dut)
    await registers(bench, auto_link=1, hot_nominate=2, hot_threshold=1000, hot_interval=20)
    pixel = make_pixel(3, 100, 200)
    for first in (-8, -4, -3, -2):
        for second in (-2, -1, 0):
            if second <= first:
                continue
            await bench.step(restart=1)
            await bench.step(map_clear=1)
            await bench.idle(4)
            nominations = bench.totals[NOMINATIONS]
            clear_at = bench.cycle + 10
            while bench.cycle <= clear_at + 1:
                word = bench.cycle - 1 - clear_at
                await bench.step(hit=pixel if word in (first, second) else None,
                                 map_clear=int(bench.cycle == clear_at))
            await bench.idle(6)
            nominated = bench.totals[NOMINATIONS] - nominations
            assert nominated == int(second < 0), (
                f"hits of words B{first:+d} and B{second:+d}: {nominated} nominations")
            assert await bench.read_map(region_of(pixel)) == int(second >= 0)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def map_count_beyond_sixteen_bits(dut):
    """The map count cannot be brought near 2^32 in a simulation, so it is checked past 2^16 and 2^17."""
    bench = await new_bench(dut)
    pixel = make_pixel(2, 300, 600)
    await bench.hold((1 << 17) + 5, hit=pixel)
    await bench.step(hit=pixel_in_region(region_of(pixel), 9))
    assert await bench.read_map(region_of(pixel)) == (1 << 17) + 6
    await bench.step(map_clear=1)
    await bench.idle(2)
    assert await bench.read_map(region_of(pixel)) == 0
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def read_waits_for_a_free_port(dut):
    """A map read takes the first cycle without a tap, up to the bound."""
    bench = await new_bench(dut)
    for gap in range(1, MAP_READ_WAIT + 3):
        region = gap % REGIONS
        start = bench.cycle
        await bench.step(read=(READ_MAP, region), hit=pixel_in_region(region, 0))
        while bench.reading is not None:
            offset = bench.cycle - start
            await bench.step(hit=None if offset == gap else pixel_in_region((region + offset) % REGIONS, offset))
        await bench.idle(2)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def read_bound_under_full_load(dut):
    """A hit every cycle and no strobe: every map read takes the port at the bound and costs one hit."""
    bench = await new_bench(dut)
    sequence = {"next": 0}

    def every_cycle(bench):
        index = sequence["next"]
        sequence["next"] += 1
        return pixel_in_region((index * 5) % REGIONS, index // REGIONS), 0

    bench.traffic = every_cycle
    await bench.idle(TAP_LAG)
    reads = 0
    for region in (0, 5, 10, 11, 127, 64, 3, 3, 3, 3):
        await bench.read_map(region)
        reads += 1
    # MAP_CLEAR around the cycle in which a waiting read takes the port. The
    # clear drops the taps that arrive up to TAP_LAG cycles after it.
    history = {}
    for offset in (MAP_READ_WAIT, MAP_READ_WAIT + 1, MAP_READ_WAIT + 2):
        start = bench.cycle
        await bench.step(read=(READ_MAP, 10))
        while bench.reading is not None:
            clear = bench.cycle == start + offset
            if clear:
                cleared = bench.cycle
            await bench.step(map_clear=int(clear))
            history[bench.cycle - 1] = (bench.model.tapped, bench.model.missed)
        reads += 1
    for _ in range(5):
        await bench.step()
        history[bench.cycle - 1] = (bench.model.tapped, bench.model.missed)
    tapped, missed = history[cleared + TAP_LAG]
    bench.traffic = None
    await bench.settle()
    assert bench.totals[MAP_MISSED] == reads
    values = await read_all_regions(bench)
    assert sum(values.values()) + bench.model.missed - missed == bench.model.tapped - tapped
    await bench.settle()
    finish(dut, bench)


# Detection

@cocotb.test()
async def nomination_once_for_consecutive_hits(dut):
    bench = await new_bench(dut)
    for gap in range(0, 4):
        for threshold in (2, 3):
            await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=threshold, hot_interval=8)
            pixel = make_pixel(4, 20 + gap, 40 + threshold)
            await bench.step(hit=pixel)
            await bench.idle(gap)
            await bench.step(hit=pixel)
            await bench.idle(4)
            await end_interval(bench)
            await bench.read(READ_MASK, 0)
    await bench.settle()
    assert bench.totals[NOMINATIONS] == 8
    assert bench.totals[HOT_MASKED] >= 4
    finish(dut, bench)


@cocotb.test()
async def lost_nominations(dut):
    bench = await new_bench(dut)
    await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=1, hot_interval=8)
    pixels = [make_pixel(5, 2 * index, 7) for index in range(7)]
    for pixel in pixels:
        await bench.step(hit=pixel)
    # candidates and lost ones again, back to back
    for pixel in pixels:
        await bench.step(hit=pixel)
    await bench.idle(4)
    await end_interval(bench)
    for pixel in reversed(pixels):
        await bench.step(hit=pixel)
    await bench.idle(4)
    await bench.settle()
    assert bench.totals[NOMINATIONS_LOST] >= 3
    finish(dut, bench)


@cocotb.test()
async def mask_full(dut):
    bench = await new_bench(dut)
    for index in range(MASK_ENTRIES - 1):
        await bench.write(index, 1, make_pixel(6, index, 900))
    await registers(bench, auto_link=1, hot_nominate=2, hot_threshold=2, hot_interval=8)
    pixels = [pixel_in_region(40 + index, 7 * index) for index in range(CANDIDATES)]
    for _ in range(3):
        for pixel in pixels:
            await bench.step(hit=pixel)
    await bench.idle(4)
    await end_interval(bench)
    # a confirmed pixel that software has put in the table meanwhile is dropped
    await bench.write(0, 0, 0)
    pixel = make_pixel(8, 1, 1)
    for _ in range(3):
        await bench.step(hit=pixel)
    await bench.idle(4)
    await bench.write(0, 1, pixel)
    await end_interval(bench)
    await bench.settle()
    assert bench.totals[MASK_FULL] == CANDIDATES - 1
    assert bench.totals[HOT_MASKED] == 1
    finish(dut, bench)


@cocotb.test()
async def write_against_insert(dut):
    """A software write and an automatic insert meet on one entry, in every cycle around the insert."""
    bench = await new_bench(dut)
    pixel = make_pixel(10, 10, 10)
    other = make_pixel(10, 11, 10)
    for offset in range(-3, 8):
        for target in (other, pixel):
            await bench.reset()
            await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=1, hot_interval=8)
            await bench.write(0, 1, make_pixel(0, 0, 1))
            await bench.step(hit=pixel)
            await bench.idle(4)
            await strobe_until(bench, bench.model.candidates[0].end)
            # NOW equals the end crossing from this cycle on
            marked = bench.cycle
            while bench.cycle < marked + offset:
                await bench.step()
            await bench.step(write=(1, 1, target))
            await bench.idle(10)
            for index in range(3):
                await bench.read(READ_MASK, index)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def hot_clear_against_insert(dut):
    """HOT_CLEAR in every cycle around a confirmation's insert. An entry added at the edge of the clear may
    be freed by it or kept."""
    bench = await new_bench(dut)
    pixel = make_pixel(10, 20, 30)
    for offset in range(-2, 9):
        await bench.reset()
        await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=1, hot_interval=8)
        await bench.write(0, 1, make_pixel(0, 0, 1))
        await bench.step(hit=make_pixel(10, 21, 30))
        await bench.step(hit=pixel)
        await bench.idle(4)
        await end_interval(bench)
        await bench.step(hit=make_pixel(10, 22, 30))
        await bench.idle(4)
        await strobe_until(bench, bench.model.candidates[0].end)
        marked = bench.cycle
        while bench.cycle < marked + offset:
            await bench.step()
        await bench.step(hot_clear=1)
        await bench.idle(CONFIRM_LIMIT + 4)
        for index in range(3):
            await bench.read(READ_MASK, index)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def hot_clear(dut):
    bench = await new_bench(dut)
    await bench.write(0, 1, make_pixel(1, 1, 1))
    await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=1, hot_interval=8)
    hot = [make_pixel(2, 5 * index, 3) for index in range(3)]
    for pixel in hot:
        await bench.step(hit=pixel)
    await bench.idle(4)
    await end_interval(bench)
    await registers(bench, mask_link=1)
    await bench.step()
    for pixel in hot + [make_pixel(1, 1, 1)]:
        await bench.step(hit=pixel)
        await bench.step(hit=pixel)
    for index in range(5):
        await bench.read(READ_MASK_COUNT, index)
    # masked hits at the edge of the clear and after it
    await bench.step(hit=hot[0])
    await bench.step(hit=hot[1], hot_clear=1)
    await bench.step(hit=hot[2])
    await bench.step(hit=make_pixel(1, 1, 1))
    for index in range(5):
        await bench.read(READ_MASK, index)
        await bench.read(READ_MASK_COUNT, index)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def restart_and_datapath_reset(dut):
    bench = await new_bench(dut)
    await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=1, hot_interval=8)
    pixels = [make_pixel(3, index, 3) for index in range(6)]
    await bench.step(hit=pixels[0])
    await bench.step(hit=pixels[1])
    await bench.idle(4)
    await bench.step(restart=1)
    await bench.idle(2)
    # a restart at the edge at which a nomination is taken keeps that nomination
    await bench.step(hit=pixels[2])
    await bench.step()
    await bench.step(restart=1)
    await bench.idle(3)
    await bench.step(hit=pixels[3])
    await bench.idle(4)
    await bench.step(datapath_rst=1)
    await bench.step(datapath_rst=0)
    await bench.step(hit=pixels[4])
    await bench.idle(4)
    await end_interval(bench)
    await end_interval(bench)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def register_changes_mid_interval(dut):
    bench = await new_bench(dut)
    await registers(bench, auto_link=1, hot_nominate=4, hot_threshold=3, hot_interval=9)
    region = 70
    pixel = pixel_in_region(region, 3)
    for step_number in range(400):
        hit = pixel if step_number % 3 == 0 else pixel_in_region((region + step_number) % REGIONS, step_number)
        change = {}
        if step_number == 50:
            change = {"hot_nominate": 2}
        elif step_number == 120:
            change = {"hot_threshold": 40}
        elif step_number == 200:
            change = {"hot_interval": 8}
        elif step_number == 260:
            change = {"auto_link": 0}
        elif step_number == 300:
            change = {"auto_link": 1}
        elif step_number == 340:
            change = {"mask_link": 1}
        if change:
            # quiet cycles around a change, because the stage that reads a setting is not given
            await bench.idle(3)
            await registers(bench, **change)
            await bench.idle(3)
        await bench.step(hit=hit, strobe=int(step_number % 2 == 0))
    await bench.idle(4)
    await end_interval(bench)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def candidate_count_saturates(dut):
    """A pixel hit 65,636 times in one interval reaches HOT_THRESHOLD 65,535, and one hit 65,534 times does
    not, so the candidate count neither wraps nor overcounts."""
    bench = await new_bench(dut)
    for hits, pixel in ((65_534, make_pixel(12, 5, 5)), (65_636, make_pixel(12, 6, 6))):
        await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=65_535, hot_interval=8)
        await bench.hold(hits, hit=pixel)
        await bench.idle(4)
        await end_interval(bench)
        await bench.read(READ_MASK, 0)
    await bench.settle()
    assert bench.totals[HOT_MASKED] == 1
    finish(dut, bench)


@cocotb.test()
async def interval_number_wrap(dut):
    """At HOT_INTERVAL 8 the rows' interval numbers repeat after 256 intervals, so a count left 256
    intervals ago goes on and one left 255 or 257 ago does not."""
    bench = await new_bench(dut)
    await registers(bench, auto_link=1, hot_nominate=4, hot_threshold=1000, hot_interval=8)
    for number, intervals in enumerate((256, 255, 257, 512)):
        region = 20 + number
        for hit in range(3):
            await bench.step(hit=pixel_in_region(region, hit))
        await bench.idle(3)
        await bench.hold(intervals << 8, strobe=1)
        await bench.step(hit=pixel_in_region(region, 9))
        await bench.idle(4)
        await bench.step(restart=1)
    await bench.settle()
    assert bench.totals[NOMINATIONS] == 2
    finish(dut, bench)


@cocotb.test()
async def candidate_end_at_every_strobe_rate(dut):
    """Candidates end at the right crossing whether NOW steps every cycle or every ten."""
    bench = await new_bench(dut)
    await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=1, hot_interval=8)
    for period in (1, 2, 10):
        pixels = [make_pixel(13, period, row) for row in range(CANDIDATES)]
        for pixel in pixels:
            await bench.step(hit=pixel, strobe=1)
        for cycle in range(300 * period):
            await bench.step(strobe=int(cycle % period == 0))
        await bench.step(hot_clear=1)
        await bench.idle(3)
    await bench.settle()
    assert bench.totals[HOT_MASKED] == 3 * CANDIDATES
    finish(dut, bench)


@cocotb.test()
async def end_crossing_across_the_wrap_of_now(dut):
    """NOW wraps modulo 2^32 in a long run. The bench loads it near the wrap in reset, which leaves the
    monitor as a long-running one would be after a reset."""
    bench = await new_bench(dut, now=XING_MASK - 100)
    await registers(bench, auto_link=1, hot_nominate=2, hot_threshold=3, hot_interval=8)
    pixels = [make_pixel(15, 3 * index, 77) for index in range(3)]
    for step_number in range(700):
        pixel = pixels[step_number % 3] if step_number % 4 == 0 else None
        await bench.step(hit=pixel, strobe=1)
        if step_number == 40:
            assert any(candidate.end < 1000 for candidate in bench.model.candidates), "no end across the wrap"
    await end_interval(bench)
    for index in range(3):
        await bench.read(READ_MASK, index)
    await bench.settle()
    assert bench.now < 1000 and bench.totals[HOT_MASKED] >= 1
    finish(dut, bench)


# Random traffic, resets

def random_traffic(rng, hot, background, rate, strobe_period):
    def traffic(bench):
        pixel = None
        if rng.random() < rate:
            pixel = rng.choice(hot) if rng.random() < 0.5 else rng.choice(background)
        return pixel, int(rng.randrange(strobe_period) == 0)
    return traffic


async def random_run(bench, cycles, interval=8, nominate=6, threshold=20, guard=False):
    rng = bench.rng
    bench.guard = guard
    hot = [make_pixel(rng.randrange(16), rng.randrange(512), rng.randrange(1024)) for _ in range(6)]
    background = [make_pixel(rng.randrange(16), rng.randrange(512), rng.randrange(1024)) for _ in range(200)]
    await registers(bench, auto_link=1, mask_link=1, hot_interval=interval, hot_nominate=nominate,
                    hot_threshold=threshold)
    bench.traffic = random_traffic(rng, hot, background, 0.6, 3)
    end = bench.cycle + cycles
    while bench.cycle < end:
        choice = rng.random()
        if choice < 0.02:
            await bench.read_map(rng.randrange(REGIONS))
        elif choice < 0.03:
            await bench.read(rng.choice((READ_MASK, READ_MASK_COUNT)), rng.randrange(MASK_ENTRIES))
        elif choice < 0.036:
            pixel = rng.choice(hot + background[:4]) if rng.random() < 0.7 else 0
            await bench.write(rng.randrange(MASK_ENTRIES), int(pixel != 0 or rng.random() < 0.1), pixel)
        elif choice < 0.038:
            if bench.guard:
                await bench.step(hit=None)
            await bench.step(hot_clear=1)
        elif choice < 0.039:
            await bench.step(map_clear=1)
        elif choice < 0.0395:
            await registers(bench, mask_link=int(not bench.levels["mask_link"]))
        else:
            await bench.step()
    bench.traffic = None
    await bench.settle()
    await read_all_regions(bench)
    for index in range(MASK_ENTRIES):
        await bench.read(READ_MASK, index)
        await bench.read(READ_MASK_COUNT, index)


@cocotb.test()
async def random_traffic_short_intervals(dut):
    bench = await new_bench(dut)
    await random_run(bench, 12_000)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def random_traffic_busy_regions(dut):
    bench = await new_bench(dut)
    await random_run(bench, 12_000, interval=9, nominate=3, threshold=8)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def random_traffic_guarded(dut):
    """As the random runs, but no hit of a pixel comes in the cycles in which a write or HOT_CLEAR changes
    its entry, which the directed case of a nomination against the table of its word covers."""
    bench = await new_bench(dut)
    await random_run(bench, 12_000, guard=True)
    await random_run(bench, 12_000, interval=9, nominate=3, threshold=8, guard=True)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Reset with reads, candidates and inserts under way, and every kind of access in the first cycle
    after it."""
    bench = await new_bench(dut)
    rng = bench.rng
    bench.guard = True
    for round_number in range(6):
        hot = [make_pixel(round_number, 7 * index, 9) for index in range(4)]
        await registers(bench, auto_link=1, mask_link=1, hot_interval=8, hot_nominate=2, hot_threshold=3)
        bench.traffic = random_traffic(rng, hot, hot, 0.9, 1)
        await bench.write(round_number % MASK_ENTRIES, 1, hot[0])
        for _ in range(300 + 37 * round_number):
            await bench.step()
        await bench.step(read=(READ_MAP, region_of(hot[1])))
        await bench.idle(round_number % 4)
        if round_number % 3 == 1:
            await bench.step(write=(5, 1, hot[3]))
        bench.traffic = None
        await bench.reset(1 + round_number % 2)
        first = {"write": (1, 1, hot[2]), "read": (READ_MAP, region_of(hot[2])), "hit": hot[2]}
        if round_number % 2:
            first = {"read": (READ_MASK, 1), "hit": hot[3], "map_clear": 1}
        await bench.step(**first)
        await bench.idle(20)
        await bench.read_map(region_of(hot[2]))
        await bench.read(READ_MASK, 1)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def datapath_reset_in_mid_traffic(dut):
    bench = await new_bench(dut)
    rng = bench.rng
    hot = [make_pixel(9, 9 * index, 99) for index in range(5)]
    bench.guard = True
    await registers(bench, auto_link=1, mask_link=1, hot_interval=8, hot_nominate=2, hot_threshold=3)
    for round_number in range(4):
        bench.traffic = random_traffic(rng, hot, hot, 0.9, 2)
        await bench.idle(200 + 50 * round_number)
        bench.traffic = None
        await bench.idle(3)
        await bench.step(datapath_rst=1)
        await bench.idle(2 + round_number, datapath_rst=1)
        await bench.step(datapath_rst=0, hit=hot[round_number], write=(round_number, 1, hot[4]),
                         read=(READ_MAP, region_of(hot[round_number])))
        await bench.idle(5)
    await end_interval(bench)
    for index in range(MASK_ENTRIES):
        await bench.read(READ_MASK, index)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def short_reset_while_the_lane_masks(dut):
    """In the block the lane enters its reset a cycle after rst, with masked and tap_valid held low, and its
    entry register keeps the last compare from before the reset until the lane's reset reaches it. A masked
    pixel in every second cycle and hot pixels between them run up to a reset of one, two or three cycles.
    Afterwards every entry, count, map row, candidate and counter step is zero, and no checker fires."""
    bench = await new_bench(dut)
    masked_pixel = make_pixel(2, 40, 50)
    hot = [make_pixel(2, 41 + index, 50) for index in range(3)]
    for length in (1, 2, 3):
        await registers(bench, auto_link=1, mask_link=1, hot_interval=8, hot_nominate=2, hot_threshold=3)
        assert not await bench.write(0, 1, masked_pixel)
        await bench.step()
        for cycle in range(80):
            await bench.step(hit=masked_pixel if cycle % 2 == 0 else hot[cycle // 2 % 3])
        for _ in range(TAP_LAG + 1):
            await bench.step(hit=masked_pixel)
        assert bench.totals[MASKED_HITS] > 0 and bench.model.tapped > 0
        assert int(dut.u_monitor.u_candidates.candidate_valid.value) != 0, "no candidate before the reset"

        # The register block returns to its reset values with rst
        await bench.step(rst=1, mask_link=0, auto_link=0, hot_interval=HOT_INTERVAL_RESET,
                         hot_nominate=HOT_NOMINATE_RESET, hot_threshold=HOT_THRESHOLD_RESET)
        for _ in range(length - 1):
            await bench.step(rst=1, datapath_rst=1)

        # The lane's entry register lags the lane's reset by one edge
        for _ in range(max(0, 3 - length)):
            await bench.step(datapath_rst=1, stale_entry=1)
        await bench.idle(6, datapath_rst=1)
        await bench.step(datapath_rst=0)
        await bench.idle(4)

        case = f"rst for {length} cycles"
        for index in range(MASK_ENTRIES):
            assert await bench.read(READ_MASK, index) == 0, f"{case}: entry {index} not free"
            assert await bench.read(READ_MASK_COUNT, index) == 0, f"{case}: count {index} not zero"
        regions = await read_all_regions(bench)
        assert all(value == 0 for value in regions.values()), f"{case}: map rows {regions}"
        assert int(dut.u_monitor.u_candidates.candidate_valid.value) == 0, f"{case}: a candidate is held"
        await bench.settle()
        assert bench.totals == [0] * len(bench.totals), f"{case}: counter steps {bench.totals}"
    finish(dut, bench)


async def setting_at_every_tap_offset(bench, old, new):
    """A detection register write acts on the taps of words presented in its cycle B or later, and a tap
    comes a cycle after its word, so taps up to B keep the old value. The register block presents the new
    value and the restart in B."""
    for offset in range(-3, 4):
        base = {"auto_link": 1, "hot_nominate": 2, "hot_threshold": 1, "hot_interval": 8}
        base.update(old)
        await registers(bench, **base)
        await bench.step(strobe=1)
        region = 60 + offset
        await bench.step(hit=pixel_in_region(region, 1))
        await bench.idle(3)
        change = bench.cycle + 3
        while bench.cycle < change + max(offset, 0) + 1:
            hit = pixel_in_region(region, 2) if bench.cycle == change + offset else None
            if bench.cycle == change:
                await registers(bench, hit=hit, **new)
            else:
                await bench.step(hit=hit)
        await bench.idle(4)
        await bench.step(restart=1)
        await bench.step(map_clear=1)
        await bench.idle(3)
    await bench.settle()


@cocotb.test()
async def hot_nominate_at_every_tap_offset(dut):
    bench = await new_bench(dut)
    await setting_at_every_tap_offset(bench, {"hot_nominate": 2}, {"hot_nominate": 5})
    await setting_at_every_tap_offset(bench, {"hot_nominate": 5}, {"hot_nominate": 2})
    finish(dut, bench)


@cocotb.test()
async def auto_links_at_every_tap_offset(dut):
    bench = await new_bench(dut)
    await setting_at_every_tap_offset(bench, {"auto_link": 1}, {"auto_link": 0})
    await setting_at_every_tap_offset(bench, {"auto_link": 0}, {"auto_link": 1})
    finish(dut, bench)


@cocotb.test()
async def hot_interval_at_every_tap_offset(dut):
    bench = await new_bench(dut)
    # from NOW 256 on, intervals 8 and 12 give different interval numbers
    await bench.hold(256, strobe=1)
    await setting_at_every_tap_offset(bench, {"hot_interval": 8}, {"hot_interval": 12})
    await setting_at_every_tap_offset(bench, {"hot_interval": 12}, {"hot_interval": 8})
    finish(dut, bench)


@cocotb.test()
async def nomination_sees_the_table_of_its_word(dut):
    """A nomination is tested against the table that the hit's own word met, around a MASK write that
    sets or frees the pixel and around HOT_CLEAR."""
    bench = await new_bench(dut)
    await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=1, hot_interval=8)
    pixel = make_pixel(11, 11, 11)
    for set_entry in (1, 0):
        for offset in range(0, 6):
            await bench.write(2, 1, pixel if not set_entry else make_pixel(0, 0, 5))
            await bench.idle(2)
            start = bench.cycle
            await bench.step(write=(2, set_entry, pixel if set_entry else 0))
            while bench.cycle <= start + offset:
                await bench.step(hit=pixel if bench.cycle == start + offset else None)
            await bench.idle(4)
            await bench.step(restart=1)
            await bench.idle(2)
    # HOT_CLEAR frees an automatic entry for the taps after it
    await bench.write(2, 0, 0)
    await bench.step(hit=pixel)
    await bench.idle(4)
    await end_interval(bench)
    for offset in range(-1, 3):
        start = bench.cycle
        while bench.cycle <= start + 2 + max(offset, 0):
            hit = pixel if bench.cycle == start + 2 + offset else None
            await bench.step(hit=hit, hot_clear=int(bench.cycle == start + 2))
        await bench.idle(4)
        await bench.step(restart=1)
        await bench.idle(2)
        await bench.step(hit=pixel)
        await bench.idle(4)
        await end_interval(bench)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def write_of_a_nominated_pixel_while_a_candidate_ends(dut):
    """A MASK write sets a pixel whose hit nominates it while another candidate ends, with the write's
    BVALID from three cycles before the hit's tap to three after it. A word presented before BVALID must
    nominate its pixel, so the candidate is taken unless the table held the pixel at the lane's compare."""
    bench = await new_bench(dut)
    ending = make_pixel(2, 40, 40)
    pixel = make_pixel(3, 300, 500)
    choices = set()
    for hit_offset in range(-4, 3):
        for write_offset in range(-3, 4):
            await bench.reset()
            await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=1, hot_interval=8)
            await bench.step(hit=ending)
            await bench.idle(4)
            await strobe_until(bench, bench.model.candidates[0].end - 1)
            # The candidate ends in the cycle after the strobe. The hit's tap
            # comes TAP_LAG cycles after its compare, and the write's BVALID
            # two cycles after its request.
            strobe_cycle = bench.cycle + 8
            marked = strobe_cycle + 1
            hit_cycle = marked + hit_offset
            tap_cycle = hit_cycle + TAP_LAG
            write_cycle = tap_cycle + write_offset - 2
            last = max(hit_cycle, write_cycle, strobe_cycle)
            while bench.cycle <= last:
                request = {}
                if bench.cycle == strobe_cycle:
                    request["strobe"] = 1
                if bench.cycle == hit_cycle:
                    request["hit"] = pixel
                if bench.cycle == write_cycle:
                    request["write"] = (5, 1, pixel)
                await bench.step(**request)
            await bench.idle(CONFIRM_LIMIT + 4)
            waited = f"nomination of {pixel:#08x} of cycle {tap_cycle} waits"
            if any(waited in line for line in bench.model.log):
                choices.add(write_offset)
            for index in (0, 5):
                await bench.read(READ_MASK, index)
    await bench.settle()
    assert choices >= set(range(-2, 4)), f"write offsets met with an ending candidate: {sorted(choices)}"
    finish(dut, bench)


@cocotb.test()
async def nomination_around_a_confirmation_that_finds_the_table_full(dut):
    """A confirmed pixel finds the table full, and a hit of it comes in one cycle of each round, from
    before its candidate ends to past the confirmation's 16 cycles. A word compared within those cycles
    may find the candidate still held, and a later one must nominate the pixel again."""
    bench = await new_bench(dut)
    pixel = make_pixel(7, 70, 700)
    full = 0
    held = []
    for hit_offset in range(-3, CONFIRM_LIMIT + 4):
        await bench.reset()
        for index in range(MASK_ENTRIES):
            await bench.write(index, 1, make_pixel(6, index, 900))
        await registers(bench, auto_link=1, hot_nominate=1, hot_threshold=1, hot_interval=8)
        await bench.step(hit=pixel)
        await bench.idle(4)
        await strobe_until(bench, bench.model.candidates[0].end - 1)
        strobe_cycle = bench.cycle + 4
        hit_cycle = strobe_cycle + 1 + hit_offset
        while bench.cycle <= max(hit_cycle, strobe_cycle):
            await bench.step(strobe=int(bench.cycle == strobe_cycle),
                             hit=pixel if bench.cycle == hit_cycle else None)
        await bench.idle(CONFIRM_LIMIT + 4)
        await bench.settle()
        full += bench.totals[MASK_FULL]
        if len(bench.model.nominated) == 1:
            held.append(hit_offset)
        if hit_offset >= CONFIRM_LIMIT:
            assert len(bench.model.nominated) == 2, f"hit {hit_offset} cycles after the end is not nominated"
    assert full == CONFIRM_LIMIT + 7
    dut._log.info(f"hits that found the candidate held, in cycles after its end: {held}")
    finish(dut, bench)


async def stuck_pixel(bench, interval):
    """A pixel firing in every cycle and every crossing is nominated, counts past 65,535 without wrapping
    and is masked when its interval ends."""
    await registers(bench, auto_link=1, mask_link=1, hot_interval=interval, hot_nominate=HOT_NOMINATE_RESET,
                    hot_threshold=HOT_THRESHOLD_RESET)
    pixel = make_pixel(14, 200, 900)
    await bench.hold(HOT_NOMINATE_RESET, hit=pixel, strobe=1)
    await bench.idle(3 + TAP_LAG, hit=pixel, strobe=1)
    end = bench.model.candidates[0].end
    await bench.hold(((end - bench.now) & XING_MASK) - 8, hit=pixel, strobe=1)
    await bench.idle(8 + CONFIRM_LIMIT + 8, hit=pixel, strobe=1)
    assert bench.model.holder(pixel) is not None
    await bench.read(READ_MASK, 0)
    await bench.read(READ_MASK_COUNT, 0)
    await bench.settle()


@cocotb.test()
async def stuck_pixel_at_interval_16(dut):
    bench = await new_bench(dut)
    await stuck_pixel(bench, 16)
    assert bench.totals[HOT_MASKED] == 1
    finish(dut, bench)
