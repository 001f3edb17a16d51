"""Bench of the monitors of every link: one model a link, shared write and read ports."""
import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from cycle_watchdog import CycleWatchdog
from monitor_bench import CLOCK_NS, ENTRY_W, PIXEL_MASK, READ_LIMIT, Mismatch, quiet_inputs, value_of
from monitor_model import (COUNTER_NAMES, FOLLOWED, MASK_ENTRIES, NOMINATIONS, NOMINATIONS_LOST, READ_NAMES,
                           TAP_LAG, XING_MASK, MonitorModel, describe, make_hit)

STEP_BITS = len(COUNTER_NAMES)
SHARED = ("hot_interval", "hot_nominate", "hot_threshold", "datapath_rst")
LINK_LEVELS = ("mask_links", "auto_links")
LINK_PULSES = ("restart", "hot_clear", "map_clear")


class LinksBench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.links = int(dut.NUM_LINKS.value)
        self.models = [MonitorModel() for _ in range(self.links)]
        self.watchdog = CycleWatchdog(CLOCK_NS, name)
        self.cycle = 0
        self.now = 0
        self.levels = {"hot_interval": 12, "hot_nominate": 128, "hot_threshold": 64, "datapath_rst": 0,
                       "mask_links": 0, "auto_links": 0}
        self.traffic = None
        self.checking = False
        self.reading = None
        self.answers = []
        self.last_write = None
        self.totals = [[0] * STEP_BITS for _ in range(self.links)]
        self.cycles_checked = 0
        self.outcomes = [collections.deque([{}] * TAP_LAG) for _ in range(self.links)]

    async def start(self):
        quiet_inputs(self.dut)
        cocotb.start_soon(Clock(self.dut.clk, round(CLOCK_NS * 1000), unit="ps").start(start_high=False))
        for _ in range(3):
            await self.step(rst=1)
        self.checking = True

    def fail(self, link, text):
        recent = ", ".join(list(self.models[link].log)[-24:]) if link is not None else ""
        raise Mismatch(f"{self.name} cycle {self.cycle}{'' if link is None else f' link {link}'}: {text}; "
                       f"recent: {recent}")

    def slice(self, word, link, width):
        return (word >> (link * width)) & ((1 << width) - 1)

    def check_outputs(self):
        expected = [model.expected(self.cycle) for model in self.models]
        if not self.checking:
            return
        self.cycles_checked += 1
        entries = value_of(self.dut.entry)
        steps = value_of(self.dut.counter_step)
        mask_on = value_of(self.dut.mask_on)
        if None in (entries, steps, mask_on):
            self.fail(None, "entry, counter_step or mask_on unknown")
        for link, model in enumerate(self.models):
            answers, want_steps, choice = expected[link]
            table = []
            for index in range(MASK_ENTRIES):
                field = self.slice(entries, link * MASK_ENTRIES + index, ENTRY_W)
                valid, automatic = field >> 24, (field >> 23) & 1
                table.append((valid, automatic, field & PIXEL_MASK if valid else None))
            held = [view[2] for view in table if view[0]]
            if len(held) != len(set(held)):
                self.fail(link, f"a pixel is held by two entries: {[describe(view) for view in table]}")
            if (mask_on >> link & 1) != int(model.mask_on):
                self.fail(link, f"mask_on is {mask_on >> link & 1}, the model has {int(model.mask_on)}")
            step = self.slice(steps, link, STEP_BITS)
            fault = model.observe(self.cycle, table, step)
            if fault:
                self.fail(link, fault)
            free = FOLLOWED
            if choice is not None:
                free |= (1 << NOMINATIONS) | (1 << NOMINATIONS_LOST)
                fault = model.choose(self.cycle, choice, step)
                if fault:
                    self.fail(link, fault)
            want = sum(1 << counter for counter in want_steps)
            if step & ~free != want & ~free:
                self.fail(link, f"counter steps {step:#x}, the model expects {want:#x}")
            for counter in range(STEP_BITS):
                self.totals[link][counter] += step >> counter & 1

        writes = [(link, answers["write"]) for link, (answers, _, _) in enumerate(expected) if "write" in answers]
        reads = [(link, answers["read"]) for link, (answers, _, _) in enumerate(expected) if "read" in answers]
        done, refused = value_of(self.dut.write_done), value_of(self.dut.write_refused)
        if not writes:
            if (done, refused) != (0, 0):
                self.fail(None, f"write_done {done} write_refused {refused} with no write open")
        else:
            link, (answer, request, issued) = writes[0]
            seen = "done" if (done, refused) == (1, 0) else "refused" if (done, refused) == (0, 1) else None
            if seen is None or (answer != "either" and seen != answer):
                self.fail(link, f"write_done {done} write_refused {refused}, the model expects {answer}")
            if answer == "either":
                self.models[link].write_answered(seen, answer, request, issued)
        read_done = value_of(self.dut.read_done)
        if read_done != int(bool(reads)):
            self.fail(None, f"read_done is {read_done}, the model expects {len(reads)} answers")
        if reads:
            link, want = reads[0]
            data = value_of(self.dut.read_data)
            kind, index, issued = self.reading
            if data != want:
                self.fail(link, f"{READ_NAMES[kind]} read of {index} seen in cycle {issued} returns "
                          f"{data if data is None else hex(data)}, the model expects {want:#x}")
            self.answers.append((link, kind, index, data))
            self.reading = None

    def set(self, name, value):
        getattr(self.dut, name).value = value

    async def step(self, rst=0, **request):
        await FallingEdge(self.dut.clk)
        if self.checking and value_of(self.dut.now) != self.now:
            self.fail(None, f"NOW is {value_of(self.dut.now)}, the bench expects {self.now}")
        self.check_outputs()
        for name in SHARED + LINK_LEVELS:
            if name in request:
                self.levels[name] = request[name]
        strobe = int(bool(request.get("strobe", 0)))
        hits = request.get("hits", [None] * self.links)
        if rst:
            hits = [None] * self.links
            self.reading = None
            self.last_write = None
        elif "hits" not in request and self.traffic is not None and not self.levels["datapath_rst"]:
            hits, traffic_strobe = self.traffic(self)
            strobe = strobe or traffic_strobe
        write = request.get("write") if not rst else None
        read = request.get("read") if not rst else None
        if write is not None:
            assert self.last_write is None or self.cycle >= self.last_write + 2
            self.last_write = self.cycle
        if read is not None:
            assert self.reading is None
            self.reading = (read[1], read[2], self.cycle)

        masked = tap_valid = masked_entry = tap_data = tap_held = 0
        for link, model in enumerate(self.models):
            drive = {"now": self.now, "datapath_rst": self.levels["datapath_rst"],
                     "mask_link": self.levels["mask_links"] >> link & 1,
                     "auto_link": self.levels["auto_links"] >> link & 1}
            for name in ("hot_interval", "hot_nominate", "hot_threshold"):
                drive[name] = self.levels[name]
            if rst:
                drive["rst"] = 1
            for name in LINK_PULSES:
                if request.get(name, 0) >> link & 1 and not rst:
                    drive[name] = 1
            if write is not None and write[0] == link:
                drive["write"] = write[1:]
            if read is not None and read[0] == link:
                drive["read"] = read[1:]
            # The lane compares the hit now and hands its outcome over
            # TAP_LAG cycles later
            outcome = {}
            pixel = hits[link]
            if pixel is not None:
                word = make_hit(pixel, self.rng.getrandbits(4), self.rng.getrandbits(5))
                match = model.lane_match(pixel)
                if match is not None:
                    outcome["masked"] = match
                else:
                    outcome["tap"] = pixel
                    outcome["tap_word"] = word
                    outcome["tap_held"] = model.holder(pixel) is not None
            self.outcomes[link].append(outcome)
            outcome = self.outcomes[link].popleft()
            if rst:
                self.outcomes[link] = collections.deque([{}] * TAP_LAG)
                outcome = {}
            drive.update(outcome)
            if "masked" in outcome:
                masked |= 1 << link
                masked_entry |= 1 << (link * MASK_ENTRIES + outcome["masked"])
            if "tap" in outcome:
                tap_valid |= 1 << link
                tap_data |= outcome["tap_word"] << (32 * link)
                tap_held |= int(outcome["tap_held"]) << link
            model.end_cycle(self.cycle, drive)

        self.set("rst", int(bool(rst)))
        self.set("datapath_rst", self.levels["datapath_rst"])
        for name in ("hot_interval", "hot_nominate", "hot_threshold", "mask_links", "auto_links"):
            self.set(name, self.levels[name])
        for name in LINK_PULSES:
            self.set(name, 0 if rst else request.get(name, 0))
        self.set("write_valid", int(write is not None))
        if write is not None:
            link, index, set_entry, pixel = write
            self.set("write_link", link)
            self.set("write_entry", index)
            self.set("write_set", int(set_entry))
            self.set("write_pixel", pixel)
        self.set("read_valid", int(read is not None))
        if read is not None:
            self.set("read_link", read[0])
            self.set("read_kind", read[1])
            self.set("read_index", read[2])
        self.set("masked", masked)
        self.set("masked_entry", masked_entry)
        self.set("tap_valid", tap_valid)
        self.set("tap_data", tap_data)
        self.set("tap_held", tap_held)
        self.set("strobe", strobe)
        self.set("now_load", int(bool(rst)))
        self.set("now_value", 0)
        if rst:
            self.now = 0
        elif strobe:
            self.now = (self.now + 1) & XING_MASK
        self.cycle += 1

    async def idle(self, cycles, **request):
        for _ in range(cycles):
            await self.step(**request)

    async def read(self, link, kind, index):
        while self.reading is not None:
            await self.step()
        count = len(self.answers)
        await self.step(read=(link, kind, index))
        with self.watchdog.deadline(READ_LIMIT, f"{READ_NAMES[kind]} read of link {link}"):
            while len(self.answers) == count:
                await self.step()
        return self.answers[-1][3]

    async def write(self, link, index, set_entry, pixel):
        if self.last_write is not None and self.cycle < self.last_write + 2:
            await self.step()
        await self.step(write=(link, index, set_entry, pixel))
        await self.step()

    async def settle(self, cycles=24):
        traffic, self.traffic = self.traffic, None
        while self.reading is not None:
            await self.step()
        await self.idle(cycles)
        self.traffic = traffic

    def summary(self):
        taps = sum(model.tapped for model in self.models)
        return (f"{self.links} links, {self.cycles_checked} cycles checked, {taps} taps, {len(self.answers)} reads, "
                f"steps per link: {self.totals}")
