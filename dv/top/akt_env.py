"""Top-level testbench environment for akt_top: drivers, sinks, watchdog and the model check."""

import json
import logging
import os
import pathlib
import pickle
import random
import warnings

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_steps, get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamSink

from akt_check import beats_to_words, check_bank_registers, check_counters, check_fragment
from akt_model import Model, Record, frame_commands, is_accept, readout_cycles
from akt_regs import (ADDR, BANK_COUNTERS, BLOCK_ID, GLOBAL_COUNTERS, LINK_COUNTERS, OKAY, PHYS, SLVERR, SPY,
                      STATUS_CMD_HELD, STATUS_DRAINING, STATUS_IDLE, STATUS_LOADED, bank_counter_addr,
                      global_counter_addr, link_counter_addr, retired_cells_addr)
from akt_traffic import Stimulus, decode_hit

CLOCK_PS = 2500

# A test that sets no cycle budget gets its stimulus, a drain and an allowance
# per command beat. Once a budget is spent the waits fail at their next poll,
# and the cycle loop itself ends a test still running OVERRUN_CYCLES later,
# which is one stuck in a register access or a frame that never ends.
DRAIN_CYCLES = 2000
COMMAND_CYCLES = 600
OVERRUN_CYCLES = 256


class TestFailure(AssertionError):
    pass


def run_option(name, default):
    return int(cocotb.plusargs.get(name, os.environ.get(name, default)))


def signal_int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


class Epoch:
    """Everything seen between two resets."""

    def __init__(self, index, start_time):
        self.index = index
        self.start_time = start_time
        self.record = Record()
        self.transfers = []
        self.reads = []
        self.write_results = []
        self.frames = {PHYS: [], SPY: []}
        self.stimulus = None
        self.busy_cycles = []
        self.ready_cycles = []
        self.enable_xings = []
        self.notes = []


class TopEnv:
    def __init__(self, dut, name, seed=None):
        self.dut = dut
        self.name = name
        self.seed = seed if seed is not None else int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.rng = random.Random(self.seed)
        self.num_links = len(dut.link_valid)
        self.ring_depth = run_option("AKT_RING_DEPTH", 512)
        self.max_trig = run_option("AKT_MAX_TRIG", 16)
        self.report_dir = pathlib.Path(os.environ.get("AKT_REPORT_DIR", "."))
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.log.setLevel(logging.INFO)

        self.budget = 0
        self.overrun = None
        self.cycle = -1
        self.in_reset = True
        self.reset_left = 0
        self.reset_request = None
        self.rst_driven = 0
        self.rst_high = 0
        self.pulse_due = None
        self.reset_pulses = []
        self.period_steps = None
        self.problems = []
        self.epochs = []
        self.epoch = None

        self.stimulus = Stimulus(1, self.num_links)
        self.stimulus_base = 0
        self.model_options = {}
        self.unchecked_invariants = set()
        # pixels that a test plants among the hits, whose words carry no crossing or sequence
        self.free_pixels = set()
        self.check_reads = True
        self.commands = []
        self.command_presented = None
        self.low_strobes = 0
        self.pause = {PHYS: None, SPY: None}
        self.watch_writes = 0
        self.pending_write = None
        self.watch_busy = False
        self.watch_ready = False
        self.last_drive = {}
        self.next_stimulus = None
        self.first_access = None
        self.bank_values = None

        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)
        self.sinks = {
            PHYS: AxiStreamSink(AxiStreamBus.from_prefix(dut, "phys"), dut.clk, dut.rst),
            SPY: AxiStreamSink(AxiStreamBus.from_prefix(dut, "spy"), dut.clk, dut.rst),
        }
        warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")
        for logger in ("cocotb.akt_top.s_axil", "cocotb.akt_top.phys", "cocotb.akt_top.spy", "cocotb.akt_top"):
            logging.getLogger(logger).setLevel(logging.WARNING)

    def rename(self, name):
        """Name the next epoch's checks and reports."""
        self.name = name
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.log.setLevel(logging.INFO)

    async def next_round(self, name, scenario, extra=()):
        """Reset into a new epoch named name with the scenario's stimulus, and program its geometry."""
        self.rename(name)
        self.budget = 0
        await self.reset(4, scenario)
        self.budget = scenario.cycles
        await self.configure(scenario.orbit_len, scenario.latency, scenario.window, scenario.offset,
                             scenario.late_margin, extra)

    # Clock, reset and the cycle loop
    async def start(self, scenario=None, reset_cycles=6):
        self.next_stimulus = scenario.parts() if scenario is not None else None
        dut = self.dut
        dut.rst.value = 1
        self.rst_driven = 1
        self.idle_inputs()
        self.period_steps = get_sim_steps(CLOCK_PS, "ps")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        cocotb.start_soon(self.cycle_loop())
        await self.reset(reset_cycles)

    def idle_inputs(self):
        dut = self.dut
        for name in ("xing_strobe", "xing_bc0", "link_valid", "link_header", "link_error", "link_data",
                     "cmd_tvalid", "cmd_tdata"):
            getattr(dut, name).value = 0
        self.last_drive = {}

    async def reset(self, cycles=4, scenario=None):
        """Hold rst for exactly this many cycles and start a new epoch with the scenario's stimulus."""
        if cycles < 1:
            raise TestFailure(f"{self.name}: a reset of {cycles} cycles")
        if scenario is not None:
            self.next_stimulus = scenario.parts()
        self.close_epoch()
        self.reset_request = cycles
        self.reset_left = cycles
        self.in_reset = True
        while self.in_reset:
            await RisingEdge(self.dut.clk)

    def close_epoch(self):
        if self.epoch is None:
            return
        self.collect_frames()
        self.epoch.record.end_cycle = self.cycle
        self.epoch.stimulus = self.stimulus
        self.epochs.append(self.epoch)

    def open_epoch(self):
        for cls, sink in self.sinks.items():
            while not sink.empty():
                sink.recv_nowait()
                self.log.info("dropped a %s frame that ended across the reset", "spy" if cls else "physics")
        self.epoch = Epoch(len(self.epochs), get_sim_time())
        self.cycle = 0
        self.stimulus = Stimulus(1, self.num_links)
        self.commands = []
        self.command_presented = None
        self.low_strobes = 0
        self.pending_write = None
        self.pause = {PHYS: None, SPY: None}
        self.overrun = None
        if self.next_stimulus is not None:
            self.set_stimulus(*self.next_stimulus)
            self.next_stimulus = None
        if not self.budget:
            self.budget = self.stimulus.cycles + DRAIN_CYCLES + COMMAND_CYCLES * len(self.commands)

    def set_stimulus(self, stimulus, commands=(), pause=None):
        """Drive this stimulus from cycle 0 of the current epoch."""
        self.stimulus = stimulus
        self.commands = list(commands)
        self.commands.sort(key=lambda item: item[0])
        if pause is not None:
            self.pause = pause

    def add_commands(self, items):
        self.commands.extend(items)
        self.commands.sort(key=lambda item: item[0])

    async def cycle_loop(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            self.measure_reset()
            if self.reset_left > 0:
                if not self.in_reset or self.cycle >= 0:
                    self.in_reset = True
                self.idle_inputs()
                if self.rst_driven:
                    self.reset_left -= 1
                if self.reset_left:
                    dut.rst.value = 1
                    self.rst_driven = 1
                    continue

                # rst was sampled high at this edge for the last time
                dut.rst.value = 0
                self.rst_driven = 0
                self.pulse_due = self.reset_request
                self.open_epoch()
                self.drive(0)
                self.drive_first_access()
                self.in_reset = False
                continue
            if self.in_reset:
                continue

            ended = self.cycle
            self.sample(ended)
            if self.first_access is not None and not self.first_access["taken"]:
                self.sample_first_access(ended)
            self.cycle = ended + 1
            if self.budget and self.cycle > self.budget:
                self.problems.append(f"watchdog: cycle budget of {self.budget} spent")
                self.overrun = (self.cycle, self.budget)
                self.budget = 0
            elif self.overrun and self.cycle - self.overrun[0] > OVERRUN_CYCLES:
                raise TestFailure(f"{self.name}: watchdog: cycle budget of {self.overrun[1]} spent at cycle "
                                  f"{self.overrun[0]}, and the test was still waiting on the design "
                                  f"{OVERRUN_CYCLES} cycles later")
            self.drive(self.cycle)

    def measure_reset(self):
        """Count the edges at which rst is sampled high and hold each pulse to the length asked for."""
        if int(self.dut.rst.value):
            self.rst_high += 1
            return
        if self.pulse_due is None and not self.rst_high:
            return
        length, self.rst_high = self.rst_high, 0
        request, self.pulse_due = self.pulse_due, None
        self.reset_pulses.append(length)
        if length != request:
            message = f"{self.name}: rst was high for {length} cycles for a reset of {request}"
            self.problems.append(message)
            raise TestFailure(message)

    def sample(self, cycle):
        dut = self.dut
        ready = signal_int(dut.cmd_tready)
        if ready is None:
            self.problems.append(f"cmd_tready unknown in cycle {cycle}")
            ready = 0
        if self.command_presented is not None and ready:
            word = self.command_presented
            self.epoch.record.commands.append((cycle, word, self.low_strobes))
            self.epoch.transfers.append((cycle, word))
            self.command_presented = None
            self.commands.pop(0)
        strobe = cycle < self.stimulus.cycles and self.stimulus.strobe[cycle]
        if ready:
            self.low_strobes = 0
        elif strobe:
            self.low_strobes += 1
        if self.watch_writes and self.pending_write is not None:
            write = self.pending_write
            if write["aw"] is None and signal_int(dut.s_axil_awvalid) and signal_int(dut.s_axil_awready):
                write["aw"] = cycle
            if write["w"] is None and signal_int(dut.s_axil_wvalid) and signal_int(dut.s_axil_wready):
                write["w"] = cycle
            if write["aw"] is not None and write["w"] is not None and write["cycle"] is None:
                write["cycle"] = max(write["aw"], write["w"])
            elif write["cycle"] is not None and write["b"] is None and signal_int(dut.s_axil_bvalid):
                # a CTRL write takes effect with the first cycle of its BVALID
                write["b"] = cycle
                self.epoch.record.writes.append((write["cycle"], write["addr"], write["data"], write["strb"],
                                                 cycle))
        if self.watch_busy:
            self.epoch.busy_cycles.append((cycle, signal_int(dut.busy)))
        if self.watch_ready:
            self.epoch.ready_cycles.append((cycle, ready))

    # An access presented in the first cycle after reset, driven by hand because the
    # register master only starts one cycle after rst falls
    def request_first_access(self, kind, addr, data=0):
        self.first_access = {"kind": kind, "addr": addr, "data": data, "taken": False, "ar": None, "aw": None,
                             "w": None}

    def drive_first_access(self):
        access = self.first_access
        if access is None:
            return
        dut = self.dut
        if access["kind"] == "read":
            dut.s_axil_araddr.value = access["addr"]
            dut.s_axil_arvalid.value = 1
        else:
            dut.s_axil_awaddr.value = access["addr"]
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wdata.value = access["data"]
            dut.s_axil_wstrb.value = 0xF
            dut.s_axil_wvalid.value = 1

    def sample_first_access(self, cycle):
        access = self.first_access
        dut = self.dut
        if access["kind"] == "read":
            if access["ar"] is None and signal_int(dut.s_axil_arready):
                access["ar"] = cycle
                dut.s_axil_arvalid.value = 0
            access["taken"] = access["ar"] is not None
        else:
            if access["aw"] is None and signal_int(dut.s_axil_awready):
                access["aw"] = cycle
                dut.s_axil_awvalid.value = 0
            if access["w"] is None and signal_int(dut.s_axil_wready):
                access["w"] = cycle
                dut.s_axil_wvalid.value = 0
            if access["aw"] is not None and access["w"] is not None:
                access["taken"] = True
                self.epoch.record.writes.append((max(access["aw"], access["w"]), access["addr"], access["data"], 0xF))
        if cycle > 64 and not access["taken"]:
            self.problems.append(f"the access presented in the first cycle after reset was not taken in 64 cycles")
            access["taken"] = True

    async def first_access_response(self):
        access = self.first_access
        await self.wait_for(lambda: access["taken"], "the first-cycle access", poll=1)
        if access["kind"] == "read":
            channel = self.axil.read_if.r_channel
        else:
            channel = self.axil.write_if.b_channel
        await self.wait_for(lambda: not channel.empty(), "the first-cycle response", poll=1)
        beat = channel.recv_nowait()
        self.first_access = None
        if access["kind"] == "read":
            return access, int(beat.rdata), int(beat.rresp)
        self.epoch.write_results.append((max(access["aw"], access["w"]), access["addr"], access["data"],
                                         int(beat.bresp)))
        return access, None, int(beat.bresp)

    def drive(self, cycle):
        dut = self.dut
        stimulus = self.stimulus
        last = self.last_drive
        if cycle < stimulus.cycles:
            values = (stimulus.strobe[cycle], stimulus.bc0[cycle], stimulus.valid[cycle], stimulus.header[cycle],
                      stimulus.error[cycle])
            data = stimulus.data[cycle] if values[2] else None
        else:
            values = (0, 0, 0, 0, 0)
            data = None
        for name, value in zip(("xing_strobe", "xing_bc0", "link_valid", "link_header", "link_error"), values):
            if last.get(name) != value:
                getattr(dut, name).value = value
                last[name] = value
        if data is not None and last.get("link_data") != data:
            dut.link_data.value = data
            last["link_data"] = data

        if self.command_presented is None and self.commands and self.commands[0][0] <= cycle:
            self.command_presented = self.commands[0][1]
            dut.cmd_tdata.value = self.command_presented
            dut.cmd_tvalid.value = 1
        elif self.command_presented is None and last.get("cmd_tvalid", 1):
            dut.cmd_tvalid.value = 0
        last["cmd_tvalid"] = int(self.command_presented is not None)

        for cls in (PHYS, SPY):
            pattern = self.pause[cls]
            paused = bool(pattern[cycle]) if pattern is not None and cycle < len(pattern) else False
            if self.sinks[cls].pause != paused:
                self.sinks[cls].pause = paused

    # Waiting
    def check_watchdog(self):
        if self.problems and self.problems[-1].startswith("watchdog"):
            raise TestFailure(f"{self.name}: {self.problems[-1]} at cycle {self.cycle}")

    async def wait_cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await RisingEdge(self.dut.clk)
            self.check_watchdog()

    async def wait_until_cycle(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk)
            self.check_watchdog()

    async def wait_for(self, condition, what, poll=8):
        while not condition():
            for _ in range(poll):
                await RisingEdge(self.dut.clk)
            if self.problems and self.problems[-1].startswith("watchdog"):
                raise TestFailure(f"{self.name}: watchdog while waiting for {what} at cycle {self.cycle}")

    # Register access
    async def write(self, name, value, strb_bytes=4, expect=None):
        addr = ADDR[name] if isinstance(name, str) else name
        data = value.to_bytes(4, "little")[:strb_bytes]
        self.pending_write = {"addr": addr, "data": value, "strb": (1 << strb_bytes) - 1, "aw": None, "w": None,
                              "cycle": None, "b": None}
        self.watch_writes += 1
        try:
            response = await self.axil.write(addr, data)
            # the cycle loop may see the last edge after we do
            for _ in range(2):
                if self.pending_write["b"] is not None:
                    break
                await RisingEdge(self.dut.clk)
        finally:
            self.watch_writes -= 1
        write = self.pending_write
        self.pending_write = None
        resp = int(response.resp) if response is not None else None
        if (write["cycle"] is None or write["b"] is None) and response is not None:
            self.problems.append(f"write of {addr:#05x} completed without both handshakes and BVALID seen")
        self.epoch.write_results.append((write["cycle"], addr, value, resp))
        if expect is not None and resp != expect:
            self.problems.append(f"write {value:#x} to {addr:#05x} got response {resp}, expected {expect}")
        return resp

    async def read(self, name, expect_resp=OKAY):
        addr = ADDR[name] if isinstance(name, str) else name
        start = self.cycle
        response = await self.axil.read(addr, 4)
        value = int.from_bytes(response.data, "little")
        resp = int(response.resp)
        self.epoch.reads.append((start, self.cycle, addr, value, resp))
        if expect_resp is not None and resp != expect_resp:
            self.problems.append(f"read of {addr:#05x} got response {resp}, expected {expect_resp}")
        return value

    async def read_bytes(self, addr, length, expect_resp=OKAY):
        """A read of the upper bytes of a word, issued at the unaligned address itself."""
        start = self.cycle
        response = await self.axil.read(addr, length)
        value = int.from_bytes(response.data, "little")
        resp = int(response.resp)
        self.epoch.reads.append((start, self.cycle, addr, value, resp))
        if expect_resp is not None and resp != expect_resp:
            self.problems.append(f"read of {addr:#05x} got response {resp}, expected {expect_resp}")
        return value

    async def configure(self, orbit_len=300, latency=40, window=3, offset=1, late_margin=16, extra=()):
        await self.write("ORBIT_LEN", orbit_len, expect=OKAY)
        await self.write("LATENCY", latency, expect=OKAY)
        await self.write("WINDOW", window | (offset << 8), expect=OKAY)
        await self.write("LATE_MARGIN", late_margin, expect=OKAY)
        for name, value in extra:
            await self.write(name, value, expect=OKAY)

    async def enable(self, at_cycle=None, expect=OKAY):
        if at_cycle is not None:
            await self.wait_until_cycle(at_cycle)
        resp = await self.write("CTRL", 1, expect=expect)
        if resp == OKAY:
            self.epoch.enable_xings.append(await self.read("ENABLE_XING"))
        return resp

    async def disable_and_drain(self, what="drain"):
        await self.write("CTRL", 0, expect=OKAY)
        status = await self.read("STATUS")
        while not status & STATUS_IDLE:
            await self.wait_cycles(32)
            status = await self.read("STATUS")
        return status

    # Fragments
    def collect_frames(self):
        for cls, sink in self.sinks.items():
            while not sink.empty():
                frame = sink.recv_nowait(compact=False)
                self.epoch.frames[cls].append(self.frame_to_beats(frame))

    def frame_to_beats(self, frame):
        data = bytes(frame.tdata)
        keep = frame.tkeep if frame.tkeep else [1] * len(data)
        beats = []
        for index in range(0, len(data), 8):
            tdata = int.from_bytes(data[index:index + 8], "little")
            tkeep = sum(bit << lane for lane, bit in enumerate(keep[index:index + 8]))
            beats.append((tdata, tkeep, int(index + 8 >= len(data))))
        end_cycle = None
        if frame.sim_time_end is not None:
            end_cycle = round((frame.sim_time_end - self.epoch.start_time) / self.period_steps) - 1
        return beats, end_cycle

    def frames_seen(self, cls):
        return len(self.epoch.frames[cls]) + self.sinks[cls].count()

    def accepts(self, epoch=None):
        """Cycle and first word of each accept of either kind, at the transfer that completes it."""
        epoch = epoch or self.epoch
        commands, _ = frame_commands(epoch.transfers, self.num_links)
        return [(cycle, word) for cycle, word, mask in commands if is_accept(word, mask)]

    def accepts_sent(self, cls):
        return sum(1 for _, word in self.accepts() if (word >> 59) & 1 == cls)

    async def wait_fragments(self, all_commands=True):
        try:
            await self.wait_for(lambda: (not all_commands or not self.commands) and all(
                self.frames_seen(cls) >= self.accepts_sent(cls) for cls in (PHYS, SPY)), "every fragment")
        except TestFailure:
            # say how far it got, and check what did arrive
            self.collect_frames()
            for cls, label in ((PHYS, "physics"), (SPY, "spy")):
                self.problems.append(f"{label}: {len(self.epoch.frames[cls])} fragments for {self.accepts_sent(cls)} "
                                     f"accepts, {len(self.commands)} commands not taken, sink "
                                     f"{'in a fragment' if self.sinks[cls].active else 'idle'}")
            self.check_epoch(self.epoch, None, None, drained=False, partial=True)
            self.raise_problems()

    # Reads at the end of a test
    async def read_counters(self):
        values = {name: await self.read(global_counter_addr(name)) for name in GLOBAL_COUNTERS}
        links = []
        for link in range(self.num_links):
            links.append({name: await self.read(link_counter_addr(link, name)) for name in LINK_COUNTERS})
        return values, links

    async def read_bank_registers(self):
        # The bank registers came after the tests' cycle budgets were set, so their reads bring their own
        # allowance, a bound on one register read each, and the watchdog still covers every wait before.
        if self.budget:
            self.budget = max(self.budget, self.cycle) + 8 * len(BANK_COUNTERS + ["RETIRED_CELLS"]) * self.num_links
        banks = []
        for bank in range(self.num_links):
            banks.append({name: await self.read(bank_counter_addr(bank, name)) for name in BANK_COUNTERS})
        retired = [await self.read(retired_cells_addr(bank)) for bank in range(self.num_links)]
        return banks, retired

    async def finish(self, drain=True, check_counters=True, expect_lossless=(), final=True):
        """Wait for every fragment, drain, read back and compare the epoch with the model."""
        await self.wait_fragments()
        status = await self.disable_and_drain() if drain else await self.read("STATUS")
        self.collect_frames()
        counters = await self.read_counters() if check_counters else None
        self.last_counters = counters
        registers = {name: await self.read(name) for name in ("STATUS", "IN_FLIGHT", "USED_CELLS", "LOCKED",
                                                              "ENABLE_XING", "BUILD", "ID")}
        self.bank_values = await self.read_bank_registers() if check_counters else None
        self.check_epoch(self.epoch, counters, registers, expect_lossless=expect_lossless, drained=drain)
        if final:
            self.raise_problems()

    def raise_problems(self):
        if self.problems:
            for line in self.problems[:80]:
                self.log.error(line)
            raise TestFailure(f"{self.name}: {len(self.problems)} problems, first: {self.problems[0]}")

    def check_busy_for_triggers(self, level, latency=4):
        """busy must be high once the triggers in flight have stood at level or more for a few cycles."""
        self.collect_frames()
        epoch = self.epoch
        starts = sorted(cycle for cycle, _ in self.accepts(epoch))
        ends = sorted(end for cls in (PHYS, SPY) for _, end in epoch.frames[cls] if end is not None)
        run = 0
        misses = []
        start_index = end_index = 0
        for cycle, busy in epoch.busy_cycles:
            while start_index < len(starts) and starts[start_index] < cycle:
                start_index += 1
            while end_index < len(ends) and ends[end_index] < cycle:
                end_index += 1
            in_flight = start_index - end_index
            run = run + 1 if in_flight >= level else 0
            if run > latency and not busy:
                misses.append(cycle)
        if misses:
            self.problems.append(f"busy low with {level} or more triggers in flight in {len(misses)} cycles, "
                                 f"first {misses[0]}")
        return len(misses)

    # Model comparison
    def run_model(self, epoch):
        record = epoch.record
        record.strobes = [(cycle, self.stimulus_of(epoch).bc0[cycle])
                          for cycle in range(min(self.stimulus_of(epoch).cycles, self.epoch_end(epoch)))
                          if self.stimulus_of(epoch).strobe[cycle]]
        end = self.epoch_end(epoch)
        record.words = [word for word in self.stimulus_of(epoch).records() if word[0] < end]
        record.fragment_ends = {cls: [end_cycle for _, end_cycle in epoch.frames[cls]] for cls in (PHYS, SPY)}
        model = Model(self.num_links, self.ring_depth, self.max_trig, **self.model_options)
        self.last_model = model
        return model.run(record)

    def stimulus_of(self, epoch):
        return epoch.stimulus if epoch.stimulus is not None else self.stimulus

    def epoch_end(self, epoch):
        return epoch.record.end_cycle if epoch is not self.epoch else self.cycle

    def check_epoch(self, epoch, counters, registers, expect_lossless=(), drained=True, partial=False):
        """Compare an epoch with the model. expect_lossless names the links that must lose nothing."""
        if expect_lossless is True:
            expect_lossless = range(self.num_links)
        lossless = set(expect_lossless or ())
        expect = self.run_model(epoch)
        self.last_expect = expect
        problems = []
        if run_option("AKT_DUMP", 0):
            self.dump_epoch(epoch, counters, registers)

        # register writes
        seen = [(cycle, addr, value, resp) for cycle, addr, value, resp in epoch.write_results if cycle is not None]
        for (cycle, addr, value, resp), (_, _, _, want) in zip(seen, expect.write_responses):
            if want is not None and resp != want:
                problems.append(f"write {value:#x} to {addr:#05x} in cycle {cycle} got {resp}, the model gives {want}")

        # enable crossings, read after each enable
        for index, (seen, want) in enumerate(zip(epoch.enable_xings, expect.enable_xings)):
            if seen != want:
                problems.append(f"ENABLE_XING reads {seen} after enable {index}, the model gives {want}")

        # fragments
        problems += expect.errors
        if self.check_reads:
            problems += self.check_register_reads(epoch, expect)

        def decode(hit):
            link, xing_bits, sequence = decode_hit(hit)
            # a link sending made-up crossings has no window to check its hits against
            if link in self.unchecked_invariants or hit >> 9 in self.free_pixels:
                return None
            return link, xing_bits, sequence

        for cls, label in ((PHYS, "physics"), (SPY, "spy")):
            frames = epoch.frames[cls]
            wanted = expect.fragments[cls]
            if len(frames) != len(wanted) and not (partial and len(frames) <= len(wanted)):
                problems.append(f"{label} port carried {len(frames)} fragments, {len(wanted)} accepts were taken")
            for index, ((beats, _), fragment) in enumerate(zip(frames, wanted)):
                words, packing = beats_to_words(beats)
                lines = packing + check_fragment(fragment, words, self.num_links, decode)
                for line in lines[:6]:
                    problems.append(f"{label} fragment {index}, {fragment.trigger.describe()}: {line}")
                if lossless and not fragment.trigger.expired:
                    for link_expectation in fragment.links:
                        if link_expectation.link in lossless and not link_expectation.exact:
                            problems.append(f"{label} fragment {index} link {link_expectation.link} is not "
                                            f"certain in the model: {link_expectation.note}")

        # in-flight limit on every beat, from the accepts and last beats
        ends = sorted(end for cls in (PHYS, SPY) for _, end in epoch.frames[cls] if end is not None)
        starts = [cycle for cycle, _ in self.accepts(epoch)]
        for cycle, word in epoch.transfers:
            before = sum(1 for other in starts if other < cycle)
            done = sum(1 for end in ends if end < cycle)
            if before - done >= self.max_trig:
                problems.append(f"command beat {word:#018x} taken in cycle {cycle} with {before - done} triggers "
                                f"in flight")

        # counters and registers
        if counters is not None:
            global_values, link_values = counters
            problems += check_counters(expect, global_values, link_values, self.num_links)
            for link, values in enumerate(link_values):
                if link in lossless:
                    lost = {name: values[name] for name in ("QUOTA_DROPS", "POLICE_DROPS", "OVERFLOW_DROPS",
                                                            "LATE_HITS") if values[name]}
                    if lost:
                        problems.append(f"link {link} lost hits: {lost}")
        bank_values, self.bank_values = self.bank_values, None
        if bank_values is not None and counters is not None:
            problems += check_bank_registers(expect, *bank_values)
        if registers is not None:
            if registers["ID"] != BLOCK_ID:
                problems.append(f"ID reads {registers['ID']:#x}")
            build = self.num_links | (self.max_trig << 8) | (self.ring_depth << 16)
            if registers["BUILD"] != build:
                problems.append(f"BUILD reads {registers['BUILD']:#x}, expected {build:#x}")
            if expect.enable_xings and registers["ENABLE_XING"] != expect.enable_xings[-1]:
                problems.append(f"ENABLE_XING reads {registers['ENABLE_XING']}, the model gives "
                                f"{expect.enable_xings[-1]}")
            if drained:
                status = registers["STATUS"]
                if not status & STATUS_IDLE or status & STATUS_DRAINING:
                    problems.append(f"STATUS {status:#x} after the drain")
                if bool(status & STATUS_LOADED) != expect.loaded:
                    problems.append(f"STATUS.LOADED {bool(status & STATUS_LOADED)}, the model gives {expect.loaded}")
                if bool(status & STATUS_CMD_HELD) != (expect.held_word is not None):
                    problems.append(f"STATUS.CMD_HELD {bool(status & STATUS_CMD_HELD)} after the drain, the model "
                                    f"{'holds' if expect.held_word is not None else 'holds no'} command word")
                for name in ("IN_FLIGHT", "USED_CELLS", "LOCKED"):
                    if registers[name]:
                        problems.append(f"{name} reads {registers[name]} after the drain")

        for note in expect.notes:
            self.log.info("model: %s", note)
        self.problems += problems
        self.write_report(epoch, expect, counters)
        return expect

    def check_register_reads(self, epoch, expect):
        """NOW and HORIZON reads against the model, and h never moving back within an enable."""
        problems = []
        model = self.last_model
        horizon = ADDR["HORIZON"]
        previous = None
        for start, end, addr, value, resp in epoch.reads:
            if resp != OKAY:
                continue
            period = next((index for index, (first, last) in enumerate(expect.periods)
                           if first + 2 <= start and (last is None or end < last)), None)
            if addr == ADDR["NOW"]:
                low, high = model.now_bounds(start, end)
                if not low <= value <= high:
                    problems.append(f"NOW read in cycles {start} to {end} gave {value}, the model gives {low}..{high}")
            if addr != horizon or period is None:
                continue
            if previous is not None and previous[0] == period and value < previous[1]:
                problems.append(f"HORIZON moved back from {previous[1]} to {value} in cycle {start}")
            previous = (period, value)
            if not expect.diverged:
                low, high = model.h_bounds(start, end)
                if not low <= value <= high:
                    problems.append(f"HORIZON read in cycles {start} to {end} gave {value}, the model gives "
                                    f"{low}..{high}")
        return problems

    def dump_epoch(self, epoch, counters, registers):
        """Keep what the epoch drove and saw, for a look at a mismatch outside the simulator."""
        state = {"record": epoch.record, "frames": epoch.frames, "transfers": epoch.transfers,
                 "write_results": epoch.write_results, "reads": epoch.reads, "counters": counters,
                 "registers": registers, "build": (self.num_links, self.ring_depth, self.max_trig)}
        self.report_dir.mkdir(parents=True, exist_ok=True)
        with open(self.report_dir / f"{self.name}_epoch{epoch.index}.pickle", "wb") as dump:
            pickle.dump(state, dump)

    def write_report(self, epoch, expect, counters):
        times = sorted(value for value in (readout_cycles(trigger) for trigger in expect.triggers
                                           if not trigger.expired) if value is not None)
        line = {
            "test": self.name,
            "epoch": epoch.index,
            "links": self.num_links,
            "ring_depth": self.ring_depth,
            "max_trig": self.max_trig,
            "cycles": self.epoch_end(epoch),
            "fragments": len(expect.triggers),
            "expired": sum(1 for trigger in expect.triggers if trigger.expired),
            "readout": percentiles(times),
        }
        if counters is not None:
            _, link_values = counters
            line["hits_stored"] = sum(values["HITS_STORED"] for values in link_values)
            line["hits_lost"] = {name: sum(values[name] for values in link_values)
                                 for name in ("QUOTA_DROPS", "POLICE_DROPS", "OVERFLOW_DROPS", "LATE_HITS")}
        self.report_dir.mkdir(parents=True, exist_ok=True)
        with open(self.report_dir / "top_report.jsonl", "a") as report:
            report.write(json.dumps(line) + "\n")
        readout = line["readout"]
        lost = sum(line.get("hits_lost", {}).values()) if "hits_lost" in line else "not read"
        with open(self.report_dir / "readout_report.txt", "a") as report:
            report.write(f"{self.name} (epoch {epoch.index}, {self.num_links} links, ring {self.ring_depth}, "
                         f"{self.max_trig} triggers): {line['cycles']} cycles, {line['fragments']} fragments, "
                         f"{line['expired']} expired, readout p50 {readout.get('p50', '-')} "
                         f"p99.9 {readout.get('p99.9', '-')} max {readout.get('max', '-')} cycles, "
                         f"hits stored {line.get('hits_stored', 'not read')}, hits lost {lost}\n")
        self.log.info("report: %s", line)
        self.last_report = line


def percentiles(values):
    if not values:
        return {"count": 0}
    result = {"count": len(values), "max": values[-1]}
    for label, fraction in (("p50", 0.5), ("p99", 0.99), ("p99.9", 0.999)):
        index = min(len(values) - 1, max(0, int(-(-fraction * len(values) // 1)) - 1))
        result[label] = values[index]
    return result

