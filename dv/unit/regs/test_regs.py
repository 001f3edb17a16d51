"""Register block tests, with the C register header as the reference map."""
import random
import re
import subprocess
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cycle_watchdog import CycleWatchdog
from monitor_responder import MonitorResponder

HERE = Path(__file__).resolve().parent
HEADER = HERE.parents[2] / "sw" / "akt_regs.h"
DUMP_SOURCE = HERE / "regs_header_dump.c"
CLOCK_NS = 2.5
# Cycles the register block may take to answer one access, under the
# bench's random backpressure on every channel
ACCESS_CYCLES = 500
OKAY = 0
SLVERR = 2
WORDS = 1024

STAT_INPUTS = [
    "stat_late_hit", "stat_police_drop", "stat_unlocked_drop", "stat_link_error", "stat_locked",
    "stat_orbit_error", "stat_overflow_drop", "stat_cluster_sent", "stat_split_full",
    "stat_split_size", "stat_stored", "stat_stored_link", "stat_quota_drop",
    "stat_quota_drop_link", "stat_accept", "stat_roi_accept", "stat_expired", "stat_cmd_error",
    "stat_cmd_unknown", "stat_in_flight", "stat_busy", "stat_cmd_held", "stat_fragment", "quota_used_cells",
    "xing_loaded", "xing_bcid", "xing_orbit", "xing_now", "xing_horizon", "xing_sealed", "xing_collect",
    "ecc_inject_used", "ecc_data_status", "ecc_data_cell", "ecc_data_syndrome", "ecc_pointer_status",
    "ecc_pointer_cell", "ecc_pointer_syndrome", "ecc_retired",
]
MASTER_INPUTS = [
    "s_axil_awvalid", "s_axil_awaddr", "s_axil_awprot", "s_axil_wvalid", "s_axil_wdata",
    "s_axil_wstrb", "s_axil_bready", "s_axil_arvalid", "s_axil_araddr", "s_axil_arprot",
    "s_axil_rready",
]


@dataclass
class Reg:
    family: str
    name: str
    offset: int
    access: str
    reset: int | None
    low: int | None
    high: int | None


def header_defines():
    """Plain numeric macros of the header."""
    text = HEADER.read_text()
    pairs = re.findall(r"^#define\s+(AKT_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", text, re.M)
    return {name: int(value, 0) for name, value in pairs}


def header_families():
    return set(re.findall(r"^#define\s+AKT_(\w+?)_OFFSET\b", HEADER.read_text(), re.M))


def header_table(num_links, max_trig, ring_depth):
    """Compiles the header with a small C program and reads back its register table."""
    program = Path.cwd() / "regs_header_dump"
    subprocess.run(["cc", "-std=c11", "-O1", "-Wall", "-Wextra", "-pedantic", "-Werror",
                    f"-I{HEADER.parent}", str(DUMP_SOURCE), "-o", str(program)], check=True)
    text = subprocess.run([str(program), str(num_links), str(max_trig), str(ring_depth)],
                          check=True, capture_output=True, text=True).stdout
    table = []
    for line in text.splitlines():
        family, name, offset, access, reset, low, high = line.split()
        table.append(Reg(family, name, int(offset, 0), access,
                         None if reset == "-" else int(reset, 0),
                         None if low == "-" else int(low),
                         None if high == "-" else int(high)))
    return table


def field(value, defines, name):
    mask = defines[f"AKT_{name}_MASK"]
    return (value & mask) >> defines[f"AKT_{name}_SHIFT"]


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.num_links = int(dut.NUM_LINKS.value)
        self.ring_depth = int(dut.RING_DEPTH.value)
        self.max_trig = int(dut.MAX_TRIG.value)
        self.h = header_defines()
        self.table = header_table(self.num_links, self.max_trig, self.ring_depth)
        self.reg = {reg.name: reg for reg in self.table}
        self.total_cells = self.h["AKT_BANK_CELLS"] * self.num_links
        self.master = None
        self.monitors = None
        self.cycle = 0
        self.watchdog = CycleWatchdog(CLOCK_NS, "regs")

    def offset(self, name):
        return self.reg[name].offset

    async def start(self, master=True, reset_cycles=4):
        dut = self.dut
        for name in STAT_INPUTS + MASTER_INPUTS:
            getattr(dut, name).value = 0
        dut.stat_port_idle.value = 3
        dut.rst.value = 1
        self.monitors = MonitorResponder(dut, self.num_links)
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.monitors.start()
        cocotb.start_soon(self._count_cycles())
        if master:
            self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)
        await ClockCycles(dut.clk, reset_cycles)
        dut.rst.value = 0
        await RisingEdge(dut.clk)

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def backpressure(self, seed):
        rng = random.Random(seed)
        for channel in (self.master.write_if.aw_channel, self.master.write_if.w_channel,
                        self.master.write_if.b_channel, self.master.read_if.ar_channel,
                        self.master.read_if.r_channel):
            channel.set_pause_generator(iter(lambda: rng.random() < 0.4, None))

    async def read(self, address):
        with self.watchdog.deadline(ACCESS_CYCLES, f"read of 0x{address:03x}"):
            answer = await self.master.read(address, 4)
        return int.from_bytes(answer.data, "little"), int(answer.resp)

    async def read_ok(self, address):
        value, resp = await self.read(address)
        assert resp == OKAY, f"read of 0x{address:03x} answered {resp}"
        return value

    async def write(self, address, value, width=4):
        with self.watchdog.deadline(ACCESS_CYCLES, f"write of 0x{value:x} to 0x{address:03x}"):
            answer = await self.master.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little")[:width])
        return int(answer.resp)

    async def answered(self, event, queued=1):
        """Wait for the answer of an access queued behind `queued` accesses, the
        one awaited included."""
        with self.watchdog.deadline(ACCESS_CYCLES * queued, "answer of a queued access"):
            await event.wait()

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        assert resp == OKAY, f"write of 0x{value:x} to 0x{address:03x} answered {resp}"

    async def status(self):
        return await self.read_ok(self.offset("STATUS"))

    async def enable(self):
        return await self.write(self.offset("CTRL"), self.h["AKT_CTRL_ENABLE_MASK"])

    async def disable_and_drain(self):
        await self.write_ok(self.offset("CTRL"), 0)
        for _ in range(50):
            if field(await self.status(), self.h, "STATUS_IDLE"):
                return
        raise AssertionError("drain did not end")

    def window_value(self, window, offset):
        return ((window << self.h["AKT_WINDOW_WINDOW_SHIFT"])
                | (offset << self.h["AKT_WINDOW_OFFSET_SHIFT"]))


@cocotb.test()
async def header_offsets_and_reset_values(dut):
    """Every register of the header reads its reset value at its offset."""
    env = Env(dut)
    await env.start()
    families = {reg.family for reg in env.table}
    assert families == header_families(), "header offsets and the dump program disagree"

    for reg in env.table:
        value, resp = await env.read(reg.offset)
        assert resp == OKAY, f"{reg.name} at 0x{reg.offset:03x}: {resp}"
        if reg.access == "WO":
            assert value == 0, f"{reg.name} reads {value:#x}"
        elif reg.reset is not None:
            assert value == reg.reset, f"{reg.name}: {value:#x}, header says {reg.reset:#x}"

    assert await env.status() == env.h["AKT_STATUS_IDLE_MASK"]
    assert await env.read_ok(env.offset("BUILD")) == env.reg["BUILD"].reset
    for name in ["LOCKED", "BCID", "ORBIT", "NOW", "HORIZON", "SEALED", "COLLECT", "USED_CELLS",
                 "IN_FLIGHT"]:
        assert await env.read_ok(env.offset(name)) == 0, name

    assert int(dut.cfg_orbit_len.value) == env.reg["ORBIT_LEN"].reset
    assert int(dut.cfg_latency.value) == env.reg["LATENCY"].reset
    window = env.reg["WINDOW"].reset
    assert int(dut.cfg_window.value) == field(window, env.h, "WINDOW_WINDOW")
    assert int(dut.cfg_offset.value) == field(window, env.h, "WINDOW_OFFSET")
    assert int(dut.cfg_late_margin.value) == env.reg["LATE_MARGIN"].reset
    assert int(dut.cfg_spy_weight.value) == env.reg["SPY_WEIGHT"].reset
    assert int(dut.cfg_police_rate.value) == env.reg["POLICE_RATE"].reset
    assert int(dut.cfg_police_burst.value) == env.reg["POLICE_BURST"].reset
    assert int(dut.cfg_trig_busy_level.value) == env.reg["TRIG_BUSY_LEVEL"].reset
    assert int(dut.cfg_buf_busy_level.value) == env.reg["BUF_BUSY_LEVEL"].reset
    assert int(dut.cfg_run.value) == 0 and int(dut.cfg_active.value) == 0


@cocotb.test()
async def status_fields(dut):
    """Status registers and fields follow their inputs at the header's positions."""
    env = Env(dut)
    await env.start()
    rng = random.Random(11)
    for _ in range(20):
        values = {
            "xing_bcid": rng.randrange(4096), "xing_orbit": rng.getrandbits(32),
            "xing_now": rng.getrandbits(32), "xing_horizon": rng.getrandbits(32),
            "xing_sealed": rng.getrandbits(32), "xing_collect": rng.getrandbits(32),
            "quota_used_cells": rng.randrange(env.total_cells + 1),
            "stat_in_flight": rng.randrange(env.max_trig + 1),
            "stat_locked": rng.getrandbits(env.num_links),
        }
        loaded = rng.getrandbits(1)
        busy = rng.getrandbits(1)
        held = rng.getrandbits(1)
        for name, value in values.items():
            getattr(dut, name).value = value
        dut.xing_loaded.value = loaded
        dut.stat_busy.value = busy
        dut.stat_cmd_held.value = held
        await RisingEdge(dut.clk)
        for name, register in [("xing_bcid", "BCID"), ("xing_orbit", "ORBIT"), ("xing_now", "NOW"),
                               ("xing_horizon", "HORIZON"), ("xing_sealed", "SEALED"),
                               ("xing_collect", "COLLECT"), ("quota_used_cells", "USED_CELLS"),
                               ("stat_in_flight", "IN_FLIGHT"), ("stat_locked", "LOCKED")]:
            assert await env.read_ok(env.offset(register)) == values[name], register
        status = await env.status()
        assert field(status, env.h, "STATUS_IDLE") == 1
        assert field(status, env.h, "STATUS_LOADED") == loaded
        assert field(status, env.h, "STATUS_BUSY") == busy
        assert field(status, env.h, "STATUS_DRAINING") == 0
        assert field(status, env.h, "STATUS_CMD_HELD") == held
        assert status & ~0x1F == 0


@cocotb.test()
async def writable_fields_round_trip(dut):
    """Values written through the header's fields reach the configuration outputs."""
    env = Env(dut)
    await env.start()
    rng = random.Random(5)
    links = env.num_links
    reserve = [rng.randrange(env.total_cells // links + 1) for _ in range(links)]
    cap = [rng.randrange(env.h["AKT_LINK_QUOTA_MAX"] + 1) for _ in range(links)]
    for link in range(links):
        await env.write_ok(env.offset(f"LINK_RESERVE{link}"), reserve[link])
        await env.write_ok(env.offset(f"LINK_CAP{link}"), cap[link])
    for link in range(links):
        assert await env.read_ok(env.offset(f"LINK_RESERVE{link}")) == reserve[link]
        assert await env.read_ok(env.offset(f"LINK_CAP{link}")) == cap[link]
    width = 17
    packed_reserve = int(dut.cfg_link_reserve.value)
    packed_cap = int(dut.cfg_link_cap.value)
    for link in range(links):
        assert (packed_reserve >> (width * link)) & ((1 << width) - 1) == reserve[link]
        assert (packed_cap >> (width * link)) & ((1 << width) - 1) == cap[link]

    await env.write_ok(env.offset("WINDOW"), env.window_value(9, 4))
    assert await env.read_ok(env.offset("WINDOW")) == env.window_value(9, 4)
    assert int(dut.cfg_window.value) == 9 and int(dut.cfg_offset.value) == 4

    outputs = {"ORBIT_LEN": "cfg_orbit_len", "LATENCY": "cfg_latency",
               "LATE_MARGIN": "cfg_late_margin", "SPY_WEIGHT": "cfg_spy_weight",
               "POLICE_RATE": "cfg_police_rate", "POLICE_BURST": "cfg_police_burst",
               "TRIG_BUSY_LEVEL": "cfg_trig_busy_level", "BUF_BUSY_LEVEL": "cfg_buf_busy_level"}
    for name, output in outputs.items():
        reg = env.reg[name]
        for value in (reg.low, reg.high, rng.randint(reg.low, reg.high)):
            await env.write_ok(reg.offset, value)
            assert await env.read_ok(reg.offset) == value, name
            assert int(getattr(dut, output).value) == value, name


@cocotb.test()
async def error_responses(dut):
    """SLVERR for unmapped, read-only, partial-strobe and out-of-range accesses."""
    env = Env(dut)
    await env.start()
    env.backpressure(3)
    mapped = {reg.offset: reg for reg in env.table}

    # Unmapped reads and writes over the whole space
    for word in range(WORDS):
        address = 4 * word
        if address in mapped:
            continue
        value, resp = await env.read(address)
        assert resp == SLVERR and value == 0, f"read 0x{address:03x}: {resp} {value:#x}"
        assert await env.write(address, 0) == SLVERR, f"write 0x{address:03x}"

    # Read-only registers refuse writes and keep their value
    for reg in env.table:
        if reg.access != "RO":
            continue
        before = await env.read_ok(reg.offset)
        assert await env.write(reg.offset, before ^ 0x1) == SLVERR, reg.name
        assert await env.read_ok(reg.offset) == before, reg.name

    # Partial strobes on every writable register
    for reg in env.table:
        if reg.access == "RO":
            continue
        before = await env.read_ok(reg.offset)
        for width in (1, 2, 3):
            assert await env.write(reg.offset, 1, width) == SLVERR, reg.name
        assert await env.write(reg.offset + 1, 1, 1) == SLVERR, reg.name
        assert await env.read_ok(reg.offset) == before, reg.name
    assert int(dut.cfg_run.value) == 0

    # Ranges, just outside and at each end
    for reg in env.table:
        if reg.low is None or reg.access == "WO":
            continue
        before = await env.read_ok(reg.offset)
        bad = [reg.high + 1, 0xFFFFFFFF, 1 << 31]
        if reg.low > 0:
            bad.append(reg.low - 1)
        for value in bad:
            assert await env.write(reg.offset, value) == SLVERR, f"{reg.name} {value:#x}"
            assert await env.read_ok(reg.offset) == before, reg.name
        for value in (reg.low, reg.high, before):
            await env.write_ok(reg.offset, value)
            assert await env.read_ok(reg.offset) == value, reg.name

    # WINDOW fields and reserved bits
    window = env.offset("WINDOW")
    before = await env.read_ok(window)
    for value in [env.window_value(0, 0), env.window_value(1, 0) | 0x10,
                  env.window_value(2, 1) | (1 << 12), env.window_value(3, 1) | (1 << 31)]:
        assert await env.write(window, value) == SLVERR, f"WINDOW {value:#x}"
    assert await env.read_ok(window) == before
    await env.write_ok(window, env.window_value(15, 15))
    await env.write_ok(window, env.window_value(1, 0))
    await env.write_ok(window, before)

    # CTRL and RESYNC reserved bits
    assert await env.write(env.offset("CTRL"), 1 << 2) == SLVERR
    assert await env.write(env.offset("CTRL"), (1 << 31) | 1) == SLVERR
    assert int(dut.cfg_run.value) == 0
    if env.num_links < 32:
        assert await env.write(env.offset("RESYNC"), 1 << env.num_links) == SLVERR


@cocotb.test()
async def geometry_blocked_while_not_idle(dut):
    """Geometry writes get SLVERR from ENABLE until the drain has ended."""
    env = Env(dut)
    await env.start()
    rng = random.Random(7)
    await consistent_geometry(env)
    geometry = [reg for reg in env.table if reg.access == "IDLE"]
    anytime = [reg for reg in env.table if reg.access == "RW"]
    saved = {reg.name: await env.read_ok(reg.offset) for reg in geometry}

    assert await env.enable() == OKAY
    assert field(await env.status(), env.h, "STATUS_IDLE") == 0
    assert int(dut.cfg_run.value) == 1 and int(dut.cfg_active.value) == 1

    async def refused():
        for reg in geometry:
            value = env.window_value(2, 0) if reg.name == "WINDOW" else (reg.low + reg.high) // 2
            assert await env.write(reg.offset, value) == SLVERR, reg.name
            assert await env.read_ok(reg.offset) == saved[reg.name], reg.name

    await refused()
    for reg in anytime:
        value = rng.randint(reg.low, reg.high)
        await env.write_ok(reg.offset, value)
        assert await env.read_ok(reg.offset) == value

    # Drain held by a trigger in flight and a busy port, with a command word kept through it
    dut.stat_in_flight.value = 3
    dut.stat_port_idle.value = 1
    dut.stat_cmd_held.value = 1
    await env.write_ok(env.offset("CTRL"), 0)
    assert int(dut.cfg_run.value) == 0
    for _ in range(5):
        status = await env.status()
        assert field(status, env.h, "STATUS_DRAINING") == 1
        assert field(status, env.h, "STATUS_IDLE") == 0
        assert field(status, env.h, "STATUS_CMD_HELD") == 1
    assert int(dut.cfg_active.value) == 1
    await refused()
    assert await env.enable() == SLVERR
    assert int(dut.cfg_run.value) == 0
    assert await env.read_ok(env.offset("CTRL")) == 0

    dut.stat_in_flight.value = 0
    await ClockCycles(dut.clk, 20)
    assert int(dut.cfg_active.value) == 1
    dut.stat_in_flight.value = 2
    dut.stat_port_idle.value = 3
    await ClockCycles(dut.clk, 20)
    assert int(dut.cfg_active.value) == 1
    dut.stat_in_flight.value = 0
    for _ in range(20):
        if int(dut.cfg_active.value) == 0:
            break
        await RisingEdge(dut.clk)
    assert int(dut.cfg_active.value) == 0
    status = await env.status()
    assert field(status, env.h, "STATUS_IDLE") == 1
    assert field(status, env.h, "STATUS_DRAINING") == 0
    assert field(status, env.h, "STATUS_CMD_HELD") == 1
    dut.stat_cmd_held.value = 0
    for reg in geometry:
        await env.write_ok(reg.offset, saved[reg.name])


async def consistent_geometry(env):
    """Shortens the retention so that the set passes at every ring depth."""
    latency = min(env.reg["LATENCY"].reset, env.ring_depth - env.h["AKT_RING_GUARD"] - 3 - 16)
    await env.write_ok(env.offset("LATENCY"), latency)
    for link in range(env.num_links):
        await env.write_ok(env.offset(f"LINK_RESERVE{link}"),
                           min(env.reg[f"LINK_RESERVE{link}"].reset,
                               env.total_cells // env.num_links))
    return latency


@cocotb.test()
async def consistency_check_at_enable(dut):
    """Each inconsistent set fails ENABLE with SLVERR and leaves the block disabled."""
    env = Env(dut)
    await env.start()
    h = env.h
    limit = env.ring_depth - h["AKT_RING_GUARD"]
    ctrl = env.offset("CTRL")
    enable_xing = env.offset("ENABLE_XING")
    window_reg = env.offset("WINDOW")

    async def program(orbit_len, latency, window, offset, margin, reserves):
        await env.write_ok(env.offset("ORBIT_LEN"), orbit_len)
        await env.write_ok(env.offset("LATENCY"), latency)
        await env.write_ok(window_reg, env.window_value(window, offset))
        await env.write_ok(env.offset("LATE_MARGIN"), margin)
        for link, reserve in enumerate(reserves):
            await env.write_ok(env.offset(f"LINK_RESERVE{link}"), reserve)

    async def attempt(expect_ok, label):
        dut.xing_now.value = random.getrandbits(32)
        before = await env.read_ok(enable_xing)
        resp = await env.write(ctrl, h["AKT_CTRL_ENABLE_MASK"])
        status = await env.status()
        if expect_ok:
            assert resp == OKAY, f"{label}: refused"
            assert field(status, h, "STATUS_IDLE") == 0
            await env.disable_and_drain()
        else:
            assert resp == SLVERR, f"{label}: accepted"
            assert field(status, h, "STATUS_IDLE") == 1
            assert int(dut.cfg_run.value) == 0 and int(dut.cfg_active.value) == 0
            assert await env.read_ok(ctrl) == 0
            assert await env.read_ok(enable_xing) == before

    share = env.total_cells // env.num_links
    good = dict(orbit_len=3000, window=3, offset=1, margin=16, reserves=[share] * env.num_links)
    latency = limit - 3 - 16

    await program(latency=latency, **good)
    await attempt(True, "reference set")

    # OFFSET against WINDOW
    await env.write_ok(window_reg, env.window_value(3, 3))
    await attempt(False, "OFFSET = WINDOW")
    await env.write_ok(window_reg, env.window_value(3, 2))
    await attempt(True, "OFFSET = WINDOW - 1")
    await env.write_ok(window_reg, env.window_value(3, 1))

    # LATENCY against WINDOW
    await program(orbit_len=3000, latency=2, window=3, offset=0, margin=0,
                  reserves=good["reserves"])
    await attempt(False, "LATENCY < WINDOW")
    await env.write_ok(env.offset("LATENCY"), 3)
    await attempt(True, "LATENCY = WINDOW")

    # Retention against the ring
    await program(latency=latency + 1, **good)
    await attempt(False, "retention = RING_DEPTH - 7")
    await env.write_ok(env.offset("LATENCY"), latency)
    await attempt(True, "retention = RING_DEPTH - 8")
    await env.write_ok(env.offset("LATE_MARGIN"), 17)
    await attempt(False, "LATE_MARGIN over the ring")
    await env.write_ok(env.offset("LATE_MARGIN"), 16)

    # ORBIT_LEN against the retention
    retention = latency + 3 + 16
    await env.write_ok(env.offset("ORBIT_LEN"), retention)
    await attempt(False, "ORBIT_LEN = retention")
    await env.write_ok(env.offset("ORBIT_LEN"), retention + 1)
    await attempt(True, "ORBIT_LEN = retention + 1")
    await env.write_ok(env.offset("ORBIT_LEN"), 3000)

    # Reserves against the cells of the build
    last = f"LINK_RESERVE{env.num_links - 1}"
    await env.write_ok(env.offset(last), share + 1)
    await attempt(False, "reserves one over")
    await env.write_ok(env.offset(last), share)
    await attempt(True, "reserves equal to the total")
    await env.write_ok(env.offset("LINK_RESERVE0"), h["AKT_LINK_QUOTA_MAX"])
    await attempt(False, "one reserve at its maximum")
    await env.write_ok(env.offset("LINK_RESERVE0"), share)

    # A geometry write and ENABLE issued back to back: ENABLE must see the new value
    for value, expect_ok in ((latency + 1, False), (latency, True)):
        geometry = env.master.init_write(env.offset("LATENCY"), value.to_bytes(4, "little"))
        enable = env.master.init_write(ctrl, h["AKT_CTRL_ENABLE_MASK"].to_bytes(4, "little"))
        await env.answered(geometry, 2)
        await env.answered(enable, 2)
        assert int(geometry.data.resp) == OKAY
        assert int(enable.data.resp) == (OKAY if expect_ok else SLVERR), f"pipelined {value}"
        if expect_ok:
            await env.disable_and_drain()

    # Reset geometry passes only where the ring holds its retention
    await env.write_ok(env.offset("LATENCY"), env.reg["LATENCY"].reset)
    reset_retention = env.reg["LATENCY"].reset + 3 + 16
    await attempt(reset_retention <= limit, "reset LATENCY")


@cocotb.test()
async def enable_crossing_and_pulses(dut):
    """ENABLE_XING is NOW + 1 in the cycle the ENABLE write was taken; RESYNC and ORBIT_LEN pulse once."""
    env = Env(dut)
    await env.start()
    await consistent_geometry(env)
    h = env.h

    async def moving_now(samples):
        value = 0xFFFFFFF0
        while True:
            await RisingEdge(dut.clk)
            dut.xing_now.value = value & 0xFFFFFFFF
            await ReadOnly()
            samples.append((value & 0xFFFFFFFF,
                            int(dut.s_axil_awvalid.value) & int(dut.s_axil_awready.value),
                            int(dut.s_axil_wvalid.value) & int(dut.s_axil_wready.value),
                            int(dut.s_axil_bvalid.value)))
            value += 1

    async def record_pulses(log):
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            log.append((int(dut.cfg_resync.value), int(dut.cfg_orbit_len_written.value)))

    async def enable_at_moving_now(after_geometry):
        """Enable while NOW steps every cycle."""
        samples = []
        mover = cocotb.start_soon(moving_now(samples))
        if after_geometry:
            # The consistency check holds a CTRL write that follows a geometry write
            await env.write_ok(env.offset("LATE_MARGIN"), env.reg["LATE_MARGIN"].reset)
        resp = await env.enable()
        await RisingEdge(dut.clk)
        mover.cancel()
        assert resp == OKAY
        aw = max(index for index, sample in enumerate(samples) if sample[1])
        w = max(index for index, sample in enumerate(samples) if sample[2])
        taken = max(aw, w)
        bvalid = next(index for index in range(taken + 1, len(samples)) if samples[index][3])
        expected = (samples[taken][0] + 1) & 0xFFFFFFFF
        assert await env.read_ok(env.offset("ENABLE_XING")) == expected
        assert int(dut.cfg_enable_xing.value) == expected
        assert bvalid > taken
        await env.disable_and_drain()

    await enable_at_moving_now(False)
    await enable_at_moving_now(True)

    # Writing ENABLE again while enabled keeps e, and so does the drain
    pulses = []
    dut.xing_now.value = 0x12345678
    assert await env.enable() == OKAY
    expected = 0x12345679
    assert await env.read_ok(env.offset("ENABLE_XING")) == expected
    dut.xing_now.value = 0xFFFFFFFF
    assert await env.enable() == OKAY
    assert await env.read_ok(env.offset("ENABLE_XING")) == expected
    await env.disable_and_drain()
    assert await env.read_ok(env.offset("ENABLE_XING")) == expected
    assert await env.enable() == OKAY
    assert await env.read_ok(env.offset("ENABLE_XING")) == 0
    await env.disable_and_drain()

    recorder = cocotb.start_soon(record_pulses(pulses))
    mask = (1 << env.num_links) - 1
    pattern = 0xA5A5A5A5 & mask
    await env.write_ok(env.offset("RESYNC"), pattern)
    await env.write_ok(env.offset("RESYNC"), 1 << (env.num_links - 1))
    assert await env.read_ok(env.offset("RESYNC")) == 0
    await env.write_ok(env.offset("ORBIT_LEN"), 3000)
    await env.write_ok(env.offset("ORBIT_LEN"), 3000)
    assert await env.write(env.offset("ORBIT_LEN"), 0) == SLVERR
    assert await env.enable() == OKAY
    assert await env.write(env.offset("ORBIT_LEN"), 2000) == SLVERR
    await ClockCycles(dut.clk, 3)
    recorder.cancel()
    resyncs = [value for value, _ in pulses if value]
    assert resyncs == [pattern, 1 << (env.num_links - 1)], resyncs
    assert sum(written for _, written in pulses) == 2


@cocotb.test()
async def enable_crossing_of_a_held_write(dut):
    """A CTRL write held back after its handshake still takes e from NOW in the handshake cycle.

    The consistency check holds a CTRL write that comes right after a geometry
    write, and a write response not yet taken holds the next write.
    """
    env = Env(dut)
    await env.start(master=False)
    latency = min(env.reg["LATENCY"].reset, env.ring_depth - env.h["AKT_RING_GUARD"] - 3 - 16)
    enable = env.h["AKT_CTRL_ENABLE_MASK"]
    writes = [("LATENCY", latency)] + [(f"LINK_RESERVE{link}", min(env.reg[f"LINK_RESERVE{link}"].reset,
                                                                    env.total_cells // env.num_links))
                                       for link in range(env.num_links)]

    async def cycle(now, aw=None, w=None, bready=1):
        """One cycle with NOW and the master's signals; returns what the slave showed in it."""
        await RisingEdge(dut.clk)
        dut.xing_now.value = now & 0xFFFFFFFF
        dut.s_axil_bready.value = bready
        if aw is not None:
            dut.s_axil_awvalid.value = 1
            dut.s_axil_awaddr.value = aw
        else:
            dut.s_axil_awvalid.value = 0
        if w is not None:
            dut.s_axil_wvalid.value = 1
            dut.s_axil_wdata.value = w
            dut.s_axil_wstrb.value = 0xF
        else:
            dut.s_axil_wvalid.value = 0
        await ReadOnly()
        return (int(dut.s_axil_awready.value), int(dut.s_axil_wready.value), int(dut.s_axil_bvalid.value),
                int(dut.s_axil_bresp.value))

    async def write(address, data, now, bready_after=0):
        """Present a write until taken; return its handshake cycle's NOW."""
        taken_now = None
        aw_pending = w_pending = True
        with env.watchdog.deadline(ACCESS_CYCLES, f"handshake of a write to 0x{address:03x}"):
            while aw_pending or w_pending:
                awready, wready, _, _ = await cycle(now, address if aw_pending else None,
                                                    data if w_pending else None, bready=0 if bready_after else 1)
                if aw_pending and awready:
                    aw_pending = False
                if w_pending and wready:
                    w_pending = False
                taken_now = now
                now += 1
        return taken_now, now

    async def response(now, delay=0):
        """Wait for BVALID, hold BREADY low for delay cycles, then take it."""
        waited = 0
        with env.watchdog.deadline(ACCESS_CYCLES + delay, "write response"):
            while True:
                _, _, bvalid, bresp = await cycle(now, bready=int(waited >= delay))
                now += 1
                if bvalid:
                    if waited >= delay:
                        return bresp, now
                    waited += 1

    now = 0x7FFFFFF0
    for case, (name, value) in enumerate(writes[:2]):
        # Geometry write and CTRL write back to back, the second one held by the check
        _, now = await write(env.offset(name), value, now)
        bresp, now = await response(now)
        assert bresp == OKAY
        taken, now = await write(env.offset("CTRL"), enable, now)
        bresp, now = await response(now)
        assert bresp == OKAY
        await cycle(now)
        assert int(dut.cfg_enable_xing.value) == (taken + 1) & 0xFFFFFFFF, (
            f"case {case}: enable crossing {int(dut.cfg_enable_xing.value):#x}, NOW at the handshake {taken:#x}")
        now += 1
        _, now = await write(env.offset("CTRL"), 0, now)
        _, now = await response(now)
        for _ in range(20):
            await cycle(now)
            now += 1

    # A CTRL write taken while the previous response waits for BREADY
    for name, value in writes[2:]:
        _, now = await write(env.offset(name), value, now)
        _, now = await response(now)
    _, now = await write(env.offset("LATENCY"), latency, now, bready_after=1)
    for _ in range(6):
        await cycle(now, bready=0)
        now += 1
    taken, now = await write(env.offset("CTRL"), enable, now, bready_after=1)
    for _ in range(5):
        await cycle(now, bready=0)
        now += 1
    _, now = await response(now)
    bresp, now = await response(now)
    assert bresp == OKAY
    await cycle(now)
    assert int(dut.cfg_enable_xing.value) == (taken + 1) & 0xFFFFFFFF, (
        f"held response: enable crossing {int(dut.cfg_enable_xing.value):#x}, NOW at the handshake {taken:#x}")


GLOBAL_EVENTS = {
    "CNT_ACCEPT": ("stat_accept", 0), "CNT_FRAG_PHYS": ("stat_fragment", 0),
    "CNT_FRAG_SPY": ("stat_fragment", 1), "CNT_EXPIRED": ("stat_expired", 0),
    "CNT_CMD_ERROR": ("stat_cmd_error", 0), "CNT_CMD_UNKNOWN": ("stat_cmd_unknown", 0),
    "CNT_ORBIT_ERROR": ("stat_orbit_error", 0), "CNT_ROI_ACCEPT": ("stat_roi_accept", 0),
}


LINK_EVENTS = {
    "POLICE_DROP": "stat_police_drop", "OVERFLOW_DROP": "stat_overflow_drop",
    "LATE": "stat_late_hit", "ERROR": "stat_link_error", "UNLOCKED_DROP": "stat_unlocked_drop",
    "CLUSTERS_SENT": "stat_cluster_sent", "SPLITS_FULL": "stat_split_full",
    "SPLITS_SIZE": "stat_split_size",
}


@cocotb.test()
async def counters_follow_events(dut):
    """Each event lands in the header's counter; bank events of one link add up."""
    env = Env(dut)
    await env.start()
    rng = random.Random(21)
    links = env.num_links
    expected = {reg.name: 0 for reg in env.table if reg.family.endswith("COUNTER")}

    for _ in range(300):
        drive = {}
        for name, (signal, bit) in GLOBAL_EVENTS.items():
            fire = int(rng.random() < 0.3)
            drive[signal] = drive.get(signal, 0) | (fire << bit)
            expected[name] += fire
        for signal, value in drive.items():
            getattr(dut, signal).value = value

        for suffix, signal in LINK_EVENTS.items():
            bits = rng.getrandbits(links)
            getattr(dut, signal).value = bits
            for link in range(links):
                expected[f"LINK{link}_CNT_{suffix}"] += (bits >> link) & 1

        for valid_name, link_name, suffix in [("stat_stored", "stat_stored_link", "STORED"),
                                              ("stat_quota_drop", "stat_quota_drop_link",
                                               "QUOTA_DROP")]:
            # Favour a few links so that several banks report one link in a cycle
            hot = rng.randrange(links)
            valid = rng.getrandbits(links)
            packed = 0
            for bank in range(links):
                link = hot if rng.random() < 0.6 else rng.randrange(links)
                packed |= link << (4 * bank)
                if (valid >> bank) & 1:
                    expected[f"LINK{link}_CNT_{suffix}"] += 1
            getattr(dut, valid_name).value = valid
            getattr(dut, link_name).value = packed
        await RisingEdge(dut.clk)

    for name in STAT_INPUTS:
        if name.startswith("stat_") and name not in ("stat_in_flight", "stat_locked"):
            getattr(dut, name).value = 0
    await ClockCycles(dut.clk, 3)
    for name, value in expected.items():
        assert await env.read_ok(env.offset(name)) == value, f"{name}: expected {value}"

    # All banks at one link in every cycle
    for link in (0, links - 1):
        dut.stat_stored_link.value = sum(link << (4 * bank) for bank in range(links))
        dut.stat_stored.value = (1 << links) - 1
        await ClockCycles(dut.clk, 10)
        dut.stat_stored.value = 0
        await ClockCycles(dut.clk, 3)
        expected[f"LINK{link}_CNT_STORED"] += 10 * links
        assert await env.read_ok(env.offset(f"LINK{link}_CNT_STORED")) == \
            expected[f"LINK{link}_CNT_STORED"]


async def count_an_event(dut):
    """One accept, counted ahead of a deposit into the counter flops, because the register checker
    expects every counter to stay at zero from a reset to the first event after it."""
    dut.stat_accept.value = 1
    await RisingEdge(dut.clk)
    dut.stat_accept.value = 0
    await ClockCycles(dut.clk, 3)


@cocotb.test()
async def counters_saturate(dut):
    """Counters stop at 0xFFFFFFFF, including several increments in one cycle."""
    env = Env(dut)
    await env.start()
    links = env.num_links
    counters = dut.u_regs.u_counters
    near = 0xFFFFFFFF - 5
    await count_an_event(dut)
    # Preload every counter close to the top (testbench deposit into the counter flops)
    globals_count = env.h["AKT_NUM_GLOBAL_COUNTERS"]
    per_link = env.h["AKT_NUM_LINK_COUNTERS"]
    counters.global_count.value = sum(near << (32 * index) for index in range(globals_count))
    counters.link_count.value = sum(near << (32 * index) for index in range(per_link * links))
    per_cluster = env.h["AKT_NUM_CLUSTER_COUNTERS"]
    counters.cluster_count.value = sum(near << (32 * index)
                                       for index in range(per_cluster * links))
    await RisingEdge(dut.clk)

    dut.stat_accept.value = 1
    dut.stat_fragment.value = 3
    dut.stat_late_hit.value = (1 << links) - 1
    dut.stat_stored_link.value = 0
    dut.stat_stored.value = (1 << links) - 1
    await ClockCycles(dut.clk, 4)
    dut.stat_accept.value = 0
    dut.stat_fragment.value = 0
    dut.stat_late_hit.value = 0
    dut.stat_stored.value = 0
    await ClockCycles(dut.clk, 3)
    assert await env.read_ok(env.offset("CNT_ACCEPT")) == near + 4
    assert await env.read_ok(env.offset("CNT_FRAG_PHYS")) == near + 4
    assert await env.read_ok(env.offset("CNT_EXPIRED")) == near
    assert await env.read_ok(env.offset("LINK0_CNT_STORED")) == 0xFFFFFFFF
    assert await env.read_ok(env.offset("LINK1_CNT_STORED")) == near

    dut.stat_accept.value = 1
    dut.stat_late_hit.value = (1 << links) - 1
    dut.stat_cluster_sent.value = (1 << links) - 1
    dut.stat_split_size.value = 1
    await ClockCycles(dut.clk, 10)
    dut.stat_accept.value = 0
    dut.stat_late_hit.value = 0
    dut.stat_cluster_sent.value = 0
    dut.stat_split_size.value = 0
    await ClockCycles(dut.clk, 3)
    assert await env.read_ok(env.offset("CNT_ACCEPT")) == 0xFFFFFFFF
    for link in range(links):
        assert await env.read_ok(env.offset(f"LINK{link}_CNT_LATE")) == 0xFFFFFFFF
        assert await env.read_ok(env.offset(f"LINK{link}_CNT_CLUSTERS_SENT")) == 0xFFFFFFFF
        assert await env.read_ok(env.offset(f"LINK{link}_CNT_SPLITS_FULL")) == near
    assert await env.read_ok(env.offset("LINK0_CNT_SPLITS_SIZE")) == 0xFFFFFFFF
    assert await env.read_ok(env.offset(f"LINK{links - 1}_CNT_SPLITS_SIZE")) == near

    await env.write_ok(env.offset("CTRL"), env.h["AKT_CTRL_COUNTER_CLEAR_MASK"])
    assert await env.read_ok(env.offset("CTRL")) == 0
    for reg in env.table:
        if reg.family.endswith("COUNTER"):
            assert await env.read_ok(reg.offset) == 0, reg.name


class RawMaster:
    """Drives the AXI4-Lite signals by hand, for cycle-exact cases."""

    def __init__(self, dut):
        self.dut = dut

    def request_write(self, address, data, strobe=0xF):
        self.dut.s_axil_awvalid.value = 1
        self.dut.s_axil_awaddr.value = address
        self.dut.s_axil_wvalid.value = 1
        self.dut.s_axil_wdata.value = data
        self.dut.s_axil_wstrb.value = strobe

    def request_read(self, address):
        self.dut.s_axil_arvalid.value = 1
        self.dut.s_axil_araddr.value = address

    async def write(self, address, data):
        dut = self.dut
        self.request_write(address, data)
        dut.s_axil_bready.value = 1
        aw_done = w_done = False
        for _ in range(50):
            await RisingEdge(dut.clk)
            aw_done = aw_done or bool(dut.s_axil_awvalid.value and dut.s_axil_awready.value)
            w_done = w_done or bool(dut.s_axil_wvalid.value and dut.s_axil_wready.value)
            if aw_done:
                dut.s_axil_awvalid.value = 0
            if w_done:
                dut.s_axil_wvalid.value = 0
            if int(dut.s_axil_bvalid.value):
                resp = int(dut.s_axil_bresp.value)
                await RisingEdge(dut.clk)
                dut.s_axil_bready.value = 0
                return resp
        raise AssertionError("no write response")

    async def read(self, address):
        dut = self.dut
        self.request_read(address)
        dut.s_axil_rready.value = 1
        for _ in range(50):
            await RisingEdge(dut.clk)
            if dut.s_axil_arvalid.value and dut.s_axil_arready.value:
                dut.s_axil_arvalid.value = 0
            if int(dut.s_axil_rvalid.value):
                value = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
                await RisingEdge(dut.clk)
                dut.s_axil_rready.value = 0
                return value
        raise AssertionError("no read response")


@cocotb.test()
async def counter_clear_wins(dut):
    """An event sampled at the edge that performs the clear is lost; later ones count."""
    env = Env(dut)
    await env.start(master=False)
    raw = RawMaster(dut)
    rng = random.Random(8)
    clear = env.h["AKT_CTRL_COUNTER_CLEAR_MASK"]
    links = env.num_links
    all_banks = (1 << links) - 1
    dut.stat_stored_link.value = 0

    for trial in range(8):
        # Events every cycle in the first trials, random ones later
        density = 1.0 if trial < 3 else 0.5
        dut.stat_accept.value = 1
        dut.stat_stored.value = all_banks
        await ClockCycles(dut.clk, 5)

        dut.s_axil_awvalid.value = 1
        dut.s_axil_awaddr.value = env.offset("CTRL")
        dut.s_axil_wvalid.value = 1
        dut.s_axil_wdata.value = clear
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_bready.value = 1
        sampled = []
        clear_index = None
        tail = rng.randint(0, 6)
        with env.watchdog.deadline(ACCESS_CYCLES + tail, "counter clear write"):
            while clear_index is None or len(sampled) <= clear_index + tail:
                await RisingEdge(dut.clk)
                # Values read here are the ones this edge sampled
                sampled.append((int(dut.stat_accept.value), int(dut.stat_stored.value)))
                if dut.s_axil_awready.value:
                    dut.s_axil_awvalid.value = 0
                if dut.s_axil_wready.value:
                    dut.s_axil_wvalid.value = 0
                if clear_index is None and int(dut.s_axil_bvalid.value):
                    clear_index = len(sampled) - 2
                    dut.s_axil_bready.value = 0
                fire = rng.random() < density
                dut.stat_accept.value = int(fire)
                dut.stat_stored.value = all_banks if fire else 0
        dut.stat_accept.value = 0
        dut.stat_stored.value = 0
        await ClockCycles(dut.clk, 3)

        later = sampled[clear_index + 1:]
        expected_accept = sum(accept for accept, _ in later)
        expected_stored = sum(bin(stored).count("1") for _, stored in later)
        assert sampled[clear_index][0] == 1 or trial >= 3
        assert await raw.read(env.offset("CNT_ACCEPT")) == (expected_accept, OKAY), \
            f"trial {trial}: {len(later)} edges after the clear"
        assert await raw.read(env.offset("LINK0_CNT_STORED")) == (expected_stored, OKAY)


@cocotb.test()
async def reset_in_mid_access(dut):
    """Reset drops open requests and answers; the first cycle after reset takes a request."""
    env = Env(dut)
    await env.start(master=False)
    raw = RawMaster(dut)
    latency = env.offset("LATENCY")
    latency_reset = env.reg["LATENCY"].reset

    async def hold_reset(cycles):
        dut.rst.value = 1
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            assert not int(dut.s_axil_awready.value) and not int(dut.s_axil_wready.value)
            assert not int(dut.s_axil_arready.value)
            assert not int(dut.s_axil_bvalid.value) and not int(dut.s_axil_rvalid.value)
        dut.rst.value = 0

    # Write taken, reset before it is performed
    raw.request_write(latency, 77)
    dut.s_axil_bready.value = 0
    await RisingEdge(dut.clk)
    assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    await hold_reset(3)
    await ClockCycles(dut.clk, 3)
    assert not int(dut.s_axil_bvalid.value)
    assert await raw.read(latency) == (latency_reset, OKAY)

    # Response waiting on BREADY when reset comes
    raw.request_write(latency, 78)
    for _ in range(4):
        await RisingEdge(dut.clk)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
    assert int(dut.s_axil_bvalid.value)
    await hold_reset(2)
    await ClockCycles(dut.clk, 3)
    assert not int(dut.s_axil_bvalid.value)
    assert await raw.read(latency) == (latency_reset, OKAY)

    # Read data waiting on RREADY when reset comes
    dut.s_axil_rready.value = 0
    raw.request_read(env.offset("ID"))
    for _ in range(4):
        await RisingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0
    assert int(dut.s_axil_rvalid.value)
    await hold_reset(2)
    await ClockCycles(dut.clk, 3)
    assert not int(dut.s_axil_rvalid.value)

    # Requests held through reset are taken in the first cycle after it
    dut.rst.value = 1
    await RisingEdge(dut.clk)
    raw.request_write(latency, 91)
    raw.request_read(env.offset("ID"))
    await ClockCycles(dut.clk, 2)
    dut.rst.value = 0
    await ReadOnly()
    assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value)
    assert int(dut.s_axil_arready.value)
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 0
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_bvalid.value) and int(dut.s_axil_bresp.value) == OKAY
    assert not int(dut.s_axil_rvalid.value)
    await RisingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    await ReadOnly()
    assert int(dut.s_axil_rvalid.value) and int(dut.s_axil_rresp.value) == OKAY
    assert int(dut.s_axil_rdata.value) == env.reg["ID"].reset
    await RisingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    assert await raw.read(latency) == (91, OKAY)

    # ENABLE in the first cycle after a one-cycle reset sees the reset geometry
    dut.rst.value = 1
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    resp = await raw.write(env.offset("CTRL"), env.h["AKT_CTRL_ENABLE_MASK"])
    retention = env.reg["LATENCY"].reset + 3 + 16
    fits = (retention <= env.ring_depth - env.h["AKT_RING_GUARD"]
            and env.num_links * env.reg["LINK_RESERVE0"].reset <= env.total_cells)
    assert resp == (OKAY if fits else SLVERR)
    assert int(dut.cfg_run.value) == int(fits)

    # Reset while running ends the run at once
    dut.rst.value = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    await ReadOnly()
    assert int(dut.cfg_run.value) == 0 and int(dut.cfg_active.value) == 0


class RegModel:
    """Register file as the header and the specification describe it."""

    def __init__(self, env):
        self.env = env
        self.values = {reg.offset: reg.reset for reg in env.table if reg.access in ("RW", "IDLE")}
        self.active = False

    def writable(self):
        return [reg for reg in self.env.table if reg.access in ("RW", "IDLE")]

    def write(self, reg, value, width):
        if width != 4:
            return SLVERR
        if reg.access == "IDLE" and self.active:
            return SLVERR
        if reg.name == "WINDOW":
            env = self.env
            window = field(value, env.h, "WINDOW_WINDOW")
            offset = field(value, env.h, "WINDOW_OFFSET")
            if value != env.window_value(window, offset) or window < env.h["AKT_WINDOW_MIN"]:
                return SLVERR
        elif not reg.low <= value <= reg.high:
            return SLVERR
        self.values[reg.offset] = value
        return OKAY

    def consistent(self):
        env = self.env
        value = lambda name: self.values[env.offset(name)]
        window = field(value("WINDOW"), env.h, "WINDOW_WINDOW")
        offset = field(value("WINDOW"), env.h, "WINDOW_OFFSET")
        retention = value("LATENCY") + window + value("LATE_MARGIN")
        reserves = sum(value(f"LINK_RESERVE{link}") for link in range(env.num_links))
        return (offset < window and value("LATENCY") >= window
                and retention <= env.ring_depth - env.h["AKT_RING_GUARD"]
                and value("ORBIT_LEN") > retention and reserves <= env.total_cells)


@cocotb.test()
async def random_accesses(dut):
    """Random reads, writes and enables against the register model, with backpressure."""
    env = Env(dut)
    await env.start()
    env.backpressure(17)
    rng = random.Random(99)
    model = RegModel(env)
    writable = model.writable()
    for step in range(600):
        choice = rng.random()
        if choice < 0.45:
            reg = rng.choice(writable)
            kind = rng.random()
            if kind < 0.6:
                value = rng.randint(reg.low, reg.high) if reg.low is not None else \
                    env.window_value(rng.randint(1, 15), rng.randint(0, 15))
            elif kind < 0.9:
                value = rng.choice([rng.getrandbits(32), (reg.high or 0) + 1, 0])
            else:
                value = rng.getrandbits(32)
            width = 4 if rng.random() < 0.9 else rng.randint(1, 3)
            expected = model.write(reg, value & 0xFFFFFFFF if width == 4 else value, width)
            resp = await env.write(reg.offset, value, width)
            assert resp == expected, f"step {step}: write {reg.name} {value:#x} w{width}"
        elif choice < 0.9:
            reg = rng.choice(writable)
            assert await env.read_ok(reg.offset) == model.values[reg.offset], \
                f"step {step}: {reg.name}"
        elif not model.active:
            expected = OKAY if model.consistent() else SLVERR
            assert await env.enable() == expected, f"step {step}: enable"
            model.active = expected == OKAY
        else:
            await env.disable_and_drain()
            model.active = False
    for offset, value in model.values.items():
        assert await env.read_ok(offset) == value


@cocotb.test()
async def back_to_back_accesses(dut):
    """Reads and writes queued without waiting keep their order and their answers."""
    env = Env(dut)
    await env.start()
    env.backpressure(23)
    rng = random.Random(31)
    model = RegModel(env)
    readable = [reg for reg in env.table if reg.access in ("RW", "IDLE") or reg.name == "ID"]
    expected_values = dict(model.values)
    expected_values[env.offset("ID")] = env.reg["ID"].reset
    for _ in range(10):
        reads = []
        writes = []
        for _ in range(12):
            reg = rng.choice(readable)
            reads.append((reg, env.master.init_read(reg.offset, 4)))
            if reg.access == "RW" and rng.random() < 0.5:
                value = rng.randint(reg.low, reg.high + 1)
                expected = model.write(reg, value, 4)
                if expected == OKAY:
                    expected_values[reg.offset] = value
                event = env.master.init_write(reg.offset, value.to_bytes(4, "little"))
                writes.append((reg, value, expected, event))
        for reg, value, expected, event in writes:
            await env.answered(event, len(reads) + len(writes))
            assert int(event.data.resp) == expected, f"write {reg.name} {value}"
        for reg, event in reads:
            await env.answered(event, len(reads) + len(writes))
            assert int(event.data.resp) == OKAY, reg.name
        # Reads and writes travel on separate channels, so a read may see the
        # value before or after a write queued next to it; check the final state.
        for offset, value in expected_values.items():
            assert await env.read_ok(offset) == value
    reads = [(reg, env.master.init_read(reg.offset, 4)) for reg in readable for _ in range(2)]
    for reg, event in reads:
        await env.answered(event, len(reads))
        data = int.from_bytes(event.data.data, "little")
        assert data == expected_values[reg.offset], f"{reg.name}: {data:#x}"


@cocotb.test()
async def reads_in_a_row(dut):
    """Reads with RREADY high answer three cycles after their address; held answers keep their order."""
    env = Env(dut)
    await env.start(master=False)
    counters = dut.u_regs.u_counters
    links = env.num_links
    mapped = {reg.offset for reg in env.table}
    unmapped = next(4 * word for word in range(WORDS) if 4 * word not in mapped)
    assert unmapped < 0x100

    # Distinct counter values, so that a wrong select shows (testbench deposit into the counter flops)
    await count_an_event(dut)
    globals_count = env.h["AKT_NUM_GLOBAL_COUNTERS"]
    per_link = env.h["AKT_NUM_LINK_COUNTERS"]
    global_values = [0x1000_0000 + 17 * index for index in range(globals_count)]
    link_values = [0x2000_0000 + 131 * index for index in range(per_link * links)]
    counters.global_count.value = sum(value << (32 * index) for index, value in enumerate(global_values))
    counters.link_count.value = sum(value << (32 * index) for index, value in enumerate(link_values))
    per_cluster = env.h["AKT_NUM_CLUSTER_COUNTERS"]
    cluster_values = [0x3000_0000 + 37 * index for index in range(per_cluster * links)]
    counters.cluster_count.value = sum(value << (32 * index)
                                       for index, value in enumerate(cluster_values))
    await RisingEdge(dut.clk)

    # The header lists the global counters in index order and the link counters link by link
    expected = {}
    global_rows = [reg for reg in env.table if reg.family == "GLOBAL_COUNTER"]
    link_rows = [reg for reg in env.table if reg.family == "LINK_COUNTER"]
    assert len(link_rows) == per_link * links
    for reg, value in zip(global_rows, global_values):
        expected[reg.offset] = (value, OKAY)
    for reg, value in zip(link_rows, link_values):
        expected[reg.offset] = (value, OKAY)
    cluster_rows = [reg for reg in env.table if reg.family == "CLUSTER_COUNTER"]
    assert len(cluster_rows) == per_cluster * links
    for reg, value in zip(cluster_rows, cluster_values):
        expected[reg.offset] = (value, OKAY)
    for reg in env.table:
        if reg.family in ("BANK_COUNTER", "RETIRED_CELLS"):
            expected[reg.offset] = (0, OKAY)
        elif reg.access in ("RW", "IDLE") or reg.name in ("ID", "BUILD"):
            expected[reg.offset] = (reg.reset, OKAY)
    expected[unmapped] = (0, SLVERR)
    rng = random.Random(41)
    addresses = [rng.choice(sorted(expected)) for _ in range(40)] + [unmapped]

    async def run(ready_pattern):
        """Present the reads back to back and log each handshake's cycle."""
        taken = []
        answers = []
        pending = list(addresses)
        cycle = 0
        dut.s_axil_arvalid.value = 1
        dut.s_axil_araddr.value = pending[0]
        dut.s_axil_rready.value = ready_pattern(0)
        while len(answers) < len(addresses):
            await ReadOnly()
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                taken.append(cycle)
                pending.pop(0)
            if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                answers.append((cycle, int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)))
            await RisingEdge(dut.clk)
            cycle += 1
            assert cycle < 40 * len(addresses), "reads not answered"
            dut.s_axil_arvalid.value = int(bool(pending))
            if pending:
                dut.s_axil_araddr.value = pending[0]
            dut.s_axil_rready.value = ready_pattern(cycle)
        for index, address in enumerate(addresses):
            assert answers[index][1:] == expected[address], \
                f"read {index} of {address:#05x}: {answers[index][1:]}, expected {expected[address]}"
        return taken, answers

    # RREADY always high: every answer exactly three cycles after its address
    taken, answers = await run(lambda cycle: 1)
    for index, (take, answer) in enumerate(zip(taken, answers)):
        assert answer[0] == take + 3, f"read {index}: address in cycle {take}, answer in cycle {answer[0]}"

    # RREADY low in stretches: answers wait and stay in order
    stall = random.Random(43)
    await run(lambda cycle: int(stall.random() < 0.4))


@cocotb.test()
async def counter_read_sample(dut):
    """A counter read shows an accept two or more cycles before it samples, none later."""
    env = Env(dut)
    await env.start(master=False)
    raw = RawMaster(dut)
    address = env.offset("CNT_ACCEPT")
    clear = env.h["AKT_CTRL_COUNTER_CLEAR_MASK"]

    # The address is taken in cycle 0 and the read samples in cycle 1
    for shift in range(-4, 3):
        assert await raw.write(env.offset("CTRL"), clear) == OKAY
        await ClockCycles(dut.clk, 4)
        dut.s_axil_rready.value = 1
        answer = None
        for cycle in range(-4, 12):
            dut.stat_accept.value = int(cycle == shift)
            if cycle == 0:
                raw.request_read(address)
            await ReadOnly()
            if cycle == 0:
                assert int(dut.s_axil_arready.value), "address not taken in cycle 0"
            if answer is None and int(dut.s_axil_rvalid.value):
                answer = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
            await RisingEdge(dut.clk)
            if cycle == 0:
                dut.s_axil_arvalid.value = 0
        dut.stat_accept.value = 0
        dut.s_axil_rready.value = 0
        expected = 1 if shift <= -1 else 0
        assert answer == (expected, OKAY), f"accept in cycle {shift}: read {answer}, expected {expected}"


@cocotb.test()
async def cmd_held_read_sample(dut):
    """STATUS.CMD_HELD shows the trigger unit's flag in the cycle the read samples, the cycle after its address."""
    env = Env(dut)
    await env.start(master=False)
    raw = RawMaster(dut)
    address = env.offset("STATUS")
    mask = env.h["AKT_STATUS_CMD_HELD_MASK"]
    for shift in range(-2, 4):
        dut.s_axil_rready.value = 1
        answer = None
        for cycle in range(-2, 8):
            dut.stat_cmd_held.value = int(cycle == shift)
            if cycle == 0:
                raw.request_read(address)
            await ReadOnly()
            if cycle == 0:
                assert int(dut.s_axil_arready.value), "address not taken in cycle 0"
            if answer is None and int(dut.s_axil_rvalid.value):
                answer = int(dut.s_axil_rdata.value)
            await RisingEdge(dut.clk)
            if cycle == 0:
                dut.s_axil_arvalid.value = 0
        dut.stat_cmd_held.value = 0
        dut.s_axil_rready.value = 0
        assert answer is not None, "no read answer"
        expected = 1 if shift == 1 else 0
        assert bool(answer & mask) == bool(expected), f"flag in cycle {shift}: read {answer:#x}"


@cocotb.test()
async def cluster_enable_through_a_disable(dut):
    """CLUSTER_ENABLE leaves reset at 0, is taken only while idle and reaches
    the units unchanged from the enable to the end of the drain."""
    env = Env(dut)
    await env.start()
    links = env.num_links
    offset = env.offset("CLUSTER_ENABLE")
    rng = random.Random(61)
    assert int(dut.cfg_cluster_enable.value) == 0
    await consistent_geometry(env)

    for _ in range(3):
        value = rng.getrandbits(links) | 1
        await env.write_ok(offset, value)
        assert await env.read_ok(offset) == value
        assert int(dut.cfg_cluster_enable.value) == value

        assert await env.enable() == OKAY
        assert await env.write(offset, value ^ 1) == SLVERR
        assert await env.write(offset, 0) == SLVERR
        assert int(dut.cfg_cluster_enable.value) == value

        dut.stat_in_flight.value = 1
        await env.write_ok(env.offset("CTRL"), 0)
        assert field(await env.status(), env.h, "STATUS_DRAINING") == 1
        assert await env.write(offset, 0) == SLVERR
        assert int(dut.cfg_cluster_enable.value) == value
        dut.stat_in_flight.value = 0
        for _ in range(50):
            if field(await env.status(), env.h, "STATUS_IDLE"):
                break
        assert int(dut.cfg_active.value) == 0
        assert int(dut.cfg_cluster_enable.value) == value
        await env.write_ok(offset, 0)
        assert int(dut.cfg_cluster_enable.value) == 0

    if links < 32:
        assert await env.write(offset, 1 << links) == SLVERR
    await env.write_ok(offset, (1 << links) - 1)
    dut.rst.value = 1
    await ClockCycles(dut.clk, 2)
    dut.rst.value = 0
    await RisingEdge(dut.clk)
    assert int(dut.cfg_cluster_enable.value) == 0
    assert await env.read_ok(offset) == 0
