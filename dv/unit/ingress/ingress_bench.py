"""Link ingress bench: drives the flat wrapper, runs the model in lockstep and
keeps a record of every lane stream."""
import collections
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from ingress_model import (LANE_CLOSE, LANE_HIT, MASK_ENTRIES, PIXEL_LSB, TRUNCATED, XING_MASK,
                           IngressModel, Inputs, close_masked, precedes, split_close_info,
                           successor)

ENTRY_BITS = 65
MASK_ENTRY_BITS = 25
EVENTS = ("late_hit", "police_drop", "unlocked_drop", "link_error")


class Machine:
    """Crossing strobes with BC0 on every bcid 0 of the machine's own orbit."""

    def __init__(self, rng, orbit_len, phase, period=(8, 12)):
        self.rng = rng
        self.orbit_len = orbit_len
        self.bcid = phase
        self.period = period
        self.countdown = rng.randint(*period)
        self.running = True
        self.misplace_bc0 = False

    def tick(self):
        """Returns (strobe, bc0, bcid of the new crossing) for this cycle."""
        if not self.running:
            return 0, 0, None
        self.countdown -= 1
        if self.countdown > 0:
            return 0, 0, None
        self.countdown = self.rng.randint(*self.period)
        bcid = self.bcid
        self.bcid = (self.bcid + 1) % self.orbit_len
        bc0 = int(bcid == 0)
        if self.misplace_bc0:
            self.misplace_bc0 = False
            bc0 = 1
        return 1, bc0, bcid


class Link:
    """One link: a header and some hits for every crossing, sent `delay`
    crossings after the crossing starts, at most one word a cycle."""

    def __init__(self, index, rng, truth, delay=0, hits=3.0, send=0.6):
        self.index = index
        self.rng = rng
        self.truth = truth
        self.delay = delay
        self.hits = hits
        self.send = send
        self.queue = collections.deque()
        self.sequence = 0
        self.paused = 0
        self.silent = False
        self.babble = False
        self.burst = False
        self.untracked = False
        self.sent = {}
        self.backlog = 64
        self.tainted = False
        self.skip_bcids = set()
        # Pixels that fire often, and the share of hits that take one
        self.hot_pixels = []
        self.hot_share = 0.0
        self.hot_sequence = 0

    def crossing(self, xing, bcid):
        """Queue the words of one crossing. A link whose own buffer is full
        loses the whole crossing, header included."""
        if self.silent or len(self.queue) > self.backlog or bcid in self.skip_bcids:
            return
        self.queue.append(("header", bcid & 0xFF, xing))
        for _ in range(self._count()):
            data = (self.index << 28) | ((xing & 0xFFF) << 16) | (self.sequence & 0xFFFF)
            self.sequence += 1
            if self.hot_pixels and self.rng.random() < self.hot_share:
                # The low bits keep the words of one pixel apart
                pixel = self.rng.choice(self.hot_pixels)
                data = (pixel << PIXEL_LSB) | (self.hot_sequence & 0x1FF)
                self.hot_sequence += 1
            self.truth[data] = xing
            self.sent.setdefault(xing, []).append(data)
            self.queue.append(("hit", data, xing))

    def skip_wrap(self, orbit_len, before, after):
        """Send nothing for the last `before` bcids of an orbit and the first
        `after` of the next, so one header steps across the wrap."""
        self.skip_bcids = set(range(orbit_len - before, orbit_len)) | set(range(after))

    def inject(self, kind, value=0):
        """Send an error word or a bad header ahead of the queue."""
        self.queue.appendleft((kind, value, None))

    def _count(self):
        if self.hits <= 0:
            return 0
        # Poisson by counting exponential gaps
        count, total = 0, self.rng.expovariate(1.0)
        while total < self.hits:
            count += 1
            total += self.rng.expovariate(1.0)
        return count

    def tick(self):
        """Returns (valid, header, error, data, record) for this cycle."""
        if self.babble:
            # A babbling link loses the words it had queued
            self.queue.clear()
            self.untracked = True
            self.tainted = True
            if self.rng.random() < 0.3:
                return 1, 1, 0, self.rng.getrandbits(32), ("babble", None)
            return 1, 0, 0, self.rng.getrandbits(32), ("babble", None)
        if self.paused:
            self.paused -= 1
            return 0, 0, 0, 0, None
        if not self.queue:
            self.burst = False
            return 0, 0, 0, 0, None
        if not self.burst and self.rng.random() >= self.send:
            return 0, 0, 0, 0, None
        kind, value, xing = self.queue.popleft()
        if kind == "header":
            self.untracked = False
            # Random upper bits, which the lane ignores
            data = (self.rng.getrandbits(24) << 8) | value
            return 1, 1, 0, data, ("header", xing)
        if kind == "error":
            return 1, self.rng.getrandbits(1), 1, self.rng.getrandbits(32), ("error", None)
        if kind == "bad_header":
            self.untracked = True
            self.tainted = True
            return 1, 1, 0, (self.rng.getrandbits(24) << 8) | value, ("bad_header", None)
        if self.untracked:
            # Hits after a bad header have no true crossing
            self.truth.pop(value, None)
        return 1, 0, 0, value, ("hit", xing)


IDLE = (0, 0, 0, 0, None)

# Step kinds a stepping link chooses from, with their weights
STEP_WEIGHTS = {"one": 45, "small": 20, "any": 15, "limit": 8, "burst": 12}

# Order errors a stepping link can inject: the header's successor is NOW + 1
# (next), a few after NOW (near), 256 after the current crossing or in the
# next orbit (repeat, the current crossing's own low bits), up to 300 after
# NOW (far), or none at all (outside: low bits at or above an ORBIT_LEN
# below 256). Each is weighted by how often it appears here.
ORDER_ERRORS = ("next", "next", "near", "repeat", "repeat", "far", "outside")


class StepLink:
    """A link whose successive headers step by chosen amounts instead of one
    a crossing: by one, by a few, up to the most that still beats the close
    horizon, or as a run of headers in consecutive cycles with no hit between
    them (empty crossings). Its next header goes out once NOW has reached the
    header's crossing plus the link's skew, so it is always in order, and
    hits of the current crossing fill the cycles before it.

    It can also send link_error words and headers whose successor lies after
    NOW (order errors), the latter only while its lane is locked on its own
    current crossing, so that each is an order error by the specification
    alone. After such a header it sends no hit until its next true header.

    At an ORBIT_LEN whose low byte is under 25 the specification leaves a
    skip across the orbit end undefined, so there every step that passes a
    bcid 0 is a single crossing."""

    def __init__(self, bench, index, skew=0, hits=1.0, send=0.7):
        self.bench = bench
        self.index = index
        self.rng = bench.rng
        self.truth = bench.truth
        # The bench reads these of every link
        self.delay = 0
        self.queue = collections.deque()
        self.sent = {}
        self.tainted = False
        self.skew = skew
        self.max_skew = skew
        self.hits = hits
        self.send = send
        self.weights = dict(STEP_WEIGHTS)
        # How steps meet page boundaries and the orbit start: "land" on
        # them, step "over" them, or None for either by chance
        self.boundary = None
        # Share of steps that go one to three crossings past the safe limit
        # and so meet the horizon (a late close or a normal close, by timing)
        self.race = 0.0
        # Chances, each time a header is due, of an order error first, and
        # of a link_error word
        self.error_rate = 0.0
        self.error_kinds = ORDER_ERRORS
        self.word_error_rate = 0.0
        self.paused = 0
        # A silence ends with a fresh start, as after an enable
        self.fresh_after_pause = False
        # Held: only the words the test puts in the queue go out
        self.hold = False
        self.cur = None
        self.prev = None
        # The crossing the link was in before a silence
        self.before_silence = None
        self.plan = []
        self.burst = collections.deque()
        self.hits_left = 0
        self.quiet = False
        self.tracked = False
        self.sequence = 0
        # What the link did, for the tests' own checks
        self.transitions = set()
        self.order_errors = 0
        self.order_error_kinds = collections.Counter()
        self.error_words = 0
        self.headers = 0
        self.back_to_back = 0
        self.last_word_cycle = None
        self.last_word_header = False

    # Crossings and bcids

    def crossing(self, xing, bcid):
        """The bench tells every link of each strobe. This link times its
        headers from NOW instead."""

    def orbit_len(self):
        return self.bench.machine.orbit_len

    def bcid_of(self, xing):
        """Bcid of a crossing, past or up to an orbit ahead of NOW."""
        history = self.bench.history
        if xing in history:
            return history[xing]
        now = self.bench.model.counter.now
        return (history[now] + ((xing - now) & XING_MASK)) % self.orbit_len()

    def short_wrap(self):
        """The orbit's low byte is under 25, where the specification leaves
        skips across the orbit end undefined."""
        return self.orbit_len() & 0xFF < 25

    def passes_wrap(self, start, end):
        """A bcid 0 lies in (start, end]."""
        xing = start
        while xing != end:
            xing = (xing + 1) & XING_MASK
            if self.bcid_of(xing) == 0:
                return True
        return False

    def allowed_step(self, start, end):
        return not (self.short_wrap() and ((end - start) & XING_MASK) > 1
                    and self.passes_wrap(start, end))

    def unique(self, xing, now):
        """No other crossing of the last 64 up to NOW has the header's low
        bits, so both extensions can only find `xing` itself."""
        low = self.bcid_of(xing) & 0xFF
        for back in range(64):
            other = (now - back) & XING_MASK
            if other != xing and other in self.bench.history and \
                    self.bench.history[other] & 0xFF == low:
                return False
        return True

    # Planning

    def _limit(self):
        """Longest step that always beats the horizon: the header goes out
        at NOW = next + skew and must find its lane's crossing at or above
        NOW + 1 - LATE_MARGIN in its check stage."""
        return max(1, self.bench.inp.late_margin - 1 - self.skew)

    def _plan(self):
        rng = self.rng
        if self.max_skew and rng.random() < 0.1:
            self.skew = min(self.max_skew, max(0, self.skew + rng.choice((-1, 1))))
        limit = self._limit()
        kind = rng.choices(list(self.weights), list(self.weights.values()))[0]
        if self.race and rng.random() < self.race:
            steps = [limit + rng.randint(1, 3)]
        elif kind == "one":
            steps = [1]
        elif kind == "small":
            steps = [rng.randint(1, min(4, limit))]
        elif kind == "any":
            steps = [rng.randint(1, limit)]
        elif kind == "limit":
            steps = [limit]
        else:
            total = rng.randint(min(2, limit), limit)
            steps = []
            while total > 0:
                steps.append(min(total, rng.choice((1, 1, 1, 2, 3))))
                total -= steps[-1]
        if len(steps) == 1 and steps[0] <= limit and (self.boundary or kind != "one"):
            # With a page boundary or the orbit start within reach, a link
            # set to land on it does, one set to step over it does, and
            # otherwise a third of the steps land on it and a third step
            # over it
            for step in range(1, limit + 1):
                if self.bcid_of((self.cur + step) & XING_MASK) % 256 == 0:
                    choice = {"land": 0, "over": 0.5}.get(self.boundary, rng.random())
                    if choice < 1 / 3:
                        steps = [step]
                    elif choice < 2 / 3 and step < limit:
                        steps = [rng.randint(step + 1, min(limit, step + 2))]
                    break
        plan, xing = [], self.cur
        for step in steps:
            nxt = (xing + step) & XING_MASK
            if not self.allowed_step(xing, nxt):
                break
            plan.append(nxt)
            xing = nxt
        self.plan = plan or [(self.cur + 1) & XING_MASK]

    # Words

    def silence(self, cycles):
        """Send nothing for a while, then start again from NOW less the
        skew, as a link does after it was down."""
        self.paused = cycles
        self.fresh_after_pause = True

    def _restart(self, silence=False):
        self.before_silence = self.cur if silence else None
        self.cur = self.prev = None
        self.plan = []
        self.burst.clear()
        self.quiet = False
        self.hits_left = 0

    def tick(self):
        """Returns (valid, header, error, data, record) for this cycle."""
        bench = self.bench
        word = self._tick(bench)
        cycle = bench.cycle
        if word[0]:
            if word[1] and not word[2] and self.last_word_header and \
                    self.last_word_cycle == cycle - 1:
                self.back_to_back += 1
            self.last_word_cycle = cycle
            self.last_word_header = bool(word[1] and not word[2])
        return word

    def _tick(self, bench):
        # Nothing while the lanes ignore words (the enable's own cycle too)
        if not bench.inp.run or bench.inp.datapath_rst or not bench.model.counter.loaded:
            self._restart()
            return IDLE
        now = bench.model.counter.now
        if self.queue:
            kind, value = self.queue.popleft()
            return self._forced(kind, value, now)
        if self.paused:
            self.paused -= 1
            if not self.paused and self.fresh_after_pause:
                self.fresh_after_pause = False
                self._restart(silence=True)
            return IDLE
        if self.hold:
            return IDLE
        if self.cur is None:
            # Its first header names no crossing before e: those before the
            # counter's last load have the bcids of another orbit
            start = (now - self.skew) & XING_MASK
            if precedes(start, bench.inp.enable_xing):
                if precedes(now, bench.inp.enable_xing):
                    return IDLE
                start = bench.inp.enable_xing
            before = self.before_silence
            if before is not None and not self.allowed_step(before, start) and not precedes(
                    before, (now - bench.inp.late_margin - 4) & XING_MASK):
                # The lane may still be locked on the crossing before the
                # silence: wait until h has passed it rather than skip
                # across the end of a short orbit
                return IDLE
            return self._header(start, now)
        if self.burst:
            return self._header(self.burst.popleft(), now)
        due = not precedes(now, (self.plan[-1] + self.skew) & XING_MASK)
        if due and self.rng.random() < self.send:
            if self.word_error_rate and self.rng.random() < self.word_error_rate:
                return self._error_word()
            if self.error_rate and self.rng.random() < self.error_rate:
                kind = self.rng.choice(self.error_kinds)
                if self.orbit_len() < 256 and "outside" in self.error_kinds and \
                        self.rng.random() < 0.3:
                    kind = "outside"
                word = self.order_error(kind, now)
                if word is not None:
                    return word
            self.burst.extend(self.plan[1:])
            return self._header(self.plan[0], now)
        if self.hits_left and not self.quiet and self.rng.random() < self.send:
            return self._hit()
        return IDLE

    def _forced(self, kind, value, now):
        if kind == "header":
            return self._header(value, now)
        if kind == "error":
            return self._error_word()
        if kind == "order_error":
            word = self.order_error(value, now)
            return word if word is not None else IDLE
        if kind == "order_error_after":
            # Right behind headers still on their way, which the test knows
            # to be in order and in time
            word = self.order_error(value, now, trust=True)
            return word if word is not None else IDLE
        if kind == "bad_header":
            # Any low bits: its crossing is unknown, so the link has no true
            # crossings from here on
            self.tainted = True
            self.quiet = True
            return 1, 1, 0, (self.rng.getrandbits(24) << 8) | value, ("bad_header", None)
        raise ValueError(kind)

    def _header(self, xing, now):
        self.prev, self.cur = self.cur, xing
        if self.prev is None:
            self.prev, self.before_silence = self.before_silence, None
        if self.prev is not None:
            self.transitions.add((self.prev, xing))
        self.tracked = self.unique(xing, now)
        self.quiet = False
        self.headers += 1
        self.hits_left = self._count()
        if not self.burst:
            self._plan()
        data = (self.rng.getrandbits(24) << 8) | (self.bcid_of(xing) & 0xFF)
        return 1, 1, 0, data, ("header", xing)

    def _hit(self):
        cur = self.cur
        data = (self.index << 28) | ((cur & 0xFFF) << 16) | (self.sequence & 0xFFFF)
        self.sequence += 1
        if self.tracked:
            self.truth[data] = cur
        else:
            self.truth.pop(data, None)
        self.sent.setdefault(cur, []).append(data)
        self.hits_left -= 1
        return 1, 0, 0, data, ("hit", cur)

    def _error_word(self):
        self.error_words += 1
        return 1, self.rng.getrandbits(1), 1, self.rng.getrandbits(32), ("error", None)

    def _count(self):
        if self.hits <= 0:
            return 0
        count, total = 0, self.rng.expovariate(1.0)
        while total < self.hits:
            count += 1
            total += self.rng.expovariate(1.0)
        return count

    # Order errors

    def lane_on_current(self):
        """The lane will hold the link's current crossing, locked, when a
        word sent now reaches its check stage: it holds it now, no header or
        error word is on the way to it, and h cannot pass the crossing
        before then."""
        bench = self.bench
        lane = bench.model.lanes[self.index]
        if self.cur is None or not lane.locked or lane.open != self.cur:
            return False
        if any(word.resync or word.valid and (word.header or word.error)
               for word in (lane.check, lane.sample)):
            return False
        if (bench.pending_resync >> self.index) & 1:
            return False
        now = bench.model.counter.now
        return not precedes(self.cur, (now + 2 - bench.inp.late_margin) & XING_MASK)

    def order_error(self, kind, now, trust=False):
        """A header whose successor from the link's current crossing lies
        after NOW, or None when the lane may not be on that crossing or the
        kind does not apply here."""
        if not trust and not self.lane_on_current():
            return None
        rng = self.rng
        orbit_len = self.orbit_len()
        if kind == "next":
            low = self.bcid_of((now + 1) & XING_MASK) & 0xFF
        elif kind == "near":
            low = self.bcid_of((now + rng.randint(2, 6)) & XING_MASK) & 0xFF
        elif kind == "repeat":
            low = self.bcid_of(self.cur) & 0xFF
        elif kind == "far":
            low = self.bcid_of((now + rng.randint(7, 300)) & XING_MASK) & 0xFF
        elif kind == "outside":
            if orbit_len >= 256:
                return None
            low = rng.randint(orbit_len, 255)
        else:
            raise ValueError(kind)
        found = successor(self.cur, self.bcid_of(self.cur), orbit_len, low)
        if found is not None:
            if not precedes(now, found[0]) or not self.allowed_step(self.cur, found[0]):
                return None
        self.order_errors += 1
        self.order_error_kinds[kind] += 1
        self.quiet = True
        return 1, 1, 0, (rng.getrandbits(24) << 8) | low, ("order_error", kind)


class LaneRecord:
    """What one lane sent, with the checks that need no model."""

    def __init__(self, enable_xing):
        self.open = enable_xing
        self.enable_xing = enable_xing
        self.closes = []
        self.masked_flags = []
        self.hits = []

    def add(self, cycle, entry, problems, lane):
        kind, xing, data = entry
        if kind == LANE_CLOSE:
            if precedes(xing, self.open):
                problems.append(f"cycle {cycle} lane {lane}: close {xing} behind open {self.open}")
            dropped, flags, run_flagged = split_close_info(data)
            self.closes.append((cycle, self.open, xing, dropped, flags, run_flagged))
            self.masked_flags.append(close_masked(data))
            self.open = (xing + 1) & XING_MASK
        else:
            if xing != self.open:
                problems.append(f"cycle {cycle} lane {lane}: hit of {xing} while {self.open} open")
            self.hits.append((cycle, xing, data))


class Bench:
    def __init__(self, dut, seed, num_links=None):
        self.dut = dut
        self.num_links = num_links or len(dut.link_valid)
        self.rng = random.Random(seed)
        self.model = IngressModel(self.num_links)
        self.inp = Inputs(data=[0] * self.num_links,
                          mask_entries=[[(0, 0)] * MASK_ENTRIES for _ in range(self.num_links)])
        self.cycle = 0
        self.compared = 0
        self.problems = []
        self.truth = {}
        self.history = {}
        self.machine = None
        self.links = []
        self.records = None
        self.event_counts = {name: [0] * self.num_links for name in EVENTS}
        self.masked_counts = [0] * self.num_links
        self.tap_counts = [0] * self.num_links
        self.held_tap_counts = [0] * self.num_links
        # Cycle and kind ("masked" or "tap") of each mask outcome, per lane
        self.outcomes = [[] for _ in range(self.num_links)]
        self.orbit_errors = 0
        self.stream = []
        self.word_log = [[] for _ in range(self.num_links)]
        self.traffic = True
        self.pending_resync = 0
        self.pending_orbit_written = False
        self.comparing = False
        self.applied_datapath_rst = 1

    # Setup

    async def start(self, orbit_len=3564, late_margin=16, police_rate=256, police_burst=64):
        self.inp.orbit_len = orbit_len
        self.inp.late_margin = late_margin
        self.inp.police_rate = police_rate
        self.inp.police_burst = police_burst
        self.dut.xing_sealed.value = 0
        self.dut.xing_collect.value = 0
        self._apply()
        clock = Clock(self.dut.clk, 2, unit="ns")
        clock.start(start_high=False)
        await FallingEdge(self.dut.clk)
        self.inp.rst = 1
        self.inp.datapath_rst = 1
        for _ in range(3):
            await self.step()
        self.inp.rst = 0
        self.comparing = True

    def add_machine(self, phase=None, period=(8, 12), orbit_len=None):
        orbit_len = orbit_len or self.inp.orbit_len
        phase = self.rng.randrange(orbit_len) if phase is None else phase
        self.machine = Machine(self.rng, orbit_len, phase, period)

    def add_step_links(self, skews=None, hits=1.0, send=0.7):
        skews = skews or [self.rng.randint(0, 4) for _ in range(self.num_links)]
        self.links = [StepLink(self, index, skews[index], hits, send)
                      for index in range(self.num_links)]

    def add_links(self, delays=None, hits=3.0, send=0.6):
        delays = delays or [self.rng.randint(0, 8) for _ in range(self.num_links)]
        self.links = [Link(index, self.rng, self.truth, delays[index], hits, send)
                      for index in range(self.num_links)]

    # Control, as the register block would drive it

    async def enable(self):
        self.inp.run = 1
        self.inp.enable_xing = (self.model.counter.now + 1) & XING_MASK
        await self.step()
        self.inp.datapath_rst = 0
        self.records = [LaneRecord(self.inp.enable_xing) for _ in range(self.num_links)]

    async def disable(self, crossings=None):
        """Stop, run until every lane has closed up to the horizon, go idle."""
        self.inp.run = 0
        crossings = crossings if crossings is not None else self.inp.late_margin + 4
        await self.run_crossings(crossings)
        running = self.machine.running
        self.machine.running = False
        await self.run(8)
        self.check_closed_up_to_horizon()
        self.check_integrity()
        self.machine.running = running
        self.inp.datapath_rst = 1
        await self.step()

    async def reset(self, cycles=2):
        """Full reset in mid-traffic. Crossing numbers start again from zero,
        so the per-crossing records start again too."""
        self.inp.rst = 1
        self.inp.run = 0
        self.inp.datapath_rst = 1
        await self.run(cycles)
        self.inp.rst = 0
        self.history.clear()
        self.truth.clear()
        for link in self.links:
            link.queue.clear()
            link.sent.clear()

    def resync(self, lane):
        self.pending_resync |= 1 << lane

    def write_orbit_len(self, orbit_len):
        self.inp.orbit_len = orbit_len
        self.pending_orbit_written = True

    def set_mask_entry(self, lane, index, pixel=None):
        """Show a table change to the lanes from the next cycle on. None frees
        the entry."""
        self.inp.mask_entries[lane][index] = (0, 0) if pixel is None else (1, pixel)

    def set_mask_on(self, lanes):
        self.inp.mask_on = lanes

    # Running

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_crossings(self, crossings, limit=100000):
        target = (self.model.counter.now + crossings) & XING_MASK
        for _ in range(limit):
            if not precedes(self.model.counter.now, target):
                return
            await self.step()
        raise AssertionError("crossings did not advance")

    async def run_to_bcid(self, bcid, limit=100000):
        """Run until the current crossing has this machine bcid."""
        for _ in range(limit):
            if self.history.get(self.model.counter.now) == bcid:
                return self.model.counter.now
            await self.step()
        raise AssertionError(f"bcid {bcid} never came")

    async def step(self):
        """Compare this cycle's outputs, then choose and apply the inputs that
        the next rising edge samples."""
        if self.comparing:
            self._compare()
        self._stimulus()
        self._apply()
        self.model.clock(self.inp)
        self.cycle += 1
        if self.comparing and self.inp.datapath_rst:
            # No entry leaves a lane in reset, not even in the half cycle
            # before the edge that resets its registers
            await Timer(1, unit="ps")
            if self._read(self.dut.lane_valid, "lane_valid"):
                self.problems.append(f"cycle {self.cycle}: lane entry while in reset")
        await FallingEdge(self.dut.clk)
        if self.problems:
            raise AssertionError("\n".join(self.problems[:20]))

    def _stimulus(self):
        inp = self.inp
        inp.strobe = inp.bc0 = 0
        xing = None
        if self.machine is not None:
            strobe, bc0, bcid = self.machine.tick()
            inp.strobe, inp.bc0 = strobe, bc0
            if strobe:
                # The crossing this strobe starts gets the next linear count
                xing = (self.model.counter.now + 1) & XING_MASK
                self.history[xing] = bcid
        valid = header = error = 0
        for index in range(self.num_links):
            inp.data[index] = self.rng.getrandbits(32)
            if index < len(self.links):
                link_valid, link_header, link_error, data, record = self.links[index].tick()
                valid |= link_valid << index
                header |= link_header << index
                error |= link_error << index
                if link_valid:
                    inp.data[index] = data
                    self.word_log[index].append((self.cycle, record, inp.run))
        inp.valid, inp.header, inp.error = valid, header, error
        # A link learns of a crossing from its strobe, so the words of the
        # crossing go out from the cycle after it at the earliest
        if xing is not None:
            for link in self.links:
                sent = (xing - link.delay) & XING_MASK
                if sent in self.history and self.traffic:
                    link.crossing(sent, self.history[sent])
        inp.resync = self.pending_resync
        self.pending_resync = 0
        inp.orbit_len_written = int(self.pending_orbit_written)
        self.pending_orbit_written = False

    def _apply(self):
        dut, inp = self.dut, self.inp
        self.applied_datapath_rst = inp.datapath_rst
        dut.rst.value = inp.rst
        dut.datapath_rst.value = inp.datapath_rst
        dut.xing_strobe.value = inp.strobe
        dut.xing_bc0.value = inp.bc0
        dut.link_valid.value = inp.valid
        dut.link_header.value = inp.header
        dut.link_error.value = inp.error
        packed = 0
        for index in reversed(range(self.num_links)):
            packed = (packed << 32) | inp.data[index]
        dut.link_data.value = packed
        dut.cfg_run.value = inp.run
        dut.cfg_active.value = int(not inp.datapath_rst)
        dut.cfg_enable_xing.value = inp.enable_xing
        dut.cfg_orbit_len.value = inp.orbit_len
        dut.cfg_orbit_len_written.value = inp.orbit_len_written
        dut.cfg_late_margin.value = inp.late_margin
        dut.cfg_police_rate.value = inp.police_rate
        dut.cfg_police_burst.value = inp.police_burst
        dut.cfg_resync.value = inp.resync
        dut.mask_on.value = inp.mask_on
        packed = 0
        for lane in reversed(range(self.num_links)):
            for index in reversed(range(MASK_ENTRIES)):
                valid, pixel = inp.mask_entries[lane][index]
                packed = (packed << MASK_ENTRY_BITS) | (valid << (MASK_ENTRY_BITS - 1)) | pixel
        dut.mask_entry.value = packed

    # Checking

    def _read(self, handle, name):
        text = str(handle.value)
        if text.strip("01"):
            self.problems.append(f"cycle {self.cycle}: {name} is {text}")
            return None
        return int(text, 2)

    def _compare(self):
        dut = self.dut
        expect = self.model.outputs(self.applied_datapath_rst)
        self.compared += 1
        scalars = {
            "now": dut.xing_now, "strobe": dut.xing_strobe_out, "loaded": dut.xing_loaded,
            "bcid": dut.xing_bcid, "orbit": dut.xing_orbit, "orbit_error": dut.stat_orbit_error,
            "horizon": dut.xing_horizon, "locked": dut.stat_locked, "lane_valid": dut.lane_valid,
        }
        for name, handle in scalars.items():
            got = self._read(handle, name)
            if got is not None and got != expect[name]:
                self.problems.append(f"cycle {self.cycle}: {name} is {got:#x}, model {expect[name]:#x}")
        handles = {"late_hit": dut.stat_late_hit, "police_drop": dut.stat_police_drop,
                   "unlocked_drop": dut.stat_unlocked_drop, "link_error": dut.stat_link_error}
        for name, handle in handles.items():
            got = self._read(handle, name)
            if got is not None and got != expect["events"][name]:
                self.problems.append(f"cycle {self.cycle}: {name} is {got:#x}, model "
                                     f"{expect['events'][name]:#x}")
            if got:
                for lane in range(self.num_links):
                    self.event_counts[name][lane] += (got >> lane) & 1
        self.orbit_errors += expect["orbit_error"]
        self._compare_mask(expect)
        if not expect["entries"]:
            return
        bits = str(dut.lane_entry.value)
        total = len(bits)
        for lane, model_entry in expect["entries"].items():
            field = bits[total - (lane + 1) * ENTRY_BITS:total - lane * ENTRY_BITS]
            if field.strip("01"):
                self.problems.append(f"cycle {self.cycle}: lane {lane} entry is {field}")
                continue
            value = int(field, 2)
            got = (value >> 64, (value >> 32) & XING_MASK, value & XING_MASK)
            want = (model_entry.kind, model_entry.xing, model_entry.data)
            if got != want:
                self.problems.append(f"cycle {self.cycle}: lane {lane} entry {got}, model {want}")
                continue
            self.stream.append((self.cycle, lane, got))
            if self.records is not None:
                self.records[lane].add(self.cycle, got, self.problems, lane)
                if got[0] == LANE_HIT and got[2] in self.truth and got[2] >> 28 == lane & 0xF:
                    if self.truth[got[2]] != got[1]:
                        self.problems.append(f"cycle {self.cycle}: lane {lane} hit {got[2]:#x} "
                                             f"tagged {got[1]}, sent for {self.truth[got[2]]}")

    def _compare_mask(self, expect):
        """Mask outcome and tap of every lane, and NOW with them."""
        dut = self.dut
        for name, handle in (("masked", dut.masked), ("tap_valid", dut.tap_valid)):
            got = self._read(handle, name)
            if got is not None and got != expect[name]:
                self.problems.append(f"cycle {self.cycle}: {name} is {got:#x}, model "
                                     f"{expect[name]:#x}")
        entries = self._read(dut.masked_entry, "masked_entry")
        taps = self._read(dut.tap_data, "tap_data")
        held = self._read(dut.tap_held, "tap_held") if expect["tap_valid"] else 0
        for lane in range(self.num_links):
            want = expect["masked_entry"].get(lane, 0)
            if entries is not None and (entries >> (MASK_ENTRIES * lane)) & 0xFFFF != want:
                self.problems.append(f"cycle {self.cycle}: lane {lane} masked_entry is "
                                     f"{(entries >> (MASK_ENTRIES * lane)) & 0xFFFF:#x}, model "
                                     f"{want:#x}")
            if lane in expect["masked_entry"]:
                self.masked_counts[lane] += 1
                self.outcomes[lane].append((self.cycle, "masked"))
            if lane in expect["tap_data"]:
                self.tap_counts[lane] += 1
                self.outcomes[lane].append((self.cycle, "tap"))
                got = None if taps is None else (taps >> (32 * lane)) & XING_MASK
                if got != expect["tap_data"][lane]:
                    self.problems.append(f"cycle {self.cycle}: lane {lane} tap_data {got}, model "
                                         f"{expect['tap_data'][lane]:#x}")
                want_held = expect["tap_held"][lane]
                got = None if held is None else (held >> lane) & 1
                if got != want_held:
                    self.problems.append(f"cycle {self.cycle}: lane {lane} tap_held {got}, model "
                                         f"{want_held}")
                self.held_tap_counts[lane] += want_held
        if expect["masked"] or expect["tap_valid"]:
            got = self._read(dut.mask_now, "mask_now")
            if got is not None and got != expect["mask_now"]:
                self.problems.append(f"cycle {self.cycle}: mask_now is {got}, model "
                                     f"{expect['mask_now']}")

    def check_closed_up_to_horizon(self):
        horizon = self.model.horizon.horizon
        for lane, record in enumerate(self.records):
            if record.open != horizon:
                self.problems.append(f"lane {lane}: closed up to {record.open}, horizon {horizon}")
        if self.problems:
            raise AssertionError("\n".join(self.problems[:20]))

    def check_integrity(self):
        """A crossing closed without flags holds exactly what its link sent,
        and one flagged truncated alone holds a prefix, the close counting
        the rest. Links that sent bad headers have no true crossings."""
        for lane, record in enumerate(self.records):
            if lane >= len(self.links) or self.links[lane].tainted:
                continue
            stored = collections.defaultdict(list)
            for _, xing, data in record.hits:
                stored[xing].append(data)
            masked = collections.defaultdict(list)
            for xing, data in self.model.lanes[lane].masked_words:
                masked[xing].append(data)
            for (_, start, last, dropped, flags, run_flagged), masked_flag in zip(
                    record.closes, record.masked_flags):
                if masked_flag != bool(masked.get(start)):
                    self.problems.append(f"lane {lane} crossing {start}: masked flag "
                                         f"{masked_flag}, {len(masked.get(start, []))} hits masked")
                xing = start
                while True:
                    first = xing == start
                    xing_flags = flags if first or run_flagged else 0
                    xing_dropped = dropped if first else 0
                    # A list holds the hits that its link's mask left
                    sent = list(self.links[lane].sent.get(xing, []))
                    for data in masked.get(xing, []):
                        if data in sent:
                            sent.remove(data)
                        else:
                            self.problems.append(f"lane {lane} crossing {xing}: masked hit "
                                                 f"{data:#x} was not sent for it")
                    kept = stored.get(xing, [])
                    if xing_flags == 0 and (kept != sent or xing_dropped):
                        self.problems.append(
                            f"lane {lane} crossing {xing}: closed clean with {len(kept)} of "
                            f"{len(sent)} hits, dropped {xing_dropped}")
                    if xing_flags == TRUNCATED and (kept != sent[:len(kept)]
                                                    or len(kept) + xing_dropped != len(sent)):
                        self.problems.append(
                            f"lane {lane} crossing {xing}: truncated with {len(kept)} of "
                            f"{len(sent)} hits, dropped {xing_dropped}")
                    if xing == last:
                        break
                    xing = (xing + 1) & XING_MASK
        if self.problems:
            raise AssertionError("\n".join(self.problems[:20]))

    # Queries for directed checks

    def closes(self, lane):
        return self.records[lane].closes

    def stored(self, lane, xing):
        return [data for _, hit_xing, data in self.records[lane].hits if hit_xing == xing]

    def sent_hits(self, lane, xing):
        return self.links[lane].sent.get(xing, [])
