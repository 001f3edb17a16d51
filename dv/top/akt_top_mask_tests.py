"""Top-level tests of hot-pixel masking and the occupancy maps, each checked against the reference model."""

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from akt_check import (beats_to_words, check_map, check_monitor_counters, check_monitor_reads,
                       check_monitor_write_timing, split_fragment)
from akt_ecc import DATA, DATA_CODE, POINTER, POINTER_CODE, inject_word
from akt_env import OKAY, PHYS, SLVERR, SPY, STATUS_IDLE, TestFailure, TopEnv
from akt_model import CLUSTER_ENABLE_ADDR, Model, Record, frame_commands, is_accept
from akt_monitor import table_apply
from akt_pixel_traffic import (HotPixel, free_pixels, make_pixel, nomination_now, pixel_cycles, pixel_word,
                               plant, quiet_pixel, remove_hits)
from akt_regs import (ADDR, BLOCK_ID, LINK_CAP_BASE, LINK_RESERVE_BASE, MASK_AUTOMATIC, MASK_VALID, MASKED_BIT,
                      MONITOR_ADDR, MONITOR_COUNTERS, link_counter_addr, mask_addr, mask_count_addr,
                      mask_entry_word, monitor_counter_addr, occ_addr, region_of)
from akt_scenario import Scenario
from akt_top_cluster_tests import check_cluster_counters, check_pixel_accounting, ecc_scenario, mixed_links
from akt_top_ecc_tests import check_capture, expected_capture, wait_used
from akt_top_measure_tests import write_measure
from akt_top_tests import knob, seed_of
from akt_traffic import ClusterTraffic, Timeline, add_babbler, cluster_plans, hit_word, poisson_triggers

ENTRIES = 16
REGIONS = 128
REG = MONITOR_ADDR
FREE = 0


def link_bits(links):
    return sum(1 << link for link in links)


def detection(interval=None, nominate=None, threshold=None, mask_links=None, auto_links=None):
    """The detection and link registers, in the order a test writes them."""
    values = (("HOT_INTERVAL", interval), ("HOT_NOMINATE", nominate), ("HOT_THRESHOLD", threshold),
              ("MASK_LINKS", mask_links), ("AUTO_LINKS", auto_links))
    return [(REG[name], value) for name, value in values if value is not None]


def entry_writes(link, pixels, first=0):
    return [(mask_addr(link, first + index), mask_entry_word(pixel)) for index, pixel in enumerate(pixels)]


def distinct_pixels(rng, link, count, used=()):
    """Quiet pixels of one link, each in a region of its own."""
    pixels = []
    regions = {region_of(pixel) for pixel in used}
    while len(pixels) < count:
        pixel = quiet_pixel(rng)
        if region_of(pixel) not in regions:
            regions.add(region_of(pixel))
            pixels.append(pixel)
    return pixels


async def monitored(dut, name, scenario, enable_cycle, writes=(), extra=(), model_options=None, clustered=None):
    """Start, write the geometry before the first BC0 and the monitor registers after it, and enable."""
    env = TopEnv(dut, name, seed=scenario.rng.randrange(1 << 30))
    env.budget = scenario.cycles
    env.model_options = {"monitors": True, **(model_options or {})}
    extra = tuple(extra)
    if clustered is not None:
        env.model_options.update(cluster_links=set(clustered), cluster_register=True)
        extra = ((CLUSTER_ENABLE_ADDR, link_bits(clustered)),) + extra
    await env.start(scenario)
    await env.configure(scenario.orbit_len, scenario.latency, scenario.window, scenario.offset,
                        scenario.late_margin, extra)
    if env.cycle >= scenario.bc0_cycle:
        raise TestFailure(f"{name}: configuration ran to cycle {env.cycle}, past the first BC0")
    for addr, value in writes:
        await env.write(addr, value, expect=OKAY)
    if enable_cycle is not None:
        if env.cycle >= enable_cycle:
            raise TestFailure(f"{name}: the monitor writes ran to cycle {env.cycle}, past the enable at {enable_cycle}")
        await env.enable(at_cycle=enable_cycle)
    return env


async def read_all(env, addrs, expect_resp=OKAY):
    """Reads issued together, so that the register port has them all in flight."""
    tasks = [cocotb.start_soon(env.read(addr, expect_resp=expect_resp)) for addr in addrs]
    return [await task for task in tasks]


async def read_tables(env, links):
    tables = {}
    for link in links:
        words = await read_all(env, [mask_addr(link, entry) for entry in range(ENTRIES)])
        counts = await read_all(env, [mask_count_addr(link, entry) for entry in range(ENTRIES)])
        tables[link] = list(zip(words, counts))
    return tables


async def check_monitors(env, table_links=(), map_links=(), counter_links=None):
    """Monitor counters, mask tables and maps read once traffic has stopped, and every monitor read of the
    epoch, against the model."""
    links = env.num_links
    counter_links = range(links) if counter_links is None else counter_links
    reads = len(MONITOR_COUNTERS) * links + 2 * ENTRIES * len(table_links) + REGIONS * len(map_links)
    if env.budget:
        env.budget = max(env.budget, env.cycle) + 12 * reads
    counters = []
    for link in range(links):
        values = await read_all(env, [monitor_counter_addr(link, name) for name in MONITOR_COUNTERS])
        counters.append(dict(zip(MONITOR_COUNTERS, values)))
    env.monitor_values = counters
    env.tables = await read_tables(env, table_links)
    maps = {}
    for link in map_links:
        maps[link] = await read_all(env, [occ_addr(link, region) for region in range(REGIONS)])
    env.maps = maps
    model = env.last_model
    env.problems += check_monitor_reads(model, env.epoch.reads)
    env.problems += check_monitor_write_timing(model, env.epoch.record.writes)
    env.problems += check_monitor_counters(model, [counters[link] if link in counter_links else {}
                                                   for link in range(links)], env.epoch.reads)
    for link, values in maps.items():
        env.problems += check_map(model, link, values, counters[link]["MAP_MISSED"])
    return counters


async def finish_monitored(env, table_links=(), map_links=(), counter_links=None, final=True, **options):
    await env.finish(final=False, **options)
    await check_monitors(env, table_links, map_links, counter_links)
    if final:
        env.raise_problems()


def model_table(env, link):
    """The model's table of one link at the end of the epoch: (valid, automatic, pixel) for each entry."""
    return env.last_model.monitor.links[link].table


def model_counter(env, link, name):
    return env.last_model.monitor.links[link].counters[name].final()


def masked_fragments(env):
    """Unexpired fragments with header bit 25 set, and the links their masked-links words name."""
    count = 0
    named = 0
    for cls in (PHYS, SPY):
        for beats, _ in env.epoch.frames[cls]:
            words, _ = beats_to_words(beats)
            if not words or (words[0] >> 21) & 1 or not (words[0] >> MASKED_BIT) & 1:
                continue
            header, _, _ = split_fragment(words, env.num_links)
            count += 1
            named |= header["masked_links"] or 0
    return count, named


def require_masked(env, pixels_by_link, what):
    """The model must put each planted pixel in its link's table, or the test does not do what it says."""
    for link, pixels in pixels_by_link.items():
        held = {pixel for valid, _, pixel in model_table(env, link) if valid}
        missing = [pixel for pixel in pixels if pixel not in held]
        if missing:
            env.problems.append(f"link {link}: the model does not mask {', '.join(f'{pixel:#08x}' for pixel in missing)}"
                                f" by the end, so the test does not exercise {what}")


def confirmation_xing(scenario, link, pixel, interval, nominate):
    """E of the candidate that a pixel alone in its region takes, from the hits the link presents."""
    cycles = pixel_cycles(scenario.stimulus).get((link, pixel), [])
    now = nomination_now(cycles, scenario.timeline, interval, nominate)
    if now is None:
        raise TestFailure(f"link {link} pixel {pixel:#08x} is never nominated in the planned traffic")
    return now + (1 << interval)


def planned_model(scenario, enable_cycle, writes, timed=(), model_options=None, links=None):
    """The model run on a test's planned stimulus, before the simulation: the writes before the enable, and the
    timed writes where the test plans them, each with BVALID three cycles on. A link's monitor follows its own
    words only, so links can name the ones to run, which shortens the long runs' planning.
    Returns the model and each confirmation that added an entry, as (link, pixel, strobe cycle)."""
    stimulus = scenario.stimulus
    record = Record()
    record.strobes = [(cycle, stimulus.bc0[cycle]) for cycle in range(stimulus.cycles) if stimulus.strobe[cycle]]
    record.words = [word for word in stimulus.records() if links is None or word[1] in links]
    geometry = [(ADDR["ORBIT_LEN"], scenario.orbit_len), (ADDR["LATENCY"], scenario.latency),
                (ADDR["WINDOW"], scenario.window | (scenario.offset << 8)), (ADDR["LATE_MARGIN"], scenario.late_margin)]
    planned = [(4 + 4 * index, addr, value) for index, (addr, value) in enumerate(geometry + list(writes))]
    planned += [(enable_cycle, ADDR["CTRL"], 1)] + list(timed)
    record.writes = [(cycle, addr, value, 0xF, cycle + 3) for cycle, addr, value in sorted(planned)]
    # The commands only matter to the monitors where a disable waits for them, so they are left out otherwise,
    # which keeps the long runs' planning short. Every fragment is taken to leave 700 cycles after its accept.
    if any(addr == ADDR["CTRL"] for _, addr, _ in timed):
        record.commands = [(cycle, word, 0) for cycle, word in scenario.triggers.items if cycle > enable_cycle + 3]
        accepts, _ = frame_commands([(cycle, word) for cycle, word, _ in record.commands], scenario.num_links)
        for cls in (PHYS, SPY):
            record.fragment_ends[cls] = [cycle + 700 for cycle, word, mask in accepts
                                         if is_accept(word, mask) and (word >> 59) & 1 == cls]
    model = Model(scenario.num_links, knob("AKT_RING_DEPTH", 512), knob("AKT_MAX_TRIG", 16),
                  **{"monitors": True, **(model_options or {})})
    confirmed = []
    insert = model.monitor.insert

    def noted_insert(cycle, link, pixel, strobe_cycle):
        before = sum(1 for entry in model.monitor.links[link].table if entry[0])
        insert(cycle, link, pixel, strobe_cycle)
        if sum(1 for entry in model.monitor.links[link].table if entry[0]) > before:
            confirmed.append((link, pixel, strobe_cycle))

    model.monitor.insert = noted_insert
    model.run(record)
    return model, confirmed


def settle_confirmations(scenario, enable_cycle, writes, planted, timed=(), model_options=None):
    """Take each planted pixel's hits out of the cycles around the confirmations that mask it. There the
    specification lets a hit be masked or not, and counted towards a nomination or not, and the model cannot
    follow a nomination that depends on it. The confirmations come from the model run on the planned stimulus,
    again after each change, since a hit taken out can move a later one."""
    removed = 0
    for _ in range(4):
        model, confirmed = planned_model(scenario, enable_cycle, writes, timed, model_options,
                                         links=None if timed else set(planted))
        step = sum(remove_hits(scenario.stimulus, link, pixel, strobe - 2, strobe + 20)
                   for link, pixel, strobe in confirmed if pixel in planted.get(link, ()))
        if not step:
            return removed, model, confirmed
        removed += step
    return removed, model, confirmed


class ReadWatch:
    """The cycle of every read address and read response on the register port."""

    def __init__(self, env):
        self.env = env
        self.addresses = []
        self.responses = []
        self.running = True
        cocotb.start_soon(self.run())

    def cycle(self):
        env = self.env
        return round((get_sim_time() - env.epoch.start_time) / env.period_steps) - 1

    async def run(self):
        dut = self.env.dut
        while self.running:
            await RisingEdge(dut.clk)
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.addresses.append((self.cycle(), int(dut.s_axil_araddr.value)))
            if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                self.responses.append(self.cycle())

    def pairs(self):
        return list(zip(self.addresses, self.responses))


# Automatic masking

@cocotb.test()
async def test_hot_pixels_masked_automatically(dut):
    """Hot pixels firing in 2 % to 20 % of crossings on a background of random pixels, and one stuck pixel that
    takes every hit of its link at 75 % load, with AUTO_LINKS and MASK_LINKS set on two links of three: the
    detector masks them, and every fragment, masked-links word, counter and table is as the model gives it."""
    links = len(dut.link_valid)
    cycles = knob("AKT_MASK_CYCLES", 14000)
    scenario = Scenario(links, cycles, seed_of(201), orbit_len=300, latency=40)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 100
    traffic_end = cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 10
    auto = sorted(mixed_links(links))
    stuck_link = auto[-1]
    hot_links = auto[:-1]
    planted = {link: [] for link in auto}
    for index, rate in enumerate((0.02, 0.05, 0.10, 0.20) * 2):
        link = hot_links[index % len(hot_links)]
        used = [item.pixel for item in planted[link]]
        planted[link].append(HotPixel(quiet_pixel(rng, used), rate, first=start + 23 * index))
    for link in hot_links:
        plant(scenario.plans, link, planted[link], mean_hits=1.0, until=until)
    stuck = HotPixel(quiet_pixel(rng), 1.0, first=start + 5, stuck=True)
    planted[stuck_link].append(stuck)
    plant(scenario.plans, stuck_link, [stuck], fixed_hits=2, until=until)
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=130, spy_fraction=0.3)
    scenario.backpressure(ready_probability=0.7)
    scenario.build(hits_until_cycle=traffic_end)

    bits = link_bits(auto)
    writes = detection(interval=8, nominate=8, threshold=4, mask_links=bits, auto_links=bits)
    settle_confirmations(scenario, enable_cycle, writes, {link: {pixel.pixel for pixel in planted[link]}
                                                          for link in auto})
    env = await monitored(dut, "hot_pixels_masked_automatically", scenario, enable_cycle, writes)
    env.free_pixels = free_pixels(scenario.plans)
    await finish_monitored(env, table_links=auto, expect_lossless=True, final=False)

    hot = {link: [pixel.pixel for pixel in planted[link] if pixel.rate >= 0.05] for link in auto}
    require_masked(env, hot, "automatic masking")
    count, named = masked_fragments(env)
    masked = {link: env.monitor_values[link]["MASKED_HITS"] for link in auto}
    env.log.info("fragments with the masked-links word: %d, links named %#x, masked hits %s", count, named, masked)
    if not count or named & ~bits:
        env.problems.append(f"{count} fragments with the masked-links word, naming links {named:#x}")
    env.raise_problems()


@cocotb.test()
async def test_monitors_at_reset_change_nothing(dut):
    """Every monitor register at its reset value, with hot pixels at 2 % to 20 % of crossings on one link and a
    stuck pixel that takes every hit of another at 75 % load. The fragments and the counters of the other sections
    are those of the model without the monitors, nothing is masked or nominated, and the maps count the hits as
    the model with the monitors gives them."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 7000, seed_of(228), orbit_len=300, latency=40, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 100
    traffic_end = scenario.cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 10
    hot_link, stuck_link = 0, links - 1
    hot = []
    for index, rate in enumerate((0.02, 0.05, 0.10, 0.20)):
        hot.append(HotPixel(quiet_pixel(rng, [item.pixel for item in hot]), rate, first=start + 7 * index))
    plant(scenario.plans, hot_link, hot, mean_hits=1.0, until=until)
    plant(scenario.plans, stuck_link, [HotPixel(quiet_pixel(rng), 1.0, first=start, stuck=True)], fixed_hits=2,
          until=until)
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=130, spy_fraction=0.3)
    scenario.backpressure(ready_probability=0.7)
    scenario.build(hits_until_cycle=traffic_end)

    env = TopEnv(dut, "monitors_at_reset_change_nothing", seed=rng.randrange(1 << 30))
    env.budget = scenario.cycles
    await env.start(scenario)
    await env.configure(scenario.orbit_len, scenario.latency, scenario.window, scenario.offset, scenario.late_margin)
    env.free_pixels = free_pixels(scenario.plans)
    await env.enable(at_cycle=enable_cycle)
    await env.finish(expect_lossless=True, final=False)

    # the same epoch again, now with the monitors in the model, for their registers
    env.model_options = {"monitors": True}
    env.run_model(env.epoch)
    links_read = (hot_link, stuck_link)
    counters = await check_monitors(env, table_links=links_read, map_links=links_read)
    for link, values in enumerate(counters):
        busy = {name: value for name, value in values.items() if value}
        if busy:
            env.problems.append(f"link {link} counts {busy} with the monitor registers at reset")
    for link in links_read:
        held = [f"{entry}: {word:#x}" for entry, (word, _) in enumerate(env.tables[link]) if word]
        if held:
            env.problems.append(f"link {link} holds mask entries {held} with the monitor registers at reset")
        if not sum(env.maps[link]):
            env.problems.append(f"the map of link {link} counted nothing")
    env.raise_problems()


# Software entries and the register rules

@cocotb.test()
async def test_mask_register_rules(dut):
    """Reset values of the monitor registers, refused writes (range, reserved bits, a free entry with a pixel,
    strobes, read-only and unmapped words), writes read back, the automatic bit ignored on a write, and
    duplicate pixels refused in one link and allowed across links."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 3000, seed_of(202), orbit_len=300, latency=40, bc0_xing=40)
    scenario.build(hits_until_cycle=0)
    env = TopEnv(dut, "mask_register_rules", seed=seed_of(202))
    env.budget = scenario.cycles
    env.model_options = {"monitors": True}
    await env.start(scenario)
    last = links - 1

    # reset values
    resets = [(REG["HOT_INTERVAL"], 12), (REG["HOT_NOMINATE"], 128), (REG["HOT_THRESHOLD"], 64),
              (REG["MASK_LINKS"], 0), (REG["AUTO_LINKS"], 0), (REG["HOT_CLEAR"], 0), (REG["MAP_CLEAR"], 0),
              (mask_addr(0, 0), 0), (mask_addr(last, ENTRIES - 1), 0), (mask_count_addr(last, 7), 0),
              (occ_addr(0, 0), 0), (occ_addr(last, REGIONS - 1), 0)]
    resets += [(monitor_counter_addr(link, name), 0) for link in (0, last) for name in MONITOR_COUNTERS]
    for addr, value in resets:
        seen = await env.read(addr)
        if seen != value:
            env.problems.append(f"{addr:#06x} reads {seen:#x} after reset, the specification gives {value:#x}")

    # refused writes change nothing
    pixel = make_pixel(3, 300, 700)
    refused = [(REG["HOT_INTERVAL"], 7), (REG["HOT_INTERVAL"], 21), (REG["HOT_NOMINATE"], 0),
               (REG["HOT_NOMINATE"], 1 << 16), (REG["HOT_THRESHOLD"], 0), (REG["HOT_THRESHOLD"], 1 << 16),
               (mask_addr(0, 1), MASK_VALID | (1 << 23) | pixel), (mask_addr(0, 1), MASK_VALID | (1 << 29) | pixel),
               (mask_addr(0, 1), 5), (mask_count_addr(0, 1), 1), (occ_addr(0, 3), 1),
               (monitor_counter_addr(last, "MAP_MISSED"), 1)]
    if links < 32:
        refused += [(REG[name], 1 << links) for name in ("MASK_LINKS", "AUTO_LINKS", "HOT_CLEAR", "MAP_CLEAR")]
    for addr, value in refused:
        await env.write(addr, value, expect=SLVERR)
    await env.write(mask_addr(0, 1), MASK_VALID | pixel, strb_bytes=3, expect=SLVERR)
    await env.write(REG["HOT_INTERVAL"], 9, strb_bytes=1, expect=SLVERR)
    for addr, value in [(REG["HOT_INTERVAL"], 12), (REG["HOT_NOMINATE"], 128), (REG["HOT_THRESHOLD"], 64),
                        (REG["MASK_LINKS"], 0), (mask_addr(0, 1), 0)]:
        seen = await env.read(addr)
        if seen != value:
            env.problems.append(f"{addr:#06x} reads {seen:#x} after refused writes, expected {value:#x}")

    # unmapped words beside the monitors' blocks
    unmapped = [REG["MAP_CLEAR"] + 4, 0xF20, 0xFFC, 0x818, 0x81C, 0x81C + 32 * last, 0x800 + 32 * links,
                mask_addr(links, 0), mask_count_addr(links, 0), occ_addr(links, 0), 0x7FFC, 0xFFFC]
    for addr in unmapped:
        seen = await env.read(addr, expect_resp=SLVERR)
        if seen:
            env.problems.append(f"unmapped {addr:#06x} read returned {seen:#x} with SLVERR")
        await env.write(addr, 1, expect=SLVERR)

    # accepted writes read back
    everyone = (1 << links) - 1
    accepted = [(REG["HOT_INTERVAL"], 8), (REG["HOT_INTERVAL"], 20), (REG["HOT_NOMINATE"], 1),
                (REG["HOT_NOMINATE"], 0xFFFF), (REG["HOT_THRESHOLD"], 1), (REG["HOT_THRESHOLD"], 0xFFFF),
                (REG["MASK_LINKS"], everyone), (REG["AUTO_LINKS"], everyone)]
    for addr, value in accepted:
        await env.write(addr, value, expect=OKAY)
        seen = await env.read(addr)
        if seen != value:
            env.problems.append(f"{addr:#06x} reads {seen:#x} after a write of {value:#x}")
    for name in ("HOT_CLEAR", "MAP_CLEAR"):
        await env.write(REG[name], everyone, expect=OKAY)
        seen = await env.read(REG[name])
        if seen:
            env.problems.append(f"{name} reads {seen:#x} after a write")

    # the automatic bit is ignored on a write, a pixel is held once per link, and a free entry reads 0
    other = make_pixel(9, 17, 1000)
    await env.write(mask_addr(0, 2), MASK_VALID | MASK_AUTOMATIC | pixel, expect=OKAY)
    await env.write(mask_addr(0, 9), MASK_VALID | pixel, expect=SLVERR)
    await env.write(mask_addr(0, 2), MASK_VALID | pixel, expect=OKAY)
    await env.write(mask_addr(last, 2), MASK_VALID | pixel, expect=OKAY)
    await env.write(mask_addr(0, ENTRIES - 1), MASK_VALID | other, expect=OKAY)
    await env.write(mask_addr(0, 9), MASK_VALID | other, expect=SLVERR)
    await env.write(mask_addr(0, ENTRIES - 1), MASK_VALID | pixel, expect=SLVERR)
    await env.write(mask_addr(0, ENTRIES - 1), FREE, expect=OKAY)
    await env.write(mask_addr(0, 9), MASK_VALID | other, expect=OKAY)
    expected = {mask_addr(0, 2): MASK_VALID | pixel, mask_addr(0, 9): MASK_VALID | other,
                mask_addr(0, ENTRIES - 1): 0, mask_count_addr(0, 2): 0, mask_addr(last, 2): MASK_VALID | pixel}
    for addr, value in expected.items():
        seen = await env.read(addr)
        if seen != value:
            env.problems.append(f"{addr:#06x} reads {seen:#x}, expected {value:#x}")

    # the low two address bits are ignored; the model compares whole words, so this read is kept from it
    count = len(env.epoch.reads)
    seen = await env.read_bytes(mask_addr(0, 9) + 2, 2)
    del env.epoch.reads[count:]
    if seen != (MASK_VALID | other) >> 16:
        env.problems.append(f"a read at {mask_addr(0, 9) + 2:#06x} gave bytes {seen:#x}")

    # back to the reset values, with which nothing is masked or detected
    for addr, value in detection(12, 128, 64, 0, 0) + [(mask_addr(0, 2), FREE), (mask_addr(0, 9), FREE),
                                                       (mask_addr(last, 2), FREE)]:
        await env.write(addr, value, expect=OKAY)
    await env.configure(300, 40, 3, 1, 16)
    await env.enable()
    await env.finish(final=False)
    await check_monitors(env)
    env.raise_problems()


@cocotb.test()
async def test_mask_software_entries(dut):
    """Software entries on every other link for pixels planted among the testbench's hits: set before the enable
    and in mid-traffic, written again with the same pixel, freed, a duplicate refused, and MASK_LINKS cleared
    and set again on one link. Entries of links without their MASK_LINKS bit mask nothing."""
    links = len(dut.link_valid)
    cycles = knob("AKT_MASK_CYCLES", 14000) - 5000
    scenario = Scenario(links, cycles, seed_of(203), orbit_len=300, latency=40, bc0_xing=30)
    enable_cycle = scenario.bc0_cycle + 150
    traffic_end = cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 5
    soft = [link for link in range(links) if link % 2 == 0]
    plain = [link for link in range(links) if link % 2]
    pixels = {}
    for link in range(links):
        # Entry 0 from the start, entry 5 from the start and freed later, entry 1 set later, and a neighbour never
        # held. The pixels sit at the corners of regions, column 255 or 256 and row 767 or 768.
        chip = link & 0xF
        column = 255 + link % 2
        row = 767 + (link // 2) % 2
        pixels[link] = [make_pixel(chip, column, row), make_pixel(chip, 511 - column, 1535 - row),
                        make_pixel(chip, 511 - column, row), make_pixel(chip, column, 1535 - row)]
        hot = [HotPixel(pixel, rate, first=start) for pixel, rate in zip(pixels[link], (0.2, 0.5, 0.3, 0.15))]
        plant(scenario.plans, link, hot, background="encoded", mean_hits=1.0, until=until)
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=110, spy_fraction=0.3)
    scenario.backpressure(ready_probability=0.7)
    scenario.build(hits_until_cycle=traffic_end)

    writes = detection(mask_links=link_bits(soft))
    for link in range(links):
        writes += [(mask_addr(link, 0), mask_entry_word(pixels[link][0])),
                   (mask_addr(link, 5), mask_entry_word(pixels[link][1]))]
    env = await monitored(dut, "mask_software_entries", scenario, enable_cycle, writes)
    env.free_pixels = free_pixels(scenario.plans)
    first = soft[0]
    span = traffic_end - enable_cycle

    await env.wait_until_cycle(enable_cycle + span // 5)
    for link in soft:
        await env.write(mask_addr(link, 1), mask_entry_word(pixels[link][2]), expect=OKAY)
    await read_all(env, [mask_count_addr(link, 0) for link in soft])
    await env.wait_until_cycle(enable_cycle + 2 * span // 5)
    await env.write(REG["MASK_LINKS"], link_bits(soft) & ~(1 << first), expect=OKAY)
    for link in soft:
        await env.write(mask_addr(link, 0), mask_entry_word(pixels[link][0]), expect=OKAY)
        await env.write(mask_addr(link, 7), mask_entry_word(pixels[link][2]), expect=SLVERR)
    await env.wait_until_cycle(enable_cycle + 3 * span // 5)
    await env.write(REG["MASK_LINKS"], link_bits(soft), expect=OKAY)
    for link in soft:
        await env.write(mask_addr(link, 5), FREE, expect=OKAY)
    await read_all(env, [mask_count_addr(link, entry) for link in soft[:2] for entry in (0, 1, 5)])
    await finish_monitored(env, table_links=sorted(set(soft[:3] + plain[:2])), expect_lossless=True, final=False)

    for link in plain:
        if env.monitor_values[link]["MASKED_HITS"]:
            env.problems.append(f"link {link} has entries and no MASK_LINKS bit, and masked "
                                f"{env.monitor_values[link]['MASKED_HITS']} hits")
    count, named = masked_fragments(env)
    if count < 5 or named != link_bits(soft):
        env.problems.append(f"{count} fragments with the masked-links word, naming links {named:#x}, expected "
                            f"{link_bits(soft):#x}")
    env.raise_problems()


@cocotb.test()
async def test_full_mask_table_and_candidates(dut):
    """One link with all 16 entries held by software while a hot pixel is confirmed (MASK_FULL), then an entry
    freed, which the pixel takes at its next confirmation. Another link with six hot pixels for four candidates
    (NOMINATIONS_LOST), all six masked in the end."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 10500, seed_of(204), orbit_len=300, latency=40, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 200
    traffic_end = scenario.cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 10
    full, crowded = 0, links - 1
    soft = distinct_pixels(rng, full, ENTRIES)
    hot_full = distinct_pixels(rng, full, 1, soft)[0]
    hot_crowded = distinct_pixels(rng, crowded, 6)
    plant(scenario.plans, full, [HotPixel(hot_full, 0.5, first=start), HotPixel(soft[3], 0.2, first=start)],
          background=None, fixed_hits=0, until=until)
    plant(scenario.plans, crowded, [HotPixel(pixel, 0.3, first=start + 2 * index)
                                    for index, pixel in enumerate(hot_crowded)],
          background=None, fixed_hits=0, until=until)
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=150)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=traffic_end)

    both = link_bits((full, crowded))
    writes = detection(interval=8, nominate=2, threshold=4, mask_links=both, auto_links=both)
    writes += entry_writes(full, soft)
    # free an entry well after the first confirmation, which finds the table full
    free_cycle = scenario.cycle_of(confirmation_xing(scenario, full, hot_full, 8, 2) + 40)
    settle_confirmations(scenario, enable_cycle, writes, {full: {hot_full}, crowded: set(hot_crowded)},
                         timed=[(free_cycle, mask_addr(full, 9), FREE)])
    env = await monitored(dut, "full_mask_table_and_candidates", scenario, enable_cycle, writes)
    env.free_pixels = free_pixels(scenario.plans)

    await env.wait_until_cycle(free_cycle)
    await env.write(mask_addr(full, 9), FREE, expect=OKAY)
    await finish_monitored(env, table_links=(full, crowded), expect_lossless=True, final=False)

    require_masked(env, {full: [hot_full], crowded: hot_crowded}, "a freed entry and crowded candidates")
    for link, name in ((full, "MASK_FULL"), (crowded, "NOMINATIONS_LOST")):
        if model_counter(env, link, name)[0] < 1:
            env.problems.append(f"the model gives link {link} no {name}, which the test is planned to make")
    entry = model_table(env, full)[9]
    if entry != (True, True, hot_full):
        env.problems.append(f"the model's entry 9 of link {full} is {entry}, the freed entry was planned for the "
                            f"hot pixel")
    env.raise_problems()


@cocotb.test()
async def test_hot_clear_and_freed_entries(dut):
    """Automatic entries beside software ones: HOT_CLEAR frees the automatic entries of one link and keeps its
    software entries, a MASK write frees one automatic entry of another link, HOT_CLEAR of a link with software
    entries only frees nothing, and the freed pixels, still hot, are detected and masked again."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 11000, seed_of(205), orbit_len=300, latency=40, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 120
    traffic_end = scenario.cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 10
    cleared, freed = 0, links - 1
    software_only = 1
    pixels = {link: distinct_pixels(rng, link, 4) for link in (cleared, freed)}
    for link in (cleared, freed):
        # two pixels for software entries 0 and 2, and two hot ones that the detector finds
        hot = [HotPixel(pixel, rate, first=start + index) for index, (pixel, rate)
               in enumerate(zip(pixels[link], (0.3, 0.3, 1.0, 0.6)))]
        plant(scenario.plans, link, hot, background=None, fixed_hits=0, until=until)
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=150)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=traffic_end)

    both = link_bits((cleared, freed))
    writes = detection(interval=8, nominate=2, threshold=4, mask_links=both, auto_links=both)
    for link in (cleared, freed):
        writes += [(mask_addr(link, 0), mask_entry_word(pixels[link][0])),
                   (mask_addr(link, 2), mask_entry_word(pixels[link][1]))]
    writes += [(mask_addr(software_only, 4), mask_entry_word(make_pixel(2, 2, 2)))]
    confirmed = max(confirmation_xing(scenario, link, pixel, 8, 2)
                    for link in (cleared, freed) for pixel in pixels[link][2:])
    clear_cycle = scenario.cycle_of(confirmed + 60)
    # entries 0 and 2 are software's, so the detector's first entry is 1
    settle_confirmations(scenario, enable_cycle, writes, {link: set(pixels[link]) for link in (cleared, freed)},
                         timed=[(clear_cycle + 200, REG["HOT_CLEAR"], (1 << cleared) | (1 << software_only)),
                                (clear_cycle + 206, mask_addr(freed, 1), FREE)])
    env = await monitored(dut, "hot_clear_and_freed_entries", scenario, enable_cycle, writes)
    env.free_pixels = free_pixels(scenario.plans)

    await env.wait_until_cycle(clear_cycle)
    tables = await read_tables(env, (freed,))
    automatic = [entry for entry, (word, _) in enumerate(tables[freed]) if word & MASK_AUTOMATIC]
    # the writes come in the cycles that the planning took for them
    await env.wait_until_cycle(clear_cycle + 200)
    await env.write(REG["HOT_CLEAR"], (1 << cleared) | (1 << software_only), expect=OKAY)
    await env.wait_until_cycle(clear_cycle + 206)
    await env.write(mask_addr(freed, automatic[0] if automatic else 1), FREE, expect=OKAY)
    await read_tables(env, (cleared, freed, software_only))
    await finish_monitored(env, table_links=(cleared, freed), expect_lossless=True, final=False)

    require_masked(env, {link: pixels[link] for link in (cleared, freed)}, "detection after HOT_CLEAR")
    if not automatic:
        env.problems.append(f"link {freed} held no automatic entry to free")
    for link in (cleared, freed):
        if model_counter(env, link, "HOT_MASKED")[0] < 3:
            env.problems.append(f"the model gives link {link} HOT_MASKED {model_counter(env, link, 'HOT_MASKED')}, "
                                f"the test plans a second confirmation after the clear")
    env.raise_problems()


@cocotb.test()
async def test_duplicate_mask_write_refused(dut):
    """A software write of a pixel that an automatic entry holds gets SLVERR and changes nothing, and so does one
    of a pixel that another software entry holds. Writing the pixel into its own entry is accepted and clears the
    automatic bit and the count. Once HOT_CLEAR has freed the automatic entry, the same write is accepted."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 8000, seed_of(206), orbit_len=300, latency=40, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 100
    traffic_end = scenario.cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 10
    link = links // 2
    hot, kept, soft = distinct_pixels(rng, link, 3)
    plant(scenario.plans, link, [HotPixel(hot, 0.8, first=start), HotPixel(kept, 0.8, first=start + 1),
                                 HotPixel(soft, 0.4, first=start)], background=None, fixed_hits=0, until=until)
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=150)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=traffic_end)

    bit = 1 << link
    writes = detection(interval=8, nominate=2, threshold=4, mask_links=bit, auto_links=bit)
    writes += [(mask_addr(link, 1), mask_entry_word(soft))]
    confirmed = max(confirmation_xing(scenario, link, pixel, 8, 2) for pixel in (hot, kept))
    check_cycle = scenario.cycle_of(confirmed + 40)
    settle_confirmations(scenario, enable_cycle, writes, {link: {hot, kept}},
                         timed=[(check_cycle + 400, REG["HOT_CLEAR"], bit),
                                (check_cycle + 406, mask_addr(link, 7), mask_entry_word(hot))])
    env = await monitored(dut, "duplicate_mask_write_refused", scenario, enable_cycle, writes)
    env.free_pixels = free_pixels(scenario.plans)

    await env.wait_until_cycle(check_cycle)
    # the detector took entries 0 and 2, around the software entry 1
    words = [word for word, _ in (await read_tables(env, (link,)))[link]]
    place = {word & 0x7FFFFF: entry for entry, word in enumerate(words) if word & MASK_VALID}
    if hot not in place or kept not in place:
        raise TestFailure(f"duplicate_mask_write_refused: the table of link {link} reads "
                          f"{[f'{word:#x}' for word in words]}, without both hot pixels")
    await env.write(mask_addr(link, 7), mask_entry_word(hot), expect=SLVERR)
    await env.write(mask_addr(link, 1), mask_entry_word(hot), expect=SLVERR)
    await env.write(mask_addr(link, 7), mask_entry_word(soft), expect=SLVERR)
    await env.write(mask_addr(link, 1), mask_entry_word(soft), expect=OKAY)
    await env.write(mask_addr(link, place[kept]), mask_entry_word(kept), expect=OKAY)
    await read_tables(env, (link,))
    # the writes come in the cycles that the planning took for them
    await env.wait_until_cycle(check_cycle + 400)
    await env.write(REG["HOT_CLEAR"], bit, expect=OKAY)
    await env.wait_until_cycle(check_cycle + 406)
    await env.write(mask_addr(link, 7), mask_entry_word(hot), expect=OKAY)
    await read_tables(env, (link,))
    await finish_monitored(env, table_links=(link,), expect_lossless=True, final=False)
    table = model_table(env, link)
    if table[7] != (True, False, hot) or table[place[kept]] != (True, False, kept) or table[place[hot]][0]:
        env.problems.append(f"the model's table of link {link} ends as {table[:8]}, not as the test planned")
    env.raise_problems()


def meeting_outcomes(table, entry, data, pixel):
    """The table and the write's response for each order of a MASK write and a confirmation of pixel: the write
    first (also the rule when both come in one cycle) or the confirmation first."""
    outcomes = {}
    for order in ("write first", "confirmation first"):
        operations = [("write", entry, data), ("insert", pixel)]
        if order == "confirmation first":
            operations.reverse()
        state = list(table)
        response = None
        for operation in operations:
            state, result = table_apply(state, operation)
            if operation[0] == "write":
                response = result
        outcomes[order] = (tuple(state), response)
    return outcomes


async def unrecorded_write(env, addr, data):
    """A register write kept from the model, with its response and BVALID cycle."""
    await env.write(addr, data)
    record = env.epoch.record.writes.pop()
    cycle, written, _, resp = env.epoch.write_results.pop()
    if record[1] != addr or written != addr:
        raise TestFailure(f"{env.name}: the write of {addr:#06x} left no record of its BVALID")
    return {"cycle": cycle, "b": record[4], "resp": resp}


async def unrecorded_reads(env, addrs):
    """Register reads kept from the model."""
    count = len(env.epoch.reads)
    values = await read_all(env, addrs, expect_resp=None)
    del env.epoch.reads[count:]
    return values


@cocotb.test()
async def test_mask_write_meets_confirmation(dut):
    """MASK writes that land from before to after the confirmation of a hot pixel: on the link's lowest free entry
    with another pixel, on that entry with the hot pixel itself, or on a later entry with the hot pixel. The
    table and the write's response must be those of one of the two orders, the write first when both come in
    one cycle, and HOT_MASKED must count the confirmations that those orders count.

    The model follows one order and cannot judge a change that lands in the span of a confirmation, so these
    writes, the table reads and the counters are kept from it and judged by the specification's table rules.
    The hot pixels stop firing before their confirmation, so the fragments do not depend on the order."""
    links = len(dut.link_valid)
    cases = 36
    interval = 8
    # Cases 20 crossings apart, so that a case's table reads and frees end before the next case's write, even
    # where the links' arrival skew brings two confirmations 8 crossings closer
    spacing = 20
    scenario = Scenario(links, 3000 + 10 * (300 + cases * spacing), seed_of(207), orbit_len=300, latency=40)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 20
    base = scenario.xing_at(enable_cycle) + 20
    used = {link: [] for link in range(links)}
    plan = []
    kinds = ("other pixel", "same entry", "later entry")
    for case in range(cases):
        link = case % links
        pixel = distinct_pixels(rng, link, 1, used[link])[0]
        used[link].append(pixel)
        # B from 8 cycles before the strobe to 24 after it, the confirmation's 16 cycles in the middle
        plan.append({"link": link, "pixel": pixel, "kind": kinds[case % 3], "offset": -8 + (case * 7) % 33,
                     "first": base + spacing * case})
    for link in range(links):
        hot = [HotPixel(item["pixel"], 1.0, first=item["first"], last=item["first"] + 160)
               for item in plan if item["link"] == link]
        plant(scenario.plans, link, hot, background=None, fixed_hits=0)
    scenario.poisson(scenario.trigger_start(enable_cycle), scenario.cycles - 1800, mean_spacing=300)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=scenario.cycles - 1500)
    for item in plan:
        item["strobe"] = scenario.cycle_of(confirmation_xing(scenario, item["link"], item["pixel"], interval, 2))
    plan.sort(key=lambda item: item["strobe"])

    everyone = (1 << links) - 1
    writes = detection(interval=interval, nominate=2, threshold=8, mask_links=everyone, auto_links=everyone)
    env = await monitored(dut, "mask_write_meets_confirmation", scenario, enable_cycle, writes)
    env.free_pixels = free_pixels(scenario.plans)
    env.budget += 200 * cases
    tables = {link: [(False, False, 0)] * ENTRIES for link in range(links)}
    counted = {link: [0, 0] for link in range(links)}
    spare = make_pixel(15, 511, 1023)
    orders = set()

    for item in plan:
        link, pixel = item["link"], item["pixel"]
        table = tables[link]
        lowest = next(index for index, entry in enumerate(table) if not entry[0])
        if item["kind"] == "other pixel":
            entry, data = lowest, mask_entry_word(spare)
        elif item["kind"] == "same entry":
            entry, data = lowest, mask_entry_word(pixel)
        else:
            entry = next(index for index, held in enumerate(table) if index > lowest and not held[0])
            data = mask_entry_word(pixel)
        planned = item["strobe"] + item["offset"] - 3
        if env.cycle > planned:
            env.problems.append(f"link {link} pixel {pixel:#08x}: the write was due at cycle {planned} and the "
                                f"previous case ran to {env.cycle}")
        await env.wait_until_cycle(planned)
        write = await unrecorded_write(env, mask_addr(link, entry), data)

        # A MASK read shows a confirmation only once its strobe is 32 cycles behind the read's address, so the
        # table is read from then on. An earlier read can miss an entry that the confirmation adds after it.
        await env.wait_until_cycle(item["strobe"] + 32)
        words = await unrecorded_reads(env, [mask_addr(link, index) for index in range(ENTRIES)])
        seen = tuple((bool(word & MASK_VALID), bool(word & MASK_AUTOMATIC), word & 0x7FFFFF) for word in words)
        outcomes = meeting_outcomes(table, entry, data, pixel)

        # the confirmation lands within 16 cycles after its strobe
        possible = []
        if write["b"] <= item["strobe"] + 16:
            possible.append("write first")
        if write["b"] > item["strobe"]:
            possible.append("confirmation first")
        matches = [order for order in possible if outcomes[order] == (seen, write["resp"])]
        label = (f"link {link} pixel {pixel:#08x} ({item['kind']}): a write of {data:#010x} to entry {entry} with B "
                 f"{write['b'] - item['strobe']} cycles after the strobe of the confirmation")
        if matches:
            order = matches[0]
            orders.add((item["kind"], order))
            env.log.info("%s: %s", label, order)
        else:
            env.problems.append(f"{label} got response {write['resp']} and left the table "
                                f"{[f'{word:#x}' for word in words if word]}, which no order allowed here "
                                f"({', '.join(possible)}) gives")
            order = None

        # the confirmation counts in HOT_MASKED unless it finds the pixel held by the write
        if item["kind"] == "other pixel":
            counted[link][0] += 1
            counted[link][1] += 1
        elif item["kind"] == "same entry":
            counted[link][1] += int("confirmation first" in possible)
            counted[link][0] += int(possible == ["confirmation first"])
        elif order == "confirmation first":
            counted[link][0] += 1
            counted[link][1] += 1

        # free the link's table for its next case
        tables[link] = list(seen)
        for index, held in enumerate(seen):
            if held[0]:
                await unrecorded_write(env, mask_addr(link, index), FREE)
                tables[link][index] = (False, False, 0)

    await env.finish(expect_lossless=True, final=False)
    values = await unrecorded_reads(env, [monitor_counter_addr(link, "HOT_MASKED") for link in range(links)])
    for link, value in enumerate(values):
        low, high = counted[link]
        if not low <= value <= high:
            env.problems.append(f"link {link} HOT_MASKED reads {value}, the cases give {low}..{high}")
    env.log.info("kinds and orders seen: %s", sorted(orders))
    for kind in kinds:
        if {(kind, "write first"), (kind, "confirmation first")} - orders:
            env.problems.append(f"the writes of kind {kind} did not land on both sides of the confirmation: "
                                f"{sorted(order for other, order in orders if other == kind)}")
    env.raise_problems()


# Occupancy maps

@cocotb.test()
async def test_map_counts_and_clear(dut):
    """Maps of links with random pixels, links with the testbench's hits, a link with a masked hot pixel and a link
    policed at its full word rate, with OCC reads in mid-traffic, MAP_CLEAR of two links and COUNTER_CLEAR in
    mid-traffic, and all regions of four links once traffic has stopped: every count, MAP_MISSED and the sum of
    each map as the model gives them, the map counting policed hits, and COUNTER_CLEAR leaving the map alone."""
    links = len(dut.link_valid)
    cycles = knob("AKT_MAP_CYCLES", 9000)
    scenario = Scenario(links, cycles, seed_of(208), orbit_len=300, latency=40)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 60
    traffic_end = cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 5
    masked_link, policed = 1, links - 1
    spread = [link for link in range(links) if link % 2 == 0 and link != policed]
    hot = quiet_pixel(rng)
    for link in spread:
        plant(scenario.plans, link, background="random")
    plant(scenario.plans, masked_link, [HotPixel(hot, 0.3, first=start)], background="encoded", until=until)
    # three hits a crossing against 2.7 tokens a crossing
    scenario.plans[policed].fixed_hits = 3
    scenario.plans[policed].gap_probability = 0.0
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=150)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=traffic_end)

    writes = detection(mask_links=1 << masked_link) + [(mask_addr(masked_link, 3), mask_entry_word(hot))]
    env = await monitored(dut, "map_counts_and_clear", scenario, enable_cycle, writes,
                          extra=((ADDR["POLICE_RATE"], 70), (ADDR["POLICE_BURST"], 6)))
    env.free_pixels = free_pixels(scenario.plans)
    map_links = sorted({0, masked_link, policed, links // 2})
    cleared = [0, links // 2]

    for step in range(1, 5):
        await env.wait_until_cycle(enable_cycle + step * (traffic_end - enable_cycle) // 5)
        sample = [occ_addr(link, rng.randrange(REGIONS)) for link in range(links)]
        await read_all(env, sample + [occ_addr(masked_link, region_of(hot))])
        if step == 2:
            await env.write(REG["MAP_CLEAR"], link_bits(cleared), expect=OKAY)
            await read_all(env, [occ_addr(link, region) for link in cleared for region in range(0, REGIONS, 9)])
        if step == 3:
            before = await read_all(env, [occ_addr(policed, region) for region in range(REGIONS)])
            await env.write("CTRL", 0x3, expect=OKAY)
            after = await read_all(env, [occ_addr(policed, region) for region in range(REGIONS)])
            if sum(after) < sum(before):
                env.problems.append(f"link {policed}'s map fell from {sum(before)} to {sum(after)} hits across "
                                    f"COUNTER_CLEAR")
    await finish_monitored(env, map_links=map_links, final=False)
    totals = {link: sum(values) for link, values in env.maps.items()}
    counters = env.last_counters[1]
    env.log.info("map totals %s, policer drops %d", totals, counters[policed]["POLICE_DROPS"])
    if (not all(totals.values()) or env.monitor_values[masked_link]["MASKED_HITS"] < 50
            or counters[policed]["POLICE_DROPS"] < 20):
        env.problems.append(f"map totals {totals}, {env.monitor_values[masked_link]['MASKED_HITS']} masked hits and "
                            f"{counters[policed]['POLICE_DROPS']} policer drops: the test needs every map counting, "
                            f"the mask and the policer")
    env.raise_problems()


def region_pixel(region):
    """A pixel of region {chip, column bit 8, row bits 9:8}."""
    return make_pixel(region >> 3, 5 + 256 * (region >> 2 & 1), 7 + 256 * (region & 3))


def burst_words(stimulus, timeline, link, first_cycle, hits, pixels, rng):
    """A header for the crossing in progress and then a hit in each of the next cycles, the pixels taken in turn.
    Returns the cycles of the hits."""
    xing = timeline.now_at(first_cycle)
    stimulus.add_word(first_cycle, link, 1, 0, (rng.getrandbits(24) << 8) | (timeline.bcid(xing) & 0xFF))
    cycles = []
    for index in range(hits):
        cycle = first_cycle + 1 + index
        stimulus.add_word(cycle, link, 0, 0, pixel_word(pixels[index % len(pixels)], rng))
        stimulus.sent_hits[link] += 1
        cycles.append(cycle)
    return cycles


def header_words(scenario, link, first_xing, last_xing, phase=2):
    for xing in range(first_xing, last_xing + 1):
        scenario.stimulus.add_word(scenario.cycle_of(xing) + phase, link, 1, 0,
                                   (scenario.rng.getrandbits(24) << 8) | (scenario.bcid(xing) & 0xFF))


class PausedTimeline(Timeline):
    """Crossings with the strobe held off for pause_cycles after the strobe of pause_xing."""

    def __init__(self, base, pause_xing, pause_cycles):
        super().__init__(base.orbit_len, base.bcid_of_first, base.first_strobe, base.period)
        self.pause_xing = pause_xing
        self.pause_cycles = pause_cycles

    def strobe_cycle(self, xing):
        cycle = super().strobe_cycle(xing)
        return cycle + self.pause_cycles if xing > self.pause_xing else cycle

    def now_at(self, cycle):
        paused = super().strobe_cycle(self.pause_xing)
        if cycle > paused + self.pause_cycles:
            return super().now_at(cycle - self.pause_cycles)
        if cycle > paused:
            return self.pause_xing
        return super().now_at(cycle)


@cocotb.test()
async def test_map_read_bound_no_strobe(dut):
    """The strobe stops for 130 cycles, and a locked link sends a hit in every cycle meanwhile, eight regions in
    turn, so that its taps never leave the map's read port free: each OCC read of that link takes the port after
    16 cycles, costs exactly one count, shown in MAP_MISSED, and answers within 24 cycles of its address, ahead of
    a read of ID issued behind it. OCC reads of a link babbling on random recent crossings are answered in time
    with counts as the model gives them, and every map adds up with its MAP_MISSED."""
    links = len(dut.link_valid)
    cycles = knob("AKT_MAP_CYCLES", 9000) - 3000
    scenario = Scenario(links, cycles, seed_of(209), orbit_len=300, latency=40, max_delay=2)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 20
    traffic_end = cycles - 1500
    busy, babbler = 0, links - 1
    pixels = [make_pixel(chip, 0, 300) for chip in range(8)]
    pause_xing = scenario.xing_at(enable_cycle) + 60
    # 110 hits, fewer than the link's queue holds, since the queue need not drain at a hit every cycle
    pause = 130
    scenario.timeline = PausedTimeline(scenario.timeline, pause_xing, pause)
    # the link's own crossings stop a few before the pause, so that their words are out of the way
    scenario.plans[busy].silence(pause_xing - 6, pause_xing + 2)
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=200)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=traffic_end)
    paused = scenario.cycle_of(pause_xing)
    run = burst_words(scenario.stimulus, scenario.timeline, busy, paused + 2, pause - 20, pixels, rng)
    header_words(scenario, busy, pause_xing + 1, pause_xing + 2, phase=3)
    scenario.stimulus.clear_link(babbler)
    add_babbler(scenario.stimulus, scenario.timeline, babbler, random.Random(seed_of(210)), enable_cycle + 300,
                traffic_end)

    env = await monitored(dut, "map_read_bound_no_strobe", scenario, enable_cycle)
    env.unchecked_invariants = {busy, babbler}
    env.free_pixels = set(pixels)
    watch = ReadWatch(env)
    reads = 0
    while env.cycle < run[-1] - 40:
        if env.cycle >= run[0] + 12:
            values = await read_all(env, [occ_addr(busy, region_of(pixels[reads % len(pixels)])), ADDR["ID"]])
            reads += 1
            if values[1] != BLOCK_ID:
                env.problems.append(f"the ID read behind an OCC read returned {values[1]:#x}")
        await env.wait_cycles(4)
    for _ in range(6):
        await read_all(env, [occ_addr(babbler, rng.randrange(REGIONS)), occ_addr(babbler, 0)])
        await env.wait_cycles(200)
    watch.running = False
    await finish_monitored(env, map_links=(busy, babbler),
                           expect_lossless=[link for link in range(links) if link not in (busy, babbler)],
                           final=False)

    # response times where no earlier response waits, and the misses that the reads make certain
    busy_cycles = set(run)
    certain = possible = 0
    late = []
    previous = None
    for (address_cycle, addr), response_cycle in watch.pairs():
        waited = previous is not None and address_cycle <= previous
        previous = response_cycle
        if not addr & 0x8000:
            continue
        if not waited and response_cycle - address_cycle > 24:
            late.append((hex(addr), address_cycle, response_cycle))
        if addr >> 9 == occ_addr(busy, 0) >> 9:
            if all(cycle in busy_cycles for cycle in range(address_cycle - 12, address_cycle + 29)):
                certain += 1
            if any(cycle in busy_cycles for cycle in range(address_cycle - 12, address_cycle + 41)):
                possible += 1
    if late:
        env.problems.append(f"{len(late)} OCC reads answered more than 24 cycles after their address, first "
                            f"{late[0]}")
    times = [response - address for (address, addr), response in watch.pairs() if addr >> 9 == occ_addr(busy, 0) >> 9]
    missed = env.monitor_values[busy]["MAP_MISSED"]
    write_measure(env, f"OCC reads of a link tapping a hit every cycle with the strobe stopped: {reads} reads, "
                       f"answered in {min(times, default=None)} to {max(times, default=None)} cycles from the "
                       f"address (bound 24), MAP_MISSED {missed}, {certain} reads certain to cost one count and "
                       f"{possible} that may")
    if certain < 2 or not certain <= missed <= possible:
        env.problems.append(f"MAP_MISSED of link {busy} reads {missed}, the reads give {certain}..{possible}")
    env.raise_problems()


@cocotb.test()
async def test_map_clear_mid_burst(dut):
    """MAP_CLEAR of a link at every cycle phase of a burst of hits of one region, a hit every cycle, each followed
    by a read of the region once the burst is over: the map counts exactly the hits of the words from cycle B of
    the clear on. The clear also restarts the region's interval count, so the nominations depend on where it
    falls, which the model follows in NOMINATIONS."""
    links = len(dut.link_valid)
    rounds = 20
    scenario = Scenario(links, 3000 + 160 * rounds, seed_of(211), orbit_len=300, latency=40, max_delay=2)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 20
    link = links // 2 if links > 4 else 1
    region_pixels = [make_pixel(6, 400, 800 + index) for index in range(5)]
    first = scenario.xing_at(enable_cycle) + 20
    scenario.plans[link].silence(first - 6, first + 16 * rounds + 4)
    scenario.poisson(scenario.trigger_start(enable_cycle), scenario.cycles - 1800, mean_spacing=250)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=scenario.cycles - 1500)
    bursts = []
    for index in range(rounds):
        xing = first + 16 * index
        bursts.append(burst_words(scenario.stimulus, scenario.timeline, link, scenario.cycle_of(xing) + 2, 36,
                                  region_pixels, rng))
        header_words(scenario, link, xing + 5, xing + 15, phase=3)

    bit = 1 << link
    env = await monitored(dut, "map_clear_mid_burst", scenario, enable_cycle,
                          detection(interval=8, nominate=30, threshold=0xFFFF, auto_links=bit))
    env.unchecked_invariants = {link}
    env.free_pixels = set(region_pixels)
    region = region_of(region_pixels[0])
    for index, burst in enumerate(bursts):
        await env.wait_until_cycle(burst[0] + index - 4)
        await env.write(REG["MAP_CLEAR"], bit, expect=OKAY)
        await env.wait_until_cycle(burst[-1] + 30)
        await env.read(occ_addr(link, region))
    await finish_monitored(env, map_links=(link,), expect_lossless=[other for other in range(links) if other != link],
                           final=False)

    # every read after a clear must have one value in the model, or it shows nothing
    exact = 0
    for start, end, addr, value, _ in env.epoch.reads:
        if addr == occ_addr(link, region) and start < bursts[-1][-1] + 40:
            low, high = env.last_model.monitor.read_expectation(addr, start, end)[1:3]
            exact += low == high
    clears = [write[4] for write in env.epoch.record.writes if write[1] == REG["MAP_CLEAR"]]
    phases = sorted({b_cycle - burst[0] for b_cycle, burst in zip(clears, bursts)})
    env.log.info("MAP_CLEAR B cycles from each burst's first hit: %s", phases)
    if exact < rounds or len(phases) < rounds // 2:
        env.problems.append(f"{exact} of {rounds} reads after a clear have one value in the model, and B falls "
                            f"{phases} cycles into the bursts")
    env.raise_problems()


# Masking in fragments and at the edges of link words

def parts_with_pixel(env, link, pixel):
    """Unexpired fragments that name the link in their masked-links word and still carry a hit of the pixel in
    its part, so that the mask took hold in the middle of their window."""
    found = 0
    for cls in (PHYS, SPY):
        for beats, _ in env.epoch.frames[cls]:
            words, _ = beats_to_words(beats)
            header, parts, _ = split_fragment(words, env.num_links)
            if header is None or header["expired"] or not parts or not (header["masked_links"] or 0) >> link & 1:
                continue
            order = [index for index in range(env.num_links)
                     if header["mask"] is None or header["mask"] >> index & 1]
            if link in order and any(hit >> 9 == pixel for hit in parts[order.index(link)][1]):
                found += 1
    return found


@cocotb.test()
async def test_mask_hot_pixel_mid_window(dut):
    """A hot pixel confirmed in the middle of accept windows, and a software entry written in the middle of others:
    the lists before the change keep the pixel's hits, the later ones lose them and carry the masked flag, the
    fragments name the link in the masked-links word and its part goes on past the masked list, and stored +
    dropped + masked equals the hits sent, all as the model gives them."""
    links = len(dut.link_valid)
    # windows of five crossings, so that one reaches from before the change to after the crossings whose hits of
    # the pixel are taken out around its confirmation
    scenario = Scenario(links, 7000, seed_of(222), orbit_len=300, latency=40, window=5, offset=2, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 100
    traffic_end = scenario.cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 10
    auto_link, soft_link = 0, links // 2
    hot = quiet_pixel(rng)
    soft = quiet_pixel(rng)
    plant(scenario.plans, auto_link, [HotPixel(hot, 1.0, first=start)], mean_hits=1.0, until=until)
    plant(scenario.plans, soft_link, [HotPixel(soft, 1.0, first=start)], background="encoded", mean_hits=1.0,
          until=until)
    write_xing = start + 320
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=300)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=traffic_end)

    bit = 1 << auto_link
    writes = detection(interval=8, nominate=8, threshold=4, mask_links=bit | 1 << soft_link, auto_links=bit)
    write_cycle = scenario.cycle_of(write_xing) + 5
    _, _, confirmed = settle_confirmations(scenario, enable_cycle, writes, {auto_link: {hot}},
                                           timed=[(write_cycle, mask_addr(soft_link, 2), mask_entry_word(soft))])
    strobes = [strobe for link, pixel, strobe in confirmed if (link, pixel) == (auto_link, hot)]
    if not strobes:
        raise TestFailure(f"mask_hot_pixel_mid_window: the planned traffic never confirms pixel {hot:#08x}")
    # windows around the crossings in which the change takes hold, at each link's delay
    for link, cycle in ((auto_link, strobes[0]), (soft_link, write_cycle)):
        middle = scenario.xing_at(cycle) - scenario.plans[link].delay
        for xing in range(middle - 3, middle + 4):
            scenario.accept(scenario.cycle_of(xing + scenario.latency) + 5, xing, SPY if xing % 3 == 0 else PHYS)
    scenario.triggers.sort()

    env = await monitored(dut, "mask_hot_pixel_mid_window", scenario, enable_cycle, writes)
    env.free_pixels = free_pixels(scenario.plans)
    await env.wait_until_cycle(write_cycle)
    await env.write(mask_addr(soft_link, 2), mask_entry_word(soft), expect=OKAY)
    await finish_monitored(env, table_links=(auto_link, soft_link), expect_lossless=True, final=False)
    for link, pixel in ((auto_link, hot), (soft_link, soft)):
        found = parts_with_pixel(env, link, pixel)
        env.log.info("link %d: %d fragments with the pixel's hits and the link named as masked", link, found)
        if not found:
            env.problems.append(f"no fragment names link {link} as masked and still holds a hit of pixel "
                                f"{pixel:#08x}, so no mask took hold in mid-window")
    env.raise_problems()


@cocotb.test()
async def test_mask_write_applies_from_bvalid(dut):
    """Bursts with a hit in every cycle of one link, two pixels and six others in turn, and in each burst one write
    whose BVALID falls at a different cycle of it: a MASK entry set and freed, MASK_LINKS cleared and set,
    AUTO_LINKS set with HOT_NOMINATE 1 and cleared, and MAP_CLEAR. Each applies to exactly the words from its
    BVALID cycle on, which the entry's count, the monitor counters, the map and the fragments show."""
    links = len(dut.link_valid)
    rounds = 16
    scenario = Scenario(links, 3200 + 160 * rounds, seed_of(223), orbit_len=300, latency=40, max_delay=2,
                        bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 80
    link = 1
    bit = 1 << link
    masked = make_pixel(5, 100, 600)
    pixels = [masked] + [make_pixel(5 + index % 3, 120 + 40 * index, 650) for index in range(7)]
    first = scenario.xing_at(enable_cycle) + 20
    scenario.plans[link].silence(first - 6, first + 16 * rounds + 4)
    scenario.poisson(scenario.trigger_start(enable_cycle), scenario.cycles - 1800, mean_spacing=300)
    bursts = []
    for index in range(rounds):
        xing = first + 16 * index
        scenario.accept(scenario.cycle_of(xing + 1 + scenario.latency) + 5, xing + 1, PHYS if index % 2 else SPY)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=scenario.cycles - 1500)
    for index in range(rounds):
        xing = first + 16 * index
        bursts.append(burst_words(scenario.stimulus, scenario.timeline, link, scenario.cycle_of(xing) + 2, 36, pixels,
                                  rng))
        header_words(scenario, link, xing + 5, xing + 15, phase=3)

    actions = [(mask_addr(link, 0), mask_entry_word(masked)), (REG["MASK_LINKS"], 0), (REG["MASK_LINKS"], bit),
               (mask_addr(link, 0), FREE), (mask_addr(link, 0), mask_entry_word(masked)), (REG["AUTO_LINKS"], bit),
               (REG["AUTO_LINKS"], 0), (REG["MAP_CLEAR"], bit)]
    env = await monitored(dut, "mask_write_applies_from_bvalid", scenario, enable_cycle,
                          detection(interval=8, nominate=1, threshold=0xFFFF, mask_links=bit))
    env.unchecked_invariants = {link}
    env.free_pixels = set(pixels)
    counters = [monitor_counter_addr(link, name) for name in ("MASKED_HITS", "NOMINATIONS", "NOMINATIONS_LOST")]
    for index, burst in enumerate(bursts):
        addr, value = actions[index % len(actions)]
        await env.wait_until_cycle(burst[0] + (5 * index) % 28 - 1)
        await env.write(addr, value, expect=OKAY)
        await env.wait_until_cycle(burst[-1] + 30)
        await read_all(env, counters + [mask_count_addr(link, 0), occ_addr(link, region_of(masked))])
    await finish_monitored(env, table_links=(link,), expect_lossless=True, final=False)

    # every read after a burst must have one value in the model, or it shows nothing
    loose = []
    for start, end, addr, value, _ in env.epoch.reads:
        if addr in counters + [mask_count_addr(link, 0)] and start < bursts[-1][-1] + 40:
            low, high = env.last_model.monitor.read_expectation(addr, start, end)[1:3]
            if low != high:
                loose.append((hex(addr), start, low, high))
    b_cycles = [write[4] for write in env.epoch.record.writes if write[0] > bursts[0][0] - 40]
    phases = sorted({b_cycle - burst[0] for b_cycle, burst in zip(b_cycles, bursts)})
    env.log.info("BVALID cycles from each burst's first hit: %s", phases)
    if loose or len(phases) < rounds // 2:
        env.problems.append(f"reads the model does not fix: {loose[:4]}; BVALID falls {phases} cycles into the "
                            f"bursts")
    env.raise_problems()


@cocotb.test()
async def test_hot_clear_applies_from_bvalid(dut):
    """HOT_CLEAR of every link, with its BVALID at a different cycle of each link's burst: a hit every cycle of
    the link's automatic pixel and three others in turn. The pixel's hits before B are masked and counted in
    MASKED_HITS, and those from B on reach the map and nominate the pixel again, so that it is confirmed once more
    before the next round. The counts must equal those that B gives and those of the model."""
    links = len(dut.link_valid)
    spacing = 290
    hits = 48
    # one round to get the pixels confirmed, then enough rounds for about twelve phases
    rounds = 1 + max(1, -(-12 // links))
    phases = [-1, 1, 2, 3, 5, 8, 13, 20, 28, 36, 44, 46, 0, 4, 17, 40]
    scenario = Scenario(links, 3000 + 10 * spacing * rounds, seed_of(227), orbit_len=300, latency=40, max_delay=2,
                        bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 80
    first = scenario.xing_at(enable_cycle) + 20
    for plan in scenario.plans:
        plan.fixed_hits = 0
        plan.gap_probability = 0.0
    pixels = {link: make_pixel(link, 100 + 3 * link, 600) for link in range(links)}
    # Each other hit of a burst is in a region of its own, so that only the automatic pixel is nominated. The
    # last two hits are the pixel's, so that a clear in the last phases still leaves two to nominate it.
    pattern = {}
    for link in range(links):
        others = [region_pixel((8 * link + 40 + index) % REGIONS) for index in range(hits)]
        pattern[link] = [pixels[link] if index % 8 in (1, 2, 4, 6, 7) else others[index] for index in range(hits)]
    # The bursts start within LATE_MARGIN crossings of the link's last header, so that the link stays locked.
    clears = [scenario.cycle_of(first + spacing * round_number) + 60 for round_number in range(rounds)]
    starts = {}
    for round_number in range(rounds):
        for link in range(links):
            index = (round_number - 1) * links + link
            target = phases[index % len(phases)] if round_number else 0
            starts[round_number, link] = clears[round_number] + 3 - target
            scenario.plans[link].silence(first + spacing * round_number - 6, first + spacing * round_number + 24)
    scenario.poisson(scenario.trigger_start(enable_cycle), scenario.cycles - 1800, mean_spacing=400)
    scenario.backpressure(ready_probability=0.9)
    for round_number in range(rounds):
        burst_xings = {scenario.xing_at(starts[round_number, link] - 1) for link in range(links)}
        for index, xing in enumerate(sorted(burst_xings)):
            scenario.accept(scenario.cycle_of(xing + 1 + scenario.latency) + 5, xing + 1, SPY if index % 2 else PHYS)
    scenario.build(hits_until_cycle=scenario.cycles - 1500)

    bursts = {}
    for (round_number, link), start in starts.items():
        cycles = burst_words(scenario.stimulus, scenario.timeline, link, start - 1, hits, pattern[link], rng)
        bursts[round_number, link] = [cycle for index, cycle in enumerate(cycles)
                                      if pattern[link][index % len(pattern[link])] == pixels[link]]
        last = first + spacing * round_number + 24
        header_words(scenario, link, scenario.xing_at(cycles[-1]) + 1, last, phase=3)

    everyone = (1 << links) - 1
    env = await monitored(dut, "hot_clear_applies_from_bvalid", scenario, enable_cycle,
                          detection(interval=8, nominate=2, threshold=1, mask_links=everyone, auto_links=everyone))
    env.unchecked_invariants = set(range(links))
    env.free_pixels = {pixel for values in pattern.values() for pixel in values}
    counters = {link: [monitor_counter_addr(link, "MASKED_HITS"), occ_addr(link, region_of(pixels[link])),
                       monitor_counter_addr(link, "HOT_MASKED")] for link in range(links)}
    previous = {link: (0, 0) for link in range(links)}
    b_cycles = []
    for round_number in range(rounds):
        if round_number:
            await env.wait_until_cycle(clears[round_number] - 200)
            words = await read_all(env, [mask_addr(link, 0) for link in range(links)])
            for link, word in enumerate(words):
                if word != MASK_VALID | MASK_AUTOMATIC | pixels[link]:
                    env.problems.append(f"round {round_number}: MASK[{link}][0] reads {word:#x} before the clear, "
                                        f"the plan needs pixel {pixels[link]:#08x} confirmed there")
            await env.wait_until_cycle(clears[round_number])
            await env.write(REG["HOT_CLEAR"], everyone, expect=OKAY)
            b_cycles.append(env.epoch.record.writes[-1][4])
        end = max(bursts[round_number, link][-1] for link in range(links))
        await env.wait_until_cycle(end + 30)
        values = await read_all(env, [addr for link in range(links) for addr in counters[link]])
        for link in range(links):
            masked, mapped, _ = values[3 * link: 3 * link + 3]
            b_cycle = b_cycles[-1] if round_number else None
            before = sum(1 for cycle in bursts[round_number, link] if b_cycle is not None and cycle < b_cycle)
            after = len(bursts[round_number, link]) - before
            seen = (masked - previous[link][0], mapped - previous[link][1])
            if seen != (before, after):
                env.problems.append(f"round {round_number} link {link}: B {b_cycle} falls "
                                    f"{None if b_cycle is None else b_cycle - bursts[round_number, link][0]} cycles "
                                    f"after the pixel's first hit; MASKED_HITS and OCC rose by {seen}, B gives "
                                    f"{(before, after)}")
            previous[link] = (masked, mapped)
    await finish_monitored(env, table_links=range(min(links, 4)), expect_lossless=True, final=False)

    # every read after a burst must have one value in the model, or it shows nothing
    watched = {addr for values in counters.values() for addr in values}
    loose = []
    for start, end, addr, value, _ in env.epoch.reads:
        if addr in watched and start < clears[-1] + 200:
            low, high = env.last_model.monitor.read_expectation(addr, start, end)[1:3]
            if low != high:
                loose.append((hex(addr), start, low, high))
    offsets = sorted({b_cycle - bursts[round_number + 1, link][0]
                      for round_number, b_cycle in enumerate(b_cycles) for link in range(links)})
    env.log.info("HOT_CLEAR B cycles from the pixel's first hit of each burst: %s", offsets)
    for link in range(links):
        if model_counter(env, link, "HOT_MASKED")[0] < rounds:
            env.problems.append(f"the model gives link {link} HOT_MASKED {model_counter(env, link, 'HOT_MASKED')}, "
                                f"the plan confirms the pixel after every round")
    if loose or len(offsets) < min(10, (rounds - 1) * links) // 2:
        env.problems.append(f"reads the model does not fix: {loose[:4]}; B falls {offsets} cycles into the bursts")
    env.raise_problems()


@cocotb.test()
async def test_detection_writes_apply_from_bvalid(dut):
    """Bursts with a hit in every cycle of one link, six pixels of three regions in turn, and in each burst one write
    of HOT_NOMINATE, HOT_THRESHOLD or HOT_INTERVAL whose BVALID falls at a different cycle of it. Each write
    restarts the candidates and sets the nomination count from the words of its BVALID cycle on, which
    NOMINATIONS, NOMINATIONS_LOST and the map show as the model gives them."""
    links = len(dut.link_valid)
    rounds = 16
    scenario = Scenario(links, 3200 + 160 * rounds, seed_of(229), orbit_len=300, latency=40, max_delay=2,
                        bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 80
    link = links - 2
    bit = 1 << link
    pixels = [make_pixel(7 + index % 3, 30 + 60 * index, 200) for index in range(6)]
    first = scenario.xing_at(enable_cycle) + 20
    scenario.plans[link].silence(first - 6, first + 16 * rounds + 4)
    scenario.poisson(scenario.trigger_start(enable_cycle), scenario.cycles - 1800, mean_spacing=300)
    for index in range(rounds):
        xing = first + 16 * index
        scenario.accept(scenario.cycle_of(xing + 1 + scenario.latency) + 5, xing + 1, PHYS if index % 2 else SPY)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=scenario.cycles - 1500)
    bursts = []
    for index in range(rounds):
        xing = first + 16 * index
        bursts.append(burst_words(scenario.stimulus, scenario.timeline, link, scenario.cycle_of(xing) + 2, 36, pixels,
                                  rng))
        header_words(scenario, link, xing + 5, xing + 15, phase=3)

    # HOT_THRESHOLD stays out of reach, so that no candidate is confirmed, and the last write ends every candidate
    actions = [(REG["HOT_NOMINATE"], 2), (REG["HOT_NOMINATE"], 0xFFFF), (REG["HOT_NOMINATE"], 3),
               (REG["HOT_THRESHOLD"], 0xFFFF), (REG["HOT_INTERVAL"], 9), (REG["HOT_NOMINATE"], 1),
               (REG["HOT_INTERVAL"], 8), (REG["HOT_NOMINATE"], 0xFFFF)]
    env = await monitored(dut, "detection_writes_apply_from_bvalid", scenario, enable_cycle,
                          detection(interval=8, nominate=0xFFFF, threshold=0xFFFF, auto_links=bit))
    env.unchecked_invariants = {link}
    env.free_pixels = set(pixels)
    counters = [monitor_counter_addr(link, name) for name in ("NOMINATIONS", "NOMINATIONS_LOST")]
    counters += [occ_addr(link, region) for region in sorted({region_of(pixel) for pixel in pixels})]
    for index, burst in enumerate(bursts):
        addr, value = actions[index % len(actions)]
        await env.wait_until_cycle(burst[0] + (5 * index) % 28 - 1)
        await env.write(addr, value, expect=OKAY)
        await env.wait_until_cycle(burst[-1] + 30)
        await read_all(env, counters)
    # a burst fills one bank, where the model cannot always say whether the quota held, and the reads do not
    # depend on it
    await finish_monitored(env, table_links=(link,), final=False,
                           expect_lossless=[other for other in range(links) if other != link])

    # every read after a burst must have one value in the model, or it shows nothing
    loose = []
    for start, end, addr, value, _ in env.epoch.reads:
        if addr in counters and start < bursts[-1][-1] + 40:
            low, high = env.last_model.monitor.read_expectation(addr, start, end)[1:3]
            if low != high:
                loose.append((hex(addr), start, low, high))
    b_cycles = [write[4] for write in env.epoch.record.writes if write[0] > bursts[0][0] - 40]
    phases = sorted({b_cycle - burst[0] for b_cycle, burst in zip(b_cycles, bursts)})
    env.log.info("BVALID cycles from each burst's first hit: %s", phases)
    nominated = model_counter(env, link, "NOMINATIONS")[0]
    lost = model_counter(env, link, "NOMINATIONS_LOST")[0]
    if loose or len(phases) < rounds // 2 or nominated < rounds or lost < 4:
        env.problems.append(f"reads the model does not fix: {loose[:4]}; BVALID falls {phases} cycles into the "
                            f"bursts; the model gives {nominated} nominations and {lost} lost, the test needs "
                            f"{rounds} and 4")
    env.raise_problems()


@cocotb.test()
async def test_masked_hits_in_the_cycle_of_a_closing_strobe(dut):
    """A locked link stops sending headers, and its last hits, of two masked pixels, come in the cycle before and
    the cycle of the strobe whose NOW - LATE_MARGIN passes their crossing, with a strobe period of 11 cycles that
    puts that strobe at every phase: each masked hit sets that list's masked flag or none, never the flag of a later
    list, as the windows that leave the crossing out show."""
    links = len(dut.link_valid)
    margin = 4
    period = 11
    repeats = 16
    scenario = Scenario(links, 7600, seed_of(224), orbit_len=300, latency=20, late_margin=margin, max_delay=1,
                        period=period, bc0_xing=20)
    enable_cycle = scenario.bc0_cycle + 240
    start_xing = scenario.xing_at(scenario.trigger_start(enable_cycle)) + 4
    closes = []
    entries = {}
    for repeat in range(repeats):
        link = (3 * repeat + 1) % links
        plan = scenario.plans[link]
        xing = start_xing + repeat * (margin + 9)
        closing = scenario.cycle_of(xing + margin + 1)
        pixels = [make_pixel(link, 2 * repeat, 600), make_pixel(link, 2 * repeat + 1, 600)]
        entries.setdefault(link, []).extend(pixels)
        plan.hit_counts[xing] = 1
        plan.silence(xing + 1, xing + margin + 1 + plan.delay)
        plan.extra.append((closing - 1, 0, 0, pixel_word(pixels[0], scenario.rng)))
        plan.extra.append((closing, 0, 0, pixel_word(pixels[1], scenario.rng)))
        closes.append((link, xing, closing))
        for offset in (-1, 0, 1, 2, 3):
            scenario.accept(scenario.cycle_of(xing + offset + scenario.latency) + 5, xing + offset,
                            PHYS if offset % 2 else SPY)
    scenario.poisson(scenario.trigger_start(enable_cycle), 4200, mean_spacing=500)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=4400)
    writes = detection(mask_links=(1 << links) - 1)
    for link, pixels in entries.items():
        writes += entry_writes(link, pixels)
    env = await monitored(dut, "masked_hits_in_the_cycle_of_a_closing_strobe", scenario, enable_cycle, writes)
    env.free_pixels = {pixel for pixels in entries.values() for pixel in pixels}
    await finish_monitored(env, table_links=sorted(entries)[:2], final=False)
    phases = sorted({closing % 16 for _, _, closing in closes})
    if len(phases) < 16:
        env.problems.append(f"the closing strobes cover phases {phases} of 16 only")
    masked = sum(values["MASKED_HITS"] for values in env.monitor_values)
    if masked < repeats:
        env.problems.append(f"only {masked} hits masked, the test sends {2 * repeats} hits of masked pixels")
    env.raise_problems()


def enable_disable_resync_scenario(links, seed):
    """One link sends hits of a masked pixel and an unmasked one in turn in every cycle around an enable, a disable
    and a resync. Returns the scenario, the link, the two pixels and the planned cycles."""
    scenario = Scenario(links, 7400, seed, orbit_len=300, latency=40, bc0_xing=20)
    rng = scenario.rng
    cycles = {"enable": scenario.bc0_cycle + 60, "disable": 2610, "reenable": 3400, "resync": 4430}
    link = 0
    plan = scenario.plans[link]
    plan.delay = 0
    masked, plain = make_pixel(0, 40, 600), make_pixel(0, 41, 600)

    def hit(cycle):
        return pixel_word(masked if cycle % 2 else plain, rng)

    enable_xing = scenario.xing_at(cycles["enable"])
    plan.silence(enable_xing - 3, enable_xing + 4)
    plan.extra += [(cycle, 0, 0, hit(cycle)) for cycle in range(cycles["enable"] - 12, cycles["enable"] + 30)]
    plan.gap_probability = 0.0
    for name in ("disable", "resync"):
        xing = scenario.xing_at(cycles[name])
        # the link's own words stop two crossings before, and it sends one header and then a hit every cycle
        plan.hit_counts.update({xing - 4: 1, xing - 3: 1})
        plan.silence(xing - 2, xing + 5)
        header = scenario.cycle_of(xing - 2) + 2
        plan.extra.append((header, 1, 0, (rng.getrandbits(24) << 8) | (scenario.bcid(xing - 2) & 0xFF)))
        for cycle in range(header + 1, cycles[name] + 30):
            # a resync lands within a few cycles of its write, and an unmasked pixel there keeps the lists exact
            near = name == "resync" and cycles[name] - 2 <= cycle <= cycles[name] + 14
            plan.extra.append((cycle, 0, 0, pixel_word(plain, rng) if near else hit(cycle)))
        offsets = (-2, -1, 0) if name == "disable" else (-1, 0, 1, 6, 7)
        for offset in offsets:
            accept_cycle = (cycles[name] - 15 + offset if name == "disable"
                            else scenario.cycle_of(xing + offset + scenario.latency) + 3)
            scenario.accept(accept_cycle, xing + offset, SPY if offset % 2 else PHYS)
    # after the relock on its next header, hits of both pixels again
    relock_xing = scenario.xing_at(cycles["resync"]) + 6
    plan.hit_counts[relock_xing] = 0
    plan.extra += [(scenario.cycle_of(relock_xing) + 6 + index, 0, 0, hit(index)) for index in range(5)]
    scenario.poisson(scenario.trigger_start(cycles["enable"]), cycles["disable"] - 200, mean_spacing=250)
    scenario.poisson(scenario.trigger_start(cycles["reenable"]), 6000, mean_spacing=250)
    scenario.triggers.sort()
    scenario.backpressure(ready_probability=1.0)
    scenario.build(hits_until_cycle=6200)
    return scenario, link, masked, plain, cycles


@cocotb.test()
async def test_mask_enable_disable_resync_cycles(dut):
    """Masking and detection on every link, and one link sending hits of a masked pixel and an unmasked one in turn
    in every cycle around an enable, a disable and a resync: the words from B + 1 after the enable are taken and,
    being those of an unlocked link, none is masked; up to B - 1 before the disable the masked pixel's hits are
    masked and counted and later ones are ignored; before the resync they are masked, after it the unlocked link's
    hits are dropped and not masked, and after the relock they are masked again. Every count and fragment as the
    model gives them."""
    links = len(dut.link_valid)
    scenario, link, masked, plain, cycles = enable_disable_resync_scenario(links, seed_of(225))
    everyone = (1 << links) - 1
    # Around the resync the model cannot tell whether a hit was tapped, so no region may reach a nomination.
    writes = detection(nominate=4000, mask_links=everyone, auto_links=everyone)
    writes += [(mask_addr(link, 4), mask_entry_word(masked))]
    env = await monitored(dut, "mask_enable_disable_resync_cycles", scenario, None, writes)
    env.unchecked_invariants = {link}
    env.free_pixels = {masked, plain}
    count = [monitor_counter_addr(link, "MASKED_HITS"), mask_count_addr(link, 4),
             link_counter_addr(link, "UNLOCKED_DROPS")]
    await env.enable(at_cycle=cycles["enable"])
    await env.wait_until_cycle(cycles["enable"] + 60)
    before = await read_all(env, count)
    if before[0]:
        env.problems.append(f"MASKED_HITS reads {before[0]} after the enable, whose words are all of an unlocked "
                            f"link")
    await env.wait_until_cycle(cycles["disable"])
    await env.write("CTRL", 0, expect=OKAY)
    await env.wait_cycles(40)
    await read_all(env, count)
    while not (await env.read("STATUS")) & STATUS_IDLE:
        await env.wait_cycles(32)
    await env.enable(at_cycle=cycles["reenable"])
    await env.wait_until_cycle(cycles["resync"])
    await env.write("RESYNC", 1 << link, expect=OKAY)
    await env.wait_cycles(60)
    await read_all(env, count)
    await finish_monitored(env, table_links=(link,), final=False)
    masked_hits = env.monitor_values[link]["MASKED_HITS"]
    env.log.info("link %d: %d hits masked, UNLOCKED_DROPS %d", link, masked_hits,
                 env.last_counters[1][link]["UNLOCKED_DROPS"])
    if masked_hits < 10:
        env.problems.append(f"only {masked_hits} hits masked around the disable and the resync")
    env.raise_problems()


async def with_masking(dut, test, key_cycles, spared):
    """Run another module's test unchanged with masking and detection on every link. Each configure() also sets
    MASK_LINKS and AUTO_LINKS and enters the pixels of up to eight hits presented within 12 cycles of the test's
    key cycles, on links other than the spared ones, whose counts the test checks by its own figures. Around an
    unlock the model cannot tell whether a hit was tapped, so HOT_NOMINATE is set where no region reaches it."""
    original = TopEnv.configure

    async def configure(self, *args, **kwargs):
        await original(self, *args, **kwargs)
        self.model_options = {**self.model_options, "monitors": True}
        everyone = (1 << self.num_links) - 1
        pixels = []
        for key in key_cycles:
            near = []
            for cycle, link, header, error, data in self.stimulus.records():
                if (not header and not error and link not in spared and abs(cycle - key) <= 12
                        and (link, data >> 9) not in pixels + near):
                    near.append((link, data >> 9))
            pixels += near[:8 // len(key_cycles)]
        writes = detection(nominate=4000, mask_links=everyone, auto_links=everyone)
        writes += [(mask_addr(link, index), mask_entry_word(pixel)) for index, (link, pixel) in enumerate(pixels)]
        for addr, value in writes:
            await self.write(addr, value, expect=OKAY)
        self.log.info("masking on, with %d pixels near cycles %s in the tables", len(pixels), key_cycles)

    TopEnv.configure = configure
    try:
        await test.func(dut)
    finally:
        TopEnv.configure = original


@cocotb.test()
async def test_enable_and_disable_take_effect_at_bvalid_masked(dut):
    """The enable and disable cycle test, unchanged, with masking and detection on."""
    from akt_top_lock_tests import test_enable_and_disable_take_effect_at_bvalid
    # its enable write is due in cycle 153 and its disable in cycle 2600, and link 0 carries its own hits
    await with_masking(dut, test_enable_and_disable_take_effect_at_bvalid, (156, 2603), {0})


@cocotb.test()
async def test_relock_on_e_carries_the_drops_since_the_unlock_masked(dut):
    """The resync cycle test, unchanged, with masking and detection on."""
    from akt_top_lock_tests import test_relock_on_e_carries_the_drops_since_the_unlock
    links = len(dut.link_valid)
    cases = 7 if links >= 8 else 4
    placed = {(1 + index * links // cases) % links for index in range(cases)}
    # its enable write is due in cycle 134 and its RESYNC write in cycle 156
    await with_masking(dut, test_relock_on_e_carries_the_drops_since_the_unlock, (137, 159), placed)


# Registers written in mid-interval

@cocotb.test()
async def test_detection_registers_written_mid_interval(dut):
    """Candidates pending on four links when HOT_THRESHOLD is written with its own value, when MASK_LINKS and
    AUTO_LINKS change one link's bit each and change back, and when HOT_INTERVAL and HOT_NOMINATE change, each in
    the middle of an interval and away from every confirmation: the candidates concerned restart, the others go
    on, and the tables and counters follow the model."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 17000, seed_of(212), orbit_len=300, latency=40, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 100
    traffic_end = scenario.cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 10
    group = sorted({0, 1, 2, links - 1})
    pixels = {}
    for index, link in enumerate(group):
        pixels[link] = distinct_pixels(rng, link, 2)
        hot = [HotPixel(pixels[link][0], 0.5, first=start + 3 * index),
               HotPixel(pixels[link][1], 0.3, first=start + 300 + 3 * index)]
        plant(scenario.plans, link, hot, background=None, fixed_hits=0, until=until)
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=150)
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=traffic_end)

    bits = link_bits(group)
    writes = detection(interval=8, nominate=2, threshold=16, mask_links=bits, auto_links=bits)
    # A restart of every candidate puts the new ends about 256 crossings on, so each later write comes well
    # before or well after them.
    first = start + 100
    steps = [(first, REG["HOT_THRESHOLD"], 16),
             (first + 60, REG["MASK_LINKS"], bits & ~(1 << group[1])),
             (first + 120, REG["AUTO_LINKS"], bits & ~(1 << group[2])),
             (first + 180, REG["MASK_LINKS"], bits),
             (first + 330, REG["HOT_INTERVAL"], 9),
             (first + 586, REG["HOT_NOMINATE"], 3),
             (first + 646, REG["AUTO_LINKS"], bits)]
    timed = [(scenario.cycle_of(xing) + 5, addr, value) for xing, addr, value in steps]
    settle_confirmations(scenario, enable_cycle, writes, {link: set(pixels[link]) for link in group}, timed=timed)
    env = await monitored(dut, "detection_registers_written_mid_interval", scenario, enable_cycle, writes)
    env.free_pixels = {pixel for values in pixels.values() for pixel in values}
    for cycle, addr, value in timed:
        await env.wait_until_cycle(cycle)
        await env.write(addr, value, expect=OKAY)
        await read_all(env, [monitor_counter_addr(link, "NOMINATIONS") for link in group])
    await finish_monitored(env, table_links=group, expect_lossless=True, final=False)
    for link in group:
        if model_counter(env, link, "NOMINATIONS")[0] < 3:
            env.problems.append(f"the model gives link {link} NOMINATIONS {model_counter(env, link, 'NOMINATIONS')}, "
                                f"the restarts were planned to bring more")
    require_masked(env, {group[0]: pixels[group[0]]}, "confirmations between the restarts")
    env.raise_problems()


# Masking with the other features

@cocotb.test()
async def test_mask_roi_and_cluster_fragments(dut):
    """Clusters on two links of three and single hits on the others, software entries on every masked link and
    automatic masking on the clustered ones, and accepts and region-of-interest accepts with random masks: the
    finder sees only unmasked hits, and each fragment has its mask word, cluster mask word and masked-links word
    in that order."""
    links = len(dut.link_valid)
    cycles = knob("AKT_MASK_CYCLES", 14000) - 4000
    scenario = Scenario(links, cycles, seed_of(213), orbit_len=300, latency=40, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 100
    traffic_end = cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 10
    clustered = mixed_links(links)
    masked = [link for link in range(links) if link % 4 in (0, 1)]
    auto = [link for link in masked if link in clustered]
    traffic = ClusterTraffic()
    cluster_plans(scenario.plans, clustered, traffic=traffic)
    # a burst of large clusters could put a link's next header past LATE_MARGIN, so such hits are held back
    for link in clustered:
        scenario.plans[link].max_lag = scenario.late_margin - 2
    pixels = {}
    for link in masked:
        pixels[link] = distinct_pixels(rng, link, 2)
        hot = [HotPixel(pixels[link][0], 0.2, first=start), HotPixel(pixels[link][1], 0.3, first=start + 7)]
        background = traffic if link in clustered else "encoded"
        plant(scenario.plans, link, hot, background=background, until=until)
    start_cycle = scenario.trigger_start(enable_cycle)
    scenario.next_id = poisson_triggers(scenario.triggers, scenario.timeline, rng, start_cycle, traffic_end - 300,
                                        mean_spacing=130, latency=scenario.latency, spy_fraction=0.3,
                                        id_base=scenario.next_id, spread=2, roi_fraction=0.5, num_links=links)
    # masks of masked plain links only, masked clustered links only, and both, once the mask is at work
    plain_masked = [link for link in masked if link not in clustered]
    for index in range(6):
        cycle = start_cycle + 1500 + 400 * index
        mask = link_bits((plain_masked, auto, masked)[index % 3])
        xing = scenario.xing_at(cycle) - scenario.latency
        scenario.triggers.roi_accept(cycle, scenario.next_id, scenario.bcid(xing), mask, SPY if index % 2 else PHYS)
        scenario.next_id += 1
    scenario.backpressure(ready_probability=0.7)
    scenario.build(hits_until_cycle=traffic_end)

    # clusters put several pixels in one region, so the regions need a higher count to nominate
    writes = detection(interval=8, nominate=24, threshold=6, mask_links=link_bits(masked), auto_links=link_bits(auto))
    writes += [(mask_addr(link, 0), mask_entry_word(pixels[link][0])) for link in masked]
    settle_confirmations(scenario, enable_cycle, [(CLUSTER_ENABLE_ADDR, link_bits(clustered))] + writes,
                         {link: set(pixels[link]) for link in auto},
                         model_options={"cluster_links": set(clustered), "cluster_register": True})
    env = await monitored(dut, "mask_roi_and_cluster_fragments", scenario, enable_cycle, writes,
                          clustered=clustered)
    env.free_pixels = {pixel for values in pixels.values() for pixel in values}
    await finish_monitored(env, table_links=masked[:4], expect_lossless=True, final=False)
    await check_cluster_counters(env)
    check_pixel_accounting(env)
    require_masked(env, {link: pixels[link] if link in auto else pixels[link][:1] for link in masked},
                   "masking on clustered links")

    kinds = set()
    for cls in (PHYS, SPY):
        for beats, _ in env.epoch.frames[cls]:
            words, _ = beats_to_words(beats)
            if words and (words[0] >> MASKED_BIT) & 1 and not (words[0] >> 21) & 1:
                kinds.add(((words[0] >> 23) & 1, (words[0] >> 24) & 1))
    env.log.info("masked fragments by (region of interest, clustered): %s", sorted(kinds))
    if len(kinds) < 3:
        env.problems.append(f"masked fragments came only as {sorted(kinds)} (region of interest, clustered)")
    env.raise_problems()


@cocotb.test()
async def test_mask_clustered_links(dut):
    """Clusters on every link, a pixel planted among the clusters of every link and masked by software from the
    start, hot pixels found by the detector on half of the links, and LINK_RESERVE and LINK_CAP of one link below
    its load: masked hits never reach the finder, the cluster counters and every fragment are as the model gives
    them, and for every clustered list the delivered pixels, the pixels of its dropped words and the hits dropped
    before the finder add up to the unmasked hits it took."""
    links = len(dut.link_valid)
    cycles = knob("AKT_MASK_CYCLES", 14000) - 5000
    scenario = Scenario(links, cycles, seed_of(226), orbit_len=300, latency=37, max_delay=1, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 120
    traffic_end = cycles - 1500
    until = scenario.xing_at(traffic_end)
    start = scenario.xing_at(enable_cycle) + 10
    everyone = set(range(links))
    auto = [link for link in range(links) if link % 2 == 0]
    quota = {1: (0, 4)}
    traffic = ClusterTraffic()
    cluster_plans(scenario.plans, everyone, traffic=traffic)
    cluster_plans(scenario.plans, quota, mean_hits=3.0, traffic=ClusterTraffic(interleave=0.5))
    pixels = {}
    for link in range(links):
        pixels[link] = distinct_pixels(rng, link, 2 if link in auto else 1)
        hot = [HotPixel(pixel, 0.3, first=start + 3 * index) for index, pixel in enumerate(pixels[link])]
        plant(scenario.plans, link, hot, background=scenario.plans[link].clusters, until=until)
    for link in range(links):
        scenario.plans[link].max_lag = scenario.late_margin - 2
    for link in quota:
        scenario.plans[link].gap_probability = 0.0
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=150, lead=3)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=traffic_end)

    extra = []
    for link, (reserve, cap) in quota.items():
        extra += [(LINK_RESERVE_BASE + 4 * link, reserve * links), (LINK_CAP_BASE + 4 * link, cap * links)]
    writes = detection(interval=8, nominate=24, threshold=6, mask_links=link_bits(everyone),
                       auto_links=link_bits(auto))
    writes += [(mask_addr(link, 0), mask_entry_word(pixels[link][0])) for link in range(links)]
    options = {"arrival_xings": 4}
    settle_confirmations(scenario, enable_cycle, [(CLUSTER_ENABLE_ADDR, link_bits(everyone))] + extra + writes,
                         {link: set(pixels[link]) for link in auto},
                         model_options={"cluster_links": everyone, "cluster_register": True, **options})
    env = await monitored(dut, "mask_clustered_links", scenario, enable_cycle, writes, extra=extra,
                          model_options=options, clustered=everyone)
    env.free_pixels = {pixel for values in pixels.values() for pixel in values}
    await finish_monitored(env, table_links=auto[:3],
                           expect_lossless=[link for link in range(links) if link not in quota], final=False)
    await check_cluster_counters(env)
    check_pixel_accounting(env)
    require_masked(env, pixels, "masking on clustered links")
    for link in quota:
        if env.last_counters[1][link]["QUOTA_DROPS"] < 10:
            env.problems.append(f"link {link}: only {env.last_counters[1][link]['QUOTA_DROPS']} quota drops")
    env.raise_problems()

@cocotb.test()
async def test_masking_with_quota_drops(dut):
    """LINK_RESERVE and LINK_CAP of three links below their load, with a hot pixel on each masked by software and
    another on a link with room: masked hits take no cell, the quota links drop, truncate and flag what is left
    over, and stored + dropped + masked adds up to the hits sent."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 4600, seed_of(214), orbit_len=300, latency=37, max_delay=1, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 100
    quota_links = {2 % links: (0, 4), 9 % links: (2, 5), 13 % links: (3, 3)}
    roomy = next(link for link in range(links) if link not in quota_links)
    pixels = {}
    start = scenario.xing_at(enable_cycle) + 5
    for link in list(quota_links) + [roomy]:
        pixels[link] = quiet_pixel(rng)
        scenario.plans[link].gap_probability = 0.0
        plant(scenario.plans, link, [HotPixel(pixels[link], 0.6, first=start)], background="encoded",
              until=scenario.xing_at(4000))
    scenario.poisson(scenario.trigger_start(enable_cycle), 3800, mean_spacing=150, lead=3)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=4000)
    extra = []
    for link, (reserve, cap) in quota_links.items():
        extra += [(LINK_RESERVE_BASE + 4 * link, reserve * links), (LINK_CAP_BASE + 4 * link, cap * links)]
    writes = detection(mask_links=link_bits(pixels)) + [(mask_addr(link, 6), mask_entry_word(pixel))
                                                        for link, pixel in pixels.items()]
    env = await monitored(dut, "masking_with_quota_drops", scenario, enable_cycle, writes, extra=extra,
                          model_options={"arrival_xings": 4})
    env.free_pixels = free_pixels(scenario.plans)
    env.budget += 6 * 7 * links
    await finish_monitored(env, table_links=sorted(pixels),
                           expect_lossless=[link for link in range(links) if link not in quota_links], final=False)
    counters = env.last_counters[1]
    for link in quota_links:
        if counters[link]["QUOTA_DROPS"] < 30 or env.monitor_values[link]["MASKED_HITS"] < 30:
            env.problems.append(f"link {link}: {counters[link]['QUOTA_DROPS']} quota drops and "
                                f"{env.monitor_values[link]['MASKED_HITS']} masked hits, the test needs both")
    env.raise_problems()


@cocotb.test()
async def test_masking_with_bank_errors(dut):
    """Double errors injected into the first data word and the first pointer written after enable, in link 0's
    lists that also lose hits to the mask: the data-error flag or the part cut at the pointer, with the
    masked-links word, as the model gives them, and ECC_CAPTURE."""
    links = len(dut.link_valid)
    masked_pixel = make_pixel(3, 40, 900)
    hidden = masked_pixel << 9
    lists = {(0, 2): [hit_word(0, 5, 1), hidden | 0x11, hit_word(0, 5, 2), hit_word(0, 5, 3), hidden | 0x12,
                      hit_word(0, 5, 4)],
             (0, 3): [hidden | 0x13, hit_word(0, 6, 1), hit_word(0, 6, 2)]}
    cases = [("data", DATA, DATA_CODE, (12, 33)), ("pointer", POINTER, POINTER_CODE, (3, 9))]
    env = None
    for index, (what, ram, code, bits) in enumerate(cases):
        scenario, enable_cycle, first = ecc_scenario(links, seed_of(215 + index), lists, 40)
        xing = first + 2
        scenario.accept(scenario.cycle_of(xing + 4) + 20, xing, PHYS)
        bank = (first + 2) % links
        word = inject_word(bank, ram, *bits)
        name = f"masking_with_bank_errors_{what}"
        if env is None:
            env = await monitored(dut, name, scenario, None)
        else:
            await env.next_round(name, scenario)
        # the planned hits name no crossing of the run, so the window checks leave them out
        env.free_pixels = {hit >> 9 for hits in lists.values() for hit in hits}
        await env.write(mask_addr(0, 11), mask_entry_word(masked_pixel), expect=OKAY)
        await env.write(REG["MASK_LINKS"], 1, expect=OKAY)
        await env.write("ECC_INJECT", word, expect=OKAY)
        await env.enable(at_cycle=enable_cycle)
        if env.epoch.enable_xings[-1] != first:
            raise TestFailure(f"{name}: enable crossing {env.epoch.enable_xings[-1]}, the plan needs {first}")
        await wait_used(env, f"the arm for the {what} error", 2000)
        await env.wait_for(lambda: env.frames_seen(PHYS) >= 1, "the fragment over the injected list")
        await check_capture(env, expected_capture(bank, ram, code.mask(list(bits))), f"after the {what} error")
        await finish_monitored(env, table_links=(0,), final=False)
        fragment = env.last_expect.fragments[PHYS][0]
        placed = [injection.description for injection in env.last_expect.injections]
        if fragment.masked_links[0] != 1 or not placed or not all(placed):
            env.problems.append(f"the model gives masked links {fragment.masked_links} and places the {what} error "
                                f"at {placed}, the plan needs link 0 masked and the error placed")
        if env.monitor_values[0]["MASKED_HITS"] != 3:
            env.problems.append(f"MASKED_HITS of link 0 reads {env.monitor_values[0]['MASKED_HITS']}, the lists "
                                f"hold 3 hits of the masked pixel")
        env.raise_problems()


# Disable and reset

@cocotb.test()
async def test_monitor_disable_drain(dut):
    """A disable with a fragment held at a stalled port and candidates pending on four links, one of which ends
    during the drain: that one is confirmed, the others are freed at the end of the drain, the tables and maps
    hold through the drain and the idle time, where they are written, cleared and read, and after the next
    enable the pixels are nominated again and masked."""
    links = len(dut.link_valid)
    scenario = Scenario(links, 12000, seed_of(216), orbit_len=300, latency=40, bc0_xing=30)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 100
    disable_cycle = 5200
    reenable_cycle = 6400
    traffic_end = scenario.cycles - 1500
    until = scenario.xing_at(traffic_end)
    group = sorted({0, 1, 2, links - 1})
    pixels = {link: distinct_pixels(rng, link, 1)[0] for link in group}
    disable_xing = scenario.xing_at(disable_cycle)
    # the first link's candidate ends 3 crossings after the disable, the others' 100 and more
    for index, link in enumerate(group):
        first = disable_xing + (3 if index == 0 else 100 + 20 * index) - 257
        plant(scenario.plans, link, [HotPixel(pixels[link], 1.0, first=first)], background=None, fixed_hits=0,
              until=until)
    scenario.poisson(scenario.trigger_start(enable_cycle), disable_cycle - 400, mean_spacing=150)
    held = scenario.xing_at(disable_cycle - 100) - scenario.latency
    scenario.accept(disable_cycle - 100, held, PHYS)
    scenario.poisson(scenario.trigger_start(reenable_cycle), traffic_end - 300, mean_spacing=150)
    scenario.backpressure(ready_probability=0.8, phys_stalls=[(disable_cycle - 150, disable_cycle + 300)])
    scenario.build(hits_until_cycle=traffic_end)

    bits = link_bits(group)
    writes = detection(interval=8, nominate=2, threshold=8, mask_links=bits, auto_links=bits)
    ends = {link: confirmation_xing(scenario, link, pixels[link], 8, 2) for link in group}
    settle_confirmations(scenario, enable_cycle, writes, {link: {pixels[link]} for link in group},
                         timed=[(disable_cycle, ADDR["CTRL"], 0), (reenable_cycle, ADDR["CTRL"], 1)])
    env = await monitored(dut, "monitor_disable_drain", scenario, enable_cycle, writes)
    env.free_pixels = set(pixels.values())
    env.log.info("candidates end at crossings %s, the disable is in crossing %d", ends, disable_xing)
    await env.wait_until_cycle(disable_cycle)
    await env.write("CTRL", 0, expect=OKAY)
    while not (await env.read("STATUS")) & STATUS_IDLE:
        await env.wait_cycles(16)
    await read_tables(env, group)
    await read_all(env, [occ_addr(link, region_of(pixels[link])) for link in group])
    await read_all(env, [monitor_counter_addr(link, name) for link in group for name in ("NOMINATIONS", "HOT_MASKED")])
    # idle: an entry written and freed, and a map cleared
    await env.write(mask_addr(group[-1], 12), mask_entry_word(make_pixel(1, 1, 1)), expect=OKAY)
    await read_tables(env, (group[-1],))
    await env.write(mask_addr(group[-1], 12), FREE, expect=OKAY)
    await env.write(REG["MAP_CLEAR"], 1 << group[1], expect=OKAY)
    await read_all(env, [occ_addr(group[1], region_of(pixels[group[1]]))])
    await env.enable(at_cycle=reenable_cycle)
    await finish_monitored(env, table_links=group, expect_lossless=True, final=False)
    require_masked(env, {link: [pixels[link]] for link in group}, "candidates across a disable")
    if not model_table(env, group[0])[0][0] or model_counter(env, group[0], "NOMINATIONS")[1] != 1:
        env.problems.append(f"the model does not confirm link {group[0]}'s candidate during the drain")
    for link in group[1:]:
        if model_counter(env, link, "NOMINATIONS")[0] < 2:
            env.problems.append(f"the model gives link {link} NOMINATIONS {model_counter(env, link, 'NOMINATIONS')}, "
                                f"the pixel was planned to be nominated again after the enable")
    env.raise_problems()


@cocotb.test()
async def test_monitor_reset_in_mid_traffic_and_first_cycle(dut):
    """Reset with entries held, candidates pending and maps counting: a read of a mask entry in the first cycle
    after it reads 0, the tables, maps, counters and registers are back at their reset values, traffic runs again
    with detection, and a MASK write in the first cycle after a second reset is taken and read back."""
    links = len(dut.link_valid)
    first = Scenario(links, 3600, seed_of(217), orbit_len=300, latency=40, bc0_xing=30)
    rng = first.rng
    enable_cycle = first.bc0_cycle + 100
    link = links - 1
    pixels = distinct_pixels(rng, link, 2)
    start = first.xing_at(enable_cycle) + 5
    plant(first.plans, link, [HotPixel(pixels[0], 0.4, first=start), HotPixel(pixels[1], 1.0, first=start)],
          mean_hits=1.0)
    first.poisson(first.trigger_start(enable_cycle), 3400, mean_spacing=100)
    first.backpressure(ready_probability=0.4)
    first.build()
    bit = 1 << link
    writes = detection(interval=8, nominate=8, threshold=4, mask_links=bit, auto_links=bit)
    writes += [(mask_addr(link, 0), mask_entry_word(pixels[0]))]
    env = await monitored(dut, "monitor_reset_in_mid_traffic", first, enable_cycle, writes)
    env.free_pixels = free_pixels(first.plans)
    await env.wait_for(lambda: env.frames_seen(PHYS) + env.frames_seen(SPY) >= 2 and env.sinks[PHYS].active,
                       "a fragment in flight", poll=1)
    await read_all(env, [occ_addr(link, region_of(pixels[1])), mask_count_addr(link, 0)])

    second = Scenario(links, 6000, seed_of(218), orbit_len=300, latency=40, bc0_xing=30)
    enable_cycle = second.bc0_cycle + 100
    start = second.xing_at(enable_cycle) + 5
    plant(second.plans, link, [HotPixel(pixels[1], 0.5, first=start)], mean_hits=1.0,
          until=second.xing_at(4400))
    # a hit of the masked pixel and a header in the first two cycles, ignored while the block is idle
    second.plans[0].extra += [(0, 0, 0, pixel_word(pixels[0], rng)), (1, 1, 0, 0x17)]
    second.poisson(second.trigger_start(enable_cycle), 4200, mean_spacing=150)
    second.backpressure(ready_probability=0.7)
    second.build(hits_until_cycle=4400)
    settle_confirmations(second, enable_cycle, detection(interval=8, nominate=8, threshold=4, mask_links=bit,
                                                         auto_links=bit), {link: {pixels[1]}})
    env.request_first_access("read", mask_addr(link, 0))
    env.budget = 0
    env.rename("monitor_after_reset")
    await env.reset(3, second)
    env.budget = second.cycles
    env.check_epoch(env.epochs[-1], None, None, drained=False, partial=True)
    env.problems += check_monitor_reads(env.last_model, env.epochs[-1].reads)
    access, value, resp = await env.first_access_response()
    if access["ar"] != 0 or value != 0 or resp != OKAY:
        env.problems.append(f"the first-cycle read of MASK[{link}][0] was taken in cycle {access['ar']} and "
                            f"returned {value:#x} with response {resp}")
    cleared = [mask_addr(link, 0), mask_count_addr(link, 0), occ_addr(link, region_of(pixels[1])),
               monitor_counter_addr(link, "MASKED_HITS"), monitor_counter_addr(link, "NOMINATIONS"),
               REG["MASK_LINKS"], REG["AUTO_LINKS"], REG["HOT_INTERVAL"], REG["HOT_NOMINATE"], REG["HOT_THRESHOLD"]]
    values = await read_all(env, cleared)
    wanted = [0, 0, 0, 0, 0, 0, 0, 12, 128, 64]
    if values != wanted:
        env.problems.append(f"after reset {[f'{addr:#06x}' for addr in cleared]} read {values}, expected {wanted}")
    await env.configure(second.orbit_len, second.latency, second.window, second.offset, second.late_margin)
    for addr, value in detection(interval=8, nominate=8, threshold=4, mask_links=bit, auto_links=bit):
        await env.write(addr, value, expect=OKAY)
    env.free_pixels = free_pixels(second.plans)
    await env.enable(at_cycle=enable_cycle)
    await finish_monitored(env, table_links=(link,), expect_lossless=True, final=False)
    require_masked(env, {link: [pixels[1]]}, "detection after reset")

    entry = mask_entry_word(pixels[0])
    env.request_first_access("write", mask_addr(link, 9), entry)
    await env.reset(3)
    env.budget = 400
    access, _, resp = await env.first_access_response()
    if access["aw"] != 0 or access["w"] != 0 or resp != OKAY:
        env.problems.append(f"the first-cycle MASK write was taken in cycles {access['aw']} and {access['w']} with "
                            f"response {resp}")
    value = await env.read(mask_addr(link, 9))
    if value != entry:
        env.problems.append(f"MASK[{link}][9] reads {value:#x} after the first-cycle write of {entry:#x}")
    env.raise_problems()


# Measurements of the targets

def targets_scenario(links, cycles, interval, seed):
    """The lossless run (75 % load, up to 8 crossings of skew, latency 400, window 3, accepts at 1 MHz) with random
    pixels on every link, four pixels at 5 % that start at four phases of an interval, pixels at 10 % and 20 %,
    a stuck pixel that takes every hit of its link, and three pixels under 1 %."""
    scenario = Scenario(links, cycles + 9000, seed, orbit_len=3564, latency=400, bc0_xing=12)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 80
    start = scenario.xing_at(enable_cycle) + 20
    until = scenario.xing_at(enable_cycle + cycles + 600)
    size = 1 << interval
    rates = [(0.05, start), (0.05, start + size // 4), (0.05, start + size // 2), (0.05, start + 3 * size // 4),
             (0.10, start + size // 8), (0.20, start + 3 * size // 8), (1.0, start + size // 3),
             (0.005, start), (0.009, start), (0.009, start + size // 2)]
    planted = {}
    for index, (rate, first) in enumerate(rates):
        link = (3 * index) % links
        used = [pixel.pixel for pixel in planted.get(link, [])]
        planted.setdefault(link, []).append(HotPixel(quiet_pixel(rng, used), rate, first=first,
                                                     stuck=rate == 1.0))
    for link in range(links):
        hot = planted.get(link, [])
        plant(scenario.plans, link, hot, until=until, fixed_hits=2 if any(pixel.stuck for pixel in hot) else None)
    scenario.next_id = poisson_triggers(scenario.triggers, scenario.timeline, rng,
                                        scenario.trigger_start(enable_cycle, margin=2), enable_cycle + cycles,
                                        mean_spacing=400, latency=scenario.latency, spy_fraction=0.25,
                                        id_base=scenario.next_id, spread=0)
    scenario.build(hits_until_cycle=enable_cycle + cycles + 600)
    return scenario, enable_cycle, planted


async def watch_hot_masked(env, links, every, until, seen):
    """Poll HOT_MASKED of the links, and read a link's table when it moves, noting the cycle in which each pixel
    is first seen there."""
    last = {link: 0 for link in links}
    while env.cycle < until:
        values = await read_all(env, [monitor_counter_addr(link, "HOT_MASKED") for link in links])
        for link, value in zip(links, values):
            if value != last[link]:
                last[link] = value
                words = await read_all(env, [mask_addr(link, entry) for entry in range(ENTRIES)])
                for word in words:
                    if word & MASK_VALID:
                        seen.setdefault((link, word & 0x7FFFFF), env.cycle)
        await env.wait_cycles(every)


async def mask_targets(dut, cycles, interval, nominate, threshold, name, judge="three intervals"):
    """judge is the detection figure the run holds every pixel at 5 % or more to: "three intervals", "by the end"
    of the run, or None for a run too short for the last pixels to start."""
    links = len(dut.link_valid)
    scenario, enable_cycle, planted = targets_scenario(links, cycles, interval, seed_of(220))
    everyone = (1 << links) - 1
    writes = detection(interval=interval, nominate=nominate, threshold=threshold, mask_links=everyone,
                       auto_links=everyone)
    removed, _, _ = settle_confirmations(scenario, enable_cycle, writes,
                                      {link: {pixel.pixel for pixel in pixels} for link, pixels in planted.items()})
    env = await monitored(dut, name, scenario, enable_cycle, writes)
    env.log.info("%d hits of the planted pixels taken out around their confirmations", removed)
    env.free_pixels = free_pixels(scenario.plans)
    size = 1 << interval
    seen = {}
    hot_links = sorted(planted)
    await watch_hot_masked(env, hot_links, max(40, 10 * size // 16), enable_cycle + cycles, seen)
    await finish_monitored(env, table_links=hot_links, expect_lossless=True, final=False)

    timeline = scenario.timeline
    lines = []
    for link in hot_links:
        for pixel in planted[link]:
            started = pixel.fired[0] if pixel.fired else None
            masked_cycle = seen.get((link, pixel.pixel))
            masked_xing = timeline.now_at(masked_cycle) if masked_cycle is not None else None
            delay = (masked_xing - started) / size if masked_xing is not None and started is not None else None
            text = (f"link {link} pixel {pixel.pixel:#08x} at {100 * pixel.rate:g} % from crossing {started}: "
                    + (f"masked by crossing {masked_xing}, {delay:.2f} intervals after it started"
                       if delay is not None else "not masked"))
            lines.append(text)
            if judge == "three intervals" and pixel.rate >= 0.05 and (delay is None or delay > 3):
                env.problems.append(f"{text}, the target is within three intervals")
            if judge == "by the end" and pixel.rate >= 0.05 and delay is None:
                env.problems.append(f"{text}, every pixel at 5 % or more must be masked by the end of the run")
            if pixel.rate < 0.01 and masked_cycle is not None:
                env.problems.append(f"{text}, a pixel under 1 % must never be masked")
    hot = {(link, pixel.pixel) for link in hot_links for pixel in planted[link] if pixel.rate >= 0.05}
    for link, entries in env.tables.items():
        for word, _ in entries:
            if word & MASK_VALID and (link, word & 0x7FFFFF) not in hot:
                env.problems.append(f"link {link} masks pixel {word & 0x7FFFFF:#08x}, which fires in under 5 % of "
                                    f"crossings")
    readout = env.last_report["readout"]
    lost = sum(env.last_report["hits_lost"].values())
    masked_hits = sum(values["MASKED_HITS"] for values in env.monitor_values)
    write_measure(env, f"hot-pixel targets ({cycles} cycles, HOT_INTERVAL {interval}, HOT_NOMINATE {nominate}, "
                       f"HOT_THRESHOLD {threshold}, masking and detection on every link):")
    for line in lines:
        write_measure(env, f"  {line}")
    write_measure(env, f"  {env.last_report['fragments']} fragments, hits lost {lost}, hits masked {masked_hits}, "
                       f"readout p50 {readout.get('p50')} p99.9 {readout.get('p99.9')} max {readout.get('max')} "
                       f"cycles (target under 600)")
    if env.last_report["expired"]:
        env.problems.append(f"{env.last_report['expired']} triggers expired, every window of this run fits the ring")
    if readout.get("count", 0) < cycles // 1000 or readout["p99.9"] >= 600:
        env.problems.append(f"readout time p99.9 {readout.get('p99.9')} cycles over {readout.get('count')} "
                            f"fragments, the target is under 600")
    env.raise_problems()


@cocotb.test()
async def test_hot_pixel_targets_shortened(dut):
    """The lossless run with masking and detection on every link at HOT_INTERVAL 8, with HOT_NOMINATE 10 and
    HOT_THRESHOLD 7 for the shorter interval: every pixel at 5 % or more masked by the end and its delay reported,
    none under 1 % ever, no hit lost, every fragment as the model gives it, readout p99.9 under 600 cycles.

    An interval of 256 crossings holds about 13 hits of a pixel at 5 % and 4 hits of a region's background, too
    few for the three-interval figure to hold for every pixel, so the long run holds that target at its own
    figures and this one reports the delays."""
    await mask_targets(dut, knob("AKT_MASK_SHORT_CYCLES", 11000), 8, 10, 7, "hot_pixel_targets_shortened",
                       judge="by the end")


@cocotb.test()
async def test_hot_pixel_targets(dut):
    """The same at the targets' own figures, HOT_INTERVAL 12, HOT_NOMINATE 128 and HOT_THRESHOLD 64, over
    160,000 cycles, which the last pixel to start needs to reach its third interval."""
    await mask_targets(dut, knob("AKT_LONG_CYCLES", 160000), 12, 128, 64, "hot_pixel_targets")


@cocotb.test()
async def test_lossless_with_monitors_100k_cycles(dut):
    """The lossless run over 100,000 cycles with masking and detection on every link at the reset values of the
    detection registers: no hit lost, every fragment as the model gives it, readout p99.9 under 600 cycles, and
    the pixels masked by then reported."""
    await mask_targets(dut, knob("AKT_LONG_CYCLES", 100000), 12, 128, 64, "lossless_with_monitors_100k_cycles",
                       judge=None)


async def policed_stuck_pixel(dut, cycles, interval, nominate, threshold, name):
    """A stuck pixel adds two hits a crossing to a link's one, at a policer rate of two a crossing, so the policer
    drops until the pixel is masked and never after. Every other link sends one hit a crossing."""
    links = len(dut.link_valid)
    scenario = Scenario(links, cycles, seed_of(221), orbit_len=3564, latency=40, gap_probability=0.0)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 60
    traffic_end = cycles - 1500
    start = scenario.xing_at(enable_cycle) + 10
    policed = links // 2
    for plan in scenario.plans:
        plan.fixed_hits = 1
    stuck = quiet_pixel(rng)
    plant(scenario.plans, policed, [HotPixel(stuck, 1.0, first=start, hits=2)], fixed_hits=1,
          until=scenario.xing_at(traffic_end))
    scenario.poisson(scenario.trigger_start(enable_cycle), traffic_end - 300, mean_spacing=300)
    scenario.build(hits_until_cycle=traffic_end)
    writes = detection(interval=interval, nominate=nominate, threshold=threshold, mask_links=1 << policed,
                       auto_links=1 << policed)
    extra = ((ADDR["POLICE_RATE"], 51), (ADDR["POLICE_BURST"], 4))
    settle_confirmations(scenario, enable_cycle, list(extra) + writes, {policed: {stuck}})
    env = await monitored(dut, name, scenario, enable_cycle, writes, extra=extra)
    env.free_pixels = free_pixels(scenario.plans)
    drops_at = None
    masked_cycle = None
    while env.cycle < traffic_end:
        value = await env.read(mask_addr(policed, 0))
        if value & MASK_VALID:
            masked_cycle = env.cycle
            drops_at = await env.read(link_counter_addr(policed, "POLICE_DROPS"))
            break
        await env.wait_cycles(max(40, (10 << interval) // 32))
    await finish_monitored(env, table_links=(policed,),
                           expect_lossless=[link for link in range(links) if link != policed], final=False)
    drops = env.last_counters[1][policed]["POLICE_DROPS"]
    masked = env.monitor_values[policed]["MASKED_HITS"]
    write_measure(env, f"policed stuck pixel (HOT_INTERVAL {interval}, HOT_NOMINATE {nominate}, HOT_THRESHOLD "
                       f"{threshold}, POLICE_RATE 51): masked by cycle {masked_cycle} with {drops_at} policer drops "
                       f"by then and {drops} at the end, {masked} hits masked")
    if masked_cycle is None:
        env.problems.append("the stuck pixel was never masked")
    elif not drops_at or drops != drops_at:
        env.problems.append(f"the policed link dropped {drops_at} hits before its stuck pixel was masked and "
                            f"{drops - (drops_at or 0)} after, the target is none after")
    env.raise_problems()


@cocotb.test()
async def test_stuck_pixel_policer_drops_stop(dut):
    """A policed link's stuck pixel at HOT_INTERVAL 8: no policer drop once it is masked."""
    await policed_stuck_pixel(dut, knob("AKT_POLICE_SHORT_CYCLES", 9000), 8, 8, 7, "stuck_pixel_policer_drops_stop")


@cocotb.test()
async def test_stuck_pixel_policer_drops_stop_at_interval_12(dut):
    """The same at HOT_INTERVAL 12, HOT_NOMINATE 128 and HOT_THRESHOLD 64."""
    await policed_stuck_pixel(dut, knob("AKT_POLICE_LONG_CYCLES", 60000), 12, 128, 64,
                              "stuck_pixel_policer_drops_stop_at_interval_12")
