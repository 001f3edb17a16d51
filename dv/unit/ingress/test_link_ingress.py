"""Link ingress unit tests. Every test compares each output in every cycle
with the model, and checks the lane streams against what the links sent."""
import inspect
import zlib

import cocotb
from cocotb.triggers import Timer

from ingress_bench import Bench
from ingress_model import ERROR, LATE, MASK_ENTRIES, TRUNCATED, XING_MASK, precedes

RELOCK_FLAGS = ERROR | TRUNCATED


def new_bench(dut):
    """A bench seeded by the run's seed and the calling test's name, so a test
    replays the same way when it runs alone."""
    name = inspect.stack()[1].function
    return Bench(dut, cocotb.RANDOM_SEED * 1000003 + zlib.crc32(name.encode()))


async def load_counter(bench, before=20):
    """Idle until the machine's first BC0 has loaded the counter."""
    bench.machine.bcid = bench.machine.orbit_len - before
    await bench.run_crossings(before + 2)
    assert bench.model.counter.loaded


async def fast_forward(bench, bcid):
    """Idle through most of an orbit, a strobe every cycle and the links
    quiet, up to `bcid`. The links start again with empty queues."""
    period = bench.machine.period
    bench.traffic = False
    bench.machine.period = (1, 1)
    await bench.run_to_bcid(bcid)
    for link in bench.links:
        link.queue.clear()
    bench.machine.period = period
    bench.traffic = True


# Bcids skipped before and after the wrap. At ORBIT_LEN 2820 the first
# steps from bcid 2816 straight to bcid 4, whose low bits equal the orbit
# length's. None of these steps passes a crossing whose low bits match the
# header, so the successor rule finds the true crossing.
WRAP_SKIPS = [(3, 4), (1, 1), (0, 8), (6, 4), (2, 1), (0, 2)]

# Steps at ORBIT_LEN 2820 that pass bcid 2816 to 2818 on their way to
# bcid 0 to 2, which share their low bits
SHADOWED_SKIPS = [(10, 0), (2, 2), (5, 0), (4, 1)]


def skip_across_wrap(bench, orbit_len, first, skips=None):
    """Give the links from `first` on (but the last) a header step across
    the wrap, each of its own length. They run without skew, so that the
    step stays within the late margin."""
    skips = skips or WRAP_SKIPS
    for index, lane in enumerate(range(first, bench.num_links - 1)):
        before, after = skips[index % len(skips)]
        bench.links[lane].skip_wrap(orbit_len, before, after)
        bench.links[lane].delay = 0


async def drain(bench, lane, xing):
    """Run until the link has sent every word up to crossing `xing` and the
    lane has passed them on."""
    while any(item[2] is not None and item[2] <= xing for item in bench.links[lane].queue):
        await bench.step()
    await bench.run(4)


async def drain_all(bench, xing):
    for lane in range(bench.num_links):
        await drain(bench, lane, xing)


def check_complete(bench, lane, crossings):
    """Every hit the link sent for these crossings is stored, in order."""
    for xing in crossings:
        sent = bench.sent_hits(lane, xing)
        stored = bench.stored(lane, xing)
        assert stored == sent, (f"lane {lane} crossing {xing}: stored {len(stored)} "
                                f"of {len(sent)}")


def check_clean_closes(bench, lane, first, end):
    """Closes that start in [first, end) are normal and carry no drops."""
    for _, start, last, dropped, flags, run_flagged in bench.closes(lane):
        if first <= start < end:
            assert (dropped, flags, run_flagged) == (0, 0, 0), (
                f"lane {lane} close {start}..{last}: dropped {dropped} flags {flags:#x}")


def close_at(bench, lane, last):
    for close in bench.closes(lane):
        if close[2] == last:
            return close
    raise AssertionError(f"lane {lane}: no close ending at {last}")


def close_covering(bench, lane, xing):
    for close in bench.closes(lane):
        if close[1] <= xing <= close[2]:
            return close
    raise AssertionError(f"lane {lane}: crossing {xing} never closed")


def words_between(bench, lane, first_cycle, kinds):
    """Words of these kinds that the link sent from first_cycle on, up to its
    next genuine header, and that header's crossing."""
    count = 0
    for cycle, record, run in bench.word_log[lane]:
        if cycle < first_cycle or record is None:
            continue
        if record[0] == "header":
            return count, record[1]
        if record[0] in kinds and run:
            count += 1
    raise AssertionError(f"lane {lane}: no header after cycle {first_cycle}")


def hits_before_header(bench, lane, first_cycle, xing):
    """Hits the link sent while running from first_cycle on, up to its header
    of crossing `xing`."""
    count = 0
    for cycle, record, run in bench.word_log[lane]:
        if cycle < first_cycle or record is None:
            continue
        if record == ("header", xing):
            return count
        if record[0] == "hit" and run:
            count += 1
    raise AssertionError(f"lane {lane}: no header of {xing} after cycle {first_cycle}")


@cocotb.test()
async def test_lock_at_enable_with_skew(dut):
    """Links skewed by up to 8 crossings all lock at the enable crossing. A
    link drops the hits it sends after the enable and before its header of
    e, which belong to crossings before e, so its first list is still clean."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine()
    bench.add_links(delays=[lane % 9 for lane in range(bench.num_links)])
    await load_counter(bench)
    await bench.run_crossings(bench.rng.randint(5, 40))
    # Words of the enable cycle itself meet the reset of the lanes
    first_cycle = bench.cycle + 1
    await bench.enable()
    enable_xing = bench.inp.enable_xing
    await bench.run_crossings(12)
    assert int(dut.stat_locked.value) == (1 << bench.num_links) - 1
    await bench.run_crossings(60)
    end = bench.model.counter.now - 9
    await drain_all(bench, end)
    await bench.disable()
    dropped = 0
    for lane in range(bench.num_links):
        assert bench.closes(lane)[0][1] == enable_xing, bench.closes(lane)[0]
        sent = hits_before_header(bench, lane, first_cycle, enable_xing)
        assert bench.event_counts["unlocked_drop"][lane] >= sent, lane
        dropped += sent
        check_clean_closes(bench, lane, enable_xing, end)
        check_complete(bench, lane, range(enable_xing, end))
    assert dropped > 0
    assert sum(map(sum, bench.event_counts.values())) > 0


@cocotb.test()
async def test_orbit_wrap_3000(dut):
    """Locked lanes extend headers across the wrap from bcid 2999 (low bits
    183) to bcid 0, and a lane resynced at bcid 0 relocks there at once."""
    bench = new_bench(dut)
    await bench.start(orbit_len=3000)
    bench.add_machine(period=(2, 4))
    bench.add_links(hits=0.5, send=0.8)
    skip_across_wrap(bench, 3000, first=1)
    await load_counter(bench)
    await fast_forward(bench, 2900)
    await bench.run_crossings(20)
    await bench.enable()
    await bench.run_crossings(40)
    wrap = await bench.run_to_bcid(0)
    resync_cycle = bench.cycle
    bench.resync(0)
    await bench.run_crossings(30)
    end = bench.model.counter.now - 9
    await drain_all(bench, end)
    await bench.disable()
    assert bench.history[wrap] == 0 and bench.history[wrap - 1] == 2999
    for lane in range(1, bench.num_links):
        check_complete(bench, lane, range(wrap - 20, end))
        check_clean_closes(bench, lane, wrap - 20, end)
    # Lane 0 relocks on the first header after the resync
    dropped, relock_xing = words_between(bench, 0, resync_cycle, ("hit",))
    close = close_at(bench, 0, relock_xing - 1)
    assert close[4] == RELOCK_FLAGS and close[5] == 1 and close[3] == dropped
    check_complete(bench, 0, range(relock_xing, end))


@cocotb.test()
async def test_orbit_wrap_2820_ambiguous(dut):
    """At ORBIT_LEN 2820 the low bits of bcid 0 to 3 also name the crossing
    four back. With a slow link holding the horizon more than four crossings
    back, a lane resynced at the wrap cannot lock before bcid 4."""
    bench = new_bench(dut)
    await bench.start(orbit_len=2820)
    bench.add_machine(period=(2, 4))
    delays = [0] * bench.num_links
    delays[-1] = 10
    bench.add_links(delays=delays, hits=0.5, send=1.0)
    resync_lanes = {lane: lane for lane in range(min(4, bench.num_links - 1))}
    skip_across_wrap(bench, 2820, first=len(resync_lanes))
    await load_counter(bench)
    await fast_forward(bench, 2700)
    await bench.run_crossings(20)
    await bench.enable()
    await bench.run_to_bcid(2800)
    wrap = bench.model.counter.now + 20
    resync_cycles = {}
    while bench.model.counter.now != wrap + 8:
        await bench.step()
        for lane, bcid in resync_lanes.items():
            # Resync in the cycle after the strobe of that bcid
            if bench.inp.strobe and bench.history.get(bench.model.counter.now) == bcid:
                bench.resync(lane)
                resync_cycles[lane] = bench.cycle
    await bench.run_crossings(20)
    end = bench.model.counter.now - 12
    await drain_all(bench, end)
    await bench.disable()
    assert bench.history[wrap] == 0
    for lane in resync_lanes:
        locks = [close for close in bench.closes(lane)
                 if close[5] and close[0] > resync_cycles[lane]]
        relock_xing = locks[0][2] + 1
        assert bench.history[relock_xing] == 4, (lane, bench.history[relock_xing])
        # Headers of the bcids up to 3 after the resync were refused
        assert bench.event_counts["unlocked_drop"][lane] >= 3 - bcid
        check_complete(bench, lane, range(relock_xing, end))
    for lane in range(len(resync_lanes), bench.num_links):
        check_complete(bench, lane, range(wrap - 20, end))
        check_clean_closes(bench, lane, wrap - 20, end)


@cocotb.test()
async def test_stale_header_short_wrap(dut):
    """At ORBIT_LEN 2820 a link six crossings behind at an enable just after
    the wrap sends headers of bcid 2816 to 2819, whose low bits also name
    bcid 0 to 3 of the new orbit. Its hits must never be tagged with a
    crossing other than their own, nor lost from a list closed clean."""
    bench = new_bench(dut)
    await bench.start(orbit_len=2820)
    bench.add_machine(period=(4, 6))
    delays = [0] * bench.num_links
    delays[0] = 6
    bench.add_links(delays=delays, hits=2.0, send=1.0)
    await load_counter(bench)
    await fast_forward(bench, 2780)
    await bench.run_to_bcid(0)
    await bench.enable()
    await bench.run_crossings(30)
    await bench.disable()


@cocotb.test()
async def test_skip_across_short_wrap(dut):
    """At ORBIT_LEN 2820 locked links skip a few crossings across the wrap,
    passing a crossing of the old orbit whose low bits match the header of
    the new one. Their hits must still be tagged with their own crossing."""
    bench = new_bench(dut)
    await bench.start(orbit_len=2820)
    bench.add_machine(period=(2, 4))
    bench.add_links(delays=[0] * bench.num_links, hits=0.5, send=1.0)
    skip_across_wrap(bench, 2820, first=0, skips=SHADOWED_SKIPS)
    await load_counter(bench)
    await fast_forward(bench, 2700)
    await bench.run_crossings(20)
    await bench.enable()
    await bench.run_to_bcid(2800)
    await bench.run_crossings(40)
    await bench.disable()


@cocotb.test()
async def test_link_error_relock(dut):
    """A link_error word on the most delayed link unlocks it. The next header
    relocks it, closing the unfinished crossing as an error run that carries
    the hits dropped meanwhile, and the next crossing loses nothing."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine()
    bench.add_links(hits=4.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(30)
    lane = max(range(bench.num_links), key=lambda index: bench.links[index].delay)
    for _ in range(3):
        link = bench.links[lane]
        while not link.queue or link.queue[0][0] != "hit":
            await bench.step()
        link.inject("error")
        error_cycle = bench.cycle
        await bench.run_crossings(30)
        dropped, relock_xing = words_between(bench, lane, error_cycle, ("hit",))
        await drain(bench, lane, relock_xing + 20)
        close = close_at(bench, lane, relock_xing - 1)
        assert close[4] == RELOCK_FLAGS and close[5] == 1 and close[3] == dropped, close
        check_complete(bench, lane, range(relock_xing, relock_xing + 20))
    assert bench.event_counts["link_error"][lane] == 3
    await bench.disable()


@cocotb.test()
async def test_resync_relock(dut):
    """A resync unlocks one lane while the others run, and it relocks on the
    next header without losing that crossing."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine()
    bench.add_links(hits=4.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(30)
    for _ in range(4):
        lane = bench.rng.randrange(bench.num_links)
        bench.resync(lane)
        resync_cycle = bench.cycle
        await bench.run_crossings(25)
        dropped, relock_xing = words_between(bench, lane, resync_cycle, ("hit",))
        await drain(bench, lane, relock_xing + 20)
        close = close_at(bench, lane, relock_xing - 1)
        assert close[4] == RELOCK_FLAGS and close[5] == 1 and close[3] == dropped, close
        check_complete(bench, lane, range(relock_xing, relock_xing + 20))
    assert sum(bench.event_counts["link_error"]) == 0
    await bench.disable()


@cocotb.test()
async def test_late_close_and_silence(dut):
    """A link that stalls past the margin gets its crossing closed late and
    its stale hits counted late. A link silent for 300 crossings relocks."""
    bench = new_bench(dut)
    await bench.start(late_margin=8)
    bench.add_machine()
    bench.add_links(delays=[bench.rng.randint(0, 4) for _ in range(bench.num_links)],
                    hits=3.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(20)
    stalled = 2
    link = bench.links[stalled]
    while not link.queue or link.queue[0][0] != "hit":
        await bench.step()
    link.paused = 12 * 12
    await bench.run_crossings(14)
    link.burst = True
    await bench.run_crossings(30)
    late = [close for close in bench.closes(stalled) if close[4] & LATE]
    assert late and late[0][1] == late[0][2] and late[0][5] == 0
    assert bench.event_counts["late_hit"][stalled] > 0
    assert int(dut.stat_locked.value) >> stalled & 1

    silent = bench.num_links - 1
    bench.links[silent].silent = True
    bench.links[silent].queue.clear()
    await bench.run_crossings(300)
    bench.links[silent].silent = False
    silence_end = bench.cycle
    await bench.run_crossings(20)
    assert int(dut.stat_locked.value) >> silent & 1
    relock_xing = next(record[1] for cycle, record, _ in bench.word_log[silent]
                       if cycle >= silence_end and record and record[0] == "header")
    check_complete(bench, silent, range(relock_xing, relock_xing + 10))
    await bench.disable()


@cocotb.test()
async def test_order_error(dut):
    """A header ahead of now is an order error: counted, lane unlocked, and
    relocked by the next good header."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine()
    bench.add_links(hits=2.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(30)
    lane = bench.rng.randrange(bench.num_links)
    for ahead in (3, 5, 200):
        now = bench.model.counter.now
        bench.links[lane].inject("bad_header", (bench.history[now] + ahead) % 3564 & 0xFF)
        inject_cycle = bench.cycle
        await bench.run_crossings(20)
        dropped, relock_xing = words_between(bench, lane, inject_cycle, ("hit",))
        close = close_at(bench, lane, relock_xing - 1)
        assert close[4] == RELOCK_FLAGS and close[5] == 1 and close[3] == dropped, close
    assert bench.event_counts["link_error"][lane] == 3
    await bench.disable()


@cocotb.test()
async def test_order_error_into_next_orbit(dut):
    """Near the end of the orbit a header whose successor lies in the next
    orbit, ahead of now, is an order error too, and the lane relocks on the
    next good header."""
    bench = new_bench(dut)
    await bench.start(orbit_len=3000)
    bench.add_machine()
    bench.add_links(hits=2.0)
    await load_counter(bench)
    await fast_forward(bench, 2900)
    await bench.enable()
    await bench.run_to_bcid(2994)
    lanes = bench.rng.sample(range(bench.num_links), 2)
    for lane, ahead in zip(lanes, (8, 30)):
        now = bench.model.counter.now
        bench.links[lane].inject("bad_header", (bench.history[now] + ahead) % 3000 & 0xFF)
    inject_cycle = bench.cycle
    await bench.run_crossings(40)
    for lane in lanes:
        assert bench.event_counts["link_error"][lane] == 1
        dropped, relock_xing = words_between(bench, lane, inject_cycle, ("hit",))
        close = close_at(bench, lane, relock_xing - 1)
        assert close[4] == RELOCK_FLAGS and close[5] == 1 and close[3] == dropped, close
    await bench.disable()


async def header_around_strobe(bench, lane, unlocked, in_strobe_cycle):
    """Send the link's header of the next crossing X alone, in the cycle of
    the strobe that starts X or in the cycle after it, with the lane locked
    on X - 1 or just resynced there. The link sends nothing else for X.
    Returns X and the lane's event counts from before the header."""
    link = bench.links[lane]
    state = bench.model.lanes[lane]
    while bench.machine.countdown != 3:
        await bench.step()
    xing = (bench.model.counter.now + 1) & XING_MASK
    low = bench.machine.bcid & 0xFF
    link.skip_bcids = {bench.machine.bcid}
    assert state.locked and state.open == xing - 1 and not link.queue, (state.open, xing)
    if unlocked:
        bench.resync(lane)
    await bench.run(2)
    before = {name: counts[lane] for name, counts in bench.event_counts.items()}
    if not in_strobe_cycle:
        await bench.step()
    assert bench.model.counter.now == (xing if not in_strobe_cycle else xing - 1)
    link.queue.appendleft(("header", low, xing))
    link.burst = True
    await bench.step()
    assert bench.word_log[lane][-1][1] == ("header", xing)
    assert bool(bench.inp.strobe) == in_strobe_cycle
    assert bench.history[xing] & 0xFF == low
    link.skip_bcids = set()
    return xing, before


@cocotb.test()
async def test_header_in_strobe_cycle(dut):
    """A header sent in the cycle of the strobe that starts its crossing X
    names a crossing after NOW, which in that cycle is X - 1. On a locked lane
    it is an order error, and on an unlocked one the locking extension finds
    an earlier crossing with those low bits, which h has passed, so the header
    is refused. The same header one cycle later is in order, and locks an
    unlocked lane on X. Either way the link's next header is taken as usual."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine(period=(10, 10))
    lane = 1 % bench.num_links
    delays = [1] * bench.num_links
    delays[lane] = 0
    bench.add_links(delays=delays, hits=0.5, send=1.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(30)
    for unlocked in (False, True):
        for in_strobe_cycle in (True, False):
            case = ("unlocked" if unlocked else "locked",
                    "strobe cycle" if in_strobe_cycle else "cycle after")
            xing, before = await header_around_strobe(bench, lane, unlocked, in_strobe_cycle)
            await bench.run_crossings(4)
            after = {name: counts[lane] for name, counts in bench.event_counts.items()}
            errors = after["link_error"] - before["link_error"]
            refused = after["unlocked_drop"] - before["unlocked_drop"]
            state = bench.model.lanes[lane]
            assert int(dut.stat_locked.value) >> lane & 1 and state.locked, case
            if in_strobe_cycle:
                # The lane unlocked on X - 1 and relocks on X + 1
                assert (errors, refused) == (0 if unlocked else 1, 1 if unlocked else 0), (
                    case, errors, refused)
                close = close_at(bench, lane, xing)
                assert close[1] == xing - 1 and close[4] == RELOCK_FLAGS and close[5] == 1, (
                    case, close)
            else:
                assert (errors, refused) == (0, 0), (case, errors, refused)
                close = close_at(bench, lane, xing - 1)
                if unlocked:
                    assert close[1] == xing - 1 and close[4] == RELOCK_FLAGS and close[5] == 1, (
                        case, close)
                else:
                    assert close[1:] == (xing - 1, xing - 1, 0, 0, 0), (case, close)
                assert close_at(bench, lane, xing)[1] == xing, case
            await bench.run_crossings(10)
    await bench.disable()


@cocotb.test()
async def test_no_relock_behind_close(dut):
    """A lane at c jumps to c + 5 on a stray header, closing c to c + 4, then
    unlocks on an order error. The link's own headers of c + 1 to c + 4
    follow, and none of them may lock the lane onto a closed crossing."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine()
    bench.add_links(delays=[8] * bench.num_links, hits=2.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(30)
    lane = 0
    link = bench.links[lane]
    while not link.queue or link.queue[0][0] != "header":
        await bench.step()
    open_xing = bench.model.lanes[lane].open
    now = bench.model.counter.now
    # Each goes in front of the queue: the jump to c + 5 leaves first, then
    # a header three crossings ahead of now
    link.inject("bad_header", (bench.history[now] + 3) % 3564 & 0xFF)
    link.inject("bad_header", bench.history[open_xing + 5] & 0xFF)
    inject_cycle = bench.cycle
    await bench.run_crossings(20)
    jump = close_at(bench, lane, open_xing + 4)
    assert jump[1] == open_xing and jump[5] == 0, jump
    # Hits of c itself may still have been on their way when the jump was sent
    closed = set(range(open_xing + 1, jump[2] + 1))
    reopened = [xing for cycle, xing, _ in bench.records[lane].hits
                 if cycle > inject_cycle and xing in closed]
    assert not reopened, reopened
    assert bench.event_counts["link_error"][lane] == 1
    assert int(dut.stat_locked.value) & 1
    await bench.disable()


@cocotb.test()
async def test_relock_slowest_every_phase(dut):
    """The slowest link is resynced at every cycle phase of the strobe and
    relocks each time, the horizon never moving back."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine(period=(10, 10))
    delays = [bench.rng.randint(0, 4) for _ in range(bench.num_links)]
    slowest = bench.num_links - 1
    delays[slowest] = 8
    bench.add_links(delays=delays, hits=3.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(20)
    for phase in range(10):
        while not bench.inp.strobe:
            await bench.step()
        await bench.run(phase)
        bench.resync(slowest)
        resync_cycle = bench.cycle
        await bench.run_crossings(4)
        dropped, relock_xing = words_between(bench, slowest, resync_cycle, ("hit",))
        await drain(bench, slowest, relock_xing + 1)
        close = close_at(bench, slowest, relock_xing - 1)
        assert close[4] == RELOCK_FLAGS and close[3] == dropped, (phase, close)
        check_complete(bench, slowest, range(relock_xing, relock_xing + 2))
    await bench.disable()


@cocotb.test()
async def test_relock_on_horizon_carries_drops(dut):
    """A resynced link pauses while h closes its crossings, then catches up
    in a burst. The first header that h has not passed locks the lane on h,
    which closes nothing, and the list of that crossing must carry every hit
    dropped since the last close, flagged, with its own hits stored."""
    bench = new_bench(dut)
    await bench.start(late_margin=8)
    bench.add_machine()
    bench.add_links(delays=[1] * bench.num_links, hits=3.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(20)
    lane = 1
    link = bench.links[lane]
    carried = 0
    for attempt in range(4):
        while not link.queue or link.queue[0][0] != "hit":
            await bench.step()
        resync_cycle = bench.cycle
        bench.resync(lane)
        # Long enough for h to pass the open crossing, short enough that the
        # link's own backlog keeps every crossing
        link.paused = 12 * 10
        link.burst = True
        while bench.model.lanes[lane].locked:
            await bench.step()
        before = len(bench.closes(lane))
        await bench.run_crossings(40)
        assert int(dut.stat_locked.value) >> lane & 1, attempt
        closes = bench.closes(lane)[before:]
        relock = next(index for index, close in enumerate(closes) if not close[5])
        start, last, dropped, flags, run_flagged = closes[relock][1:]
        sent = hits_before_header(bench, lane, resync_cycle, start)
        counted = sum(close[3] for close in closes[:relock + 1])
        assert 0 < sent < 4095 and counted == sent, (attempt, sent, closes[:relock + 1])
        if relock > 0 and closes[relock - 1][4] == ERROR:
            # h closed the crossings below the lock, so the lock closed none.
            # h may also pass the lock's crossing before the link's next
            # header, which then closes it late with the carried count.
            assert (flags & RELOCK_FLAGS == RELOCK_FLAGS) == (dropped > 0), (attempt, closes[relock])
            carried += dropped > 0
        # While the link catches up, h can also pass a crossing after the
        # lock's, whose hits are then late
        late = {close[1] for close in closes[relock:] if close[4] & LATE}
        check_complete(bench, lane, [xing for xing in range(start, start + 10) if xing not in late])
    assert carried > 0
    await bench.disable()


def made_up_hits(link, lane, tag, count):
    """Put `count` hits that belong to no crossing at the head of the link's
    queue, in the order they will be sent. Returns their words."""
    words = [(lane << 28) | (tag << 20) | number for number in range(count)]
    for word in reversed(words):
        link.inject("hit", word)
    return words


async def until_sent(bench, lane, kind, count):
    """Run until the link has sent `count` more words of this kind."""
    log = bench.word_log[lane]
    mark, seen = len(log), 0
    while seen < count:
        await bench.step()
        seen += sum(1 for _, record, _ in log[mark:] if record and record[0] == kind)
        mark = len(log)
    assert seen == count, (kind, seen, count)


async def relock_in_open_crossing(bench, lane, first, kept=0, dropped=3, unlock="resync",
                                  extra=0):
    """Once the lane has locked on the link's first header of a crossing from
    `first` on, send `kept` made-up hits, unlock the lane by a resync or a
    link_error word, send `dropped` made-up hits, then send that crossing's
    header again, which relocks the lane on its open crossing, and `extra`
    more made-up hits. The crossing's own hits follow. Returns the crossing
    and the kept hits."""
    link = bench.links[lane]
    state = bench.model.lanes[lane]
    log = bench.word_log[lane]
    mark, xing = len(log), None
    while xing is None:
        await bench.step()
        headers = [record[1] for _, record, _ in log[mark:]
                   if record and record[0] == "header" and not precedes(record[1], first)]
        xing = headers[0] if headers else None
        mark = len(log)

    # Hold the crossing's own hits back until the lane has locked
    link.paused = 1000
    for _ in range(20):
        await bench.step()
    assert state.locked and state.open == xing, (state.locked, state.open, xing)
    closes = len(bench.closes(lane))
    if unlock == "error":
        link.inject("error")
    kept_words = made_up_hits(link, lane, 0xF0, kept)
    link.paused = 0
    link.burst = True
    await until_sent(bench, lane, "hit", kept)
    if unlock == "error":
        await until_sent(bench, lane, "error", 1)
    else:
        bench.resync(lane)
    link.paused = 1000
    while state.locked:
        await bench.step()

    made_up_hits(link, lane, 0xE0, extra)
    link.inject("bad_header", bench.history[xing] & 0xFF)
    made_up_hits(link, lane, 0xD0, dropped)
    link.paused = 0
    link.burst = True
    await until_sent(bench, lane, "hit", dropped)
    assert not state.locked
    while not state.locked:
        await bench.step()
    assert state.open == xing and len(bench.closes(lane)) == closes, (state.open, xing)
    return xing, kept_words


@cocotb.test()
async def test_relock_on_the_first_lock_carries_drops(dut):
    """As in the specification's example, a lane locks on e with its first
    header, stores three hits, takes a link_error word, drops hits while
    unlocked and relocks on e before h reaches it. The list of e keeps the
    three hits and those after the relock, gets the truncated and error flags
    and counts the dropped hits. The same relock on a later crossing, once
    the lane has closed crossings, carries the drops too."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine()
    bench.add_links(delays=[1] * bench.num_links)
    await load_counter(bench)
    await bench.enable()
    enable_xing = bench.inp.enable_xing
    lane = 2
    drops_before = bench.event_counts["unlocked_drop"][lane]
    xing, kept = await relock_in_open_crossing(bench, lane, enable_xing, kept=3, dropped=2,
                                               unlock="error")
    assert xing == enable_xing and bench.model.horizon.horizon == enable_xing
    assert bench.closes(lane) == []
    await drain(bench, lane, xing + 1)
    assert bench.closes(lane)[0][1:] == (xing, xing, 2, RELOCK_FLAGS, 0), bench.closes(lane)[0]
    assert bench.stored(lane, xing) == kept + bench.sent_hits(lane, xing)
    assert bench.event_counts["unlocked_drop"][lane] - drops_before >= 2

    await bench.run_crossings(30)
    xing, _ = await relock_in_open_crossing(bench, lane, bench.model.counter.now, dropped=5)
    await drain(bench, lane, xing + 1)
    close = close_at(bench, lane, xing)
    assert close[1:] == (xing, xing, 5, RELOCK_FLAGS, 0), close
    await bench.disable()


@cocotb.test()
async def test_carried_count_saturates(dut):
    """A relock on the crossing of the first lock carries 4080 hits dropped
    while unlocked, and the policer drops more of that list's hits after the
    relock. The list of e closes with both flags and the sum held at 4095.
    Strobes 400 cycles apart with a late margin of 24 keep h at e meanwhile."""
    bench = new_bench(dut)
    await bench.start(late_margin=24, police_rate=0, police_burst=2)
    bench.add_machine()
    bench.add_links(delays=[1] * bench.num_links, hits=2.0)
    await load_counter(bench)
    bench.machine.period = (400, 400)
    await bench.enable()
    enable_xing = bench.inp.enable_xing
    lane = 1
    bench.links[lane].backlog = 10000
    police_before = bench.event_counts["police_drop"][lane]
    xing, _ = await relock_in_open_crossing(bench, lane, enable_xing, kept=1, dropped=4080,
                                            extra=30)
    assert xing == enable_xing
    await drain(bench, lane, xing + 1)
    assert bench.closes(lane)[0][1:] == (xing, xing, 4095, RELOCK_FLAGS, 0), bench.closes(lane)[0]
    assert bench.event_counts["police_drop"][lane] - police_before >= 4095 - 4080
    bench.machine.period = (8, 12)
    await bench.disable()


@cocotb.test()
async def test_policer_truncation(dut):
    """A slow bucket drops hits. Truncation is sticky per list, so each
    crossing keeps a prefix of its hits and the close counts the rest."""
    bench = new_bench(dut)
    await bench.start(police_rate=64, police_burst=3)
    bench.add_machine(period=(14, 20))
    bench.add_links(hits=7.0, send=1.0)
    await load_counter(bench)
    await bench.enable()
    enable_xing = bench.inp.enable_xing
    await bench.run_crossings(40)
    end = bench.model.counter.now - 10
    await drain_all(bench, end)
    await bench.disable()
    truncated = 0
    for lane in range(bench.num_links):
        dropped_total = 0
        for xing in range(enable_xing + 1, end):
            sent = bench.sent_hits(lane, xing)
            stored = bench.stored(lane, xing)
            assert stored == sent[:len(stored)], (lane, xing)
            _, start, _, dropped, flags, _ = close_covering(bench, lane, xing)
            if start == xing:
                assert dropped == len(sent) - len(stored), (lane, xing, dropped)
                assert bool(flags & TRUNCATED) == (dropped > 0)
                truncated += dropped > 0
                dropped_total += dropped
        assert dropped_total <= bench.event_counts["police_drop"][lane]
    assert truncated > 0


@cocotb.test()
async def test_strobe_meets_hit(dut):
    """A link whose skew equals the margin sends hits in the cycles around the
    strobe that makes them late; every outcome is checked against the model."""
    bench = new_bench(dut)
    margin = 4
    await bench.start(late_margin=margin)
    bench.add_machine(period=(3, 9))
    delays = [0] * bench.num_links
    delays[1] = margin
    delays[2] = margin - 1
    delays[3] = margin + 1
    bench.add_links(delays=delays, hits=2.0, send=0.9)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(400)
    await bench.disable()
    assert bench.event_counts["late_hit"][1] + bench.event_counts["unlocked_drop"][1] > 0
    assert any(close[4] & LATE for close in bench.closes(1))


@cocotb.test()
async def test_counter_orbit(dut):
    """BC0 loads the counter, a misplaced BC0 while running is an orbit error,
    an ORBIT_LEN write unloads it, and no lane locks until it is loaded."""
    bench = new_bench(dut)
    await bench.start(orbit_len=1000)
    bench.add_machine(period=(3, 6), orbit_len=1000)
    bench.add_links(hits=1.0)
    bench.machine.bcid = 500
    await bench.enable()
    await bench.run_crossings(100)
    assert int(dut.stat_locked.value) == 0 and not bench.model.counter.loaded
    assert sum(bench.event_counts["unlocked_drop"]) > 0
    await bench.run_crossings(420)
    assert bench.model.counter.loaded
    await bench.run_crossings(20)
    assert int(dut.stat_locked.value) == (1 << bench.num_links) - 1
    bench.machine.misplace_bc0 = True
    await bench.run_crossings(5)
    assert bench.orbit_errors == 1
    await bench.disable()
    # Idle: a misplaced BC0 reloads without an error
    bench.machine.misplace_bc0 = True
    await bench.run_crossings(5)
    assert bench.orbit_errors == 1 and bench.model.counter.bcid < 5
    bench.write_orbit_len(900)
    await bench.step()
    await bench.step()
    assert int(dut.xing_loaded.value) == 0
    bench.machine.orbit_len = 900
    bench.machine.bcid = 890
    await bench.run_crossings(12)
    assert int(dut.xing_loaded.value) == 1


async def until_entry(bench):
    """Run until the cycle now starting shows a lane entry."""
    while not bench.model.outputs(0)["lane_valid"]:
        await bench.step()


@cocotb.test()
async def test_resets_in_traffic(dut):
    """A data-path reset and a full reset, each in mid-traffic, with a strobe
    and link words in the first cycle after each reset ends."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine()
    bench.add_links(hits=3.0, send=1.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(30)
    bench.check_integrity()

    # Data-path reset alone, the counter running on, applied while an entry
    # is on the lanes
    await until_entry(bench)
    bench.inp.run = 0
    bench.inp.datapath_rst = 1
    await bench.run(3)
    await bench.enable()
    bench.machine.countdown = 1
    for lane, link in enumerate(bench.links):
        made_up_hits(link, lane, 0xC0, 1)
    await bench.step()
    assert bench.inp.strobe and bench.inp.valid == (1 << bench.num_links) - 1
    await bench.run_crossings(30)
    assert int(dut.stat_locked.value) == (1 << bench.num_links) - 1

    # Full reset
    await until_entry(bench)
    await bench.reset()
    bench.machine.countdown = 1
    for link in bench.links:
        link.inject("error")
    await bench.step()
    assert bench.inp.strobe and bench.inp.error == (1 << bench.num_links) - 1
    await bench.step()
    assert int(dut.xing_now.value) == 1 and int(dut.xing_loaded.value) == 0
    await bench.enable()
    await load_counter(bench)
    await bench.run_crossings(30)
    assert int(dut.stat_locked.value) == (1 << bench.num_links) - 1
    await bench.disable()


@cocotb.test()
async def test_now_wraps(dut):
    """The linear count wraps at 2**32 while lanes are locked, relocking and
    closing, with a stall and a resync across the wrap."""
    bench = new_bench(dut)
    await bench.start()
    # Start the count near its end: the registers and the model all take it
    start = (1 << 32) - 300
    dut.dut.u_counter.now.value = start
    dut.dut.u_counter.now_up.value = start + 1
    bench.model.counter.now = start
    await Timer(1, unit="ps")
    await bench.step()
    assert int(dut.xing_now.value) == start
    bench.add_machine(period=(3, 6))
    bench.add_links(hits=0.8, send=1.0)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(200)
    bench.resync(1)
    bench.links[2].paused = 150
    await bench.run_crossings(200)
    assert bench.model.counter.now < 1000
    assert int(dut.stat_locked.value) == (1 << bench.num_links) - 1
    await bench.disable()


@cocotb.test()
async def test_random_faults(dut):
    """Random settings and faults on every link: errors, resyncs, bad
    headers, stalls, silence and babbling."""
    bench = new_bench(dut)
    rng = bench.rng
    orbit_len = rng.choice([rng.randint(300, 4095), 3000, 2820, 3564])
    await bench.start(orbit_len=orbit_len, late_margin=rng.randint(0, 24),
                      police_rate=rng.choice([256, rng.randint(0, 256)]),
                      police_burst=rng.randint(1, 40))
    period = rng.choice([(1, 4), (6, 14), (10, 10)])
    send = rng.uniform(0.5, 1.0)
    bench.add_machine(period=period)
    # Offered load from 20 % to 90 % of what the link can send
    hits = max(0.1, rng.uniform(0.2, 0.9) * send * sum(period) / 2 - 1)
    bench.add_links(hits=hits, send=send)
    for link in bench.links:
        link.delay = rng.randint(0, bench.inp.late_margin + 2)
    dut._log.info("orbit %d, margin %d, police %d/%d, period %s, hits %.2f, send %.2f",
                  orbit_len, bench.inp.late_margin, bench.inp.police_rate,
                  bench.inp.police_burst, period, hits, send)
    await load_counter(bench)
    await bench.run_crossings(rng.randint(30, 300))
    await bench.enable()
    babbling = set()
    for _ in range(300):
        await bench.run_crossings(2)
        for lane, link in enumerate(bench.links):
            if rng.random() > 0.02:
                continue
            fault = rng.choice(["error", "resync", "bad_header", "stall", "silent", "babble"])
            if fault == "error":
                link.inject("error")
            elif fault == "resync":
                bench.resync(lane)
            elif fault == "bad_header":
                link.inject("bad_header", rng.getrandbits(8))
            elif fault == "stall":
                link.paused = rng.randint(1, 200)
            elif fault == "silent":
                link.silent = not link.silent
            elif lane in babbling:
                link.babble = False
                babbling.discard(lane)
            elif not babbling:
                link.babble = True
                babbling.add(lane)
    await bench.disable()
    dut._log.info("events %s, orbit errors %d",
                  {name: sum(counts) for name, counts in bench.event_counts.items()},
                  bench.orbit_errors)


def hot_links(bench, share, pixels=3):
    """Give every link a few pixels of its own that take a share of its hits."""
    for link in bench.links:
        link.hot_pixels = [bench.rng.getrandbits(23) for _ in range(pixels)]
        link.hot_share = share


@cocotb.test()
async def test_mask_hot_pixels(dut):
    """Mask tables on most links, one link with entries but its mask off.
    Masked hits leave nothing but the pulse and their lists' flag, every other
    hit of a locked link is tapped, and the tables change in mid-run."""
    bench = new_bench(dut)
    rng = bench.rng
    await bench.start()
    bench.add_machine()
    bench.add_links(hits=4.0)
    hot_links(bench, 0.3)
    for lane, link in enumerate(bench.links):
        for pixel in link.hot_pixels[:2]:
            bench.set_mask_entry(lane, rng.randrange(MASK_ENTRIES), pixel)
    mask_off = 1
    bench.set_mask_on(((1 << bench.num_links) - 1) & ~(1 << mask_off))
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(40)
    for lane, link in enumerate(bench.links):
        free = [index for index in range(MASK_ENTRIES)
                if bench.inp.mask_entries[lane][index][0] == 0]
        bench.set_mask_entry(lane, rng.choice(free), link.hot_pixels[2])
        await bench.step()
    await bench.run_crossings(40)
    end = bench.model.counter.now - 9
    await drain_all(bench, end)
    await bench.disable()
    assert bench.masked_counts[mask_off] == 0
    assert bench.tap_counts[mask_off] > 0
    assert bench.held_tap_counts[mask_off] > 0
    assert sum(bench.held_tap_counts) == bench.held_tap_counts[mask_off]
    for lane in range(bench.num_links):
        assert bench.tap_counts[lane] > 0, lane
        if lane != mask_off:
            assert bench.masked_counts[lane] > 0, lane
            assert any(bench.records[lane].masked_flags), lane


def outcomes_of(bench, lane, first_cycle, last_cycle):
    """Each hit the link presented in [first_cycle, last_cycle] while running,
    with its mask outcome three cycles later."""
    outcomes = dict(bench.outcomes[lane])
    pairs = []
    for cycle, record, run in bench.word_log[lane]:
        if first_cycle <= cycle <= last_cycle and record is not None and record[0] == "hit" and run:
            pairs.append((cycle, outcomes.get(cycle + 3)))
    return pairs


@cocotb.test()
async def test_mask_change_around_word(dut):
    """A link sends one pixel in every cycle it can. A table change shown to
    the lanes from cycle C on applies to the word presented in cycle C - 1
    and later, and not to the word of cycle C - 2. The same holds for
    freeing the entry and for the link's mask bit."""
    bench = new_bench(dut)
    await bench.start()
    bench.add_machine()
    bench.add_links(delays=[0] * bench.num_links)
    lane = 0
    link = bench.links[lane]
    link.hits = 9.0
    link.send = 1.0
    pixel = bench.rng.getrandbits(23)
    link.hot_pixels = [pixel]
    link.hot_share = 1.0
    bench.set_mask_on(1 << lane)
    await load_counter(bench)
    await bench.enable()
    await bench.run_crossings(12)
    assert bench.model.lanes[lane].locked

    async def change(action):
        """Show the change once the link's last two words were hits."""
        first = bench.cycle
        await bench.run(4)
        while True:
            recent = bench.word_log[lane][-2:]
            if ([cycle for cycle, _, _ in recent] == [bench.cycle - 2, bench.cycle - 1]
                    and all(record[0] == "hit" for _, record, _ in recent)):
                break
            await bench.step()
        shown = bench.cycle
        action()
        await bench.run(12)
        return first, shown

    changes = [
        (lambda: bench.set_mask_entry(lane, 9, pixel), "masked"),
        (lambda: bench.set_mask_entry(lane, 9), "tap"),
        (lambda: bench.set_mask_entry(lane, 4, pixel), "masked"),
        (lambda: bench.set_mask_on(0), "tap"),
        (lambda: bench.set_mask_on(1 << lane), "masked"),
    ]
    for action, after in changes:
        before = "tap" if after == "masked" else "masked"
        first, shown = await change(action)
        pairs = outcomes_of(bench, lane, first, shown + 8)
        assert any(cycle == shown - 1 for cycle, _ in pairs), "no hit in the cycle before"
        assert any(cycle == shown - 2 for cycle, _ in pairs), "no hit two cycles before"
        for cycle, outcome in pairs:
            assert outcome == (after if cycle >= shown - 1 else before), (cycle, shown, outcome)
    await bench.disable()


@cocotb.test()
async def test_mask_random(dut):
    """Masking under random table changes, resyncs, late links and a tight
    policer, every outcome against the model."""
    bench = new_bench(dut)
    rng = bench.rng
    margin = 4
    # The bucket refills slower than the links send, so lists get truncated
    await bench.start(late_margin=margin, police_rate=rng.randint(40, 90),
                      police_burst=rng.randint(2, 20))
    bench.add_machine(period=(4, 10))
    bench.add_links(delays=[rng.randint(0, margin + 1) for _ in range(bench.num_links)],
                    hits=3.0, send=0.9)
    hot_links(bench, 0.4, pixels=4)
    bench.set_mask_on(rng.getrandbits(bench.num_links))
    await load_counter(bench)
    await bench.enable()
    for _ in range(150):
        await bench.run_crossings(2)
        lane = rng.randrange(bench.num_links)
        choice = rng.random()
        if choice < 0.5:
            pixel = rng.choice(bench.links[lane].hot_pixels)
            held = [entry for entry in bench.inp.mask_entries[lane] if entry == (1, pixel)]
            if not held:
                bench.set_mask_entry(lane, rng.randrange(MASK_ENTRIES), pixel)
        elif choice < 0.8:
            bench.set_mask_entry(lane, rng.randrange(MASK_ENTRIES))
        elif choice < 0.9:
            bench.set_mask_on(bench.inp.mask_on ^ (1 << lane))
        else:
            bench.resync(lane)
    await bench.disable()
    assert sum(bench.masked_counts) > 0
    assert sum(bench.tap_counts) > 0
    assert sum(bench.held_tap_counts) > 0
    assert sum(bench.event_counts["late_hit"]) + sum(bench.event_counts["police_drop"]) > 0
