"""Directory, collector and trigger unit together, checked against a Python model."""
import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

MASK32 = (1 << 32) - 1
SEAL_SPAN = 32
ENTRY_W = 59
CELL_W = 11
COUNT_W = 12
LINK_W = 4
CMD_ACCEPT = 1
CMD_ROI_ACCEPT = 2
MASK64 = (1 << 64) - 1
NUM_CLASSES = 2

# Cycles the sealed frontier may take to follow the last close
SEAL_SETTLE = 60

# Cycles the test goes on after its first error, for context, before it stops
ERROR_TAIL = 1000

# Drain bounds
DRAIN_CYCLES = 2000
DRAIN_TRIGGER_CYCLES = 500


# Width of a crossing in this build, from the time base port
XING_W = 32


def set_crossing_width(width):
    global XING_W
    XING_W = width


def wrap(value):
    return value & ((1 << XING_W) - 1)


def sdiff(a, b):
    """a - b as a signed crossing distance."""
    d = wrap(a - b)
    return d - (1 << XING_W) if d >= 1 << (XING_W - 1) else d


def bus(signal):
    """A bus whose idle lanes may be unknown, read with those bits as zero."""
    text = str(signal.value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2)


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class Config:
    """Build parameters from the top, register values from plusargs."""

    def __init__(self, dut):
        args = cocotb.plusargs
        self.xing_w = len(dut.xing_now)
        set_crossing_width(self.xing_w)
        # The collector's lag stops at lag_max, and an accept at a lag of
        # lag_far or more is expired
        self.lag_max = (1 << self.xing_w) - 1
        self.lag_far = (1 << (self.xing_w - 1)) - 16
        self.rec_w = 108 + self.xing_w
        self.banks = int(dut.NUM_BANKS.value)
        self.ring = int(dut.RING_DEPTH.value)
        self.max_trig = int(dut.MAX_TRIG.value)
        self.orbit_len = int(args.get("orbit_len", 500))
        self.latency = int(args.get("latency", 400))
        self.window = int(args.get("window", 3))
        self.offset = int(args.get("offset", 1))
        self.margin = int(args.get("margin", 16))
        self.period = int(args.get("period", 6))
        self.enable = wrap(int(args.get("enable", "0xFFFFFFC0"), 0))
        self.retention = self.latency + self.window + self.margin
        self.ring_bits = self.ring.bit_length() - 1
        self.stall_limit = self.orbit_len - self.latency


class Entry:
    def __init__(self, head, tail, count, dropped, flags, tag, masked=None):
        self.head = head
        self.tail = tail
        self.count = count
        self.dropped = dropped
        self.flags = flags
        self.tag = tag
        # Unless given, the masked flag is a bit of the random head, so that
        # the flag varies without a draw of its own
        self.masked = (head >> 5) & 1 if masked is None else masked

    def pack(self):
        return (self.head | self.tail << 11 | self.count << 22 | self.dropped << 34
                | self.flags << 46 | self.masked << 50 | self.tag << 51)


class Trigger:
    def __init__(self, ident, cls, bcid):
        self.ident = ident
        self.cls = cls
        self.bcid = bcid
        self.want_expired = None
        self.hold_read_done = False
        self.hold_frag_done = False
        self.word_cycle = None
        self.accept_cycle = None
        self.accept_expired = False
        self.stall = None
        self.port_stall = None
        self.stale = False
        self.error = False
        self.roi = False
        self.links = None
        self.mask_error = False
        self.cmd_error = False
        self.loaded = False
        self.first = None
        self.last = None
        self.orbit = None
        self.collect_after_accept = None
        # NOW at the accept and the lag it was taken at, counted without wrap
        self.now_linear = None
        self.lag = None
        self.far = False
        self.behind_ring_wait = False
        self.slot = None
        self.expired = None
        self.hand_cycle = None
        self.reads_left = 0
        self.read_done_sent = False
        self.read_done_cycle = None
        self.unpin_cycle = None
        self.frag_due = None
        self.frag_cycle = None
        self.done = False
        # Fixed matcher delays in cycles, random when None
        self.read_done_delay = None
        self.frag_delay = None

    def window_slots(self, cfg):
        return [wrap(self.first + i) % cfg.ring for i in range(cfg.window)]

    def __repr__(self):
        return f"trigger {self.ident:#x} class {self.cls} bcid {self.bcid}"


class Command:
    """One beat. A beat with a gap waits that many cycles after the previous beat's transfer."""

    def __init__(self, tdata, trigger=None, at_cycle=None, gap=0):
        self.tdata = tdata
        self.trigger = trigger
        self.at_cycle = at_cycle
        self.gap = gap
        self.taken_cycle = None
        # Age of a region-of-interest command word while it waits for its mask beat
        self.hold_stall = 0
        self.hold_stale = False


class Bench:
    def __init__(self, dut, cfg, rng):
        self.dut = dut
        self.cfg = cfg
        self.rng = rng
        self.log = dut._log
        self.cycle = 0
        self.errors = []
        self.first_error = 0
        self.rst = True
        self.block_rst = True
        self.run_on = True

        # Time base. NOW and g are also counted without wrap, for the lag, which
        # stops for good once it has reached lag_max.
        self.now = wrap(cfg.enable - 1)
        self.now_linear = cfg.enable - 1
        self.prev_now_linear = self.now_linear
        self.collect_linear = cfg.enable
        self.lag_saturated = False
        self.bcid = 0
        self.orbit = 0
        self.loaded = False
        self.anchor = None
        self.bc0_pending = False
        self.next_strobe = 0
        self.strobe = False
        self.strobe_cycle = {}
        self.strobes_on = True

        # Bank closes and the directory contents
        self.closes_on = True
        self.close_prob = [0.35] * cfg.banks
        self.next_open = [cfg.enable] * cfg.banks
        self.closed_ahead = [set() for _ in range(cfg.banks)]
        self.entries = {}
        self.driven_closes = []
        self.model_sealed_last = cfg.enable
        self.model_sealed_since = 0

        # DUT frontiers, as sampled
        self.sealed = cfg.enable
        self.collect = cfg.enable
        self.collect_history = {}
        self.prev_now = self.now
        self.prev_sealed = cfg.enable

        # Commands
        self.cmd_queue = collections.deque()
        self.cmd_current = None
        self.last_take = 0
        # Command word of a region-of-interest accept waiting for its mask beat
        self.roi_word = None
        self.take_events = (0, 0, 0)
        self.prev_take_events = (0, 0, 0)
        # The stall count that a transfer in this cycle takes, and whether cmd_tready was low in the cycle before,
        # out of the block reset
        self.stall = 0
        self.shut_before = False
        # Strobe, cmd_tready and block reset of each cycle, as driven and sampled, while a scenario asks for them
        self.port_log = None
        self.in_flight = 0
        self.next_ident = 0x5000
        self.triggers = []
        self.after_accept = []
        self.waiting = [collections.deque() for _ in range(NUM_CLASSES)]
        self.handed = [collections.deque() for _ in range(NUM_CLASSES)]
        self.live_slots = {}
        self.frag_pulses = []
        self.trig_ready_prob = 0.7

        # Matcher stand-in
        self.read_queue = collections.deque()
        self.rsp_expect = collections.deque()
        self.read_done_queue = collections.deque()
        self.read_done_pulse = None
        self.read_driven = False
        self.unpin_expect = collections.deque()

        # Collector side
        self.splice_ready_prob = 0.6
        self.splice_ready = 0
        self.splice_expect = [collections.deque() for _ in range(cfg.banks)]
        self.release_expect = [collections.deque() for _ in range(cfg.banks)]
        self.freed = []
        self.commit_delay = collections.deque(maxlen=6)
        self.latencies = []
        self.pinned_until = {}
        self.sealed_history = {}
        self.backlog_gaps = []
        self.last_commit = None
        self.admission = None

        # Pins
        self.pins = collections.Counter()
        self.prev_pins = collections.Counter()
        self.prev_inc = None
        self.inc_run = []
        self.inc_runs = []
        self.dec_run = []
        self.held_seen = 0
        self.pins_recent = 0

        # Events and busy
        self.counts = collections.Counter()
        self.used_cells = 0
        self.buf_busy_level = 1500
        self.trig_busy_level = max(cfg.max_trig - 1, 0)
        self.prev_busy_inputs = None

    # Checks
    def error(self, message):
        text = f"cycle {self.cycle}: {message}"
        if not self.errors:
            self.first_error = self.cycle
        self.errors.append(text)
        self.log.error(text)

    # Helpers for scenarios
    def bcid_of(self, crossing):
        """Bcid of a crossing near NOW, counted back from NOW's own."""
        return (self.bcid - sdiff(self.now, crossing)) % self.cfg.orbit_len

    def model_sealed(self):
        return min(self.next_open, key=lambda c: sdiff(c, self.collect))

    def new_trigger(self, bcid, cls):
        trigger = Trigger(self.next_ident, cls, bcid)
        self.next_ident += 1
        return trigger

    def queue_accept(self, bcid, cls=0, at_cycle=None, want_expired=None):
        trigger = self.new_trigger(bcid, cls)
        trigger.want_expired = want_expired
        tdata = CMD_ACCEPT << 60 | cls << 59 | (bcid & 0xFFF) << 32 | trigger.ident
        # Bits the unit ignores
        tdata |= self.rng.getrandbits(15) << 44
        self.cmd_queue.append(Command(tdata, trigger, at_cycle))
        return trigger

    def queue_unknown(self, opcode):
        assert opcode not in (CMD_ACCEPT, CMD_ROI_ACCEPT)
        tdata = opcode << 60 | self.rng.getrandbits(60)
        self.cmd_queue.append(Command(tdata))

    def queue_roi_accept(self, bcid, mask, cls=0, gap=0, at_cycle=None, want_expired=None):
        """Command word and mask beat, the mask beat gap cycles after the word's transfer."""
        trigger = self.new_trigger(bcid, cls)
        trigger.want_expired = want_expired
        tdata = CMD_ROI_ACCEPT << 60 | cls << 59 | (bcid & 0xFFF) << 32 | trigger.ident
        tdata |= self.rng.getrandbits(15) << 44
        self.cmd_queue.append(Command(tdata, trigger, at_cycle))
        self.cmd_queue.append(Command(mask & MASK64, gap=gap))
        return trigger

    def trigger_from(self, tdata):
        return Trigger(tdata & MASK32, tdata >> 59 & 1, tdata >> 32 & 0xFFF)

    def cycle_of_now(self, crossing):
        """Cycle in which the time base will show this crossing."""
        ahead = sdiff(crossing, self.now)
        assert ahead >= 1
        return self.next_strobe + (ahead - 1) * self.cfg.period

    def linear(self, crossing):
        """A crossing near g, counted without wrap."""
        return self.collect_linear + sdiff(crossing, self.collect)

    def advance_now(self):
        self.now = wrap(self.now + 1)
        self.now_linear += 1

    def note_lag(self):
        """The collector's lag in this cycle is NOW a cycle back less g."""
        if self.prev_now_linear - self.collect_linear >= self.cfg.lag_max:
            self.lag_saturated = True

    async def tick(self):
        if self.errors and self.cycle - self.first_error > ERROR_TAIL:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")
        await FallingEdge(self.dut.clk)
        self.drive()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await self.tick()
        self.error(f"timed out waiting for {what}")
        return False

    async def run_crossings(self, crossings):
        end = wrap(self.now + crossings)
        while sdiff(end, self.now) > 0:
            await self.tick()

    async def wait_commands(self, limit=20000):
        return await self.wait_until(
            lambda: not self.cmd_queue and self.cmd_current is None, limit, "command queue")

    # Inputs
    def drive(self):
        dut = self.dut
        cfg = self.cfg
        rng = self.rng

        self.strobe = False
        if self.strobes_on and not self.block_rst and self.cycle >= self.next_strobe:
            self.next_strobe = self.cycle + cfg.period
            self.strobe = True
            self.advance_now()
            self.strobe_cycle[self.now] = self.cycle
            if self.bc0_pending:
                self.bc0_pending = False
                self.loaded = True
                self.bcid = 0
                self.orbit = 0
                self.anchor = self.now
            elif self.loaded:
                self.bcid += 1
                if self.bcid == cfg.orbit_len:
                    self.bcid = 0
                    self.orbit += 1
        dut.xing_strobe.value = int(self.strobe)
        dut.xing_now.value = self.now
        dut.xing_bcid.value = self.bcid
        dut.xing_orbit.value = self.orbit & MASK32
        dut.xing_loaded.value = int(self.loaded)
        dut.cfg_run.value = int(self.run_on)
        dut.rst.value = int(self.rst)
        dut.block_rst.value = int(self.block_rst)

        # Closes, in any order within a bank's seal span
        valid = 0
        xings = 0
        entries = 0
        self.driven_closes = []
        if self.closes_on and not self.rst:
            for bank in range(cfg.banks):
                if rng.random() >= self.close_prob[bank]:
                    continue
                candidates = []
                for step in range(8):
                    crossing = wrap(self.next_open[bank] + step)
                    if self.linear(crossing) >= self.now_linear:
                        break
                    if sdiff(crossing, self.collect) >= cfg.ring:
                        break
                    if sdiff(crossing, self.sealed) >= SEAL_SPAN:
                        break
                    if crossing not in self.closed_ahead[bank]:
                        candidates.append(crossing)
                if not candidates:
                    continue
                crossing = rng.choice(candidates)
                count = 0 if rng.random() < 0.35 else rng.randint(1, 60)
                entry = Entry(rng.getrandbits(CELL_W), rng.getrandbits(CELL_W), count,
                              rng.choice([0, 0, 0, rng.getrandbits(12)]),
                              rng.choice([0, 0, 0, rng.getrandbits(4)]),
                              ((crossing & 0xFFFF) >> cfg.ring_bits) & 0xFF)
                self.entries[(bank, crossing)] = entry
                self.driven_closes.append((bank, crossing))
                valid |= 1 << bank
                xings |= (crossing & 0xFFFF) << (16 * bank)
                entries |= entry.pack() << (ENTRY_W * bank)
        dut.dir_wr_valid.value = valid
        dut.dir_wr_xing.value = xings
        dut.dir_wr_entry.value = entries

        # Command stream
        if self.cmd_current is None and self.cmd_queue:
            head = self.cmd_queue[0]
            due = head.at_cycle is None or head.at_cycle <= self.cycle
            if due and head.gap and self.cycle <= self.last_take + head.gap:
                due = False
            if due:
                if head.at_cycle is not None and head.at_cycle != self.cycle:
                    self.error(f"command meant for cycle {head.at_cycle} presented late")
                self.cmd_current = self.cmd_queue.popleft()
        if self.cmd_current is not None:
            dut.cmd_tvalid.value = 1
            dut.cmd_tdata.value = self.cmd_current.tdata
        else:
            dut.cmd_tvalid.value = 0
            dut.cmd_tdata.value = rng.getrandbits(64)

        ready = 0
        for cls in range(NUM_CLASSES):
            if rng.random() < self.trig_ready_prob:
                ready |= 1 << cls
        dut.trig_ready.value = ready
        self.trig_ready = ready

        # Directory reads of the matcher stand-in
        self.read_driven = bool(self.read_queue) and not self.rst
        if self.read_driven:
            dut.match_req_valid.value = 1
            dut.match_req_xing.value = self.read_queue[0][1]
        else:
            dut.match_req_valid.value = 0
            dut.match_req_xing.value = rng.getrandbits(cfg.xing_w)

        self.read_done_pulse = None
        if self.read_done_queue and self.read_done_queue[0][0] <= self.cycle:
            self.read_done_pulse = self.read_done_queue.popleft()[1]
        if self.read_done_pulse is not None:
            dut.read_done.value = 1
            dut.read_done_slot.value = self.read_done_pulse.slot
        else:
            dut.read_done.value = 0
            dut.read_done_slot.value = rng.getrandbits(4)

        self.frag_pulses = []
        frag = 0
        for cls in range(NUM_CLASSES):
            if not self.handed[cls]:
                continue
            head = self.handed[cls][0]
            if head.hold_frag_done or head.frag_due is None or head.frag_due > self.cycle:
                continue
            self.handed[cls].popleft()
            head.done = True
            self.frag_pulses.append(head)
            frag |= 1 << cls
        dut.frag_done.value = frag

        self.splice_ready = 0
        for bank in range(cfg.banks):
            if rng.random() < self.splice_ready_prob:
                self.splice_ready |= 1 << bank
        dut.splice_ready.value = self.splice_ready

        if self.cycle % 50 == 0:
            self.used_cells = rng.randint(0, 2 * self.buf_busy_level)
        dut.used_cells.value = self.used_cells
        dut.cfg_trig_busy_level.value = self.trig_busy_level
        dut.cfg_buf_busy_level.value = self.buf_busy_level

    # Outputs
    def sample(self):
        dut = self.dut
        cfg = self.cfg

        self.count_stall()
        if self.port_log is not None:
            self.port_log[self.cycle] = (self.strobe, int(dut.cmd_tready.value), self.block_rst)
        if self.rst or self.block_rst:
            if str(dut.cmd_tready.value) != "0":
                self.error("cmd_tready not low in reset")
            if self.cycle > 2 and self.rst:
                if (int(dut.xing_sealed.value) != cfg.enable
                        or int(dut.xing_collect.value) != cfg.enable):
                    self.error("frontiers do not reset to the enable crossing")
            self.prev_busy_inputs = None
            self.prev_take_events = (0, 0, 0)
            # The data-path reset takes g back to e and starts the lag again
            if self.rst:
                self.collect_linear = self.now_linear - sdiff(self.now, cfg.enable)
                self.lag_saturated = False
            self.prev_now_linear = self.now_linear
            self.check_cmd_held()
            # Only the block reset clears the stall count and a waiting command word
            if self.block_rst:
                self.roi_word = None
                self.shut_before = False
            else:
                self.shut_before = True
                self.age_roi_word()
            return

        sealed = int(dut.xing_sealed.value)
        collect = int(dut.xing_collect.value)
        tready = int(dut.cmd_tready.value)

        self.check_sealed(sealed)
        if collect != self.collect:
            self.on_commit(collect)
        self.note_lag()
        if self.admission is not None:
            self.check_admission(collect)
        if int(dut.pin_admit_valid.value):
            self.admission = (int(dut.pin_admit_first.value), int(dut.pin_admit_expired.value),
                              collect, self.now_linear)
        self.collect_history[self.cycle] = collect
        self.sealed_history[self.cycle] = sealed
        for trigger in self.after_accept:
            trigger.collect_after_accept = collect
            self.take_lag(trigger)
        self.after_accept = []

        self.mark_ring_wait(collect)
        self.check_splices()
        self.check_cmd_held()
        self.check_command(tready)
        self.check_handoffs(collect)
        self.check_reads(collect)
        self.check_pins(collect)
        self.check_events()

        for bank, crossing in self.driven_closes:
            if crossing == self.next_open[bank]:
                crossing = wrap(crossing + 1)
                while crossing in self.closed_ahead[bank]:
                    self.closed_ahead[bank].discard(crossing)
                    crossing = wrap(crossing + 1)
                self.next_open[bank] = crossing
            else:
                self.closed_ahead[bank].add(crossing)

        self.sealed = sealed
        self.collect = collect
        self.prev_now = self.now
        self.prev_now_linear = self.now_linear
        self.prev_sealed = sealed

    def take_lag(self, trigger):
        """The lag a cycle after the transfer is NOW at the transfer less g right after it. At lag_far or more,
        or once the lag has stopped, the trigger is expired."""
        trigger.lag = trigger.now_linear - self.collect_linear
        trigger.far = self.lag_saturated or trigger.lag >= self.cfg.lag_far
        if trigger.far:
            trigger.accept_expired = True
            self.counts["far"] += 1

    def mark_ring_wait(self, collect):
        """Triggers behind one that waits for ring space may lose their first crossing."""
        waiting = False
        for trigger in self.triggers:
            if trigger.hand_cycle is not None or trigger.accept_expired:
                continue
            if waiting:
                trigger.behind_ring_wait = True
            elif sdiff(trigger.last, collect) >= self.cfg.ring:
                waiting = True

    def check_sealed(self, sealed):
        model = self.model_sealed()
        if model != self.model_sealed_last:
            self.model_sealed_last = model
            self.model_sealed_since = self.cycle
        if sdiff(sealed, model) > 0:
            self.error(f"sealed {sealed:#x} passes the closed crossings (model {model:#x})")
        if sdiff(sealed, self.sealed) < 0:
            self.error("sealed moved back")
        if self.cycle - self.model_sealed_since > SEAL_SETTLE and sealed != model:
            self.error(f"sealed {sealed:#x} stuck below {model:#x}")

    def check_admission(self, collect):
        """Expired when the first crossing is freed, or committed in that cycle."""
        first, expired, was_collect, now_linear = self.admission
        self.admission = None
        committed = collect != was_collect
        expect = sdiff(first, was_collect) < 0 or (first == was_collect and committed)
        if expired != expect:
            self.error(f"admission of first {first:#x} at g {was_collect:#x}: expired {expired}")
        # Windows that start before e are expired too, but not by collection. An
        # admitted window lies near g, which places it without wrap.
        first_linear = self.collect_linear - (collect != was_collect) + sdiff(first, was_collect)
        if (expired and first_linear + self.cfg.retention > now_linear and first_linear >= self.cfg.enable
                and not self.lag_saturated):
            self.error(f"first {first:#x} expired at NOW {wrap(now_linear):#x}, inside the retention")
        if first == was_collect and committed:
            self.counts["admit_same_cycle"] += 1
        self.counts["admissions"] += 1

    def on_commit(self, collect):
        cfg = self.cfg
        crossing = self.collect
        if collect != wrap(crossing + 1):
            self.error(f"collect jumped from {crossing:#x} to {collect:#x}")
            return
        if self.prev_now_linear - self.collect_linear < cfg.retention and not self.lag_saturated:
            self.error(f"crossing {crossing:#x} freed before its retention age")
        self.collect_linear += 1
        if sdiff(crossing, self.prev_sealed) >= 0:
            self.error(f"crossing {crossing:#x} freed before it was sealed")
        slot = crossing % cfg.ring
        if self.prev_pins[slot] != 0 or self.prev_inc == slot:
            self.error(f"crossing {crossing:#x} freed while pinned")
        # Free latency from the strobe that made the crossing old enough, and
        # commit spacing while the collector works through a backlog of
        # crossings that were old enough, sealed and unpinned
        reached = self.strobe_cycle.get(wrap(crossing + cfg.retention))
        commit_cycle = self.cycle - 1
        if reached is not None:
            if self.last_commit is not None and reached < self.last_commit:
                free = (self.pinned_until.get(slot, -1) < self.last_commit and
                        sdiff(crossing, self.sealed_history.get(self.last_commit, crossing)) < 0)
                if free:
                    self.backlog_gaps.append(commit_cycle - self.last_commit)
            elif self.pinned_until.get(slot, -1) < reached:
                self.commit_delay.append(commit_cycle - reached)
                self.latencies.append(commit_cycle - reached)
        self.last_commit = commit_cycle
        self.freed.append(crossing)
        for bank in range(cfg.banks):
            entry = self.entries.pop((bank, crossing), None)
            if entry is None:
                self.error(f"crossing {crossing:#x} freed with bank {bank} never closed")
                continue
            if entry.count:
                link = (bank - crossing) % cfg.banks
                self.splice_expect[bank].append((crossing, entry.head, entry.tail, entry.count,
                                                 link))

    def check_splices(self):
        cfg = self.cfg
        valid = int(self.dut.splice_valid.value)
        released = int(self.dut.release_valid.value)
        if released:
            links = bus(self.dut.release_link)
            counts = bus(self.dut.release_count)
        if valid:
            heads = bus(self.dut.splice_head)
            tails = bus(self.dut.splice_tail)
            counts_now = bus(self.dut.splice_count)
        for bank in range(cfg.banks):
            if released >> bank & 1:
                if not self.release_expect[bank]:
                    self.error(f"bank {bank} release without a splice")
                else:
                    link, count = self.release_expect[bank].popleft()
                    got = (field(links, LINK_W * bank, LINK_W), field(counts, COUNT_W * bank, COUNT_W))
                    if got != (link, count):
                        self.error(f"bank {bank} release {got}, expected {(link, count)}")
            if valid >> bank & 1 and self.splice_ready >> bank & 1:
                got = (field(heads, CELL_W * bank, CELL_W), field(tails, CELL_W * bank, CELL_W),
                       field(counts_now, COUNT_W * bank, COUNT_W))
                if not self.splice_expect[bank]:
                    self.error(f"bank {bank} splice {got} not expected")
                    continue
                crossing, head, tail, count, link = self.splice_expect[bank].popleft()
                if got != (head, tail, count):
                    self.error(f"bank {bank} splice of crossing {crossing:#x} is {got}, "
                               f"expected {(head, tail, count)}")
                self.release_expect[bank].append((link, count))
                self.counts["splices"] += 1

    def check_command(self, tready):
        cfg = self.cfg
        self.in_flight_start = self.in_flight
        model_ready = int(self.run_on and self.in_flight < cfg.max_trig)
        if tready != model_ready:
            self.error(f"cmd_tready {tready}, model {model_ready}")
        if self.cmd_current is not None and tready:
            command = self.cmd_current
            self.cmd_current = None
            command.taken_cycle = self.cycle
            self.last_take = self.cycle
            if command.at_cycle is not None and command.at_cycle != self.cycle:
                self.error(f"command meant for cycle {command.at_cycle} taken at {self.cycle}")
            self.take_beat(command)
        for trigger in self.frag_pulses:
            self.in_flight -= 1
            del self.live_slots[trigger.slot]
        self.shut_before = not tready
        self.age_roi_word()

    def count_stall(self):
        """The stall count that a transfer in this cycle takes: the strobes of the cycles before this one while
        cmd_tready was low in each, out of the block reset. The bench drives the crossing counter's outputs, whose
        strobe in this cycle is the port's strobe of the cycle before, so it counts with cmd_tready of that cycle."""
        self.stall = min(self.stall + int(self.strobe), 4095) if self.shut_before else 0

    def check_cmd_held(self):
        """cmd_held is set from the cycle after the command word's transfer until its mask beat's."""
        if self.block_rst:
            return
        held = int(self.dut.stat_cmd_held.value)
        if held != (self.roi_word is not None):
            self.error(f"cmd_held {held} with {'a' if self.roi_word else 'no'} command word kept")
        if held:
            self.counts["cmd_held_cycles"] += 1
            if not self.run_on:
                self.counts["cmd_held_disabled"] += 1

    def age_roi_word(self):
        """Strobes and disabled cycles after the word's transfer. The strobes shown up to the cycle before the mask
        beat's are those of the port from the word's cycle to two cycles before the mask beat's, and the mask beat
        adds the one its own cycle shows."""
        word = self.roi_word
        if word is None or word.taken_cycle == self.cycle:
            return
        if self.strobe:
            word.hold_stall = min(word.hold_stall + 1, 4095)
        if not self.run_on:
            word.hold_stale = True

    def take_beat(self, command):
        """A beat that follows a region-of-interest command word is its mask, whatever it holds."""
        tdata = command.tdata
        self.take_events = (0, 0, 0)
        if self.roi_word is not None:
            word = self.roi_word
            self.roi_word = None
            self.accept(word.trigger, mask=tdata, hold=word)
            self.take_events = (1, 1, 0)
            return
        opcode = tdata >> 60
        if opcode == CMD_ACCEPT:
            self.accept(command.trigger or self.trigger_from(tdata))
            self.take_events = (1, 0, 0)
        elif opcode == CMD_ROI_ACCEPT:
            if command.trigger is None:
                command.trigger = self.trigger_from(tdata)
            self.roi_word = command
            command.hold_stall = self.stall
            command.hold_stale = False
            command.trigger.word_cycle = self.cycle
        else:
            self.counts["unknown"] += 1
            self.take_events = (0, 0, 1)

    def accept(self, trigger, mask=None, hold=None):
        """A region-of-interest accept takes its stall count from its command word, and a word kept through a
        disable makes it expired."""
        cfg = self.cfg
        all_links = (1 << cfg.banks) - 1
        trigger.accept_cycle = self.cycle
        trigger.now_linear = self.now_linear
        trigger.loaded = self.loaded
        trigger.port_stall = self.stall
        trigger.stall = self.stall if hold is None else min(hold.hold_stall + int(self.strobe), 4095)
        trigger.stale = hold is not None and hold.hold_stale
        trigger.error = trigger.bcid >= cfg.orbit_len
        trigger.roi = mask is not None
        if trigger.roi:
            trigger.links = mask & all_links
            trigger.mask_error = mask >> cfg.banks != 0 or trigger.links == 0
            self.counts["roi_accepts"] += 1
        else:
            trigger.links = all_links
        trigger.cmd_error = trigger.error or trigger.mask_error
        trigger.accept_expired = (not self.loaded or trigger.cmd_error or trigger.stale
                                  or trigger.stall >= cfg.stall_limit)
        if self.loaded and not trigger.error:
            back = (self.bcid - trigger.bcid) % cfg.orbit_len
            t = wrap(self.now - back)
            trigger.orbit = (self.orbit - (1 if trigger.bcid > self.bcid else 0)) & MASK32
            trigger.first = wrap(t - cfg.offset)
            trigger.last = wrap(trigger.first + cfg.window - 1)
        self.in_flight += 1
        self.counts["accepts"] += 1
        if trigger.cmd_error:
            self.counts["cmd_errors"] += 1
        self.triggers.append(trigger)
        self.waiting[trigger.cls].append(trigger)
        self.after_accept.append(trigger)

    def check_handoffs(self, collect):
        cfg = self.cfg
        valid = int(self.dut.trig_valid.value)
        if not valid & self.trig_ready:
            return
        recs = bus(self.dut.trig_rec)
        for cls in range(NUM_CLASSES):
            if not (valid & self.trig_ready) >> cls & 1:
                continue
            rec = field(recs, cfg.rec_w * cls, cfg.rec_w)
            top = 28 + cfg.xing_w
            got = {
                "links": field(rec, 0, 16), "roi": field(rec, 16, 1),
                "cmd_error": field(rec, 17, 1), "expired": field(rec, 18, 1),
                "class": field(rec, 19, 1), "offset": field(rec, 20, 4),
                "window": field(rec, 24, 4), "first": field(rec, 28, cfg.xing_w),
                "bcid": field(rec, top, 12), "orbit": field(rec, top + 12, 32),
                "id": field(rec, top + 44, 32), "slot": field(rec, top + 76, 4),
            }
            if not self.waiting[cls]:
                self.error(f"class {cls} handoff of id {got['id']:#x} with nothing accepted")
                continue
            trigger = self.waiting[cls].popleft()
            expect = {"id": trigger.ident, "class": cls, "bcid": trigger.bcid,
                      "cmd_error": int(trigger.cmd_error), "window": cfg.window,
                      "offset": cfg.offset, "roi": int(trigger.roi), "links": trigger.links}
            if trigger.loaded and not trigger.error:
                expect["first"] = trigger.first
                expect["orbit"] = trigger.orbit
            else:
                expect["orbit"] = 0
            for key, value in expect.items():
                if got[key] != value:
                    self.error(f"{trigger}: handoff {key} {got[key]:#x}, expected {value:#x}")
            expired = bool(got["expired"])
            if trigger.accept_expired and not expired:
                self.error(f"{trigger}: expired at accept, handed off live")
            if not trigger.accept_expired and trigger.collect_after_accept is not None:
                # The expiry test is made at the transfer, against g right after it
                collected = sdiff(trigger.first, trigger.collect_after_accept) < 0
                if collected and not expired:
                    self.error(f"{trigger}: first crossing freed by its accept, handed off live")
                if not collected and expired and not trigger.behind_ring_wait:
                    self.error(f"{trigger}: expired, but its first crossing was held at the transfer")
                if not collected and expired:
                    self.counts["expired_behind_ring_wait"] += 1
            if expired and not trigger.accept_expired and sdiff(trigger.first, collect) >= 0:
                self.error(f"{trigger}: expired although its first crossing is held")
            if not expired:
                if sdiff(trigger.first, collect) < 0:
                    self.error(f"{trigger}: live with its first crossing freed")
                if sdiff(trigger.last, self.model_sealed()) >= 0:
                    self.error(f"{trigger}: handed off before its window was sealed")
            if trigger.want_expired is not None and expired != trigger.want_expired:
                self.error(f"{trigger}: expired {expired}, scenario expects {trigger.want_expired}")
            if got["slot"] in self.live_slots:
                self.error(f"{trigger}: slot {got['slot']} already in use")
            self.live_slots[got["slot"]] = trigger
            trigger.slot = got["slot"]
            trigger.expired = expired
            trigger.hand_cycle = self.cycle
            self.handed[cls].append(trigger)
            self.counts["handoffs"] += 1
            if expired:
                self.counts["expired"] += 1
                # The matcher may report read_done for an expired trigger too,
                # and the fragment then ends after it
                if self.rng.random() < 0.3:
                    self.read_done_queue.append((self.cycle + 1, trigger))
                else:
                    trigger.frag_due = self.cycle + self.rng.randint(2, 20)
            else:
                trigger.reads_left = cfg.window
                for step in range(cfg.window):
                    self.read_queue.append((trigger, wrap(trigger.first + step)))

    def check_reads(self, collect):
        cfg = self.cfg
        dut = self.dut
        if self.read_driven and int(dut.match_req_ready.value):
            trigger, crossing = self.read_queue.popleft()
            self.rsp_expect.append((self.cycle + 2, trigger, crossing))
        if int(dut.match_rsp_valid.value):
            if not self.rsp_expect or self.rsp_expect[0][0] != self.cycle:
                self.error("directory response at an unexpected cycle")
                return
            _, trigger, crossing = self.rsp_expect.popleft()
            got_xing = int(dut.match_rsp_xing.value)
            if got_xing != crossing:
                self.error(f"directory response for {got_xing:#x}, expected {crossing:#x}")
            entries = int(dut.match_rsp_entry.value)
            for bank in range(cfg.banks):
                entry = self.entries.get((bank, crossing))
                got = field(entries, ENTRY_W * bank, ENTRY_W)
                if entry is None or got != entry.pack():
                    self.error(f"{trigger}: bank {bank} entry of {crossing:#x} is {got:#x}")
            trigger.reads_left -= 1
            if trigger.reads_left == 0 and not trigger.hold_read_done:
                delay = trigger.read_done_delay
                if delay is None:
                    delay = self.rng.randint(0, 12)
                self.read_done_queue.append((self.cycle + delay, trigger))
        elif self.rsp_expect and self.rsp_expect[0][0] <= self.cycle:
            self.error("directory response missing")
            self.rsp_expect.popleft()

        # Unpins queue in the order the fragments end, physics first
        for trigger in self.frag_pulses:
            trigger.frag_cycle = self.cycle
            if not trigger.expired:
                self.unpin_expect.append(trigger)
        if len(self.frag_pulses) == NUM_CLASSES:
            self.counts["fragments_end_together"] += 1

        # A pinned window holds the collector past its read_done, until its
        # fragment has ended and its unpins have started. The window being
        # unpinned lets g go as soon as its first crossing is released.
        waiting = list(self.unpin_expect)[1:] if self.dec_run else list(self.unpin_expect)
        for trigger in list(self.live_slots.values()) + waiting:
            if trigger.expired is False and sdiff(trigger.first, collect) < 0:
                self.error(f"{trigger}: collector passed a pinned window")

        if self.read_done_pulse is not None:
            trigger = self.read_done_pulse
            trigger.read_done_sent = True
            trigger.read_done_cycle = self.cycle
            delay = trigger.frag_delay
            if delay is None:
                delay = self.rng.randint(1, 40)
            trigger.frag_due = self.cycle + delay

    def check_pins(self, collect):
        cfg = self.cfg
        dut = self.dut
        self.prev_pins = collections.Counter(self.pins)
        self.prev_inc = None
        if int(dut.pin_inc_valid.value):
            slot = int(dut.pin_inc_slot.value)
            self.prev_inc = slot
            self.pins[slot] += 1
            if not self.inc_run:
                self.inc_run_start = (self.cycle, collect)
            self.inc_run.append(slot)
            if len(self.inc_run) == cfg.window:
                self.inc_runs.append((self.inc_run_start, self.inc_run))
                self.inc_run = []
        if int(dut.pin_dec_valid.value):
            slot = int(dut.pin_dec_slot.value)
            self.pins[slot] -= 1
            if self.pins[slot] < 0:
                self.error(f"slot {slot} unpinned below zero")
            self.dec_run.append(slot)
            if len(self.dec_run) == cfg.window:
                if not self.unpin_expect:
                    self.error("unpin without a fragment end")
                else:
                    trigger = self.unpin_expect.popleft()
                    trigger.unpin_cycle = self.cycle
                    if self.dec_run != trigger.window_slots(cfg):
                        self.error(f"{trigger}: unpinned {self.dec_run}")
                self.dec_run = []

        # Windows are unpinned one at a time, so a fragment end waits for at
        # most MAX_TRIG windows of WINDOW cycles and a cycle each between them
        if self.unpin_expect:
            oldest = self.unpin_expect[0]
            bound = cfg.max_trig * (cfg.window + 1) + 4
            if self.cycle - oldest.frag_cycle == bound + 1:
                self.error(f"{oldest}: pins not released {bound} cycles after its fragment ended")
            if len(self.unpin_expect) > 1:
                self.counts["unpins_queued"] += 1
        self.pins = +self.pins
        if self.pins:
            self.pins_recent = self.cycle
        for slot in self.pins:
            self.pinned_until[slot] = self.cycle

    def check_events(self):
        dut = self.dut
        for name, signal in (("stat_accept", dut.stat_accept), ("stat_expired", dut.stat_expired),
                             ("stat_cmd_error", dut.stat_cmd_error),
                             ("stat_cmd_unknown", dut.stat_cmd_unknown),
                             ("stat_roi_accept", dut.stat_roi_accept)):
            self.counts[name] += int(signal.value)
        # Command events a cycle after the transfer of the command's last beat
        events = (int(dut.stat_accept.value), int(dut.stat_roi_accept.value),
                  int(dut.stat_cmd_unknown.value))
        if events != self.prev_take_events:
            self.error(f"accept, roi_accept, cmd_unknown events {events}, expected {self.prev_take_events}")
        self.prev_take_events = self.take_events
        self.take_events = (0, 0, 0)
        in_flight = int(dut.stat_in_flight.value)
        held = int(dut.pin_held.value)
        busy = int(dut.stat_busy.value)
        if held:
            self.held_seen += 1
            if self.cycle - self.pins_recent > 3:
                self.error("held with nothing pinned")
        if self.prev_busy_inputs is not None:
            was_in_flight, was_used, was_held = self.prev_busy_inputs
            expect = int(was_in_flight >= self.trig_busy_level or was_used >= self.buf_busy_level
                         or was_held)
            if busy != expect:
                self.error(f"busy {busy}, expected {expect}")
        self.prev_busy_inputs = (in_flight, self.used_cells, held)
        if in_flight != self.in_flight_start:
            self.error(f"in_flight {in_flight}, model {self.in_flight_start}")

    # Whole-run checks
    def final_checks(self):
        cfg = self.cfg
        live = [t for t in self.triggers if t.expired is False]
        if len(live) != len(self.inc_runs):
            self.error(f"{len(live)} live triggers but {len(self.inc_runs)} pin runs")
        for trigger, ((cycle, collect), slots) in zip(live, self.inc_runs):
            trigger.pin_cycle = cycle
            if slots != trigger.window_slots(cfg):
                self.error(f"{trigger}: pinned {slots}")
            if sdiff(trigger.last, collect) >= cfg.ring:
                self.error(f"{trigger}: pinned at cycle {cycle} more than a lap past g")
        for trigger in self.triggers:
            if not trigger.done:
                self.error(f"{trigger}: never finished")
        if self.pins:
            self.error(f"pins left: {dict(self.pins)}")
        if self.unpin_expect or self.dec_run or self.inc_run:
            self.error("unpins missing")
        for bank in range(cfg.banks):
            if self.splice_expect[bank] or self.release_expect[bank]:
                self.error(f"bank {bank} splices {list(self.splice_expect[bank])} or releases "
                           f"{list(self.release_expect[bank])} missing")
        checks = (("stat_accept", "accepts"), ("stat_cmd_unknown", "unknown"),
                  ("stat_cmd_error", "cmd_errors"), ("stat_expired", "expired"),
                  ("stat_roi_accept", "roi_accepts"))
        for event, model in checks:
            if self.counts[event] != self.counts[model]:
                self.error(f"{event} pulsed {self.counts[event]} times, model {self.counts[model]}")
        if self.counts["handoffs"] != len(self.triggers):
            self.error(f"{self.counts['handoffs']} handoffs for {len(self.triggers)} accepts")
        freed = self.freed
        for index in range(1, len(freed)):
            if freed[index] != wrap(freed[index - 1] + 1):
                self.error("crossings not freed once each in order")
                break
        if freed and freed[0] != cfg.enable:
            self.error("first crossing freed is not the enable crossing")


async def start(dut, cfg, seed, clock=True, first_strobe=3):
    """A new bench from the block reset. Without clock the running clock is kept, for a restart. The first strobe
    comes first_strobe cycles after the reset ends, 0 being the first cycle out of it."""
    rng = random.Random(seed)
    bench = Bench(dut, cfg, rng)
    if not clock:
        await FallingEdge(dut.clk)
    dut.rst.value = 1
    dut.block_rst.value = 1
    dut.cfg_run.value = 1
    dut.cmd_tvalid.value = 0
    dut.dir_wr_valid.value = 0
    dut.match_req_valid.value = 0
    dut.read_done.value = 0
    dut.frag_done.value = 0
    dut.xing_strobe.value = 0
    dut.cfg_enable_xing.value = cfg.enable
    dut.cfg_orbit_len.value = cfg.orbit_len
    dut.cfg_latency.value = cfg.latency
    dut.cfg_window.value = cfg.window
    dut.cfg_offset.value = cfg.offset
    dut.cfg_late_margin.value = cfg.margin
    if clock:
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    await bench.run(6)
    bench.rst = False
    bench.block_rst = False
    bench.next_strobe = bench.cycle + first_strobe
    return bench


async def drain(bench, limit=None):
    # A window is done once its last crossing reaches the retention age, so
    # a drain needs about one age and a little more for each trigger or
    # command still to go
    if limit is None:
        pending = len(bench.cmd_queue) + sum(1 for trigger in bench.triggers if not trigger.done)
        limit = bench.cfg.retention * bench.cfg.period + DRAIN_CYCLES + DRAIN_TRIGGER_CYCLES * pending
    for trigger in bench.triggers:
        trigger.hold_frag_done = False
        if trigger.hold_read_done:
            trigger.hold_read_done = False
            if trigger.reads_left == 0 and not trigger.expired and not trigger.read_done_sent:
                bench.read_done_queue.append((bench.cycle, trigger))
    bench.trig_ready_prob = 0.7
    bench.splice_ready_prob = 0.6
    bench.close_prob = [0.35] * bench.cfg.banks
    await bench.wait_commands(limit)
    await bench.wait_until(lambda: all(t.done for t in bench.triggers) and not bench.pins
                           and not bench.unpin_expect, limit, "all triggers done")
    # Let the collector catch up with the retention age
    target = wrap(bench.now - bench.cfg.retention + 1)
    await bench.wait_until(lambda: sdiff(bench.collect, target) >= 0, limit, "collector")
    await bench.run(SEAL_SETTLE + 20)
    bench.closes_on = False
    bench.strobes_on = False
    await bench.run(SEAL_SETTLE + 20)
    if bench.sealed != bench.model_sealed():
        bench.error("sealed frontier does not match the closes")


def random_mask(bench):
    """Mostly a proper subset of the links, now and then an erroneous mask or another command's word."""
    banks = bench.cfg.banks
    rng = bench.rng
    kind = rng.random()
    if kind < 0.06:
        return 0
    if kind < 0.12:
        return rng.getrandbits(64 - banks) << banks | rng.getrandbits(banks)
    if kind < 0.16:
        return 1 << rng.randrange(banks, 64) | 1 << rng.randrange(banks)
    if kind < 0.20:
        return rng.choice([CMD_ACCEPT, CMD_ROI_ACCEPT, 7]) << 60 | rng.getrandbits(60)
    if kind < 0.30:
        return (1 << banks) - 1
    return rng.randrange(1, 1 << banks)


async def random_traffic(bench, crossings, rate=0.02, roi=0.0):
    """Random commands. A share roi of the accepts are region-of-interest accepts; with roi at 0 the draws are
    those of the accept-only traffic."""
    cfg = bench.cfg
    rng = bench.rng

    def queue(bcid, cls):
        if roi and rng.random() < roi:
            bench.queue_roi_accept(bcid, random_mask(bench), cls, gap=rng.choice([0, 0, 0, 1, 2, 7]))
        else:
            bench.queue_accept(bcid, cls)

    end = wrap(bench.now + crossings)
    while sdiff(end, bench.now) > 0:
        if not bench.cmd_queue and bench.cmd_current is None and rng.random() < rate:
            kind = rng.random()
            if kind < 0.05:
                bench.queue_unknown(rng.choice([0, 4, 3, 7, 15]))
            elif kind < 0.15:
                # Around the collector, where admission decides
                crossing = wrap(bench.collect + cfg.offset + rng.randint(-4, 4))
                queue(bench.bcid_of(crossing), rng.randint(0, 1))
            else:
                base = wrap(bench.now - cfg.latency + rng.randint(-3, 3))
                for step in range(rng.choice([1, 1, 2, 3])):
                    crossing = wrap(base + step)
                    if sdiff(crossing, bench.now) > 0:
                        break
                    queue(bench.bcid_of(crossing), rng.randint(0, 1))
        await bench.tick()


async def same_cycle_accept(bench, delta):
    """Accept whose first crossing is committed delta cycles before the accept."""
    cfg = bench.cfg
    def steady():
        delays = list(bench.commit_delay)[-4:]
        return (bench.in_flight == 0 and not bench.pins and len(delays) == 4
                and len(set(delays)) == 1)

    if not await bench.wait_until(steady, 20000, "steady commits"):
        return
    delay = bench.commit_delay[-1]
    target = wrap(bench.now - cfg.retention + 4)
    strobe = bench.cycle_of_now(wrap(target + cfg.retention))
    accept_cycle = strobe + delay + delta
    trigger = bench.queue_accept(bench.bcid_of(wrap(target + cfg.offset)), 0, at_cycle=accept_cycle,
                                 want_expired=delta >= 0)
    await bench.wait_until(lambda: trigger.done, 5000, "timed trigger")
    # An accept ahead of the commit holds the crossing, so only the accepts at
    # or after the commit have a commit cycle to check.
    if delta >= 0:
        history = bench.collect_history
        commit_cycle = next((c for c in range(accept_cycle - 10, accept_cycle + 10)
                             if history.get(c) == target and
                             history.get(c + 1) == wrap(target + 1)), None)
        if commit_cycle != accept_cycle - delta:
            bench.error(f"crossing {target:#x} committed at {commit_cycle}, "
                        f"accept at {accept_cycle} (delta {delta})")
    bench.counts[f"same_cycle_{delta}"] = int(bool(trigger.expired))


async def pin_wait(bench):
    """A window read in full but whose fragment has not ended stops g; a newer window waits unpinned for a lap."""
    cfg = bench.cfg
    await bench.wait_until(lambda: bench.in_flight == 0, 20000, "idle unit")
    holder = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 1,
                                want_expired=False)
    holder.hold_frag_done = True
    await bench.wait_commands()
    await bench.wait_until(lambda: holder.read_done_sent and holder.expired is False, 20000, "holder read")
    await bench.run_crossings(cfg.ring - cfg.latency + 12)
    if sdiff(bench.collect, holder.first) != 0:
        bench.error(f"collector at {bench.collect:#x}, not held at {holder.first:#x}")
    waiter = bench.queue_accept(bench.bcid_of(wrap(bench.now - 2)), 0, want_expired=False)
    await bench.wait_commands()
    runs = len(bench.inc_runs)
    await bench.run(10)
    if sdiff(waiter.last, bench.collect) < cfg.ring:
        bench.error("waiter is within a lap of g, the case is not covered")
    await bench.run_crossings(4)
    if len(bench.inc_runs) != runs:
        bench.error("waiter pinned more than a lap past g")
    if not bench.held_seen or not int(bench.dut.pin_held.value):
        bench.error("held not asserted while the collector is held")
    if not int(bench.dut.stat_busy.value):
        bench.error("busy not asserted while the collector is held")
    bench.counts["pin_wait_covered"] = 1
    holder.hold_frag_done = False
    await bench.wait_until(lambda: waiter.done and holder.done, 40000, "waiter")


async def stall_accept(bench, strobes, crossing_ahead, want_expired):
    """Accept held back by a full trigger queue for a number of strobes."""
    cfg = bench.cfg
    await bench.wait_until(lambda: bench.in_flight == 0, 20000, "idle unit")
    holders = []
    for _ in range(cfg.max_trig):
        holder = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0)
        holder.hold_frag_done = True
        holders.append(holder)
    await bench.wait_commands()
    await bench.wait_until(lambda: not bench.cmd_queue and bench.cmd_current is None, 1000,
                           "holders accepted")
    # Present the accept right after a strobe, then count strobes while held off
    await bench.wait_until(lambda: bench.strobe, 100, "strobe")
    reference = wrap(bench.now + crossing_ahead)
    trigger = bench.queue_accept(bench.bcid_of(reference), 1, want_expired=want_expired)
    await bench.wait_until(lambda: bench.stall >= strobes, 40 * strobes + 1000, "stall count")
    # Free one slot right after a strobe so that the count does not move on
    await bench.wait_until(lambda: bench.strobe, 100, "strobe")
    holders[0].hold_frag_done = False
    if holders[0].frag_due is None:
        bench.error("holder not ready to finish")
    await bench.wait_until(lambda: trigger.accept_cycle is not None, 200, "held accept")
    if trigger.stall != strobes:
        bench.error(f"accept taken after {trigger.stall} strobes, meant {strobes}")
    await bench.tick()
    if trigger.first is not None and sdiff(trigger.first, trigger.collect_after_accept) < 0:
        bench.error("held accept points at a freed crossing, the stall rule is not isolated")
    for holder in holders:
        holder.hold_frag_done = False
    await bench.wait_until(lambda: trigger.done, 20000, "held trigger")
    bench.counts[f"stall_{strobes}"] = int(bool(trigger.expired))


async def protected_burst(bench):
    """Accepts in consecutive cycles, the last one's first crossing f reaching f + R = NOW + 1.

    The last trigger is admitted only after the older ones have pinned their
    windows, well after f is old enough to collect, and must still get its data.
    """
    cfg = bench.cfg

    def steady():
        delays = list(bench.commit_delay)[-4:]
        return (bench.in_flight == 0 and not bench.pins and len(delays) == 4
                and len(set(delays)) == 1)

    if not await bench.wait_until(steady, 20000, "steady commits"):
        return
    count = min(4, cfg.max_trig)
    # The last accept two cycles after a strobe, far enough ahead to queue them all
    ahead = 0
    while bench.next_strobe + ahead * cfg.period + 2 - (count - 1) <= bench.cycle + 1:
        ahead += 1
    last_cycle = bench.next_strobe + ahead * cfg.period + 2
    now_then = wrap(bench.now + ahead + 1)
    first = wrap(now_then + 1 - cfg.retention)
    triggers = []
    for index in range(count - 1):
        crossing = wrap(bench.now - cfg.latency - index)
        triggers.append(bench.queue_accept(bench.bcid_of(crossing), index % 2,
                                           at_cycle=last_cycle - (count - 1) + index, want_expired=False))
    last = bench.queue_accept(bench.bcid_of(wrap(first + cfg.offset)), 1, at_cycle=last_cycle,
                              want_expired=False)
    await bench.wait_until(lambda: last.done and all(t.done for t in triggers), 5000, "protected burst")
    if last.first != first:
        bench.error(f"burst trigger first {last.first}, planned {first:#x}")
    # The collector must have stood at f, old enough, until the window was pinned
    old_at = bench.strobe_cycle.get(wrap(first + cfg.retention))
    pinned_at = next((cycle for (cycle, collect), slots in bench.inc_runs
                      if slots == last.window_slots(cfg) and cycle > last.accept_cycle), None)
    held = (old_at is not None and pinned_at is not None
            and pinned_at - old_at > bench.commit_delay[-1] + 1)
    bench.counts["protected_burst_held"] = int(held)
    if count == 4 and not held:
        bench.error("burst trigger pinned before its first crossing could be collected, case not covered")


async def ring_wait_passes_guard(bench):
    """A trigger waiting for ring space must not be blocked by a younger one's first crossing.

    A pinned holder keeps g at its window while NOW runs a lap ahead. Then Y,
    whose window is a lap past g, waits for ring space, and X, younger, starts
    right after g. Once the holder is read, g has to pass X's first crossing for
    Y to be admitted, so X is expired at its admission and Y gets its data.
    """
    cfg = bench.cfg
    reach = cfg.ring + 24 + cfg.offset
    if reach >= cfg.orbit_len:
        # X's crossing would lie beyond an orbit behind NOW
        bench.counts["ring_wait_passes_guard"] = 0
        return
    await bench.wait_until(lambda: bench.in_flight == 0, 20000, "idle unit")
    holder = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 1, want_expired=False)
    holder.hold_frag_done = True
    await bench.wait_commands()
    await bench.wait_until(lambda: holder.read_done_sent and holder.expired is False, 20000, "holder read")
    await bench.run_crossings(cfg.ring - cfg.latency + 12)
    if sdiff(bench.collect, holder.first) != 0:
        bench.error(f"collector at {bench.collect:#x}, not held at {holder.first:#x}")
    waiter = bench.queue_accept(bench.bcid_of(wrap(bench.now - 2)), 0, want_expired=False)
    await bench.wait_commands()
    younger = bench.queue_accept(bench.bcid_of(wrap(holder.first + 1 + cfg.offset)), 0, want_expired=True)
    await bench.wait_commands()
    await bench.run(10)
    if younger.first != wrap(holder.first + 1):
        bench.error(f"younger trigger first {younger.first:#x}, planned {wrap(holder.first + 1):#x}")
    if sdiff(waiter.last, bench.collect) < cfg.ring:
        bench.error("waiter is within a lap of g, the case is not covered")
    holder.hold_frag_done = False
    await bench.wait_until(lambda: waiter.done and younger.done and holder.done, 40000,
                           "waiter behind a younger guard")
    bench.counts["ring_wait_passes_guard"] = 1


async def unpin_slot_reuse(bench):
    """A trigger slot taken again while its old window waits to be unpinned.

    Every trigger slot holds a read window whose fragment has not ended. The
    fragments end in a burst, the lowest slot's last, so that slot's unpin
    waits behind all the others while a new trigger takes the slot at once.
    The new window is read and ended quickly too, and the old window must
    still be the one unpinned.
    """
    cfg = bench.cfg
    await bench.wait_until(lambda: bench.in_flight == 0 and not bench.pins, 20000, "idle unit")
    # The first trigger takes the lowest slot, its window apart from the others
    first = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency - cfg.window - 1)), 1,
                               want_expired=False)
    first.hold_frag_done = True
    first.frag_delay = 1
    others = []
    for _ in range(cfg.max_trig - 1):
        other = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0,
                                   want_expired=False)
        other.hold_frag_done = True
        other.frag_delay = 1
        others.append(other)
    await bench.wait_commands()
    await bench.wait_until(lambda: all(t.read_done_sent and t.expired is False
                                       for t in [first] + others), 20000, "windows read")
    await bench.run(2)

    for other in others:
        other.hold_frag_done = False
    await bench.wait_until(lambda: all(t.done for t in others), 200, "other fragments")
    first.hold_frag_done = False
    await bench.wait_until(lambda: first.done, 200, "first fragment")

    # Taken as soon as the first trigger's slot is free, the lowest one
    reuse = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 1,
                               want_expired=False)
    reuse.read_done_delay = 0
    reuse.frag_delay = 1
    await bench.wait_until(lambda: reuse.done and not bench.unpin_expect, 20000,
                           "trigger in the reused slot")
    covered = (reuse.slot == first.slot and first.unpin_cycle is not None
               and reuse.accept_cycle < first.unpin_cycle)
    if not covered:
        bench.error("no slot was taken again while its window waited to be unpinned")
    bench.counts["unpin_slot_reuse"] = int(covered)


async def fragments_end_together(bench):
    """Both ports end a pinned trigger's fragment in the same cycle, the spy trigger being the older.

    The two windows must be queued for unpinning in the same cycle, physics
    first, and each unpinned once.
    """
    cfg = bench.cfg
    await bench.wait_until(lambda: bench.in_flight == 0 and not bench.pins, 20000, "idle unit")
    spy = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency - 1)), 1, want_expired=False)
    physics = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0, want_expired=False)
    for trigger in (spy, physics):
        trigger.hold_frag_done = True
        trigger.frag_delay = 1
    await bench.wait_commands()
    await bench.wait_until(lambda: spy.read_done_sent and physics.read_done_sent, 20000, "both windows read")
    await bench.run(2)
    spy.hold_frag_done = False
    physics.hold_frag_done = False
    await bench.wait_until(lambda: spy.done and physics.done and not bench.unpin_expect, 2000,
                           "both windows unpinned")
    together = spy.frag_cycle == physics.frag_cycle and physics.unpin_cycle < spy.unpin_cycle
    if not together:
        bench.error("the two fragments did not end in one cycle with physics unpinned first")
    bench.counts["fragments_end_together_pinned"] = int(together)


def freeing(bench, crossing):
    """Splices of a crossing's lists not yet taken by the banks."""
    return any(item[0] == crossing for queue in bench.splice_expect for item in queue)


async def steady_start(dut, seed):
    """Past the first collection, with every list closed at once and commits at their quickest."""
    cfg = Config(dut)
    bench = await start(dut, cfg, seed)
    bench.bc0_pending = True
    await bench.wait_until(lambda: bench.loaded, 200, "BC0")
    await random_traffic(bench, cfg.retention + 8)
    await bench.wait_commands()
    await bench.wait_until(lambda: bench.in_flight == 0 and not bench.pins, 20000, "idle unit")
    bench.close_prob = [1.0] * cfg.banks
    bench.splice_ready_prob = 1.0
    bench.trig_ready_prob = 1.0
    await bench.run_crossings(4)
    return bench


async def admit_while_freeing(bench, delay):
    """An accept whose first crossing g was committed delay cycles before, while g's lists wait to be spliced."""
    cfg = bench.cfg
    bench.splice_ready_prob = 1.0
    await bench.wait_until(lambda: not any(bench.splice_expect), 2000, "splices done")
    # the banks take no splice from here, so the next commit stays in its freeing
    bench.splice_ready_prob = 0.0
    crossing = bench.collect
    await bench.wait_until(lambda: bench.collect != crossing, 4 * cfg.period * cfg.retention, "commit")
    if not freeing(bench, crossing):
        bench.error(f"crossing {crossing:#x} was committed with nothing to splice")
    await bench.run(delay)
    freed_early = bench.queue_accept(bench.bcid_of(wrap(crossing + cfg.offset)), 0, want_expired=True)
    held = bench.queue_accept(bench.bcid_of(wrap(crossing + 1 + cfg.offset)), 1)
    await bench.wait_until(lambda: freed_early.hand_cycle is not None, 200, "admission")
    if freed_early.hand_cycle is not None and freeing(bench, crossing):
        bench.counts["admit_while_freeing"] += 1
    bench.splice_ready_prob = 1.0
    await bench.wait_until(lambda: freed_early.done and held.done, 20000, "triggers around the freeing")


async def slot_written_while_freeing(bench, silent_bank):
    """A pin holds g a lap behind NOW. When it goes, g commits while the banks take no splice, and the closes of
    g + RING_DEPTH land in g's slot at once, except for one silent bank. The splices must carry g's entries and a
    read of g + RING_DEPTH the new ones."""
    cfg = bench.cfg
    holder = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 1, want_expired=False)
    holder.hold_frag_done = True
    await bench.wait_commands()
    await bench.wait_until(lambda: holder.read_done_sent and holder.expired is False, 20000, "holder read")
    await bench.run_crossings(cfg.ring - cfg.latency + 12)
    crossing = holder.first
    if bench.collect != crossing:
        bench.error(f"collector at {bench.collect:#x}, not held at {crossing:#x}")
    reuse = wrap(crossing + cfg.ring)
    bench.log.info("g %#x held, its slot taken by %#x", crossing, reuse)

    bench.splice_ready_prob = 0.0
    bench.close_prob[silent_bank] = 0.0
    holder.hold_frag_done = False
    written = set()
    for _ in range(400):
        await bench.tick()
        for bank, closed in bench.driven_closes:
            if closed == reuse and freeing(bench, crossing):
                written.add(bank)
    if len(written) == cfg.banks - 1 and silent_bank not in written:
        bench.counts["slot_written_while_freeing"] += 1
    else:
        bench.error(f"banks {sorted(written)} closed {reuse:#x} while {crossing:#x} was being freed")

    bench.splice_ready_prob = 1.0
    bench.close_prob = [1.0] * cfg.banks
    reader = bench.queue_accept(bench.bcid_of(wrap(reuse + cfg.offset)), 0, want_expired=False)
    await bench.wait_until(lambda: reader.done and holder.done, 40000, "reader of the reused slot")
    # the lap of crossings held back is freed at about two cycles each, faster than they arrive
    await bench.wait_until(lambda: sdiff(bench.collect, wrap(bench.now - cfg.retention)) >= 0, 20 * cfg.ring,
                           "collector back at its retention")


@cocotb.test()
async def admission_while_the_collector_frees(dut):
    """An accept admitted while the collector is still freeing its first crossing g, which it has committed, is
    expired, 0 to 8 cycles after the commit. One whose window starts at g + 1 goes with it, under the same rules."""
    bench = await steady_start(dut, cocotb.RANDOM_SEED + 200)
    for delay in (0, 1, 2, 3, 5, 8):
        await admit_while_freeing(bench, delay)
    if bench.counts["admit_while_freeing"] != 6:
        bench.error(f"{bench.counts['admit_while_freeing']} of 6 admissions came while the lists were freed")
    await drain(bench)
    bench.final_checks()
    dut._log.info("admissions while freeing: %d", bench.counts["admit_while_freeing"])
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def slot_reused_while_the_collector_frees(dut):
    """Closes of g + RING_DEPTH write g's slot while g's lists are being spliced, one bank silent for a while."""
    bench = await steady_start(dut, cocotb.RANDOM_SEED + 300)
    await slot_written_while_freeing(bench, silent_bank=bench.cfg.banks // 2)
    await drain(bench)
    bench.final_checks()
    dut._log.info("slot written while freeing: %d", bench.counts["slot_written_while_freeing"])
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def strobe_in_the_first_cycles_after_reset(dut):
    """The first strobe in the first, second or third cycle out of reset, then traffic past the first collection.
    The collector's lag must step with each of them."""
    cfg = Config(dut)
    for first_strobe in (0, 1, 2):
        bench = await start(dut, cfg, cocotb.RANDOM_SEED + 400 + first_strobe, clock=first_strobe == 0,
                            first_strobe=first_strobe)
        bench.bc0_pending = True
        await bench.wait_until(lambda: bench.loaded, 200, "BC0")
        await random_traffic(bench, cfg.retention + 8)
        await drain(bench)
        bench.final_checks()
        assert not bench.errors, f"first strobe {first_strobe}: {len(bench.errors)} errors, first: {bench.errors[0]}"


async def run_smoke(dut):
    cfg = Config(dut)
    bench = await start(dut, cfg, cocotb.RANDOM_SEED)

    # Before the first BC0 every accept is expired, also those whose bcid would
    # name a crossing after the enable crossing
    bench.queue_accept(5, 0, want_expired=True)
    bench.queue_unknown(0)
    bench.queue_accept(cfg.orbit_len + 7, 1, want_expired=True)
    await bench.run(40)
    bench.queue_accept(0, 1, want_expired=True)
    bench.queue_accept(1, 0, want_expired=True)
    await bench.run(20)
    bench.bc0_pending = True
    await bench.wait_until(lambda: bench.loaded, 200, "BC0")
    bench.queue_accept(bench.bcid_of(bench.now), 0)

    # Normal running, past the first collection and two laps of the ring
    await random_traffic(bench, cfg.retention + 2 * cfg.ring)

    # A bank that falls behind holds the sealed frontier
    bench.close_prob[3] = 0.03
    await random_traffic(bench, 20)
    bench.close_prob[3] = 0.35

    # Accepts after their crossing was freed, and bcids out of the orbit
    await bench.wait_commands()
    bench.queue_accept(bench.bcid_of(wrap(bench.collect - 3)), 0, want_expired=True)
    bench.queue_accept(cfg.orbit_len, 1, want_expired=True)
    bench.queue_accept(4095, 0, want_expired=True)

    # Accepts timed against the commit of their first crossing
    bench.splice_ready_prob = 1.0
    bench.close_prob = [1.0] * cfg.banks
    bench.trig_ready_prob = 1.0
    await bench.run_crossings(8)
    for delta in (0, 1, 2, 3, -1, -2, -3, -4, -5, -6, -7, -8, -9):
        await same_cycle_accept(bench, delta)
    if not bench.counts["same_cycle_0"]:
        bench.error("no accept met the commit of its first crossing")
    bench.splice_ready_prob = 0.6
    bench.close_prob = [0.35] * cfg.banks
    bench.trig_ready_prob = 0.7

    await pin_wait(bench)
    await ring_wait_passes_guard(bench)
    await protected_burst(bench)

    # The stall rule, at and just below its limit
    await stall_accept(bench, cfg.stall_limit, 10, True)
    await stall_accept(bench, cfg.stall_limit - 1, 10, False)
    await stall_accept(bench, 20, 0, False)
    await unpin_slot_reuse(bench)
    await fragments_end_together(bench)

    await random_traffic(bench, 3 * cfg.window + 40)

    # cmd_tready follows run
    bench.run_on = False
    bench.queue_accept(bench.bcid_of(bench.now), 0)
    await bench.run(30)
    if bench.cmd_current is None:
        bench.error("accept taken while run is low")
    bench.run_on = True

    await drain(bench)
    bench.final_checks()

    dut._log.info("cycles %d, accepts %d, expired %d, crossings freed %d, splices %d, "
                  "unknown %d, cmd errors %d", bench.cycle, bench.counts["accepts"],
                  bench.counts["expired"], len(bench.freed), bench.counts["splices"],
                  bench.counts["unknown"], bench.counts["cmd_errors"])
    latencies = sorted(bench.latencies)
    gaps = bench.backlog_gaps
    dut._log.info("free latency after the retention strobe: min %d, median %d, max %d cycles "
                  "over %d crossings", latencies[0], latencies[len(latencies) // 2],
                  latencies[-1], len(latencies))
    if gaps:
        dut._log.info("commit spacing in a backlog: mean %.2f, max %d cycles over %d crossings",
                      sum(gaps) / len(gaps), max(gaps), len(gaps))
        if sum(gaps) / len(gaps) > cfg.period / 2:
            bench.error("collector frees a backlog at less than twice the crossing rate")
    for key in sorted(bench.counts):
        if key.startswith(("same_cycle", "stall_", "pin_wait", "admi", "protected", "ring_wait", "expired_",
                           "unpin", "fragments_")):
            dut._log.info("%s: %d", key, bench.counts[key])
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def smoke(dut):
    """Closes, sealing, collection and triggers, with directed corner cases."""
    await run_smoke(dut)


@cocotb.test()
async def stall_through_datapath_reset(dut):
    """The stall count runs on while only the data path is in reset, as through a disable."""
    cfg = Config(dut)
    bench = await start(dut, cfg, cocotb.RANDOM_SEED + 100)
    bench.closes_on = False
    bench.bc0_pending = True
    await bench.wait_until(lambda: bench.loaded, 200, "BC0")
    await bench.run_crossings(cfg.offset + 4)

    # Expired at the limit, with nothing closed yet so that the data-path
    # reset leaves the directory as the bench expects it
    for strobes, want_expired in ((cfg.stall_limit, True), (cfg.stall_limit - 1, False)):
        bench.rst = True
        trigger = bench.queue_accept(bench.bcid_of(bench.now), 0, want_expired=want_expired)
        await bench.wait_until(lambda: bench.stall >= strobes, 40 * strobes + 1000, "stall count")
        bench.rst = False
        await bench.wait_until(lambda: trigger.accept_cycle is not None, 20, "held accept")
        if trigger.stall != strobes:
            bench.error(f"accept taken after {trigger.stall} strobes, meant {strobes}")
        if not want_expired:
            bench.closes_on = True
        await bench.wait_until(lambda: trigger.done, 20000, "held trigger")
        bench.counts[f"stall_reset_{strobes}"] = int(bool(trigger.expired))

    await drain(bench)
    bench.final_checks()
    for key in sorted(bench.counts):
        if key.startswith("stall_reset"):
            dut._log.info("%s: %d", key, bench.counts[key])
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


def stall_rule(bench, trigger):
    """The stall count of the specification, worked from the bench's log alone: every strobe in the run of cycles
    with cmd_tready low, out of the block reset, that ends in the cycle before the transfer, and for a
    region-of-interest accept the strobes from its command word's transfer to the cycle before its mask beat's.
    The bench drives the crossing counter's outputs, which show the port's strobe of cycle c in cycle c + 1, so
    the strobe of cycle c is the one logged in cycle c + 1 and is judged with cmd_tready logged in cycle c."""
    log = bench.port_log
    start = trigger.word_cycle if trigger.roi else trigger.accept_cycle
    count = 0
    cycle = start - 1
    while cycle in log and not log[cycle][1] and not log[cycle][2]:
        count += log[cycle + 1][0]
        cycle -= 1
    if trigger.roi:
        count += sum(log[cycle + 1][0] for cycle in range(start, trigger.accept_cycle))
    return count


async def run_to(bench, cycle):
    """Runs until the inputs of the given cycle are the next to be driven."""
    while bench.cycle < cycle:
        await bench.tick()


def now_at(bench, cycle):
    """NOW as the bench will show it in a later cycle, from its strobe schedule."""
    cfg = bench.cfg
    ahead = 0 if cycle < bench.next_strobe else (cycle - bench.next_strobe) // cfg.period + 1
    return wrap(bench.now + ahead)


async def expiry_checked(bench, trigger, count, expired, what):
    """Waits for the trigger's hand-off and checks it against the rule worked from the log and against the
    count the scenario planned."""
    await bench.wait_until(lambda: trigger.hand_cycle is not None, 20000, f"{what}: hand-off")
    if trigger.hand_cycle is None:
        return
    seen = stall_rule(bench, trigger)
    if seen != count:
        bench.error(f"{what}: {seen} strobes counted from the log, {count} planned, so the case is not the one meant")
    if trigger.expired != (seen >= bench.cfg.stall_limit):
        bench.error(f"{what}: expired {trigger.expired} after {seen} strobes with cmd_tready low, limit "
                    f"{bench.cfg.stall_limit}")
    if trigger.expired != expired:
        bench.error(f"{what}: expired {trigger.expired}, {expired} expected")
    bench.counts[f"own_cycle {what}"] = int(trigger.expired)


async def disabled_run(bench, roi, case):
    """cmd_tready low through a disable for a run of strobes, and an accept, or a region-of-interest accept naming
    every link, presented in the run and taken in the first cycle of the enable, the mask beat in the cycle after.

    In case "last" the run holds ORBIT_LEN - LATENCY strobes, the last one in the run's last cycle, and the
    accept is expired. In case "before" the strobe of the cycle before the run, the last with cmd_tready high, is
    left out, the run holds one strobe fewer than the limit, and the accept is not expired. In case "taken" the
    run holds one strobe fewer than the limit and a strobe comes in the transfer's own cycle: an accept is not
    expired, and a region-of-interest accept counts that strobe, as NOW has moved on by it at its mask beat, and
    is expired. The accept names the crossing before NOW at its last beat, so no other rule can expire it."""
    cfg = bench.cfg
    period = cfg.period
    limit = cfg.stall_limit
    await bench.wait_until(lambda: bench.in_flight == 0 and not bench.cmd_queue and bench.cmd_current is None,
                           20000, "idle unit")
    # A cycle in which the bench shows a strobe, the port's of the cycle before
    strobe = bench.next_strobe + 2 * period
    if case == "last":
        # the run's strobes are shown from cycle strobe to the transfer's cycle
        shut = strobe - 3
        take = strobe + (limit - 1) * period
        count = limit
    elif case == "before":
        # the strobe shown in the run's first cycle is that of the cycle before it
        shut = strobe
        take = strobe + (limit - 1) * period + 2
        count = limit - 1
    else:
        # the run's strobes are shown from cycle strobe on, and the transfer's own in the cycle after it
        shut = strobe - 3
        take = strobe + (limit - 1) * period - 1
        count = limit if roi else limit - 1
    await run_to(bench, shut)
    bench.run_on = False
    await run_to(bench, shut + 2)
    mask = (1 << cfg.banks) - 1
    crossing = wrap(now_at(bench, take + (1 if roi else 0)) - 1)
    if roi:
        trigger = bench.queue_roi_accept(bench.bcid_of(crossing), mask, 1)
    else:
        trigger = bench.queue_accept(bench.bcid_of(crossing), 1)
    await run_to(bench, take)
    bench.run_on = True
    await bench.wait_until(lambda: trigger.accept_cycle is not None, 20, "transfer after the enable")
    taken = trigger.word_cycle if roi else trigger.accept_cycle
    if taken != take:
        bench.error(f"{trigger}: taken in cycle {taken}, planned {take}")
    what = {"last": "last strobe before the transfer", "before": "strobe before the run",
            "taken": "strobe in the transfer's cycle"}[case]
    await expiry_checked(bench, trigger, count, count >= limit, f"{'roi accept' if roi else 'accept'}, {what}")
    await bench.wait_until(lambda: trigger.done, 20000, "trigger after the disable")


async def full_run(bench, roi, second):
    """cmd_tready low while MAX_TRIG triggers are in flight, ended by a fragment in the run's last cycle, and an
    accept or a region-of-interest accept taken in the first cycle with cmd_tready high.

    With second unset, the accept that fills the last slot is taken in a cycle with a strobe, and the run holds
    one strobe, so the accept after it is not expired. With second set, the run holds two strobes, the second
    in its last cycle, so the accept after it is expired."""
    cfg = bench.cfg
    period = cfg.period
    await bench.wait_until(lambda: bench.in_flight == 0 and not bench.cmd_queue and bench.cmd_current is None,
                           20000, "idle unit")
    # Erroneous holders, which pin nothing, ready to end their fragments
    holders = []
    for _ in range(cfg.max_trig - 1):
        holder = bench.queue_accept(cfg.orbit_len, 0, want_expired=True)
        holder.hold_frag_done = True
        holders.append(holder)
    await bench.wait_until(lambda: all(h.frag_due is not None and h.frag_due < bench.cycle for h in holders),
                           20000, "holders handed off")
    # A cycle in which the bench shows a strobe, the port's of the cycle before
    strobe = bench.next_strobe + 3 * period
    if second:
        # the run's strobes are shown in cycles strobe - period and strobe, the transfer's cycle
        fill = strobe - 2 * period + 1
        take = strobe
    else:
        # the filler's own strobe is shown in cycle strobe, the run's one in strobe + period
        fill = strobe - 1
        take = strobe + period + 2
    filler = bench.queue_accept(bench.bcid_of(now_at(bench, fill)), 0, at_cycle=fill)
    filler.hold_frag_done = True
    await run_to(bench, fill + 2)
    if bench.in_flight != cfg.max_trig:
        bench.error(f"{bench.in_flight} triggers in flight after the filler, {cfg.max_trig} planned")
    # The fragment ends in the run's last cycle, so cmd_tready rises in the cycle of the transfer
    mask = (1 << cfg.banks) - 1
    crossing = now_at(bench, take + (1 if roi else 0))
    if roi:
        trigger = bench.queue_roi_accept(bench.bcid_of(crossing), mask, 1)
    else:
        trigger = bench.queue_accept(bench.bcid_of(crossing), 1)
    await run_to(bench, take - 1)
    holders[0].hold_frag_done = False
    await bench.wait_until(lambda: trigger.accept_cycle is not None, 20, "transfer after the fragment")
    taken = trigger.word_cycle if roi else trigger.accept_cycle
    if taken != take:
        bench.error(f"{trigger}: taken in cycle {taken}, planned {take}")
    kind = "roi accept" if roi else "accept"
    await expiry_checked(bench, trigger, 2 if second else 1, second,
                         f"{kind}, {'two strobes' if second else 'one strobe'} after a full set")
    for holder in holders + [filler]:
        holder.hold_frag_done = False
    await bench.wait_until(lambda: trigger.done and filler.done and all(h.done for h in holders), 20000,
                           "triggers after the full set")


async def own_cycle_start(dut, seed, orbit_len, latency, window, offset, margin):
    cfg = Config(dut)
    cfg.orbit_len = orbit_len
    cfg.latency = latency
    cfg.window = window
    cfg.offset = offset
    cfg.margin = margin
    cfg.retention = latency + window + margin
    cfg.stall_limit = orbit_len - latency
    assert cfg.period >= 4, "the scenarios need a strobe period of 4 cycles or more"
    bench = await start(dut, cfg, seed)
    bench.bc0_pending = True
    await bench.wait_until(lambda: bench.loaded, 200, "BC0")
    await random_traffic(bench, cfg.retention + 8)
    bench.port_log = {}
    return bench


async def own_cycle_finish(dut, bench, cases):
    await drain(bench)
    bench.final_checks()
    for key in sorted(bench.counts):
        if key.startswith("own_cycle"):
            dut._log.info("%s: %d", key, bench.counts[key])
    if sum(1 for key in bench.counts if key.startswith("own_cycle")) != cases:
        bench.error("not every case ran")
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def stall_strobes_by_their_own_cycle(dut):
    """Each strobe counts with cmd_tready of its own cycle. ORBIT_LEN 60 and LATENCY 20 make the limit 40: a
    disable whose run of strobes ends with the 40th in the cycle before the transfer expires the accept, and one
    whose strobe of the cycle before it, the last with cmd_tready high, would have made 40 does not. Both for an
    accept and for a region-of-interest accept naming every link, and a strobe in the cycle of the command word's
    transfer, which the held count takes."""
    bench = await own_cycle_start(dut, cocotb.RANDOM_SEED + 1200, 60, 20, 1, 0, 8)
    for roi in (False, True):
        for case in ("last", "before", "taken"):
            await disabled_run(bench, roi, case)
    await own_cycle_finish(dut, bench, 6)


@cocotb.test()
async def stall_strobes_by_their_own_cycle_short_orbit(dut):
    """Each strobe counts with cmd_tready of its own cycle, in plain traffic at ORBIT_LEN 3 and LATENCY 1, a limit
    of 2: an accept taken in a strobe's cycle and a run of one strobe do not expire the next accept, and a run of
    two strobes, the second in its last cycle, does. Both for an accept and for a region-of-interest accept."""
    bench = await own_cycle_start(dut, cocotb.RANDOM_SEED + 1300, 3, 1, 1, 0, 0)
    for roi in (False, True):
        for second in (False, True):
            await full_run(bench, roi, second)
    await own_cycle_finish(dut, bench, 4)


# Region-of-interest accepts

async def room(bench):
    """Waits until a command queued now is taken at once, so that its bcid still names a recent crossing."""
    await bench.wait_commands()
    await bench.wait_until(lambda: bench.in_flight < bench.cfg.max_trig and not bench.cmd_queue
                           and bench.cmd_current is None, 20000, "a free trigger slot")


def check_roi(bench, trigger, links, cmd_error, expired):
    """The record handed off, against the values worked out for the case."""
    if trigger.hand_cycle is None:
        bench.error(f"{trigger}: never handed off")
        return
    if not trigger.roi or trigger.links != links:
        bench.error(f"{trigger}: taken with roi {trigger.roi} links {trigger.links}, case has {links:#x}")
    if trigger.cmd_error != cmd_error or bool(trigger.expired) != expired:
        bench.error(f"{trigger}: cmd_error {trigger.cmd_error} expired {trigger.expired}, "
                    f"case has {cmd_error} and {expired}")


async def roi_cases(bench):
    """Masks of every kind, each checked against the case's own links and flags."""
    cfg = bench.cfg
    banks = cfg.banks
    all_links = (1 << banks) - 1
    word = CMD_ACCEPT << 60 | 0x00AB_0000_0007
    cases = [
        # mask beat, links, command error
        (1 << 1 | 1 << (banks - 1), 1 << 1 | 1 << (banks - 1), False),
        (all_links, all_links, False),
        (1, 1, False),
        (1 << (banks - 1), 1 << (banks - 1), False),
        (0, 0, True),
        (1 << banks | 0x3, 0x3, True),
        (1 << 63 | 0x1, 0x1, True),
        (MASK64, all_links, True),
        (word, word & all_links, True),
        (15 << 60, 0, True),
    ]
    for index, (mask, links, error) in enumerate(cases):
        await room(bench)
        crossing = wrap(bench.now - cfg.latency + 2)
        trigger = bench.queue_roi_accept(bench.bcid_of(crossing), mask, index % 2,
                                         want_expired=error)
        await bench.wait_until(lambda: trigger.hand_cycle is not None, 20000, "roi handoff")
        check_roi(bench, trigger, links, error, error)
        if not error and trigger.first != wrap(crossing - cfg.offset):
            bench.error(f"{trigger}: first {trigger.first:#x}, planned {wrap(crossing - cfg.offset):#x}")

    # A bcid out of the orbit with an erroneous mask is one command error
    for mask, links in ((0, 0), (0x1, 0x1)):
        await room(bench)
        errors = bench.counts["stat_cmd_error"]
        trigger = bench.queue_roi_accept(cfg.orbit_len + 3, mask, 1, want_expired=True)
        await bench.wait_until(lambda: trigger.hand_cycle is not None, 20000, "roi handoff")
        await bench.run(4)
        check_roi(bench, trigger, links, True, True)
        if bench.counts["stat_cmd_error"] != errors + 1:
            bench.error(f"{trigger}: {bench.counts['stat_cmd_error'] - errors} command errors counted, 1 expected")

    # Beats of both kinds back to back, each taken in its cycle
    await room(bench)
    await bench.wait_until(lambda: bench.in_flight == 0, 20000, "idle unit")
    base = wrap(bench.now - cfg.latency)
    burst = []
    for step in range(min(3, cfg.max_trig)):
        crossing = wrap(base + step)
        if step % 2:
            burst.append(bench.queue_accept(bench.bcid_of(crossing), step % 2, want_expired=False))
        else:
            burst.append(bench.queue_roi_accept(bench.bcid_of(crossing), 1 << step % banks, step % 2,
                                                want_expired=False))
    await bench.wait_commands()
    taken = [t.accept_cycle for t in burst]
    for index in range(1, len(burst)):
        gap = taken[index] - taken[index - 1]
        want = 2 if burst[index].roi else 1
        if gap != want:
            bench.error(f"{burst[index]} taken {gap} cycles after the one before, {want} expected")
    await bench.wait_until(lambda: all(t.done for t in burst), 20000, "burst")


async def roi_held_back(bench, extra):
    """A mask beat held back past two strobes: NOW is that of the mask beat's transfer.

    The trigger's crossing is two crossings after NOW at the word's transfer.
    Extended against NOW at the word, it would fall an orbit back and be
    expired; against NOW at the mask beat it is the crossing just reached.
    """
    cfg = bench.cfg
    await room(bench)
    await bench.wait_until(lambda: bench.strobe, 100, "strobe")
    ahead = 2
    crossing = wrap(bench.now + ahead)
    gap = ahead * cfg.period + 1 + extra
    trigger = bench.queue_roi_accept(bench.bcid_of(crossing), 0x1, 0, gap=gap, want_expired=False)
    await bench.wait_until(lambda: trigger.accept_cycle is not None, 20000, "mask beat")
    if trigger.accept_cycle - trigger.word_cycle != gap + 1:
        bench.error(f"{trigger}: mask beat taken {trigger.accept_cycle - trigger.word_cycle} cycles "
                    f"after the word, planned {gap + 1}")
    await bench.wait_until(lambda: trigger.done, 20000, "held-back trigger")
    if trigger.expired or trigger.first != wrap(crossing - cfg.offset):
        bench.error(f"{trigger}: expired {trigger.expired}, first {trigger.first}, planned "
                    f"{wrap(crossing - cfg.offset):#x} from NOW at the mask beat")
    bench.counts["roi_held_back"] += 1


async def roi_finish(dut, bench, prefix):
    """Drain, run the final checks and log the counts whose names start with prefix."""
    await drain(bench)
    bench.final_checks()
    for key in sorted(bench.counts):
        if key.startswith(prefix):
            dut._log.info("%s: %d", key, bench.counts[key])
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


async def roi_start(dut, seed):
    cfg = Config(dut)
    bench = await start(dut, cfg, seed)
    bench.bc0_pending = True
    await bench.wait_until(lambda: bench.loaded, 200, "BC0")
    await random_traffic(bench, cfg.retention + 8)
    return bench


@cocotb.test()
async def roi_accepts(dut):
    """Region-of-interest accepts: links, mask errors, command errors counted once, mixed with accepts."""
    bench = await roi_start(dut, cocotb.RANDOM_SEED + 400)
    cfg = bench.cfg
    # Into the second orbit, so that an orbit word of zero stands out
    await bench.wait_until(lambda: bench.orbit >= 1 and bench.bcid >= cfg.latency + cfg.window,
                           20 * cfg.period * cfg.orbit_len, "second orbit")
    await roi_cases(bench)
    await drain(bench)
    bench.final_checks()
    if bench.counts["roi_accepts"] < 13:
        bench.error(f"only {bench.counts['roi_accepts']} region-of-interest accepts taken")
    dut._log.info("roi accepts %d, cmd errors %d", bench.counts["roi_accepts"], bench.counts["cmd_errors"])
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def roi_mask_beat_held_back(dut):
    """The mask beat comes 13 to 38 cycles after the command word, and NOW is sampled at its transfer."""
    bench = await roi_start(dut, cocotb.RANDOM_SEED + 500)
    for extra in (0, 5, 25):
        await roi_held_back(bench, extra)
    # A trigger that enters with the mask beat pins, expires and leaves like an accept
    await room(bench)
    trigger = bench.queue_roi_accept(bench.bcid_of(wrap(bench.collect - 2)), 0x1, 1, gap=4,
                                     want_expired=True)
    await bench.wait_until(lambda: trigger.done, 20000, "collected window")
    await drain(bench)
    bench.final_checks()
    if bench.counts["roi_held_back"] != 3:
        bench.error("not every held-back case ran")
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def roi_word_one_slot_left(dut):
    """The command word taken with MAX_TRIG - 1 triggers in flight: its mask beat is never held back, the next
    command is."""
    bench = await roi_start(dut, cocotb.RANDOM_SEED + 600)
    cfg = bench.cfg
    await bench.wait_until(lambda: bench.in_flight == 0, 20000, "idle unit")
    holders = []
    for _ in range(cfg.max_trig - 1):
        holder = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0, want_expired=False)
        holder.hold_frag_done = True
        holders.append(holder)
    await bench.wait_commands()
    if bench.in_flight != cfg.max_trig - 1:
        bench.error(f"{bench.in_flight} triggers in flight, {cfg.max_trig - 1} planned")
    trigger = bench.queue_roi_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0x2, 1, gap=5,
                                     want_expired=False)
    trigger.hold_frag_done = True
    later = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0)
    await bench.wait_until(lambda: trigger.accept_cycle is not None, 200, "mask beat")
    if trigger.accept_cycle - trigger.word_cycle != 6:
        bench.error(f"mask beat taken {trigger.accept_cycle - trigger.word_cycle} cycles after the word, 6 planned")
    await bench.run(50)
    if later.accept_cycle is not None:
        bench.error("command taken with MAX_TRIG triggers in flight")
    if int(dut.cmd_tready.value):
        bench.error("cmd_tready high with MAX_TRIG triggers in flight")
    trigger.hold_frag_done = False
    for holder in holders:
        holder.hold_frag_done = False
    await bench.wait_until(lambda: later.done and trigger.done, 20000, "triggers after the full set")
    check_roi(bench, trigger, 0x2, False, False)
    await drain(bench)
    bench.final_checks()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def roi_word_through_resets(dut):
    """The command word is discarded by the block reset and kept through a disable and its data-path reset.

    After the block reset the next beat is a command word. A command whose
    word was kept through a disable is expired, whether the disable lasted
    the stall limit or a single strobe, and cmd_held stays set through the
    drain.
    """
    cfg = Config(dut)
    bench = await start(dut, cfg, cocotb.RANDOM_SEED + 700)
    bench.closes_on = False

    # Block resets before the first BC0, so the accept that follows is
    # expired as not loaded and needs no closes
    for follower in ("accept", "unknown"):
        dropped = bench.queue_roi_accept(3, 0x1, 0, gap=1000)
        await bench.wait_until(lambda: bench.roi_word is not None, 200, "roi command word")
        bench.cmd_queue.clear()
        bench.block_rst = True
        bench.rst = True
        await bench.run(3)
        bench.block_rst = False
        await bench.run(1)
        bench.rst = False
        unknown = bench.counts["unknown"]
        if follower == "accept":
            after = bench.queue_accept(5, 1, want_expired=True)
            await bench.wait_until(lambda: after.done, 2000, "accept after the block reset")
            if after.roi:
                bench.error("beat after the block reset taken as a mask")
        else:
            bench.queue_unknown(0)
            await bench.wait_commands()
            await bench.run(2)
            if bench.counts["unknown"] != unknown + 1 or bench.counts["stat_cmd_unknown"] != unknown + 1:
                bench.error("beat after the block reset not taken as an unknown command")
        if dropped.accept_cycle is not None or dropped.hand_cycle is not None:
            bench.error("command word taken across the block reset")

    # A disable with its data-path reset between the two beats. Nothing is
    # closed before the last mask beat, so that the resets leave the
    # directory as the bench has it.
    bench.bc0_pending = True
    await bench.wait_until(lambda: bench.loaded, 200, "BC0")
    await bench.run_crossings(cfg.offset + 4)
    for strobes, want_expired in ((cfg.stall_limit, True), (1, True)):
        held_disabled = bench.counts["cmd_held_disabled"]
        trigger = bench.queue_roi_accept(bench.bcid_of(bench.now), 0x3, 1, gap=1000000,
                                         want_expired=want_expired)
        await bench.wait_until(lambda: bench.roi_word is not None, 200, "roi command word")
        # The held count also takes the strobe of the word's own cycle, which the bench shows in the next
        word_strobe = int(bench.next_strobe == bench.cycle)
        bench.cmd_queue[0].gap = 0
        bench.run_on = False
        await bench.run(3)
        bench.rst = True
        await bench.wait_until(lambda: bench.stall >= strobes, 40 * strobes + 1000, "stall count")
        if bench.roi_word is None or trigger.accept_cycle is not None:
            bench.error("command word lost in the disable")
        bench.rst = False
        bench.run_on = True
        await bench.wait_until(lambda: trigger.accept_cycle is not None, 20, "mask beat after the enable")
        if trigger.stall != strobes + word_strobe or not trigger.stale:
            bench.error(f"mask beat taken after {trigger.stall} strobes, stale {trigger.stale}, meant "
                        f"{strobes + word_strobe}")
        if bench.counts["cmd_held_disabled"] == held_disabled:
            bench.error("cmd_held not seen while disabled")
        await bench.wait_until(lambda: trigger.done, 20000, "trigger across the disable")
        check_roi(bench, trigger, 0x3, False, want_expired)
        bench.counts[f"roi_disable_{strobes}"] = int(bool(trigger.expired))

    bench.closes_on = True
    await roi_finish(dut, bench, "roi_")


async def collector_caught_up(bench):
    """The holders kept g for up to an orbit, and the collector works off that backlog at twice the crossing
    rate or better."""
    cfg = bench.cfg
    await bench.wait_until(lambda: sdiff(bench.collect, wrap(bench.now - cfg.retention)) >= 0, 20 * cfg.ring,
                           "collector back at its retention")


async def roi_behind_full_slots(bench, strobes, want_expired):
    """A command word held back by a full set of triggers for the given number of strobes, with its mask beat in
    the next cycle.

    The word's transfer clears the stall count, so only the count the word
    carries to its mask beat can expire the command. Its crossing is two
    after NOW - LATENCY when the set fills, so that at the limit the
    extension still names that crossing, and the holders' windows keep its
    first crossing from the collector.
    """
    cfg = bench.cfg
    await bench.wait_until(lambda: bench.in_flight == 0, 20000, "idle unit")
    holders = []
    for _ in range(cfg.max_trig):
        holder = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0, want_expired=False)
        holder.hold_frag_done = True
        holders.append(holder)
    await bench.wait_commands()
    crossing = wrap(bench.now - cfg.latency + 2)
    mask = 1 << (cfg.banks - 1) | 1
    trigger = bench.queue_roi_accept(bench.bcid_of(crossing), mask, 1, want_expired=want_expired)
    await bench.wait_until(lambda: bench.stall >= strobes, 10 * cfg.period * strobes + 1000, "stall count")
    if bench.stall != strobes or trigger.word_cycle is not None:
        bench.error(f"{trigger}: stall count {bench.stall}, word taken at {trigger.word_cycle}")
    first = holders[0]
    if first.frag_due is None or first.frag_due > bench.cycle:
        bench.error(f"{first}: fragment not ready after the stall")
    first.hold_frag_done = False
    await bench.wait_until(lambda: trigger.hand_cycle is not None, 20000, "handoff after the full set")
    if trigger.accept_cycle - trigger.word_cycle != 1:
        bench.error(f"{trigger}: mask beat {trigger.accept_cycle - trigger.word_cycle} cycles after the word")
    if trigger.stall != strobes or trigger.port_stall != 0:
        bench.error(f"{trigger}: held count {trigger.stall} and stall count {trigger.port_stall} at the mask beat, "
                    f"meant {strobes} and 0")
    if not want_expired and trigger.first != wrap(crossing - cfg.offset):
        bench.error(f"{trigger}: first {trigger.first:#x}, planned {wrap(crossing - cfg.offset):#x}")
    check_roi(bench, trigger, mask, False, want_expired)
    for holder in holders:
        holder.hold_frag_done = False
    await bench.wait_until(lambda: trigger.done and all(h.done for h in holders), 20000, "triggers after the stall")
    await collector_caught_up(bench)
    bench.counts[f"roi_full_{strobes}"] = int(bool(trigger.expired))


@cocotb.test()
async def roi_word_held_back_by_full_slots(dut):
    """A command word held back by full slots for ORBIT_LEN - LATENCY strobes makes its command expired, and one
    strobe fewer does not."""
    bench = await roi_start(dut, cocotb.RANDOM_SEED + 1000)
    cfg = bench.cfg
    for strobes, want_expired in ((cfg.stall_limit, True), (cfg.stall_limit - 1, False)):
        await roi_behind_full_slots(bench, strobes, want_expired)
    await roi_finish(dut, bench, "roi_full")


async def roi_gap(bench, strobes, want_expired):
    """The mask beat comes after the given number of strobes, cmd_tready high throughout. A holder keeps the
    window from the collector, so only the held count can expire the command. cmd_held is set from the cycle
    after the word's transfer to the mask beat's, both included."""
    cfg = bench.cfg
    await bench.wait_until(lambda: bench.in_flight == 0, 20000, "idle unit")
    holder = bench.queue_accept(bench.bcid_of(wrap(bench.now - cfg.latency)), 0, want_expired=False)
    holder.hold_frag_done = True
    await bench.wait_commands()
    crossing = wrap(bench.now - cfg.latency + 2)
    trigger = bench.queue_roi_accept(bench.bcid_of(crossing), 0x2, 0, gap=1000000, want_expired=want_expired)
    await bench.wait_until(lambda: bench.roi_word is not None, 200, "roi command word")
    held_before = bench.counts["cmd_held_cycles"]
    word = bench.roi_word
    await bench.wait_until(lambda: word.hold_stall >= strobes, 10 * cfg.period * strobes + 1000, "held count")
    bench.cmd_queue[0].gap = 0
    await bench.wait_until(lambda: trigger.hand_cycle is not None, 20000, "handoff after the gap")
    if trigger.stall != strobes:
        bench.error(f"{trigger}: held count {trigger.stall} at the mask beat, meant {strobes}")
    if trigger.port_stall != 0:
        bench.error(f"{trigger}: stall count {trigger.port_stall} at the mask beat, cmd_tready was high")
    held = bench.counts["cmd_held_cycles"] - held_before
    if held != trigger.accept_cycle - trigger.word_cycle:
        bench.error(f"cmd_held for {held} cycles, beats {trigger.accept_cycle - trigger.word_cycle} cycles apart")
    check_roi(bench, trigger, 0x2, False, want_expired)
    holder.hold_frag_done = False
    await bench.wait_until(lambda: trigger.done and holder.done, 20000, "triggers after the gap")
    await collector_caught_up(bench)
    bench.counts[f"roi_gap_{strobes}"] = int(bool(trigger.expired))


@cocotb.test()
async def roi_gap_at_stall_limit(dut):
    """ORBIT_LEN - LATENCY strobes between the two beats with cmd_tready high make the command expired, one strobe
    fewer does not."""
    bench = await roi_start(dut, cocotb.RANDOM_SEED + 1100)
    cfg = bench.cfg
    for strobes, want_expired in ((cfg.stall_limit, True), (cfg.stall_limit - 1, False)):
        await roi_gap(bench, strobes, want_expired)
    await roi_finish(dut, bench, "roi_gap")


@cocotb.test()
async def roi_word_before_first_bc0(dut):
    """Command word before the first BC0, mask beat after it: the command is taken as loaded."""
    cfg = Config(dut)
    bench = await start(dut, cfg, cocotb.RANDOM_SEED + 900)
    links = 0x1 | 1 << (cfg.banks - 1)
    # The window starts at the second crossing after the BC0, which NOW passes before the mask beat
    bcid = cfg.offset + 2
    early = bench.queue_roi_accept(bcid, links, 0, gap=(bcid + 4) * cfg.period, want_expired=False)
    await bench.wait_until(lambda: bench.roi_word is not None, 200, "roi command word")
    if bench.loaded:
        bench.error("counter loaded before the command word")
    bench.bc0_pending = True
    await bench.wait_until(lambda: early.done, 40000, "trigger loaded at its mask beat")
    if early.loaded is not True or early.first != wrap(bench.anchor + 2):
        bench.error(f"{early}: loaded {early.loaded}, first {early.first}")
    check_roi(bench, early, links, False, False)
    await drain(bench)
    bench.final_checks()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def roi_random_traffic(dut):
    """Random traffic with half the accepts region-of-interest ones, some with erroneous masks or held back."""
    bench = await roi_start(dut, cocotb.RANDOM_SEED + 800)
    await random_traffic(bench, 2 * bench.cfg.ring, rate=0.05, roi=0.5)
    await drain(bench)
    bench.final_checks()
    dut._log.info("accepts %d, roi accepts %d, cmd errors %d, expired %d", bench.counts["accepts"],
                  bench.counts["roi_accepts"], bench.counts["cmd_errors"], bench.counts["expired"])
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
