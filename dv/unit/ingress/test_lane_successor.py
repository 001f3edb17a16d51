"""Link lane successor tests. Links step their headers by chosen amounts
(one crossing, a few, up to the margin, back to back) across page
boundaries and orbit ends at several ORBIT_LEN values, send order errors
whose successor lies a chosen distance after NOW, race the close horizon,
and take resyncs and link_error words. Every output is compared with the
model in every cycle, and each test also checks what the specification
says of the case without the model."""
import collections
import inspect
import zlib

import cocotb
from cocotb.triggers import Timer

from ingress_bench import Bench
from ingress_model import ERROR, LATE, TRUNCATED, XING_MASK, precedes

RELOCK_FLAGS = ERROR | TRUNCATED


def new_bench(dut):
    """A bench seeded by the run's seed and the calling test's name."""
    name = inspect.stack()[1].function
    return Bench(dut, cocotb.RANDOM_SEED * 1000003 + zlib.crc32(name.encode()))


def distance(a, b):
    """Crossings from a forward to b."""
    return (b - a) & XING_MASK


async def start_near_wrap(bench, dut, before):
    """Start the linear count `before` strobes short of its wrap at 2**32,
    as test_now_wraps does: the counter's registers and the model take it."""
    start = ((1 << 32) - before) & XING_MASK
    dut.dut.u_counter.now.value = start
    dut.dut.u_counter.now_up.value = (start + 1) & XING_MASK
    bench.model.counter.now = start
    await Timer(1, unit="ps")
    await bench.step()
    assert int(dut.xing_now.value) == start


async def idle_setup(bench, orbit_len, margin, period):
    """While idle, write ORBIT_LEN (which unloads the counter) and LATE_MARGIN
    as geometry, then let the machine's next BC0 load the counter."""
    assert bench.inp.datapath_rst and not bench.inp.run
    machine = bench.machine
    machine.period = period
    if orbit_len != bench.inp.orbit_len:
        bench.write_orbit_len(orbit_len)
        await bench.step()
        await bench.step()
        assert not bench.model.counter.loaded
    bench.inp.late_margin = margin
    machine.orbit_len = orbit_len
    machine.bcid = orbit_len - 3
    await bench.run_crossings(5)
    assert bench.model.counter.loaded and bench.model.counter.bcid < 3


async def run_watch(bench, crossings, watch):
    """Run `crossings` crossings, keeping the longest locked stretch of each
    lane in crossings."""
    target = (bench.model.counter.now + crossings) & XING_MASK
    while precedes(bench.model.counter.now, target):
        await bench.step()
        watch.update(bench)


class LockWatch:
    def __init__(self, num_links):
        self.since = [None] * num_links
        self.longest = [0] * num_links

    def update(self, bench):
        now = bench.model.counter.now
        for index, lane in enumerate(bench.model.lanes):
            if lane.locked and not bench.inp.datapath_rst:
                if self.since[index] is None:
                    self.since[index] = now
                self.longest[index] = max(self.longest[index], distance(self.since[index], now))
            else:
                self.since[index] = None


def check_transitions(bench, lanes=None):
    """Every close that the specification calls normal (no flags, not the
    run of a relock) spans a step the link itself made: from the crossing of
    one of its headers to the crossing before its next. Crossings that a
    header skips close with it, and a successor that went anywhere else
    would show here."""
    checked = 0
    for lane in lanes if lanes is not None else range(bench.num_links):
        link = bench.links[lane]
        for cycle, start, last, dropped, flags, run_flagged in bench.closes(lane):
            if flags or run_flagged:
                continue
            step = (start, (last + 1) & XING_MASK)
            assert step in link.transitions, (
                f"lane {lane} cycle {cycle}: normal close {start}..{last} is no step of its link")
            checked += 1
    assert checked or lanes == [], "no normal close to check"
    return checked


def check_error_counts(bench):
    """Each link_error word and each order error that a link sent while its
    lane was on its own crossing is counted, and nothing else is."""
    for lane, link in enumerate(bench.links):
        want = link.error_words + link.order_errors
        got = bench.event_counts["link_error"][lane]
        assert got == want, (f"lane {lane}: {got} link errors, sent {link.error_words} error "
                             f"words and {link.order_errors} order errors")


def successor_bins(bench):
    """Kinds of successor the locked lanes met, from the model's header log."""
    bins = collections.Counter()
    for _, open_xing, open_bcid, _, found, now, strobe, _ in bench.model.header_log:
        if found is None:
            bins["no_match"] += 1
            continue
        xing, bcid = found
        step = distance(open_xing, xing)
        in_order = not precedes(now, xing)
        if bcid > open_bcid and bcid >> 8 == open_bcid >> 8:
            case = "page"
        elif bcid > open_bcid:
            case = "next_page"
        else:
            case = "next_orbit"
        bins[case, in_order] += 1
        if in_order:
            if bcid % 256 == 0:
                bins["lands_on_orbit_start" if bcid == 0 else "lands_on_page"] += 1
            if case == "next_page" and bcid % 256:
                bins["crosses_page"] += 1
            if case == "next_orbit" and step > 1:
                bins["skips_to_next_orbit"] += 1
            if step > 1:
                bins["skips"] += 1
            if xing == now:
                bins["successor_is_now"] += 1
            if strobe:
                bins["in_strobe_cycle"] += 1
        else:
            if distance(now, xing) == 1:
                bins["now_plus_one"] += 1
                if strobe:
                    bins["now_plus_one_in_strobe_cycle"] += 1
            if step == 256:
                bins["step_256"] += 1
    return bins


def require(bins, names):
    missing = [name for name in names if not bins[name]]
    assert not missing, f"never reached: {missing}; reached {dict(bins)}"


def configure_links(bench, steady, error_rate=0.1, word_error_rate=0.02, race=0.0,
                    max_skew=None):
    """The first `steady` links make no errors, so their lanes stay locked;
    the others also send order errors and link_error words. Link 0 lands
    on every page boundary and orbit start it can reach and link 1 steps
    over them."""
    margin = bench.inp.late_margin
    max_skew = max_skew if max_skew is not None else max(0, margin // 2)
    for index, link in enumerate(bench.links):
        link.boundary = {0: "land", 1: "over"}.get(index)
        link.max_skew = max_skew
        link.skew = bench.rng.randint(0, max_skew)
        if index < steady:
            link.error_rate = link.word_error_rate = link.race = 0.0
        else:
            link.error_rate = error_rate
            link.word_error_rate = word_error_rate
            link.race = race


async def stepping_segment(bench, orbit_len, margin, period, crossings, watch, steady=2,
                           **faults):
    await idle_setup(bench, orbit_len, margin, period)
    configure_links(bench, steady, **faults)
    await bench.enable()
    await run_watch(bench, crossings, watch)
    await bench.disable()
    check_transitions(bench)
    check_error_counts(bench)


@cocotb.test()
async def test_successor_steps_short_orbits(dut):
    """At ORBIT_LEN 200, 256, 257 and 300 the links step their headers by
    one, by a few, up to the late margin and back to back, at several skews,
    strobe periods and margins, over more than two orbits, so that steps land
    on and cross the page at 256 and the orbit end, with order errors whose
    successor is NOW + 1, a few after, far after, the current crossing's own
    low bits again (256 on, or into the next orbit) or none (low bits past a
    short orbit), and link_error words. Two links make no errors, and their
    lanes stay locked for more than an orbit. NOW wraps at 2**32 on the
    way."""
    bench = new_bench(dut)
    rng = bench.rng
    await bench.start(orbit_len=200)
    # NOW wraps at 2**32 in the second segment
    await start_near_wrap(bench, dut, 1000)
    bench.add_machine(period=(3, 3))
    bench.add_step_links(hits=0.8, send=0.8)
    watch = LockWatch(bench.num_links)
    periods = [(3, 3), (3, 6), (5, 12), (10, 10)]
    rng.shuffle(periods)
    for orbit_len, period in zip((200, 256, 257, 300), periods):
        margin = rng.choice((8, 16, 24))
        dut._log.info("orbit %d, margin %d, period %s", orbit_len, margin, period)
        watch.longest = [0] * bench.num_links
        await stepping_segment(bench, orbit_len, margin, period, orbit_len * 5 // 2, watch)
        assert max(watch.longest[:2]) > orbit_len, (orbit_len, watch.longest)
    bins = successor_bins(bench)
    dut._log.info("successors %s", dict(bins))
    require(bins, [("page", True), ("next_page", True), ("next_orbit", True),
                   ("page", False), ("next_orbit", False),
                   "lands_on_page", "lands_on_orbit_start", "crosses_page",
                   "skips_to_next_orbit", "skips", "successor_is_now", "in_strobe_cycle",
                   "now_plus_one", "no_match"])
    kinds = sum((link.order_error_kinds for link in bench.links), collections.Counter())
    dut._log.info("order errors %s, error words %d, back-to-back headers %d", dict(kinds),
                  sum(link.error_words for link in bench.links),
                  sum(link.back_to_back for link in bench.links))
    assert all(kinds[kind] for kind in ("next", "near", "repeat", "far", "outside")), kinds


@cocotb.test()
async def test_successor_steps_long_orbits(dut):
    """At ORBIT_LEN 2820, 3000, 3563 and 4095 the links step through a whole
    orbit and on into the next at strobes 3 or 4 cycles apart: every page
    boundary of the orbit, the last page (4 bcids at 2820, 184 at 3000, 235
    at 3563, 255 at 4095) and the orbit end, with skips into the next orbit
    except at 2820, whose low byte is under 25, and order errors near the
    orbit end whose successor lies in the next orbit. Two links make no
    errors and stay locked for more than the orbit. A run can name the
    orbits with +LONG_ORBITS=a,b, since a whole orbit of strobes takes
    time."""
    bench = new_bench(dut)
    rng = bench.rng
    orbits = [int(text) for text in
              cocotb.plusargs.get("LONG_ORBITS", "2820,3000,3563,4095").split(",")]
    await bench.start(orbit_len=orbits[0])
    bench.add_machine(period=(3, 4))
    bench.add_step_links(hits=0.3, send=0.9)
    watch = LockWatch(bench.num_links)
    for orbit_len in orbits:
        margin = rng.choice((12, 16, 24))
        dut._log.info("orbit %d, margin %d", orbit_len, margin)
        watch.longest = [0] * bench.num_links
        await idle_setup(bench, orbit_len, margin, (3, 4))
        configure_links(bench, steady=2)
        await bench.enable()
        end = (bench.model.counter.now + orbit_len + 60) & XING_MASK
        while precedes(bench.model.counter.now, end):
            await run_watch(bench, 1, watch)
            if orbit_len & 0xFF >= 25 and bench.history[bench.model.counter.now] >= \
                    orbit_len - 20:
                # Near the orbit end, the low bits of a link's own crossing
                # again, whose successor lies in the next orbit
                for link in bench.links[2:]:
                    if not link.queue:
                        link.queue.append(("order_error", "repeat"))
        await bench.disable()
        check_transitions(bench)
        check_error_counts(bench)
        assert max(watch.longest[:2]) > orbit_len, (orbit_len, watch.longest)
    bins = successor_bins(bench)
    dut._log.info("successors %s", dict(bins))
    require(bins, [("page", True), ("next_page", True), ("next_orbit", True),
                   ("page", False), ("next_page", False),
                   "lands_on_page", "lands_on_orbit_start", "crosses_page",
                   "successor_is_now", "in_strobe_cycle", "now_plus_one", "step_256"])
    # Only a long orbit whose low byte is 25 or more allows skips across its
    # end, and so order errors that reach into the next orbit
    if any(orbit_len & 0xFF >= 25 for orbit_len in orbits):
        require(bins, ["skips_to_next_orbit", ("next_orbit", False)])


@cocotb.test()
async def test_headers_back_to_back(dut):
    """Links send their headers in consecutive cycles for a stretch, one or a
    few crossings apart with no hit between them (empty crossings), catching
    up from as far back as the margin allows, with strobes 3 to 5 cycles
    apart landing inside the runs, across the page at 256 and the orbit end
    at ORBIT_LEN 300 and 257. Some runs end, in the very next cycle, with a
    header whose successor is NOW + 1, or that repeats the low bits of the
    run's last crossing (256 on, or into the next orbit)."""
    bench = new_bench(dut)
    rng = bench.rng
    await bench.start(orbit_len=300)
    bench.add_machine(period=(3, 5))
    bench.add_step_links(hits=0.5, send=0.9)
    watch = LockWatch(bench.num_links)
    for link in bench.links:
        link.weights = {"one": 10, "small": 5, "any": 10, "limit": 10, "burst": 65}
    ended = collections.Counter()
    for orbit_len, orbits in ((300, 2.2), (257, 1.5)):
        await idle_setup(bench, orbit_len, 24, (3, 5))
        configure_links(bench, steady=bench.num_links, max_skew=2)
        for index, link in enumerate(bench.links):
            link.boundary = ("land", "over")[index % 2]
        await bench.enable()
        end = (bench.model.counter.now + int(orbit_len * orbits)) & XING_MASK
        while precedes(bench.model.counter.now, end):
            await run_watch(bench, rng.randint(3, 12), watch)
            # A run of headers that ends in an order error
            lane = rng.randrange(bench.num_links)
            link = bench.links[lane]
            if link.queue or link.burst or not link.lane_on_current():
                continue
            now = bench.model.counter.now
            last = (now - rng.randint(0, 1)) & XING_MASK
            steps = distance(link.cur, last)
            if not 1 <= steps <= 20:
                continue
            # Single steps where the run passes the end of a short orbit;
            # elsewhere steps of up to 3, one of which, when the run passes
            # the page at 256, steps over it
            longest = 1 if link.passes_wrap(link.cur, last) and link.short_wrap() else 3
            xing = link.cur
            while xing != last:
                step = rng.randint(1, min(longest, distance(xing, last)))
                for over in (1, 2):
                    if longest > 1 and over + 1 <= distance(xing, last) and \
                            link.bcid_of((xing + over) & XING_MASK) == 256:
                        step = over + 1
                xing = (xing + step) & XING_MASK
                link.queue.append(("header", xing))
            kind = rng.choice(("next", "repeat"))
            link.queue.append(("order_error_after", kind))
            ended[kind] += 1
        await bench.disable()
        check_transitions(bench)
        check_error_counts(bench)
    bins = successor_bins(bench)
    back_to_back = sum(link.back_to_back for link in bench.links)
    dut._log.info("successors %s, back-to-back headers %d, runs ending in errors %s",
                  dict(bins), back_to_back, dict(ended))
    assert back_to_back > 100 * bench.num_links, back_to_back
    assert all(ended[kind] for kind in ("next", "repeat")), ended
    require(bins, ["lands_on_page", "lands_on_orbit_start", "skips", "successor_is_now",
                   "in_strobe_cycle", "now_plus_one"])


async def in_sync(bench, lane, limit=2000):
    """Run until the lane is locked on its link's current crossing with
    nothing on its way, and that crossing is NOW or the one before."""
    link = bench.links[lane]
    for _ in range(limit):
        if link.lane_on_current() and distance(link.cur, bench.model.counter.now) <= 1 and \
                not link.queue and not link.burst:
            return
        await bench.step()
    raise AssertionError(f"lane {lane} never came into step")


def close_from(bench, lane, start, what):
    for close in bench.closes(lane):
        if close[1] == start:
            return close
    raise AssertionError(f"lane {lane}: no close from {start} ({what})")


@cocotb.test()
async def test_header_phase_around_strobe(dut):
    """A locked link sends the header of crossing X, the one the next strobe
    starts, two and one cycles before that strobe, in its cycle, and one and
    two cycles after it, one or two crossings on from its own, with strobes
    3, 4, 7 and 10 cycles apart, over an orbit of 300 (X on the page at 256
    and on the orbit start among them). Up to the strobe's own cycle NOW is
    X - 1, so the header is an order error and the link relocks on its next
    header; after it the header is in order and closes the link's crossing
    normally."""
    bench = new_bench(dut)
    rng = bench.rng
    await bench.start(orbit_len=300)
    bench.add_machine(period=(3, 3))
    bench.add_step_links(hits=1.0, send=0.9)
    lane = 0
    link = bench.links[lane]
    machine = bench.machine
    offsets = (-2, -1, 0, 1, 2)
    outcomes = collections.Counter()
    turns = collections.Counter()
    for period in (3, 4, 7, 10):
        await idle_setup(bench, 300, 16, (period, period))
        configure_links(bench, steady=bench.num_links, max_skew=3)
        link.skew = link.max_skew = 0
        link.weights = {"one": 1}
        link.boundary = None
        await bench.enable()
        await bench.run_crossings(10)
        trials = []
        end = (bench.model.counter.now + 320) & XING_MASK
        while precedes(bench.model.counter.now, end):
            # Right after a strobe, with the lane on the link's crossing
            await bench.step()
            now = bench.model.counter.now
            if not bench.inp.strobe or not link.lane_on_current() or link.queue:
                continue
            xing = (now + 1) & XING_MASK
            boundary = bench.history[now] % 256 == 255 or bench.history[now] == 299
            # Keep the lane locked for the coming boundaries
            if not boundary and any(link.bcid_of((xing + ahead) & XING_MASK) % 256 == 0
                                    for ahead in range(1, 4)):
                continue
            offset = offsets[turns[boundary] % len(offsets)]
            turns[boundary] += 1
            link.hold = True
            if machine.countdown > 1 - offset and rng.random() < 0.5:
                # First a step of one, to the crossing before X
                link.queue.append(("header", now))
                await bench.step()
            start = link.cur
            if offset <= 0:
                # The step whose machine countdown is 1 - offset comes
                # -offset steps before the strobe's own
                while machine.countdown != 1 - offset:
                    await bench.step()
            else:
                while machine.countdown != 1:
                    await bench.step()
                await bench.step()
                await bench.run(offset - 1)
            # NOW of the header's own cycle
            assert bench.model.counter.now == (xing - (offset <= 0)) & XING_MASK
            link.queue.append(("header", xing))
            if offset <= 0:
                # Sent as a true header, but an order error by the rule
                link.order_errors += 1
            await bench.step()
            assert bench.word_log[lane][-1][1] == ("header", xing)
            assert bool(bench.inp.strobe) == (offset == 0), (offset, bench.inp.strobe)
            link.hold = False
            trials.append((start, xing, offset, boundary))
        # The last relock before the disable's drain
        await bench.run_crossings(4)
        await bench.disable()
        for start, xing, offset, boundary in trials:
            close = close_from(bench, lane, start, (period, offset, xing))
            if offset <= 0:
                # Unlocked in its crossing, and relocked by its next header
                assert close[4] == RELOCK_FLAGS and close[5] == 1 and \
                    not precedes(close[2], xing), (period, offset, xing, close)
            else:
                assert close[2:] == ((xing - 1) & XING_MASK, 0, 0, 0), (period, offset, close)
            outcomes["error" if offset <= 0 else "in_order", boundary] += 1
        check_transitions(bench)
        check_error_counts(bench)
    dut._log.info("outcomes %s", dict(outcomes))
    assert len(outcomes) == 4, outcomes
    require(successor_bins(bench), ["now_plus_one_in_strobe_cycle", "in_strobe_cycle",
                                    "lands_on_page", "lands_on_orbit_start"])


@cocotb.test()
async def test_order_errors_relock(dut):
    """Each kind of order error (successor NOW + 1, a few after NOW, 256 on
    or into the next orbit, far ahead, and at ORBIT_LEN 200 low bits of 200
    or more) on a locked link, near the page at 256 and the orbit end. It is
    counted, unlocks the lane, and the link's next header relocks it, closing
    the link's crossing up to the one before the relock as one run with the
    error and truncated flags and no dropped hit, since the link sends none
    meanwhile."""
    bench = new_bench(dut)
    rng = bench.rng
    await bench.start(orbit_len=300)
    bench.add_machine(period=(4, 8))
    bench.add_step_links(hits=1.0, send=0.9)
    watch = LockWatch(bench.num_links)
    kinds = collections.Counter()
    for orbit_len in (300, 200):
        await idle_setup(bench, orbit_len, 16, (4, 8))
        configure_links(bench, steady=bench.num_links, max_skew=4)
        await bench.enable()
        await run_watch(bench, 20, watch)
        end = (bench.model.counter.now + orbit_len * 2) & XING_MASK
        while precedes(bench.model.counter.now, end):
            lane = rng.randrange(bench.num_links)
            link = bench.links[lane]
            bcid = bench.history[bench.model.counter.now]
            near = bcid % 256 >= 250 or bcid % 256 < 6 or orbit_len - bcid <= 6
            if not near and rng.random() < 0.7:
                await bench.step()
                continue
            kind = rng.choice(("next", "near", "repeat", "far", "outside")
                              if orbit_len < 256 else ("next", "near", "repeat", "far"))
            if orbit_len == 300 and link.cur is not None and \
                    link.bcid_of(link.cur) < 300 - 256 and rng.random() < 0.5:
                # The low bits of the link's own crossing: 256 on, in the
                # second page
                kind = "repeat"
            # On its crossing, with its next header due, so that the relock
            # follows within a few cycles
            for _ in range(2000):
                if link.lane_on_current() and not link.burst and not precedes(
                        bench.model.counter.now, (link.plan[-1] + link.skew) & XING_MASK):
                    break
                await bench.step()
            else:
                raise AssertionError(f"lane {lane} never came into step")
            start = link.cur
            errors = bench.event_counts["link_error"][lane]
            before = link.order_errors
            link.queue.append(("order_error", kind))
            await bench.step()
            if link.order_errors == before:
                continue
            kinds[kind, orbit_len] += 1
            await bench.run(4)
            assert bench.event_counts["link_error"][lane] == errors + 1, (kind, start)
            for _ in range(200):
                if bench.model.lanes[lane].locked:
                    break
                await bench.step()
            await bench.run(4)
            relock = close_from(bench, lane, start, kind)
            # The relock closes the run from the link's crossing up to the
            # one before the relock, which is the link's next header
            assert relock[1] == start and relock[3:] == (0, RELOCK_FLAGS, 1), (kind, relock)
            assert (start, (relock[2] + 1) & XING_MASK) in link.transitions, (kind, relock)
        await bench.disable()
        check_transitions(bench)
        check_error_counts(bench)
    dut._log.info("order errors %s", dict(kinds))
    assert all(kinds[kind, 300] for kind in ("next", "near", "repeat", "far")), kinds
    assert kinds["outside", 200], kinds
    require(successor_bins(bench), ["now_plus_one", "no_match", "step_256",
                                    ("page", False), ("next_page", False),
                                    ("next_orbit", False)])


@cocotb.test()
async def test_late_close_races_header(dut):
    """A locked link goes quiet and sends its next header, one to four
    crossings on (across the page at 256 or the orbit end of 300 among
    others), when NOW is from the margin less one to the margin plus two
    past its crossing, at every cycle of the strobe period. Sent while NOW
    is within the margin less one, the header must close the crossing
    normally; sent 9 or more cycles after the strobe that put NOW past the
    margin, the horizon must have closed it late and the header relocks;
    in between either is allowed, and both must be seen."""
    bench = new_bench(dut)
    rng = bench.rng
    await bench.start(orbit_len=300)
    bench.add_machine(period=(3, 3))
    bench.add_step_links(hits=1.0, send=0.9)
    watch = LockWatch(bench.num_links)
    lane = 0
    link = bench.links[lane]
    outcomes = collections.Counter()
    for margin, period in ((8, (5, 5)), (4, (3, 3)), (12, (10, 10))):
        await idle_setup(bench, 300, margin, period)
        configure_links(bench, steady=bench.num_links, max_skew=min(2, margin // 2))
        link.skew = link.max_skew = 0
        link.weights = {"one": 1}
        link.boundary = None
        await bench.enable()
        await run_watch(bench, 10, watch)
        for trial in range(40):
            await in_sync(bench, lane)
            link.hold = True
            start = link.cur
            ahead = (-1, 0, 1, 1, 1, 2)[trial % 6]
            step = rng.randint(1, 4)
            if not link.allowed_step(start, (start + step) & XING_MASK):
                step = 1
            # Run to the strobe that makes NOW start + margin + ahead, noting
            # the cycle of the one that put NOW past the margin
            due_cycle = None
            target = (start + margin + ahead) & XING_MASK
            while precedes(bench.model.counter.now, target):
                await bench.step()
                if distance(start, bench.model.counter.now) == margin + 1:
                    due_cycle = bench.cycle - 1
            await bench.run(rng.randrange(14))
            now = bench.model.counter.now
            past = distance(start, now) - margin
            since = None if due_cycle is None else bench.cycle - due_cycle
            # In order: no further than NOW
            xing = (start + min(step, distance(start, now))) & XING_MASK
            link.queue.append(("header", xing))
            await bench.step()
            assert bench.word_log[lane][-1][1] == ("header", xing)
            link.hold = False
            await bench.run_crossings(4)
            first = close_from(bench, lane, start, (margin, trial))
            if first[4] & LATE:
                outcome = "late"
                assert first[2] == start and first[5] == 0, first
            else:
                outcome = "normal"
                assert first[2:] == ((xing - 1) & XING_MASK, 0, 0, 0), first
            if past <= -1:
                assert outcome == "normal", (past, since, first)
            elif since is not None and since >= 10:
                assert outcome == "late", (past, since, first)
            else:
                outcomes["race", outcome] += 1
            outcomes[outcome] += 1
        await bench.disable()
        check_transitions(bench)
        check_error_counts(bench)
    dut._log.info("outcomes %s", dict(outcomes))
    assert outcomes["race", "late"] and outcomes["race", "normal"], outcomes


@cocotb.test()
async def test_successor_faults_random(dut):
    """Stepping links at random skews up to the margin take every fault
    together: order errors, link_error words, resyncs, steps that race the
    horizon, stalls, silences long enough for the horizon to close crossings
    empty, and (on odd links) headers of random low bits, at margins from 0
    to 24, strobe periods from 3 to 20 and ORBIT_LEN 200, 257, 300 and 3563,
    with NOW wrapping at 2**32 on the way. Links that sent no random header
    must still show only their own steps in normal closes and an exact
    count of link errors."""
    bench = new_bench(dut)
    rng = bench.rng
    await bench.start(orbit_len=200)
    # NOW wraps at 2**32 in the second or third segment
    await start_near_wrap(bench, dut, 1000)
    bench.add_machine(period=(3, 3))
    bench.add_step_links(hits=1.0, send=0.8)
    watch = LockWatch(bench.num_links)
    for orbit_len in (200, 257, 300, 3563):
        margin = rng.choice((0, 1, 2, 4, 8, 16, 24))
        period = rng.choice(((3, 3), (3, 8), (6, 14), (10, 20)))
        crossings = 600 if orbit_len < 1000 else 300
        dut._log.info("orbit %d, margin %d, period %s", orbit_len, margin, period)
        await idle_setup(bench, orbit_len, margin, period)
        configure_links(bench, steady=0, error_rate=0.08, word_error_rate=0.02, race=0.1,
                        max_skew=margin)
        await bench.enable()
        end = (bench.model.counter.now + crossings) & XING_MASK
        while precedes(bench.model.counter.now, end):
            await run_watch(bench, 2, watch)
            for lane, link in enumerate(bench.links):
                if rng.random() > 0.03:
                    continue
                # Headers of random low bits leave a link with no true
                # crossings, so only the odd links send them
                faults = ("resync", "stall", "silence", "error") + ("bad_header",) * (lane % 2)
                fault = rng.choice(faults)
                if fault == "resync":
                    bench.resync(lane)
                elif fault == "stall":
                    link.paused = rng.randint(1, 60)
                elif fault == "silence":
                    link.silence(rng.randint(10, 40) * sum(period) // 2)
                elif fault == "bad_header":
                    link.queue.append(("bad_header", rng.getrandbits(8)))
                else:
                    link.queue.append(("error", None))
        await bench.disable()
        clean = [lane for lane, link in enumerate(bench.links) if not link.tainted]
        assert clean, "every link sent a header of random low bits"
        check_transitions(bench, clean)
        for lane in clean:
            link = bench.links[lane]
            assert bench.event_counts["link_error"][lane] == link.error_words + link.order_errors
    dut._log.info("events %s", {name: sum(counts) for name, counts in bench.event_counts.items()})
