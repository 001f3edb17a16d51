"""Stalls of the collector past the lag limit and past the wrap of a narrow crossing count."""

import cocotb

from test_directory import Config, drain, random_traffic, sdiff, start, wrap
from test_directory_stall import catch_up, lean_cycle, lean_start, resume


async def held_start(dut, seed):
    """Past the first collection, then a pinned and read window that holds g while the ring fills."""
    cfg = Config(dut)
    if cfg.xing_w >= 32:
        raise AssertionError("this test needs a build with a narrow crossing count")
    bench = await start(dut, cfg, seed)
    bench.bc0_pending = True
    await bench.wait_until(lambda: bench.loaded, 200, "BC0")
    await random_traffic(bench, cfg.retention + 8)
    await bench.wait_commands()
    await bench.wait_until(lambda: bench.in_flight == 0 and not bench.pins, 20000, "idle unit")
    bench.close_prob = [1.0] * cfg.banks
    bench.splice_ready_prob = 1.0
    bench.trig_ready_prob = 1.0

    holder = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 1, want_expired=False)
    holder.hold_frag_done = True
    await bench.wait_commands()
    await bench.wait_until(lambda: holder.read_done_sent and holder.expired is False, 20000, "holder read")
    await bench.run_crossings(cfg.ring - cfg.latency + 4)
    await bench.wait_until(lambda: not any(bench.splice_expect) and not any(bench.release_expect), 2000,
                           "splices before the stall")
    if bench.collect != holder.first:
        bench.error(f"collector at {bench.collect:#x}, not held at {holder.first:#x}")
    return bench, holder


def lag_of(bench):
    return bench.now_linear - bench.collect_linear


async def stall_to(bench, holder, lag):
    """Strobes every second cycle, nothing closed, until NOW - g reaches lag. g must not move, and the pin must
    be seen holding it past its retention."""
    await lean_start(bench)
    collect, sealed = bench.collect, bench.sealed
    while lag_of(bench) < lag:
        for step in range(2):
            collect, sealed = await lean_cycle(bench, step == 0)
            if collect != holder.first:
                bench.error(f"collector moved to {collect:#x} at NOW {bench.now:#x} with {holder.first:#x} pinned")
                resume(bench, collect, sealed)
                return
        if lag_of(bench) % 4096 == 0:
            collect, sealed = await lean_cycle(bench, False)
            if not int(bench.dut.pin_held.value) or not int(bench.dut.stat_busy.value):
                bench.error(f"pin hold or busy low at NOW - g = {lag_of(bench)}")
    resume(bench, collect, sealed)


async def take_in_stall(bench, cls, want_expired):
    """An accept of a recent crossing taken in the stall, with strobes stopped. It must not be handed off live
    while g is held."""
    cfg = bench.cfg
    bench.strobes_on = False
    trigger = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), cls, want_expired=want_expired)
    await bench.wait_commands()
    await bench.run(20)
    if trigger.hand_cycle is not None and not trigger.expired:
        bench.error(f"{trigger} handed off live {sdiff(trigger.last, bench.collect)} crossings past g")
    return trigger


async def release(bench, holder):
    """The holder's fragment ends, and the full bench frees the lap closed before the stall."""
    bench.closes_on = False
    holder.hold_frag_done = False
    held = holder.first
    await bench.wait_until(lambda: bench.collect != held, 200, "the held crossing to go")
    await bench.wait_until(lambda: bench.collect == bench.model_sealed() and not any(bench.splice_expect)
                           and not any(bench.release_expect), 20 * bench.cfg.ring, "the lap closed before the stall")
    bench.closes_on = True


async def caught_up(bench, until):
    """Closes as fast as the ring allows, strobes stopped, until g reaches until, a crossing named by its distance
    from NOW. The catch-up goes in legs short of half the crossing range."""
    bench.closes_on = False
    await bench.wait_until(lambda: bench.collect == bench.model_sealed() and not any(bench.splice_expect)
                           and not any(bench.release_expect), 40 * bench.cfg.ring, "the lists closed so far")
    bench.closes_on = True
    target = bench.now_linear - ((bench.now - until) % (1 << bench.cfg.xing_w))
    while bench.collect_linear < target and not bench.errors:
        await lean_start(bench)
        leg = wrap(bench.collect + min(target - bench.collect_linear, 1 << (bench.cfg.xing_w - 2)))
        collect, sealed = await catch_up(bench, leg, bench.rng)
        resume(bench, collect, sealed)
    bench.strobes_on = True


@cocotb.test()
async def stall_past_the_lag_limit(dut):
    """A pinned window holds g while NOW runs up to the lag limit, but not as far as the lag's stop. Accepts
    taken below the limit, the last at one crossing short of it, wait for ring space and get their data, one
    taken at the limit is expired, and once g has caught up an accept gets its data again."""
    bench, holder = await held_start(dut, cocotb.RANDOM_SEED + 500)
    cfg = bench.cfg

    await stall_to(bench, holder, cfg.lag_far // 2)
    near = await take_in_stall(bench, 0, False)
    await stall_to(bench, holder, cfg.lag_far - 1)
    edge = await take_in_stall(bench, 0, False)
    await stall_to(bench, holder, cfg.lag_far)
    far = await take_in_stall(bench, 1, True)
    if (near.lag, edge.lag, far.lag) != (cfg.lag_far // 2, cfg.lag_far - 1, cfg.lag_far):
        bench.error(f"lags at the accepts {near.lag}, {edge.lag} and {far.lag}, limit {cfg.lag_far}")

    await release(bench, holder)
    await caught_up(bench, wrap(near.last - cfg.ring + 1))
    await bench.wait_until(lambda: near.done, 20000, "the first accept taken in the stall")
    await caught_up(bench, wrap(edge.last - cfg.ring + 1))
    await bench.wait_until(lambda: edge.done and far.done, 20000, "the accepts taken at the limit")
    await caught_up(bench, wrap(bench.now - 2 * cfg.ring))
    await bench.wait_until(lambda: bench.collect_linear >= bench.now_linear - cfg.retention, 40 * cfg.ring,
                           "collector back at its retention")
    after = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0, want_expired=False)
    await bench.wait_until(lambda: after.done, 20000, "an accept after the stall")
    if bench.lag_saturated:
        bench.error("the lag stopped in a stall short of its stop")
    await random_traffic(bench, 3 * cfg.window + 40)
    await drain(bench)
    bench.final_checks()
    dut._log.info("lags at the accepts %d, %d and %d (expired), cycles %d", near.lag, edge.lag, far.lag,
                  bench.cycle)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def stall_past_the_crossing_wrap(dut):
    """A pinned window holds g while NOW runs past the wrap of the crossing count, so the lag stops. g must stay
    put, an accept taken below the lag limit still gets its data, and those taken past the limit or after the
    stop are expired. From the stop to the next reset every crossing that is sealed and unpinned is freed without
    the age test, and every accept is expired. After the reset the unit works as before."""
    bench, holder = await held_start(dut, cocotb.RANDOM_SEED + 600)
    cfg = bench.cfg

    await stall_to(bench, holder, cfg.lag_far // 2)
    near = await take_in_stall(bench, 0, False)
    bench.strobes_on = True
    await stall_to(bench, holder, cfg.lag_far + 100)
    far = await take_in_stall(bench, 1, True)
    bench.strobes_on = True
    await stall_to(bench, holder, (1 << cfg.xing_w) + cfg.retention // 2)
    if not bench.lag_saturated:
        bench.error("the model's lag did not stop")
    late = await take_in_stall(bench, 1, True)
    bench.log.info("g %#x held to NOW %#x, %d crossings", holder.first, bench.now, lag_of(bench))

    await release(bench, holder)
    await caught_up(bench, wrap(near.last - cfg.ring + 1))
    await bench.wait_until(lambda: near.done and far.done and late.done, 20000, "the accepts taken in the stall")
    await caught_up(bench, wrap(bench.now - 2 * cfg.ring))

    # No age test from the stop on: g closes in on the sealed crossings
    bench.close_prob = [1.0] * cfg.banks
    await bench.wait_until(lambda: bench.collect_linear > bench.now_linear - cfg.retention // 2, 40 * cfg.ring,
                           "collector inside the retention")
    after = bench.queue_accept(bench.bcid_of(wrap(bench.now - 2)), 0, want_expired=True)
    await bench.wait_until(lambda: after.done, 20000, "an accept after the stop")
    await bench.wait_until(lambda: not any(bench.splice_expect) and not any(bench.release_expect), 2000,
                           "splices after the stop")
    bench.final_checks()
    errors = list(bench.errors)

    # A reset starts the count again
    cfg.enable = wrap(bench.now + 1)
    bench = await start(dut, cfg, cocotb.RANDOM_SEED + 601, clock=False)
    bench.errors = errors
    bench.bc0_pending = True
    await bench.wait_until(lambda: bench.loaded, 200, "BC0")
    await random_traffic(bench, cfg.retention + 8)
    again = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0, want_expired=False)
    await bench.wait_until(lambda: again.done, 20000, "an accept after the reset")
    await drain(bench)
    bench.final_checks()
    dut._log.info("lags at the accepts %d (near), %d (far) and %d (late), cycles %d", near.lag, far.lag, late.lag,
                  bench.cycle)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
