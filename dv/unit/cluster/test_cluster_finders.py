"""Tests of the finders of every link, with the bypass of links not clustered."""
import inspect
import zlib

import cocotb

from cluster_bench import Bench
from cluster_streams import Lane, babble, full_rate, hit


async def new_bench(dut, enable):
    name = inspect.stack()[1].function
    bench = Bench(dut, cocotb.RANDOM_SEED * 1000003 + zlib.crc32(name.encode()))
    await bench.start(enable(bench) if callable(enable) else enable)
    return bench


def streams(bench, crossings, lanes=None):
    """Random streams on every link, each going on from its lane when one is given."""
    items = []
    for link in range(bench.num_links):
        lane = Lane(bench.rng.getrandbits(32)) if lanes is None else Lane(lanes[link].xing)
        if link % 4 == 3:
            babble(bench.rng, lane, 8 * crossings)
        else:
            full_rate(bench.rng, lane, crossings)
        items.append(lane.items)
    return items


def finish(dut, bench):
    for line in bench.summary():
        dut._log.info(line)


@cocotb.test()
async def bypass_beside_clustered_links(dut):
    bench = await new_bench(dut, lambda bench: bench.rng.getrandbits(bench.num_links) | 1)
    if bench.enable == (1 << bench.num_links) - 1:
        bench.enable ^= 2
    await bench.play(streams(bench, 60))
    assert any(bench.bypassed) and any(port.words for port in bench.ports)
    finish(dut, bench)


@cocotb.test()
async def every_link_clustered(dut):
    bench = await new_bench(dut, lambda bench: (1 << bench.num_links) - 1)
    await bench.play(streams(bench, 60))
    finish(dut, bench)


@cocotb.test()
async def no_link_clustered(dut):
    bench = await new_bench(dut, 0)
    await bench.play(streams(bench, 40))
    assert all(bench.bypassed)
    finish(dut, bench)


@cocotb.test()
async def enable_changed_in_reset(dut):
    """CLUSTER_ENABLE changes only while the data path is held in reset, as between a drain and the next
    enable. Each link then clusters or passes its entries by the new value from the first cycle."""
    bench = await new_bench(dut, lambda bench: 0x5555 & ((1 << bench.num_links) - 1))
    await bench.play(streams(bench, 20), settle=False)
    await bench.reset(3, 0xAAAA & ((1 << bench.num_links) - 1))
    lanes = [Lane(0x100 + link).hits([hit(link, 1, 1), hit(link, 2, 2), hit(link, 9, 9)]).close()
             for link in range(bench.num_links)]
    await bench.play([lane.items for lane in lanes])
    await bench.play(streams(bench, 20, lanes))
    finish(dut, bench)
