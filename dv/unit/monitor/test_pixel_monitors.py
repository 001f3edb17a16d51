"""Tests of the monitors of every link: link selection of writes, reads, pulses and counter steps."""
import inspect
import zlib

import cocotb

from links_bench import LinksBench
from monitor_model import MASK_ENTRIES, READ_MAP, READ_MASK, READ_MASK_COUNT, REGIONS, make_pixel, region_of


async def new_bench(dut):
    name = inspect.stack()[1].function
    bench = LinksBench(dut, cocotb.RANDOM_SEED * 1000003 + zlib.crc32(name.encode()), name)
    bench.watchdog.deadline(100_000, "test").__enter__()
    await bench.start()
    return bench


def finish(dut, bench):
    dut._log.info(bench.summary())


def all_links(bench):
    return (1 << bench.links) - 1


@cocotb.test()
async def link_selection(dut):
    bench = await new_bench(dut)
    links = bench.links
    pixel = make_pixel(3, 33, 333)
    for link in range(links):
        await bench.write(link, link, 1, pixel)
        await bench.write(link, MASK_ENTRIES - 1 - link, 1, pixel + 1 + link)
    # the same pixel in another link's table is no duplicate
    await bench.write(0, 5, 1, pixel + 2)
    for link in range(links):
        for index in (link, MASK_ENTRIES - 1 - link, 5):
            await bench.read(link, READ_MASK, index)
    await bench.step(mask_links=0b0101 & all_links(bench), restart=0b0101 & all_links(bench))
    for round_number in range(3):
        await bench.step(hits=[pixel] * links)
        await bench.step(hits=[pixel + 1 + link for link in range(links)])
        await bench.step(hits=[make_pixel(link, 9, round_number) for link in range(links)])
    await bench.idle(3)
    for link in range(links):
        await bench.read(link, READ_MASK_COUNT, link)
        await bench.read(link, READ_MAP, region_of(pixel))
    # pulses act on their own link only
    await bench.step(map_clear=0b0010)
    await bench.idle(2)
    for link in range(links):
        await bench.read(link, READ_MAP, region_of(pixel))
        await bench.read(link, READ_MAP, region_of(make_pixel(link, 9, 0)))
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def every_link_detects(dut):
    bench = await new_bench(dut)
    links = bench.links
    await bench.step(auto_links=all_links(bench), mask_links=all_links(bench), hot_interval=8, hot_nominate=2,
                     hot_threshold=3, restart=all_links(bench))
    hot = [make_pixel(link, 40 + link, 4) for link in range(links)]
    for _ in range(6):
        await bench.step(hits=hot)
    await bench.idle(4)
    for _ in range(300):
        await bench.step(strobe=1)
    for link in range(links):
        await bench.read(link, READ_MASK, 0)
    await bench.step(hits=hot)
    await bench.step(hot_clear=0b1)
    await bench.step(hits=hot)
    await bench.idle(3)
    for link in range(links):
        await bench.read(link, READ_MASK_COUNT, 0)
    await bench.settle()
    assert all(totals[3] == 1 for totals in bench.totals), "every link masks its own hot pixel"
    finish(dut, bench)


def random_links(bench, pixels, rate):
    rng = bench.rng

    def traffic(bench):
        hits = [rng.choice(pixels[link]) if rng.random() < rate else None for link in range(bench.links)]
        return hits, int(rng.randrange(3) == 0)
    return traffic


@cocotb.test()
async def random_traffic_every_link(dut):
    """Random hits on every link, with map reads, map clears and restarts of single links. The tables are
    written before the traffic starts, so no hit meets a table change."""
    bench = await new_bench(dut)
    rng = bench.rng
    links = bench.links
    pixels = [[make_pixel(rng.randrange(16), rng.randrange(512), rng.randrange(1024)) for _ in range(24)]
              for _ in range(links)]
    for link in range(links):
        for index in range(4):
            await bench.write(link, index, 1, pixels[link][index])
    await bench.step(auto_links=all_links(bench), mask_links=0b1011 & all_links(bench), hot_interval=8,
                     hot_nominate=5, hot_threshold=6, restart=all_links(bench))
    bench.traffic = random_links(bench, pixels, 0.7)
    for _ in range(6000):
        choice = rng.random()
        if choice < 0.02:
            await bench.read(rng.randrange(links), READ_MAP, rng.randrange(REGIONS))
        elif choice < 0.025:
            await bench.read(rng.randrange(links), rng.choice((READ_MASK, READ_MASK_COUNT)), rng.randrange(16))
        elif choice < 0.027:
            await bench.step(map_clear=1 << rng.randrange(links))
        elif choice < 0.028:
            await bench.step(restart=1 << rng.randrange(links))
        else:
            await bench.step()
    await bench.settle()
    for link in range(links):
        for region in range(0, REGIONS, 9):
            await bench.read(link, READ_MAP, region)
        for index in range(MASK_ENTRIES):
            await bench.read(link, READ_MASK, index)
    await bench.settle()
    finish(dut, bench)


@cocotb.test()
async def reset_with_every_link_busy(dut):
    bench = await new_bench(dut)
    rng = bench.rng
    links = bench.links
    pixels = [[make_pixel(link, rng.randrange(512), rng.randrange(1024)) for _ in range(8)] for link in range(links)]
    await bench.step(auto_links=all_links(bench), hot_interval=8, hot_nominate=2, hot_threshold=2,
                     restart=all_links(bench))
    bench.traffic = random_links(bench, pixels, 0.9)
    await bench.idle(400)
    await bench.step(read=(links - 1, READ_MAP, region_of(pixels[-1][0])))
    bench.traffic = None
    await bench.step(rst=1)
    await bench.step(write=(1, 2, 1, pixels[1][0]), read=(links - 1, READ_MAP, region_of(pixels[-1][0])),
                     hits=[pixel[0] for pixel in pixels])
    await bench.idle(20)
    for link in range(links):
        await bench.read(link, READ_MAP, region_of(pixels[link][0]))
        await bench.read(link, READ_MASK, 2)
    await bench.settle()
    finish(dut, bench)
