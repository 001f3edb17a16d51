"""Cluster finder unit tests against the cluster model."""
import inspect
import zlib

import cocotb

from cluster_bench import FLAG_ERROR, FLAG_LATE, FLAG_TRUNCATED, Bench
from cluster_streams import Lane, babble, full_rate, hit


async def new_bench(dut):
    """A bench seeded by the run's seed and the calling test's name, so a test replays alone."""
    name = inspect.stack()[1].function
    bench = Bench(dut, cocotb.RANDOM_SEED * 1000003 + zlib.crc32(name.encode()))
    await bench.start()
    return bench


def finish(dut, bench):
    for line in bench.summary():
        dut._log.info(line)


def column_of(chip, column, first_row, count, tot=0):
    return [hit(chip, column, first_row + index, tot) for index in range(count)]


def singles(count, chip=0, spacing=10, row=0):
    return [hit(chip, spacing * index, row, 1) for index in range(count)]


# Shapes and words

@cocotb.test()
async def single_pixels(dut):
    bench = await new_bench(dut)
    lane = Lane(0x100)
    lane.hits([hit(3, 100, 200, 7, 0x04), hit(3, 300, 200, 1), hit(4, 100, 201, 2)]).close()
    lane.hits([hit(0, 0, 0)]).close()
    lane.close()
    lane.hits([hit(15, 511, 1023, 15, 0x1E)]).close(3)
    lane.hits([hit(7, 200, 500, 5)]).idle(12).close()
    await bench.play([lane.items])
    assert bench.ports[0].clusters == 6
    finish(dut, bench)


@cocotb.test()
async def pairs_l_shapes_and_diagonals(dut):
    bench = await new_bench(dut)
    lane = Lane(0x200)
    lane.hits([hit(0, 9, 9, 2), hit(0, 10, 9, 3)]).close()
    lane.hits([hit(0, 9, 9, 2), hit(0, 9, 10, 3)]).close()
    lane.hits([hit(0, 10, 10, 3), hit(0, 9, 9, 2)]).close()
    lane.hits([hit(1, 5, 5), hit(1, 5, 6), hit(1, 5, 7), hit(1, 6, 7), hit(1, 7, 7)]).close()
    lane.hits([hit(2, 7, 5), hit(2, 6, 6), hit(2, 5, 7)]).close()
    lane.hits([hit(2, 5, 5), hit(2, 7, 7), hit(2, 6, 6)]).close()
    lane.hits([hit(3, 5, 5), hit(3, 6, 6), hit(3, 7, 4)]).close()
    lane.hits([hit(4, 5, 5), hit(5, 5, 6), hit(4, 6, 6)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def bridging_hit(dut):
    bench = await new_bench(dut)
    lane = Lane(0x300)
    lane.hits([hit(0, 10, 10, 1), hit(0, 12, 10, 1), hit(0, 11, 10, 1)]).close()
    lane.hits([hit(0, 12, 10, 1), hit(0, 10, 10, 1), hit(0, 11, 10, 1), hit(0, 13, 10, 1)]).close()
    # a hit between three clusters, and more hits that would have merged them
    lane.hits([hit(6, 20, 20), hit(6, 22, 20), hit(6, 21, 22), hit(6, 21, 21), hit(6, 22, 21), hit(6, 20, 21)])
    lane.close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def chip_edges(dut):
    bench = await new_bench(dut)
    lane = Lane(0x400)
    lane.hits([hit(0, 0, 5), hit(0, 0, 6)]).close()
    lane.hits([hit(1, 0, 0), hit(1, 1, 1)]).close()
    lane.hits([hit(2, 1, 1), hit(2, 0, 0)]).close()
    lane.hits([hit(3, 511, 1023), hit(3, 510, 1022)]).close()
    lane.hits([hit(4, 511, 0), hit(4, 510, 1), hit(4, 511, 1)]).close()
    lane.hits([hit(5, 0, 1023), hit(5, 1, 1022), hit(5, 0, 1022)]).close()
    # opposite edges never touch
    lane.hits([hit(6, 0, 0), hit(6, 511, 0), hit(6, 0, 1023), hit(6, 511, 1023)]).close()
    lane.hits([hit(7, 511, 1023), hit(7, 0, 0), hit(7, 5, 1023), hit(7, 5, 0)]).close()
    lane.hits(column_of(8, 511, 1018, 6, 3)).close()
    lane.hits([hit(9, column, 0, 2) for column in range(6)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def same_pixel(dut):
    bench = await new_bench(dut)
    lane = Lane(0xFFFE)
    lane.hits([hit(1, 4, 4, 3), hit(1, 4, 4, 3)]).close()
    for _ in range(4):
        lane.hits([hit(1, 4, 4, 3)]).close()
    lane.hits([hit(1, 4, 4, 3), hit(1, 4, 5, 3)]).close()
    lane.hits([hit(1, 4, 4, 3), hit(1, 4, 5, 3)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def tot_saturation_and_lone_code(dut):
    bench = await new_bench(dut)
    lane = Lane(0x500)
    lane.hits([0x303813FF]).close()
    lane.hits([0x303813FF, hit(3, 8, 9, 15, 0x1F)]).close()
    lane.hits([hit(3, 7, 9, 15, 0x1E)]).close()
    lane.hits([hit(2, 1, 1, 0, 0x01), hit(2, 1, 2, 0, 0x10)]).close()
    size = min(20, bench.pixels_max)
    lane.hits([hit(0, column, 0, 15) for column in range(size)]).close()
    lane.hits([hit(0, column, 9, 15) for column in range(min(17, bench.pixels_max))]).close()
    # a lone hit with the code pushed out of a full table
    lane.hits([0x303813FF] + singles(bench.open_clusters, chip=4)).close()
    await bench.play([lane.items])
    if bench.pixels_max * 15 > 255:
        assert any(word.cluster is not None and word.cluster.tot == 255 for word in bench.ports[0].model.out)
    finish(dut, bench)


# Splits

@cocotb.test()
async def full_table(dut):
    bench = await new_bench(dut)
    held = bench.open_clusters
    lane = Lane(0x600)
    lane.hits(singles(held + 1)).close()
    lane.hits(singles(2 * held + 3, chip=1)).close()
    pairs = []
    for index in range(held + 2):
        pairs += [hit(2, 10 * index, 0), hit(2, 10 * index + 1, 0)]
    lane.hits(pairs).close()
    # pushes in every cycle
    lane.hits(singles(3 * held, chip=3, spacing=3)).hits(singles(3 * held, chip=3, spacing=3, row=2)).close()
    await bench.play([lane.items])
    counts = bench.ports[0].model.counts
    assert counts["split_full"] >= 2 * held + 4, counts
    finish(dut, bench)


@cocotb.test()
async def size_limit(dut):
    bench = await new_bench(dut)
    limit = bench.pixels_max
    held = bench.open_clusters
    lane = Lane(0x700)
    lane.hits(column_of(1, 5, 0, limit + 1, 1)).close()
    lane.hits(column_of(1, 5, 0, 2 * limit + 3, 1)).close()
    # a full cluster behind an open oldest waits, then leaves with it
    lane.hits([hit(2, 100, 100)] + column_of(2, 5, 0, limit + 1))
    lane.hits(singles(held, chip=3)).close()
    # the oldest fills, and the next hit opens a cluster in the very next cycle
    lane.hits([hit(4, 5, 0)] + singles(held - 1, chip=5) + column_of(4, 5, 1, limit - 1) + [hit(6, 9, 9)])
    lane.close()
    await bench.play([lane.items])
    counts = bench.ports[0].model.counts
    assert counts["split_size"] >= 5, counts
    finish(dut, bench)


# Rate

@cocotb.test()
async def back_to_back_one_cluster(dut):
    bench = await new_bench(dut)
    lane = Lane(0x800)
    for chip in range(8):
        block = [hit(chip, 40 + column, 60 + row, (column + row) & 0xF) for row in range(3) for column in range(3)]
        lane.hits(block[:min(len(block), bench.pixels_max)]).close()
    lane.hits([hit(9, 100 + step, 100 + step, 7) for step in range(2 * bench.pixels_max + 1)]).close()
    lane.hits([hit(10, 300, 300, 1)] * (bench.pixels_max + 1)).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def ring_peak(dut):
    """Every crossing holds a full table of pairs, so its close waits behind the most words the ring holds."""
    bench = await new_bench(dut)
    held = bench.open_clusters
    lane = Lane(0x900)
    for crossing in range(30):
        pairs = []
        for index in range(held):
            pairs += [hit(crossing & 0xF, 20 * index, 7), hit(crossing & 0xF, 20 * index, 8)]
        lane.hits(pairs).close()
    for _ in range(20):
        lane.close()
    for crossing in range(10):
        lane.hits(singles(held, chip=crossing)).close().close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def random_streams(dut):
    bench = await new_bench(dut)
    lane = full_rate(bench.rng, Lane(bench.rng.getrandbits(32)), 1500)
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def random_streams_with_gaps(dut):
    bench = await new_bench(dut)
    lane = full_rate(bench.rng, Lane(bench.rng.getrandbits(32)), 600, gap_prob=0.1)
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def babbling_link(dut):
    bench = await new_bench(dut)
    lane = babble(bench.rng, Lane(0xFFFF_FF00), 10000)
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def crossing_wraps(dut):
    bench = await new_bench(dut)
    lane = Lane(0xFFFD)
    for _ in range(5):
        lane.hits([hit(1, 1, 1), hit(1, 2, 2), hit(2, 9, 9)]).close()
    lane.reset(2, 0xFFFF_FFFD)
    for _ in range(5):
        lane.hits([hit(1, 1, 1), hit(1, 2, 2), hit(2, 9, 9)]).close()
    lane.close(300)
    lane.hits([hit(3, 3, 3)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


# Mode changes, as each reaches the finder

@cocotb.test()
async def relock_closing_a_run(dut):
    """An unlock in mid-crossing, then a relock on a later crossing that closes the run from the open one."""
    bench = await new_bench(dut)
    lane = Lane(0xA00)
    lane.hits([hit(1, 1, 1), hit(1, 2, 1), hit(1, 50, 50)] + singles(bench.open_clusters, chip=2))
    lane.idle(30).close(6, 17, FLAG_ERROR | FLAG_TRUNCATED, 1)
    lane.hits([hit(1, 1, 1), hit(1, 2, 1)]).close()
    # the relock's close comes right behind the last hit
    lane.hits([hit(1, 1, 1), hit(1, 2, 1)]).close(3, 0, FLAG_ERROR | FLAG_TRUNCATED, 1)
    lane.hits([hit(4, 4, 4)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def relock_on_the_same_crossing(dut):
    """The hits after a relock on the open crossing join the clusters held from before the unlock."""
    bench = await new_bench(dut)
    lane = Lane(0xB00)
    lane.hits([hit(1, 10, 10), hit(1, 11, 10), hit(1, 30, 30)]).idle(25)
    lane.hits([hit(1, 12, 10), hit(1, 31, 31), hit(1, 80, 80)]).close(1, 4, FLAG_ERROR | FLAG_TRUNCATED)
    lane.hits(singles(bench.open_clusters, chip=5)).idle(3).hits([hit(5, 1, 1), hit(5, 11, 0)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def unlock_and_closes_by_horizon(dut):
    """A link error, order error or resync unlocks the link. Its hits stop, the horizon closes the open
    crossing and then one crossing at a time, and a relock later closes a run."""
    bench = await new_bench(dut)
    lane = Lane(0xC00)
    lane.hits([hit(2, 5, 5), hit(2, 6, 5), hit(2, 100, 5)]).idle(150)
    lane.close(1, 31, FLAG_ERROR)
    for _ in range(6):
        lane.idle(9).close(1, 2, FLAG_ERROR)
    lane.idle(4).close(4, 1, FLAG_ERROR | FLAG_TRUNCATED, 1)
    lane.hits([hit(2, 5, 5), hit(2, 6, 6)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def late_close(dut):
    """The horizon closes a locked link's crossing with the late flag, and the late hits never reach the
    finder."""
    bench = await new_bench(dut)
    lane = Lane(0xD00)
    lane.hits([hit(3, 7, 7), hit(3, 7, 8), hit(3, 20, 20)]).close(1, 0, FLAG_LATE)
    lane.idle(20).close(2, 5, FLAG_ERROR | FLAG_TRUNCATED, 1)
    lane.hits([hit(3, 7, 7)]).close()
    lane.hits([hit(3, 7, 7), hit(3, 8, 8)]).close(1, 0, FLAG_LATE)
    lane.hits([hit(3, 7, 7)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def disable_and_drain(dut):
    """A disable closes every list in its drain, and the data path then returns to reset. Words still in the
    finder at that reset are discarded."""
    bench = await new_bench(dut)
    lane = Lane(0xE00)
    lane.hits([hit(4, 1, 1), hit(4, 2, 2), hit(4, 60, 60)]).idle(5)
    lane.close(1, 0, FLAG_ERROR).idle(10).close(1, 0, FLAG_ERROR).idle(10).close(3, 0, FLAG_ERROR, 1)
    lane.idle(20).reset(4, 0x2000)
    lane.hits([hit(4, 1, 1), hit(4, 2, 2)]).close()
    # the drain's reset comes while the finder still holds words
    pairs = []
    for index in range(bench.open_clusters):
        pairs += [hit(5, 20 * index, 0), hit(5, 20 * index + 1, 0)]
    lane.hits(pairs).close(1, 0, FLAG_ERROR).close(1, 0, FLAG_ERROR).reset(3, 0x3000)
    lane.hits([hit(6, 6, 6), hit(6, 7, 7)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def reset_in_mid_crossing(dut):
    bench = await new_bench(dut)
    held = bench.open_clusters
    lane = Lane(0xF00)
    lane.hits([hit(1, 1, 1), hit(1, 2, 2)] + singles(held + 2, chip=2)).reset(2, 0x4000)
    lane.hits([hit(1, 1, 1), hit(1, 2, 2)]).close()
    lane.hits(column_of(3, 3, 0, bench.pixels_max)).reset(1, 0x5000)
    lane.close().hits([hit(1, 1, 1)]).close()
    await bench.play([lane.items])
    finish(dut, bench)


@cocotb.test()
async def entry_in_the_first_cycle_after_reset(dut):
    bench = await new_bench(dut)
    lane = Lane(0x6000)
    lane.hits([hit(2, 2, 2), hit(2, 3, 3)]).close()
    lane.reset(1, 0x6100).close()
    lane.reset(3, 0x6200).hits([hit(2, 2, 2), hit(2, 3, 2)]).close()
    await bench.play([lane.items])
    finish(dut, bench)
