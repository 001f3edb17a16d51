"""Pixel monitor registers: settings, pulses, forwarded mask writes and mask and map reads, and
the monitor counters, against the testbench's monitor responder."""
import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from monitor_responder import READ_MAP, READ_MASK, READ_MASK_COUNT
from test_regs import OKAY, SLVERR, Env, RawMaster

# Register windows as the specification gives them
SETTINGS = {"HOT_INTERVAL": 0xF00, "HOT_NOMINATE": 0xF04, "HOT_THRESHOLD": 0xF08,
            "MASK_LINKS": 0xF0C, "AUTO_LINKS": 0xF10, "HOT_CLEAR": 0xF14, "MAP_CLEAR": 0xF18}
RESETS = {"HOT_INTERVAL": 12, "HOT_NOMINATE": 128, "HOT_THRESHOLD": 64, "MASK_LINKS": 0,
          "AUTO_LINKS": 0}
MONITOR_COUNTERS = ["MASKED_HITS", "NOMINATIONS", "NOMINATIONS_LOST", "HOT_MASKED", "MASK_FULL",
                    "MAP_MISSED"]
MAP_READ_WAIT = 16
VALID = 1 << 31
AUTOMATIC = 1 << 30
PIXELS = 1 << 23


def counter_address(link, index):
    return 0x800 + 32 * link + 4 * index


def mask_address(link, entry):
    return 0x1000 + 128 * link + 8 * entry


def mask_count_address(link, entry):
    return 0x1004 + 128 * link + 8 * entry


def occ_address(link, region):
    return 0x8000 + 512 * link + 4 * region


async def traced(env, action):
    """Run an access with the responder's cycle log on; the log of its cycles."""
    monitors = env.monitors
    monitors.trace = []
    monitors.tracing = True
    result = await action
    await ClockCycles(env.dut.clk, 3)
    monitors.tracing = False
    return result, monitors.trace


def rises(trace, name):
    """Cycles in which a signal of the log goes from low to high."""
    found = []
    for index, cycle in enumerate(trace):
        if getattr(cycle, name) and (index == 0 or not getattr(trace[index - 1], name)):
            found.append(cycle.number)
    return found


def cycles_with(trace, name):
    return [cycle.number for cycle in trace if getattr(cycle, name)]


@cocotb.test()
async def header_matches_the_map(dut):
    """The register header places the monitor registers where the specification does."""
    env = Env(dut)
    await env.start()
    for name, offset in SETTINGS.items():
        assert env.offset(name) == offset, name
    for link in range(env.num_links):
        for index, name in enumerate(MONITOR_COUNTERS):
            assert env.offset(f"LINK{link}_CNT_{name}") == counter_address(link, index)
        for entry in range(16):
            assert env.offset(f"MASK{link}_{entry}") == mask_address(link, entry)
            assert env.offset(f"MASK_COUNT{link}_{entry}") == mask_count_address(link, entry)
        for region in (0, 1, 77, 127):
            assert env.offset(f"OCC{link}_{region}") == occ_address(link, region)
    overlap = {}
    for reg in env.table:
        assert reg.offset not in overlap, f"{reg.name} and {overlap[reg.offset]} share {reg.offset:#x}"
        overlap[reg.offset] = reg.name


@cocotb.test()
async def settings_ranges_and_outputs(dut):
    """Range checks, reserved bits and strobes of the settings; values reach the monitors."""
    env = Env(dut)
    await env.start()
    env.backpressure(5)
    links = env.num_links
    all_links = (1 << links) - 1
    for name, value in RESETS.items():
        assert await env.read_ok(SETTINGS[name]) == value, name
    assert int(dut.mon_hot_interval.value) == 12
    assert int(dut.mon_hot_nominate.value) == 128
    assert int(dut.mon_hot_threshold.value) == 64
    assert int(dut.mon_mask_links.value) == 0 and int(dut.mon_auto_links.value) == 0

    cases = {
        "HOT_INTERVAL": ([8, 20, 13], [0, 7, 21, 31, 32, 1 << 31, 0xFFFFFFFF], "mon_hot_interval"),
        "HOT_NOMINATE": ([1, 65535, 300], [0, 65536, 1 << 20, 0xFFFFFFFF], "mon_hot_nominate"),
        "HOT_THRESHOLD": ([1, 65535, 77], [0, 65536, 0x10001, 0xFFFFFFFF], "mon_hot_threshold"),
        "MASK_LINKS": ([all_links, 0, 0x5 & all_links], [1 << links, 1 << 31, 0xFFFFFFFF],
                       "mon_mask_links"),
        "AUTO_LINKS": ([all_links, 1, 0], [1 << links, 1 << 31, 0xFFFFFFFF], "mon_auto_links"),
    }
    for name, (good, bad, output) in cases.items():
        address = SETTINGS[name]
        for value in good:
            await env.write_ok(address, value)
            assert await env.read_ok(address) == value, name
            assert int(getattr(dut, output).value) == value, name
            before = value
        for value in bad:
            assert await env.write(address, value) == SLVERR, f"{name} {value:#x}"
            assert await env.read_ok(address) == before, name
            assert int(getattr(dut, output).value) == before, name
        for width in (1, 2, 3):
            assert await env.write(address, good[0], width) == SLVERR, name
        assert await env.read_ok(address) == before, name

    # The clears are write-only and read 0
    for name in ("HOT_CLEAR", "MAP_CLEAR"):
        address = SETTINGS[name]
        await env.write_ok(address, all_links)
        assert await env.read_ok(address) == 0, name
        assert await env.write(address, 1 << links) == SLVERR, name
        assert await env.write(address, 1, 2) == SLVERR, name
        assert await env.read_ok(address) == 0, name


@cocotb.test()
async def wide_map_errors(dut):
    """Unmapped words of the 16-bit map, old aliases, links past the build and read-only words
    get SLVERR, and none of them reaches the monitors."""
    env = Env(dut)
    await env.start()
    links = env.num_links
    monitors = env.monitors
    unmapped = [0xA1C, 0xA20, 0xBFC, 0x818, 0x81C, 0x9FC, 0x1800, 0x1FFC, 0x2000, 0x4010, 0x7FFC,
                0xA000, 0xC000, 0xFFFC]
    # Words that a 12-bit decode took for CTRL, STATUS and ID
    unmapped += [0x2008, 0x3010, 0xF000]
    if links < 16:
        unmapped += [counter_address(links, 0), mask_address(links, 0), mask_count_address(links, 3),
                     occ_address(links, 0), occ_address(15, 127)]
    for address in unmapped:
        value, resp = await env.read(address)
        assert (resp, value) == (SLVERR, 0), f"read {address:#06x}: {resp} {value:#x}"
        assert await env.write(address, 0) == SLVERR, f"write {address:#06x}"
    assert monitors.reads == [] and monitors.writes == []

    # Read-only monitor words refuse writes without asking the monitors
    rng = random.Random(3)
    for _ in range(20):
        link = rng.randrange(links)
        for address in (counter_address(link, rng.randrange(6)), mask_count_address(link, rng.randrange(16)),
                        occ_address(link, rng.randrange(128))):
            assert await env.write(address, 0) == SLVERR, f"write {address:#06x}"
    assert monitors.writes == []

    # The old registers keep their offsets
    assert await env.read_ok(0x000) == env.reg["ID"].reset
    assert await env.read_ok(0x048) == env.reg["WINDOW"].reset


@cocotb.test()
async def pulses_meet_the_response(dut):
    """Restart, HOT_CLEAR, MAP_CLEAR and the link selects leave the block in the cycle BVALID
    first rises, and only for accepted writes."""
    env = Env(dut)
    await env.start()
    links = env.num_links
    all_links = (1 << links) - 1
    rng = random.Random(17)
    mask_links = 0
    auto_links = 0

    async def check(name, value, expect_resp, expect):
        """expect: the restart, hot_clear and map_clear bits of the write, or None for no change."""
        nonlocal mask_links, auto_links
        resp, trace = await traced(env, env.write(SETTINGS[name], value))
        assert resp == expect_resp, f"{name} {value:#x}: {resp}"
        bvalid = rises(trace, "bvalid")
        assert len(bvalid) == 1, f"{name}: BVALID rose in {bvalid}"
        for signal, bits in zip(("restart", "hot_clear", "map_clear"), expect):
            seen = [(cycle.number, getattr(cycle, signal)) for cycle in trace if getattr(cycle, signal)]
            wanted = [(bvalid[0], bits)] if bits else []
            assert seen == wanted, f"{name} {value:#x}: {signal} {seen}, expected {wanted}"
        if name in ("MASK_LINKS", "AUTO_LINKS") and expect_resp == OKAY:
            signal = name.lower()
            changes = [cycle.number for index, cycle in enumerate(trace[1:], start=1)
                       if getattr(cycle, signal) != getattr(trace[index - 1], signal)]
            old = mask_links if name == "MASK_LINKS" else auto_links
            assert changes == ([bvalid[0]] if old != value else []), f"{name}: changed in {changes}"
            if name == "MASK_LINKS":
                mask_links = value
            else:
                auto_links = value

    # Detection settings restart every link, even with the same value
    for name, value in (("HOT_INTERVAL", 12), ("HOT_INTERVAL", 9), ("HOT_NOMINATE", 128),
                        ("HOT_THRESHOLD", 1000)):
        await check(name, value, OKAY, (all_links, 0, 0))
    await check("HOT_INTERVAL", 21, SLVERR, (0, 0, 0))
    await check("HOT_THRESHOLD", 0, SLVERR, (0, 0, 0))

    # Link selects restart the links whose bit changed
    for name in ("MASK_LINKS", "AUTO_LINKS", "MASK_LINKS", "AUTO_LINKS"):
        for _ in range(4):
            value = rng.getrandbits(links)
            old = mask_links if name == "MASK_LINKS" else auto_links
            await check(name, value, OKAY, (old ^ value, 0, 0))
        old = mask_links if name == "MASK_LINKS" else auto_links
        await check(name, old, OKAY, (0, 0, 0))
        await check(name, 1 << links, SLVERR, (0, 0, 0))

    # Clears pulse once with their bits
    for name in ("HOT_CLEAR", "MAP_CLEAR"):
        value = rng.getrandbits(links) | 1
        bits = (0, value, 0) if name == "HOT_CLEAR" else (0, 0, value)
        await check(name, value, OKAY, bits)
        await check(name, all_links, OKAY, (0, all_links, 0) if name == "HOT_CLEAR" else (0, 0, all_links))
        await check(name, 0, OKAY, (0, 0, 0))
        await check(name, 1 << links, SLVERR, (0, 0, 0))

    # With the response held by BREADY the pulse still comes with its first cycle
    pause = iter([0, 1, 1, 1, 1, 1] * 100)
    env.master.write_if.b_channel.set_pause_generator(pause)
    value = rng.getrandbits(links) | 2
    await check("HOT_CLEAR", value, OKAY, (0, value, 0))
    await check("MASK_LINKS", mask_links ^ 1, OKAY, (1, 0, 0))


@cocotb.test()
async def mask_writes(dut):
    """Mask writes are forwarded with their link, entry, valid and pixel; BVALID rises in the
    cycle after write_done; local and monitor refusals get SLVERR."""
    env = Env(dut)
    await env.start()
    links = env.num_links
    monitors = env.monitors
    rng = random.Random(29)

    async def forwarded(link, entry, value, delay, expect_resp, hold_bready=False):
        monitors.write_delay = delay
        count = len(monitors.writes)
        if hold_bready:
            env.master.write_if.b_channel.set_pause_generator(iter([1, 1, 1, 0] * 200))
        resp, trace = await traced(env, env.write(mask_address(link, entry), value))
        env.master.write_if.b_channel.set_pause_generator(iter(lambda: False, None))
        assert resp == expect_resp, f"MASK[{link}][{entry}] {value:#x}: {resp}"
        assert len(monitors.writes) == count + 1, "write not forwarded exactly once"
        request = monitors.writes[-1]
        valid = value >> 31
        assert (request.link, request.index, request.set, request.pixel) == \
            (link, entry, valid, value & (PIXELS - 1) if valid else 0)
        assert request.answer_cycle == request.cycle + delay
        bvalid = rises(trace, "bvalid")
        assert bvalid == [request.answer_cycle + 1], \
            f"write_valid in {request.cycle}, write_done in {request.answer_cycle}, BVALID rose in {bvalid}"
        first = next(cycle for cycle in trace if cycle.number == bvalid[0])
        assert first.bresp == expect_resp
        assert cycles_with(trace, "write_valid") == [request.cycle]

    async def refused_here(address, value, width=4):
        count = len(monitors.writes)
        assert await env.write(address, value, width) == SLVERR, f"{address:#06x} {value:#x}"
        assert len(monitors.writes) == count, "refused write reached the monitors"

    # Sets, frees and rewrites with several answer delays
    pixels = rng.sample(range(PIXELS), 40)
    table = {}
    for delay in (1, 2, 5, 1, 3):
        link = rng.randrange(links)
        entry = rng.randrange(16)
        pixel = pixels.pop()
        await forwarded(link, entry, VALID | pixel, delay, OKAY)
        table[(link, entry)] = pixel
        assert await env.read_ok(mask_address(link, entry)) == VALID | pixel
    link, entry = next(iter(table))
    await forwarded(link, entry, VALID | AUTOMATIC | table[(link, entry)], 2, OKAY)
    assert await env.read_ok(mask_address(link, entry)) == VALID | table[(link, entry)]
    await forwarded(link, entry, 0, 1, OKAY)
    assert await env.read_ok(mask_address(link, entry)) == 0
    await forwarded(link, entry, AUTOMATIC, 4, OKAY)
    del table[(link, entry)]

    # A pixel held by another entry of the link is refused by the monitor
    (link, entry), pixel = next(iter(table.items()))
    other = (entry + 1) % 16
    await forwarded(link, other, VALID | pixel, 1, SLVERR)
    assert await env.read_ok(mask_address(link, other)) == (VALID | table[(link, other)]
                                                             if (link, other) in table else 0)
    await forwarded(link, other, VALID | pixel, 6, SLVERR, hold_bready=True)
    await forwarded(link, entry, VALID | pixel, 1, OKAY)
    if links > 1:
        await forwarded((link + 1) % links, entry, VALID | pixel, 2, OKAY)

    # Response held by BREADY after the answer
    await forwarded(0, 15, VALID | pixels.pop(), 3, OKAY, hold_bready=True)

    # Refused before the monitors: reserved bits, a free entry with a pixel, strobes,
    # links past the build, and the read-only count
    for bit in range(23, 30):
        await refused_here(mask_address(0, 1), VALID | (1 << bit) | 5)
    await refused_here(mask_address(0, 1), 1)
    await refused_here(mask_address(0, 1), AUTOMATIC | 0x400)
    for width in (1, 2, 3):
        await refused_here(mask_address(0, 1), VALID | 7, width)
    await refused_here(mask_count_address(0, 1), 0)
    if links < 16:
        await refused_here(mask_address(links, 0), VALID | 7)


@cocotb.test()
async def monitor_reads_in_order(dut):
    """A slow map read holds the reads behind it; every response keeps its request's place and
    data, and a forwarded read answers in the cycle after read_done."""
    env = Env(dut)
    await env.start()
    links = env.num_links
    monitors = env.monitors
    rng = random.Random(47)
    for link in range(links):
        monitors.occ[link] = [rng.getrandbits(32) for _ in range(128)]
        monitors.count[link] = [rng.getrandbits(16) for _ in range(16)]
        monitors.mask[link] = [(1, rng.getrandbits(1), rng.getrandbits(23)) for _ in range(16)]

    def expected(address):
        if address >= 0x8000:
            link, region = divmod(address - 0x8000, 512)
            return monitors.occ[link][region // 4], (READ_MAP, link, region // 4)
        if address >= 0x1000:
            link, rest = divmod(address - 0x1000, 128)
            entry = rest // 8
            if rest % 8:
                return monitors.count[link][entry], (READ_MASK_COUNT, link, entry)
            valid, automatic, pixel = monitors.mask[link][entry]
            return (valid << 31) | (automatic << 30) | pixel, (READ_MASK, link, entry)
        return {0x000: env.reg["ID"].reset, 0xF00: 12, 0xF04: 128}[address], None

    async def batch(addresses, delays):
        monitors.read_delays = list(delays)
        first = len(monitors.reads)
        events = [env.master.init_read(address, 4) for address in addresses]
        for event in events:
            await env.answered(event, len(events))
        forwarded = []
        for address, event in zip(addresses, events):
            value, request = expected(address)
            data = int.from_bytes(event.data.data, "little")
            assert (data, int(event.data.resp)) == (value, OKAY), \
                f"read of {address:#06x}: {data:#x}, expected {value:#x}"
            if request:
                forwarded.append(request)
        seen = [(request.kind, request.link, request.index) for request in monitors.reads[first:]]
        assert seen == forwarded, f"monitor reads {seen}, expected {forwarded}"

    link = rng.randrange(links)
    slow = occ_address(link, 93)
    fast = [0x000, 0xF00, mask_address(links - 1, 3), mask_count_address(0, 15), 0xF04,
            occ_address(0, 0), mask_address(link, 0)]
    await batch([slow] + fast, [20, 1, 1, 2])
    env.backpressure(11)
    for _ in range(6):
        addresses = [rng.choice([occ_address(rng.randrange(links), rng.randrange(128)),
                                 mask_address(rng.randrange(links), rng.randrange(16)),
                                 mask_count_address(rng.randrange(links), rng.randrange(16)),
                                 0x000, 0xF00]) for _ in range(8)]
        await batch(addresses, [rng.randint(1, 20) for _ in range(8)])


@cocotb.test()
async def monitor_read_cycles(dut):
    """With RREADY high, a forwarded read is sent two cycles after its address and answered in the
    cycle after read_done, within MapReadWait + 8 cycles of its address for a monitor answering
    in 20 cycles; a local read behind it answers two cycles after it."""
    env = Env(dut)
    await env.start(master=False)
    raw = RawMaster(dut)
    monitors = env.monitors
    monitors.occ[0][5] = 0x1234_5678
    for delay in (1, 2, 7, 20):
        monitors.read_delay = delay
        monitors.trace = []
        monitors.tracing = True
        dut.s_axil_rready.value = 1
        raw.request_read(occ_address(0, 5))
        await RisingEdge(dut.clk)
        raw.request_read(0x000)
        await ReadOnly()
        await RisingEdge(dut.clk)
        for _ in range(6):
            await ReadOnly()
            if int(dut.s_axil_arready.value):
                await RisingEdge(dut.clk)
                break
            await RisingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0
        await ClockCycles(dut.clk, delay + 12)
        monitors.tracing = False
        trace = monitors.trace
        taken = cycles_with(trace, "ar_fire")
        answers = [cycle.number for cycle in trace if cycle.rvalid and cycle.rready]
        assert len(taken) == 2 and len(answers) == 2, (taken, answers)
        request = monitors.reads[-1]
        assert request.cycle == taken[0] + 2, f"address in {taken[0]}, read_valid in {request.cycle}"
        assert answers[0] == request.answer_cycle + 1, \
            f"read_done in {request.answer_cycle}, RVALID in {answers[0]}"
        assert answers[0] - taken[0] <= MAP_READ_WAIT + 8
        assert answers[1] == answers[0] + 2, \
            f"local read taken in {taken[1]}, answered in {answers[1]}, after {answers[0]}"
        dut.s_axil_rready.value = 0
        await ClockCycles(dut.clk, 2)


@cocotb.test()
async def monitor_counters(dut):
    """Counter steps land in the six counters of their link, COUNTER_CLEAR clears them, a refused
    clear does not, and the counters saturate."""
    env = Env(dut)
    await env.start()
    links = env.num_links
    rng = random.Random(53)
    counts = [[0] * 6 for _ in range(links)]
    for _ in range(200):
        bits = rng.getrandbits(6 * links)
        dut.mon_counter_step.value = bits
        for link in range(links):
            for index in range(6):
                counts[link][index] += (bits >> (6 * link + index)) & 1
        await RisingEdge(dut.clk)
    dut.mon_counter_step.value = 0
    await ClockCycles(dut.clk, 3)
    for link in range(links):
        for index in range(6):
            assert await env.read_ok(counter_address(link, index)) == counts[link][index], \
                f"link {link} {MONITOR_COUNTERS[index]}"

    ctrl = env.offset("CTRL")
    clear = env.h["AKT_CTRL_COUNTER_CLEAR_MASK"]
    assert await env.write(ctrl, clear | (1 << 2)) == SLVERR
    assert await env.read_ok(counter_address(links - 1, 5)) == counts[links - 1][5]
    await env.write_ok(ctrl, clear)
    for link in range(links):
        for index in range(6):
            assert await env.read_ok(counter_address(link, index)) == 0

    # Preload near the top (testbench deposit into the counter flops) and step past it
    near = 0xFFFFFFFF - 3
    dut.u_regs.u_monitor_regs.monitor_count.value = sum(near << (32 * index) for index in range(6 * links))
    await RisingEdge(dut.clk)
    dut.mon_counter_step.value = (1 << (6 * links)) - 1
    await ClockCycles(dut.clk, 6)
    dut.mon_counter_step.value = 0b000001
    await ClockCycles(dut.clk, 2)
    dut.mon_counter_step.value = 0
    await ClockCycles(dut.clk, 3)
    for link in range(links):
        for index in range(6):
            assert await env.read_ok(counter_address(link, index)) == 0xFFFFFFFF


@cocotb.test()
async def reset_with_requests_open(dut):
    """A reset with a mask write and a map read open at the monitors ends both; the first
    accesses after it work and the settings are back at reset."""
    env = Env(dut)
    await env.start(master=False)
    raw = RawMaster(dut)
    monitors = env.monitors
    links = env.num_links
    assert await raw.write(SETTINGS["MASK_LINKS"], 1) == OKAY
    assert await raw.write(SETTINGS["HOT_INTERVAL"], 9) == OKAY

    for hold in (1, 3):
        monitors.write_delay = 10
        monitors.read_delay = 10
        raw.request_write(mask_address(0, 2), VALID | 99)
        raw.request_read(occ_address(links - 1, 4))
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        pending = {"aw", "w", "ar"}
        for _ in range(10):
            await ReadOnly()
            fired = {name for name in pending
                     if int(getattr(dut, f"s_axil_{name}valid").value)
                     and int(getattr(dut, f"s_axil_{name}ready").value)}
            await RisingEdge(dut.clk)
            for name in fired:
                getattr(dut, f"s_axil_{name}valid").value = 0
            pending -= fired
        assert not pending, pending
        assert int(dut.mon_write_valid.value) == 0
        dut.rst.value = 1
        await ClockCycles(dut.clk, hold)
        dut.rst.value = 0
        await ReadOnly()
        assert int(dut.s_axil_bvalid.value) == 0 and int(dut.s_axil_rvalid.value) == 0
        assert int(dut.mon_mask_links.value) == 0 and int(dut.mon_hot_interval.value) == 12
        await RisingEdge(dut.clk)
        dut.s_axil_bready.value = 0
        dut.s_axil_rready.value = 0
        monitors.write_delay = 1
        monitors.read_delay = 2
        # Accesses in the first cycle after reset
        assert await raw.write(SETTINGS["MASK_LINKS"], 3) == OKAY
        assert int(dut.mon_mask_links.value) == 3
        assert await raw.write(mask_address(0, 2), VALID | 1234) == OKAY
        assert await raw.read(mask_address(0, 2)) == (VALID | 1234, OKAY)
        assert await raw.write(mask_address(0, 3), VALID | 1234) == SLVERR
        assert await raw.write(mask_address(0, 2), 0) == OKAY


class MonitorModel:
    """The monitor registers and mask tables as the specification describes them."""

    def __init__(self, links, counts, occ):
        self.links = links
        self.settings = dict(RESETS)
        self.mask = {(link, entry): (0, 0) for link in range(links) for entry in range(16)}
        self.count = {(link, entry): counts[link][entry] for link in range(links) for entry in range(16)}
        self.occ = occ

    def write(self, address, value):
        limits = {"HOT_INTERVAL": (8, 20), "HOT_NOMINATE": (1, 65535), "HOT_THRESHOLD": (1, 65535)}
        for name, offset in SETTINGS.items():
            if address == offset:
                if name in limits:
                    low, high = limits[name]
                    ok = low <= value <= high
                else:
                    ok = value < (1 << self.links)
                if ok and name in self.settings:
                    self.settings[name] = value
                return OKAY if ok else SLVERR
        link, rest = divmod(address - 0x1000, 128)
        if not (0 <= link < self.links) or rest % 8:
            return SLVERR
        entry = rest // 8
        valid = value >> 31
        pixel = value & (PIXELS - 1)
        if value & 0x3F80_0000 or (not valid and pixel):
            return SLVERR
        if valid and any(self.mask[(link, other)] == (1, pixel) for other in range(16) if other != entry):
            return SLVERR
        self.mask[(link, entry)] = (1, pixel) if valid else (0, 0)
        self.count[(link, entry)] = 0
        return OKAY

    def read(self, address):
        for name, offset in SETTINGS.items():
            if address == offset:
                return self.settings.get(name, 0)
        if address >= 0x8000:
            link, rest = divmod(address - 0x8000, 512)
            return self.occ[link][rest // 4]
        link, rest = divmod(address - 0x1000, 128)
        entry = rest // 8
        if rest % 8:
            return self.count[(link, entry)]
        valid, pixel = self.mask[(link, entry)]
        return (valid << 31) | pixel


@cocotb.test()
async def random_monitor_accesses(dut):
    """Random settings, mask writes and monitor reads with backpressure and random answer delays,
    against the model."""
    env = Env(dut)
    await env.start()
    env.backpressure(71)
    links = env.num_links
    monitors = env.monitors
    rng = random.Random(73)
    counts = [[rng.getrandbits(16) for _ in range(16)] for _ in range(links)]
    occ = [[rng.getrandbits(32) for _ in range(128)] for _ in range(links)]
    monitors.count = [list(row) for row in counts]
    monitors.occ = [list(row) for row in occ]
    model = MonitorModel(links, counts, occ)
    pixels = [rng.getrandbits(23) for _ in range(6)]

    def address():
        link = rng.randrange(links)
        return rng.choice([SETTINGS[rng.choice(list(SETTINGS))], mask_address(link, rng.randrange(16)),
                           mask_count_address(link, rng.randrange(16)), occ_address(link, rng.randrange(128))])

    for step in range(400):
        monitors.write_delay = rng.randint(1, 3)
        monitors.read_delay = rng.randint(1, 20)
        if rng.random() < 0.5:
            target = address()
            if target >= 0x1000 and (target - 0x1000) % 8 == 0 and target < 0x8000:
                kind = rng.random()
                if kind < 0.6:
                    value = VALID | rng.choice(pixels) | (AUTOMATIC * rng.getrandbits(1))
                elif kind < 0.8:
                    value = 0
                else:
                    value = rng.choice([1 << rng.randint(23, 29), VALID | (1 << 25), 5])
            else:
                value = rng.choice([rng.randint(0, 40), rng.getrandbits(links), rng.getrandbits(17),
                                    rng.getrandbits(32)])
            writable = target < 0x1000 or (target < 0x8000 and (target - 0x1000) % 8 == 0)
            expected = model.write(target, value) if writable else SLVERR
            assert await env.write(target, value) == expected, f"step {step}: write {value:#x} to {target:#06x}"
        else:
            target = address()
            value = await env.read_ok(target)
            assert value == model.read(target), f"step {step}: read {target:#06x} gave {value:#x}"
    assert int(dut.mon_hot_interval.value) == model.settings["HOT_INTERVAL"]
    assert int(dut.mon_mask_links.value) == model.settings["MASK_LINKS"]
    assert int(dut.mon_auto_links.value) == model.settings["AUTO_LINKS"]
