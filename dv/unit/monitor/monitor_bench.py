"""Pixel monitor bench: plays the lane and the register block around one monitor and checks every cycle."""
import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cycle_watchdog import CycleWatchdog
from monitor_model import (COUNTER_NAMES, FOLLOWED, MAP_READ_ANSWER, MAP_READ_WAIT, MASK_ENTRIES, NOMINATIONS,
                           NOMINATIONS_LOST, READ_MAP, READ_NAMES, TAP_LAG, XING_MASK, MonitorModel, make_hit)

CLOCK_NS = 2.5
ENTRY_W = 25
PIXEL_MASK = (1 << 23) - 1
# A map read is answered at most MAP_READ_WAIT + 1 + MAP_READ_ANSWER cycles
# after it is seen. The watchdog gives a few cycles more so that the
# model's check, not the watchdog, reports a late answer.
READ_LIMIT = MAP_READ_WAIT + 1 + MAP_READ_ANSWER + 4

LEVELS = ("hot_interval", "hot_nominate", "hot_threshold", "mask_link", "auto_link", "datapath_rst")
PULSES = ("restart", "hot_clear", "map_clear")


class Mismatch(AssertionError):
    pass


def quiet_inputs(dut):
    for name in ("rst", "datapath_rst", "strobe", "now_load", "now_value", "write_valid", "read_valid", "masked",
                 "masked_entry", "tap_valid", "tap_data", "tap_held", "restart", "hot_clear", "map_clear"):
        getattr(dut, name).value = 1 if name == "rst" else 0


def value_of(handle):
    """The value of a signal as an int, or None when a bit is not 0 or 1."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        return None


class Bench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.model = MonitorModel()
        self.watchdog = CycleWatchdog(CLOCK_NS, name)
        self.cycle = 0
        self.now = 0
        self.levels = {"hot_interval": 12, "hot_nominate": 128, "hot_threshold": 64, "mask_link": 0,
                       "auto_link": 0, "datapath_rst": 0}
        self.driven = {}
        self.traffic = None
        self.checking = False
        self.in_reset = False
        self.last_write = None
        self.reading = None
        self.answers = []
        self.totals = [0] * len(COUNTER_NAMES)
        self.check_totals = False
        self.masked_count = 0
        self.cycles_checked = 0
        self.write_answer = None
        self.guard = False
        self.unstable = {}
        self.outcomes = collections.deque([{}] * TAP_LAG)

    # Setup

    async def start(self, now=0):
        # Reset and quiet inputs before the first edge, so that the bound
        # checkers never see the random start state out of reset
        quiet_inputs(self.dut)
        cocotb.start_soon(Clock(self.dut.clk, round(CLOCK_NS * 1000), unit="ps").start(start_high=False))
        await self.reset(3, now)
        self.checking = True

    async def reset(self, cycles=2, now=None):
        """Hold rst for some cycles. The crossing counter is loaded in the last one."""
        for index in range(cycles):
            load = now if index == cycles - 1 and now is not None else None
            await self.step(rst=1, now_load=load)

    # Driving

    def set(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def where(self):
        return f"{self.name} cycle {self.cycle}"

    def history(self):
        return "; recent: " + ", ".join(list(self.model.log)[-32:])

    def fail(self, text):
        with open(f"{self.name}.events.txt", "w") as events:
            events.write("\n".join(self.model.log) + "\n")
        raise Mismatch(f"{self.where()}: {text}{self.history()}")

    def read_table(self):
        word = value_of(self.dut.entry)
        if word is None:
            return None
        views = []
        for index in range(MASK_ENTRIES):
            field = (word >> (index * ENTRY_W)) & ((1 << ENTRY_W) - 1)
            valid, automatic, pixel = field >> 24, (field >> 23) & 1, field & PIXEL_MASK
            views.append((valid, automatic, pixel if valid else None, pixel))
        return views

    def check_outputs(self):
        """Outputs of this cycle against the model, before anything is driven in it."""
        answers, steps, choice = self.model.expected(self.cycle)
        if not self.checking:
            return
        self.cycles_checked += 1
        if self.check_totals:
            self.compare_totals()
        table = self.read_table()
        if table is None:
            self.fail("mask table unknown")
        held = [view[2] for view in table if view[0]]
        if len(held) != len(set(held)):
            self.fail(f"a pixel is held by two entries: {[self.describe(view[:3]) for view in table]}")
        mask_on = value_of(self.dut.mask_on)
        if mask_on != int(self.model.mask_on):
            self.fail(f"mask_on is {mask_on}, the model has {int(self.model.mask_on)}")

        step = value_of(self.dut.counter_step)
        if step is None:
            self.fail("counter_step unknown")
        fault = self.model.observe(self.cycle, [view[:3] for view in table], step)
        if fault:
            self.fail(fault)
        want_step = sum(1 << counter for counter in steps)
        free = FOLLOWED
        if choice is not None:
            free |= (1 << NOMINATIONS) | (1 << NOMINATIONS_LOST)
            fault = self.model.choose(self.cycle, choice, step)
            if fault:
                self.fail(fault)
        if step & ~free != want_step & ~free:
            self.fail(f"counter steps {self.names(step)}, the model expects {self.names(want_step)}")
        for counter in range(len(COUNTER_NAMES)):
            self.totals[counter] += step >> counter & 1

        done, refused = value_of(self.dut.write_done), value_of(self.dut.write_refused)
        want_write = answers.get("write")
        if want_write is None:
            if (done, refused) != (0, 0):
                self.fail(f"write_done {done} write_refused {refused} with no write open")
        else:
            answer, request, issued = want_write
            seen = "done" if (done, refused) == (1, 0) else "refused" if (done, refused) == (0, 1) else None
            if seen is None or (answer != "either" and seen != answer):
                self.fail(f"write_done {done} write_refused {refused} for the write of cycle {issued}, "
                          f"the model expects {answer}")
            if answer == "either":
                self.model.write_answered(seen, answer, request, issued)
            self.write_answer = seen

        read_done = value_of(self.dut.read_done)
        want_read = answers.get("read")
        if read_done != int(want_read is not None):
            self.fail(f"read_done is {read_done}, the model expects "
                      f"{'an answer ' + hex(want_read) if want_read is not None else 'no answer'}")
        if read_done:
            data = value_of(self.dut.read_data)
            kind, index, issued = self.reading
            if data != want_read:
                self.fail(f"{READ_NAMES[kind]} read of {index} seen in cycle {issued} returns "
                          f"{data if data is None else hex(data)}, the model expects {want_read:#x}")
            self.answers.append((kind, index, data))
            self.reading = None

    def compare_totals(self):
        """Steps counted by the wrapper against the model's, for the cycles before this one."""
        self.check_totals = False
        word = value_of(self.dut.step_total)
        if word is None:
            self.fail("step totals unknown")
        seen = [(word >> (32 * counter)) & XING_MASK for counter in range(len(COUNTER_NAMES))]
        if seen != self.totals:
            self.fail(f"counter steps {dict(zip(COUNTER_NAMES, seen))}, the model expects "
                      f"{dict(zip(COUNTER_NAMES, self.totals))}")

    @staticmethod
    def names(bits):
        return "+".join(name for counter, name in enumerate(COUNTER_NAMES) if bits >> counter & 1) or "none"

    @staticmethod
    def describe(view):
        valid, automatic, pixel = view
        if not valid:
            return "free"
        return f"{'automatic ' if automatic else ''}{pixel:#08x}"

    def lane(self, word, drive):
        """Compare a hit with the table of this cycle, as the lane does, and present the outcome of the hit
        compared TAP_LAG cycles earlier. The bench takes the cycle before the compare as the word's own."""
        outcome = {}
        if word is not None:
            pixel = (word >> 9) & PIXEL_MASK
            match = self.model.lane_match(pixel)
            if match is not None:
                outcome["masked"] = match
                self.masked_count += 1
            else:
                outcome["tap"] = pixel
                outcome["tap_word"] = word
                outcome["tap_held"] = self.model.holder(pixel) is not None
        self.outcomes.append(outcome)
        drive.update(self.outcomes.popleft())

    def build(self, request):
        drive = {"now": self.now}
        for name in LEVELS:
            if name in request:
                self.levels[name] = request[name]
            drive[name] = self.levels[name]
        if request.get("rst"):
            drive["rst"] = 1
            drive["strobe"] = 0
            self.outcomes = collections.deque([{}] * TAP_LAG)
            return drive
        for name in PULSES:
            if request.get(name):
                drive[name] = 1
        for name in ("write", "read"):
            if request.get(name) is not None:
                drive[name] = request[name]
        if request.get("stale_entry"):
            drive["stale_entry"] = request["stale_entry"]
        if "write" in drive:
            assert self.last_write is None or self.cycle >= self.last_write + 2, (
                f"{self.where()}: bench issues writes closer than the port allows")
            self.last_write = self.cycle
        if "read" in drive:
            assert self.reading is None, f"{self.where()}: bench issues a read while one is open"
            kind, index = drive["read"]
            self.reading = (kind, index, self.cycle)
        if self.guard:
            self.mark_unstable(drive)
        pixel, strobe = request.get("hit"), request.get("strobe", 0)
        if "hit" not in request and self.traffic is not None and not self.levels["datapath_rst"]:
            pixel, traffic_strobe = self.traffic(self)
            strobe = strobe or traffic_strobe
            if self.guard and self.unstable.get(pixel, -1) >= self.cycle:
                pixel = None
        self.lane(None if pixel is None else make_hit(pixel, self.rng.getrandbits(4), self.rng.getrandbits(5)), drive)
        drive["strobe"] = int(bool(strobe))
        return drive

    def mark_unstable(self, drive):
        """Pixels whose table entry changes in the next few cycles, which guarded traffic leaves alone."""
        until = self.cycle + 6
        if "write" in drive:
            index, _, pixel = drive["write"]
            self.unstable[pixel] = until
            entry = self.model.table[index]
            if entry.valid:
                self.unstable[entry.pixel] = until
        if drive.get("hot_clear"):
            for entry in self.model.table:
                if entry.valid and entry.automatic:
                    self.unstable[entry.pixel] = until

    def apply(self, drive, now_load=None):
        self.set("rst", int(bool(drive.get("rst"))))
        self.set("datapath_rst", drive["datapath_rst"])
        for name in ("hot_interval", "hot_nominate", "hot_threshold", "mask_link", "auto_link"):
            self.set(name, drive[name])
        for name in PULSES:
            self.set(name, drive.get(name, 0))
        write = drive.get("write")
        self.set("write_valid", int(write is not None))
        if write is not None:
            self.set("write_entry", write[0])
            self.set("write_set", int(write[1]))
            self.set("write_pixel", write[2])
        read = drive.get("read")
        self.set("read_valid", int(read is not None))
        if read is not None:
            self.set("read_kind", read[0])
            self.set("read_index", read[1])
        self.set("masked", int("masked" in drive))
        # A lane in reset still shows the entry of its last compare, without masked
        self.set("masked_entry", 1 << drive["masked"] if "masked" in drive else drive.get("stale_entry", 0))
        self.set("tap_valid", int("tap" in drive))
        self.set("tap_held", int(drive.get("tap_held", False)))
        if "tap" in drive:
            self.set("tap_data", drive["tap_word"])
        self.set("strobe", drive["strobe"])
        self.set("now_load", int(now_load is not None))
        if now_load is not None:
            self.set("now_value", now_load)

    async def step(self, rst=0, now_load=None, **request):
        """One cycle: check the outputs, drive the inputs, and give the model the edge that ends it."""
        await FallingEdge(self.dut.clk)
        if self.checking:
            now = value_of(self.dut.now)
            if now != self.now:
                self.fail(f"NOW is {now}, the bench expects {self.now}")
        self.check_outputs()
        if rst:
            request["rst"] = 1
            self.reading = None
            self.last_write = None
        drive = self.build(request)
        self.apply(drive, now_load)
        self.model.end_cycle(self.cycle, drive)
        if now_load is not None:
            self.now = now_load
        elif drive["strobe"]:
            self.now = (self.now + 1) & XING_MASK
        if rst:
            self.totals = [0] * len(COUNTER_NAMES)
        self.cycle += 1
        return drive

    async def idle(self, cycles, **request):
        for _ in range(cycles):
            await self.step(**request)

    async def hold(self, cycles, **request):
        """Drive one cycle's inputs for many cycles, checking the outputs only at both ends and the step
        totals in between. The table must not change meanwhile, because the lane's decision is held."""
        assert cycles >= 2 and not set(request) & {"write", "read", *PULSES}
        assert self.reading is None and not self.model.answers, "a held stretch starts with no access open"
        # Fill the lane's delay with the held hit first
        for _ in range(TAP_LAG):
            await self.step(**request)
        cycles -= TAP_LAG
        drive = await self.step(**request)
        pixels = [(outcome.get("masked"), outcome.get("tap")) for outcome in self.outcomes]
        assert pixels.count(pixels[0]) == len(pixels), (
            f"{self.where()}: a held stretch starts with different lane outcomes in flight")
        table = self.model.views()
        held = dict(drive)
        for offset in range(1, cycles):
            cycle = self.cycle
            held["now"] = self.now
            self.model.end_cycle(cycle, dict(held))
            _, steps, choice = self.model.expected(cycle)
            assert choice is None and not self.model.waiting(), (
                f"{self.where()}: a held stretch meets a confirmation or a nomination it cannot follow")
            for counter in steps:
                self.totals[counter] += 1
            if held["strobe"]:
                self.now = (self.now + 1) & XING_MASK
            self.cycle += 1
            assert self.model.views() == table, f"{self.where()}: the table changed during a held stretch"
        # One timer to the middle of the last held cycle, so that the
        # stretch costs no work per cycle
        with self.watchdog.deadline(cycles + 2, "held stretch"):
            await Timer(round((cycles - 1) * CLOCK_NS * 1000) + 500, unit="ps")
        self.check_totals = True

    # Register block side

    async def write(self, index, set_entry, pixel, **request):
        """A mask entry write. Returns True when the monitor refused it."""
        if self.last_write is not None and self.cycle < self.last_write + 2:
            await self.step()
        await self.step(write=(index, set_entry, pixel), **request)
        await self.step()
        return self.write_answer == "refused"

    async def read(self, kind, index, **request):
        """One read, answered in its own time while traffic goes on. Returns the data."""
        while self.reading is not None:
            await self.step()
        count = len(self.answers)
        await self.step(read=(kind, index), **request)
        with self.watchdog.deadline(READ_LIMIT, f"{READ_NAMES[kind]} read of {index}"):
            while len(self.answers) == count:
                await self.step()
        return self.answers[-1][2]

    async def read_map(self, region, **request):
        return await self.read(READ_MAP, region, **request)

    async def settle(self, cycles=8):
        """Idle until the reads and the model's scheduled outputs are done, then check the totals."""
        traffic, self.traffic = self.traffic, None
        while self.reading is not None:
            await self.step()
        await self.idle(cycles)
        self.traffic = traffic
        self.check_totals = True
        await self.step()

    def summary(self):
        model = self.model
        counts = ", ".join(f"{name} {total}" for name, total in zip(COUNTER_NAMES, self.totals))
        return (f"{self.cycles_checked} cycles checked, {model.tapped} taps, {self.masked_count} masked hits, "
                f"{len(model.nominated)} candidates taken, {len(model.confirmed)} automatic entries, "
                f"{len(self.answers)} reads, confirmations in the table at most {model.confirm_delay} cycles after "
                f"NOW reached their end; steps: {counts}")

