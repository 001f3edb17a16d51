"""A stall of the collector past 2^16 crossings, and the recovery from it."""

import cocotb
from cocotb.triggers import FallingEdge

from test_directory import (CELL_W, ENTRY_W, SEAL_SPAN, Config, Entry, drain, random_traffic, sdiff, start,
                            wrap)

ALIAS = 1 << 16


async def lean_cycle(bench, strobe, closes=()):
    """One cycle with only the time base and closes driven, for the long stretches the full bench is too slow for.
    Returns g and S as they stood before this cycle's inputs, and writes only the inputs that change. A step of g
    must come at the retention age, unless the lag has stopped."""
    dut = bench.dut
    cfg = bench.cfg
    await FallingEdge(dut.clk)
    seen = int(dut.xing_collect.value), int(dut.xing_sealed.value)
    if seen[0] == wrap(bench.lean_collect + 1):
        if bench.now_linear - bench.collect_linear < cfg.retention and not bench.lag_saturated:
            bench.error(f"crossing {bench.lean_collect:#x} freed young at NOW {bench.now:#x}")
        bench.collect_linear += 1
        bench.lean_collect = seen[0]
    bench.prev_now_linear = bench.now_linear
    bench.note_lag()
    if strobe:
        bench.advance_now()
        bench.bcid += 1
        if bench.bcid == cfg.orbit_len:
            bench.bcid = 0
            bench.orbit += 1
        dut.xing_now.value = bench.now
        dut.xing_bcid.value = bench.bcid
        dut.xing_orbit.value = bench.orbit & 0xFFFFFFFF
    if strobe != bench.lean_strobe:
        dut.xing_strobe.value = int(strobe)
        bench.lean_strobe = strobe
    valid = 0
    xings = 0
    entries = 0
    for bank, crossing, entry in closes:
        valid |= 1 << bank
        xings |= (crossing & 0xFFFF) << (16 * bank)
        entries |= entry.pack() << (ENTRY_W * bank)
    if valid or bench.lean_closes:
        dut.dir_wr_valid.value = valid
        dut.dir_wr_xing.value = xings
        dut.dir_wr_entry.value = entries
        bench.lean_closes = bool(valid)
    bench.cycle += 1
    return seen


async def lean_start(bench):
    """Leave the full bench at a falling edge with every input the lean loop does not drive held quiet."""
    dut = bench.dut
    bench.lean_collect = bench.collect
    await FallingEdge(dut.clk)
    quiet_inputs(bench)
    dut.xing_strobe.value = 0
    dut.dir_wr_valid.value = 0
    bench.lean_strobe = False
    bench.lean_closes = False
    bench.cycle += 1


def quiet_inputs(bench):
    dut = bench.dut
    dut.cmd_tvalid.value = 0
    dut.match_req_valid.value = 0
    dut.read_done.value = 0
    dut.frag_done.value = 0
    dut.trig_ready.value = 0
    dut.splice_ready.value = (1 << bench.cfg.banks) - 1


def resume(bench, collect, sealed):
    """Hand the state back to the full bench."""
    bench.collect = bench.prev_sealed = collect
    bench.sealed = sealed
    bench.prev_now = bench.now
    bench.prev_now_linear = bench.now_linear
    bench.model_sealed_since = bench.cycle
    bench.prev_busy_inputs = None
    bench.next_strobe = bench.cycle + bench.cfg.period


async def stall_past_alias(bench, holder, target_age):
    """Strobes every second cycle until NOW - g reaches target_age. g must stay put and the pin must be seen as
    holding it past its retention, also across NOW - g = 2^16."""
    cfg = bench.cfg
    dut = bench.dut
    held = holder.first
    collect = sealed = None
    while sdiff(bench.now, held) < target_age:
        for step in range(2):
            collect, sealed = await lean_cycle(bench, step == 0)
            if collect != held:
                bench.error(f"collector moved to {collect:#x} at NOW {bench.now:#x} with {held:#x} pinned")
                return collect, sealed
        age = sdiff(bench.now, held)
        near_alias = abs(age - ALIAS) <= cfg.retention + 2
        if near_alias or age % 4096 == 0:
            # busy follows the pin one cycle late
            collect, sealed = await lean_cycle(bench, False)
            if not int(dut.pin_held.value) or not int(dut.stat_busy.value):
                bench.error(f"pin hold or busy low at NOW - g = {age}")
            if near_alias:
                bench.counts["checked_near_alias"] += 1
    return collect, sealed


async def catch_up(bench, until, rng):
    """Close every crossing in every bank as fast as the ring allows, strobes stopped, and follow the collector
    until g reaches until. Every commit must come in order, sealed and old enough."""
    cfg = bench.cfg
    collect = bench.collect
    sealed = bench.sealed
    limit = 4 * sdiff(until, collect) + 1000
    for _ in range(limit):
        if sdiff(collect, until) >= 0:
            return collect, sealed
        closes = []
        for bank in range(cfg.banks):
            crossing = bench.next_open[bank]
            if (bench.collect_linear + sdiff(crossing, collect) >= bench.now_linear
                    or sdiff(crossing, collect) >= cfg.ring or sdiff(crossing, sealed) >= SEAL_SPAN):
                continue
            entry = Entry(rng.getrandbits(CELL_W), rng.getrandbits(CELL_W), 0, rng.getrandbits(12),
                          rng.getrandbits(4), ((crossing & 0xFFFF) >> cfg.ring_bits) & 0xFF)
            bench.entries[(bank, crossing)] = entry
            closes.append((bank, crossing, entry))
            bench.next_open[bank] = wrap(crossing + 1)
        new_collect, new_sealed = await lean_cycle(bench, False, closes)
        if sdiff(new_sealed, sealed) < 0 or sdiff(new_sealed, bench.model_sealed()) > 0:
            bench.error(f"sealed moved from {sealed:#x} to {new_sealed:#x}, closes reach {bench.model_sealed():#x}")
        if new_collect != collect:
            if new_collect != wrap(collect + 1):
                bench.error(f"collect jumped from {collect:#x} to {new_collect:#x}")
                return new_collect, new_sealed
            if sdiff(collect, sealed) >= 0:
                bench.error(f"crossing {collect:#x} freed unsealed (sealed {sealed:#x})")
            for bank in range(cfg.banks):
                entry = bench.entries.pop((bank, collect), None)
                if entry is None:
                    bench.error(f"crossing {collect:#x} freed with bank {bank} never closed")
                elif entry.count:
                    # lists closed before the stall are spliced by the full bench
                    bench.error(f"crossing {collect:#x} of bank {bank} holds a list in the lean loop")
            bench.freed.append(collect)
            bench.counts["caught_up"] += 1
        collect, sealed = new_collect, new_sealed
    bench.error(f"collector at {collect:#x}, not at {until:#x} after {limit} cycles")
    return collect, sealed


@cocotb.test()
async def stall_past_two_to_the_16(dut):
    """A pinned window holds g while NOW runs 2^16 + R / 2 crossings on, from a start just below the 32-bit wrap, so
    that a 16-bit age would read below R. Once released, g must go at once, every crossing of the stall is freed in
    order, and a trigger accepted during the stall gets its data."""
    cfg = Config(dut)
    bench = await start(dut, cfg, cocotb.RANDOM_SEED + 400)
    rng = bench.rng
    bench.bc0_pending = True
    await bench.wait_until(lambda: bench.loaded, 200, "BC0")
    await random_traffic(bench, cfg.retention + 8)
    await bench.wait_commands()
    await bench.wait_until(lambda: bench.in_flight == 0 and not bench.pins, 20000, "idle unit")
    bench.close_prob = [1.0] * cfg.banks
    bench.splice_ready_prob = 1.0
    bench.trig_ready_prob = 1.0

    # the holder's window keeps g, and the banks close a lap ahead of it
    holder = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 1, want_expired=False)
    holder.hold_frag_done = True
    await bench.wait_commands()
    await bench.wait_until(lambda: holder.read_done_sent and holder.expired is False, 20000, "holder read")
    await bench.run_crossings(cfg.ring - cfg.latency + 4)
    await bench.wait_until(lambda: not any(bench.splice_expect) and not any(bench.release_expect), 2000,
                           "splices before the stall")
    held = holder.first
    if bench.collect != held:
        bench.error(f"collector at {bench.collect:#x}, not held at {held:#x}")

    target_age = ALIAS + cfg.retention // 2
    await lean_start(bench)
    collect, sealed = await stall_past_alias(bench, holder, target_age)
    resume(bench, collect, sealed)
    bench.log.info("g %#x held to NOW %#x, %d crossings", held, bench.now, sdiff(bench.now, held))

    # a trigger taken during the stall waits for ring space, and then its window must still be there
    bench.strobes_on = False
    late = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0, want_expired=False)
    await bench.wait_commands()
    await bench.run(20)
    if late.hand_cycle is not None:
        bench.error(f"{late} handed off {sdiff(late.last, bench.collect)} crossings past g")

    # the lap closed before the stall is freed by the full bench, with its splices
    bench.closes_on = False
    holder.hold_frag_done = False
    await bench.wait_until(lambda: sdiff(bench.collect, held) > 0, 200, "the held crossing to go")
    await bench.wait_until(lambda: bench.collect == bench.model_sealed() and not any(bench.splice_expect)
                           and not any(bench.release_expect), 20 * cfg.ring, "the lap closed before the stall")
    bench.closes_on = True

    until = wrap(late.last - cfg.ring + 1)
    await lean_start(bench)
    collect, sealed = await catch_up(bench, until, rng)
    resume(bench, collect, sealed)
    bench.log.info("collector caught up to %#x, %d crossings freed in the lean loop", collect,
                   bench.counts["caught_up"])
    bench.strobes_on = True
    await bench.wait_until(lambda: late.done, 20000, "the trigger taken during the stall")
    await bench.wait_until(lambda: sdiff(bench.collect, wrap(bench.now - cfg.retention)) >= 0, 20 * cfg.ring,
                           "collector back at its retention")
    await random_traffic(bench, 3 * cfg.window + 40)
    await drain(bench)
    bench.final_checks()
    dut._log.info("checks near NOW - g = 2^16: %d, crossings freed after the stall: %d, cycles %d",
                  bench.counts["checked_near_alias"], bench.counts["caught_up"], bench.cycle)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
