"""Top-level tests at the edges of the stall count, short resets, the spy share and MAP_CLEAR."""

import cocotb
from cocotb.triggers import RisingEdge

from akt_ecc import DATA, inject_word
from akt_ecc_traffic import EccTraffic, accept_after
from akt_env import OKAY, PHYS, SPY, TestFailure
from akt_pixel_traffic import make_pixel, pixel_word
from akt_regs import (ADDR, MONITOR_ADDR, OPCODE_ROI_ACCEPT, bank_counter_addr, command_word, link_counter_addr,
                      mask_addr, mask_count_addr, monitor_counter_addr)
from akt_scenario import Scenario
from akt_top_ecc_tests import wait_used
from akt_top_mask_tests import (check_monitors, detection, entry_writes, finish_monitored, header_words,
                                model_counter, monitored, read_all)
from akt_top_tests import configured, knob, seed_of
from akt_traffic import PERIOD, Stimulus

REG = MONITOR_ADDR


def all_links(links):
    return (1 << links) - 1


async def write_lead(env, name, value):
    """Cycles from a write started right after an edge to the first cycle of its BVALID."""
    start = env.cycle + 2
    await env.wait_until_cycle(start)
    await env.write(name, value, expect=OKAY)
    return env.epoch.record.writes[-1][4] - start


async def write_at(env, name, value, b_cycle, lead, what):
    """A write whose BVALID is planned to rise first in b_cycle."""
    if env.cycle > b_cycle - lead:
        raise TestFailure(f"{env.name}: the write for {what} is due in cycle {b_cycle - lead}, the test is at "
                          f"{env.cycle}")
    await env.wait_until_cycle(b_cycle - lead)
    resp = await env.write(name, value, expect=OKAY)
    seen = env.epoch.record.writes[-1][4]
    if seen != b_cycle:
        env.problems.append(f"BVALID of the write for {what} rose in cycle {seen}, planned {b_cycle}, so the case "
                            f"is not exercised")
    if name == "CTRL" and value & 1 and resp == OKAY:
        env.epoch.enable_xings.append(await env.read("ENABLE_XING"))
    return seen


def label_problems(env, mark, label):
    env.problems[mark:] = [f"{label}: {line}" for line in env.problems[mark:]]


class ResetWatch:
    """Lengths of the rst pulses that the testbench drives after the start."""

    def __init__(self, env):
        self.env = env
        self.pulses = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        length = 0
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst.value):
                length += 1
            elif length:
                self.pulses.append(length)
                length = 0


async def short_reset(env, watch, cycles):
    """rst high for exactly this many cycles, as the watch measures it."""
    seen = len(watch.pulses)
    await env.reset(cycles)
    for _ in range(3):
        if len(watch.pulses) > seen:
            break
        await RisingEdge(env.dut.clk)
    if watch.pulses[seen:] != [cycles]:
        env.problems.append(f"rst pulses {watch.pulses[seen:]} driven for a reset of {cycles} cycles")


# Stall count

@cocotb.test()
async def test_stall_count_at_the_limit_across_an_enable(dut):
    """ORBIT_LEN 60 and LATENCY 20 make the limit 40 strobes. A disable, then an enable whose BVALID rises in the
    cycle of the 40th strobe with cmd_tready low, with an accept and a region-of-interest accept naming every link
    waiting on the command port: both are expired. The other face puts a strobe in the last cycle before the
    disable's BVALID and the 39th strobe in the cycle before the enable's: neither is expired, and both carry
    their windows."""
    links = len(dut.link_valid)
    limit = 40
    scenario = Scenario(links, 9000, seed_of(300), orbit_len=60, latency=20, window=1, offset=0, late_margin=8,
                        max_delay=1)
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.trigger_start(enable_cycle), 700, mean_spacing=120)
    scenario.backpressure(ready_probability=0.9)
    scenario.build(hits_until_cycle=8000)
    env = await configured(dut, "stall_count_at_the_limit_across_an_enable", scenario, enable_cycle)
    lead = await write_lead(env, "SPY_WEIGHT", 2)

    cases = []
    xing = scenario.xing_at(max(env.cycle, 1000)) + 12
    for kind in ("accept", "roi"):
        for face in ("at", "below"):
            strobe = scenario.cycle_of(xing)
            disable_b = strobe + (5 if face == "at" else 1)
            # below the limit the enable's last strobe comes a cycle before B, so the window still starts at e
            low = limit if face == "at" else limit - 1
            enable_b = scenario.cycle_of(xing + low) + (0 if face == "at" else 1)
            word = command_word(scenario.next_id, scenario.bcid(scenario.xing_at(enable_b + 1)), PHYS,
                                1 if kind == "accept" else OPCODE_ROI_ACCEPT)
            scenario.next_id += 1
            await write_at(env, "CTRL", 0, disable_b, lead, f"the disable of the {kind} {face} the limit")
            beats = [(enable_b - 6, word)] + ([(enable_b - 6, all_links(links))] if kind == "roi" else [])
            env.add_commands(beats)
            await write_at(env, "CTRL", 1, enable_b, lead, f"the enable of the {kind} {face} the limit")
            cases.append((kind, face, word, enable_b, low))
            await env.wait_cycles(120)
            xing = scenario.xing_at(env.cycle) + 4
    await env.finish(final=False)

    # each case must be the one planned, with the model's verdict the specification's
    triggers = {trigger.trigger_id: trigger for trigger in env.last_expect.triggers}
    transfers = dict((word, cycle) for cycle, word in env.epoch.transfers)
    for kind, face, word, enable_b, low in cases:
        trigger = triggers.get(word & 0xFFFFFFFF)
        what = f"the {kind} {face} the limit"
        if trigger is None or transfers.get(word) != enable_b + 1:
            env.problems.append(f"{what} was taken in cycle {transfers.get(word)}, planned {enable_b + 1}")
            continue
        if trigger.low_strobes != low:
            env.problems.append(f"{what} was taken after {trigger.low_strobes} low strobes, planned {low}")
        if face == "at" and not (trigger.expired and "cmd_tready low too long" in trigger.notes):
            env.problems.append(f"the model does not expire {what}: {trigger.notes}")
        if face == "below" and (trigger.expired or trigger.expired_either):
            env.problems.append(f"the model expires {what}: {trigger.notes}")
    env.raise_problems()


def stall_faces(env, limit):
    """Accepts taken at the two edges of the stall rule, by kind: a count of limit - 1 with a strobe in the last
    cycle with cmd_tready high before the run, and a count of limit with the last strobe in the cycle before the
    transfer."""
    ready = dict(env.epoch.ready_cycles)
    strobe = env.stimulus.strobe
    faces = {("accept", "before"): 0, ("accept", "end"): 0, ("roi", "before"): 0, ("roi", "end"): 0}
    transfers = env.epoch.transfers
    index = 0
    while index < len(transfers):
        cycle, word = transfers[index]
        kind = "roi" if word >> 60 == OPCODE_ROI_ACCEPT else "accept"
        index += 2 if kind == "roi" else 1
        run_start = cycle - 1
        while run_start >= 0 and not ready.get(run_start, 1):
            run_start -= 1
        count = sum(strobe[other] for other in range(run_start + 1, cycle))
        if count == limit - 1 and run_start >= 0 and strobe[run_start]:
            faces[(kind, "before")] += 1
        if count == limit and strobe[cycle - 1]:
            faces[(kind, "end")] += 1
    return faces


@cocotb.test()
async def test_stall_count_edges_in_plain_traffic(dut):
    """ORBIT_LEN 3 and LATENCY 1 make the limit two strobes. Accepts and region-of-interest accepts naming every
    link are kept waiting on a full set of triggers in flight, so that cmd_tready goes low and high at random
    against the strobe. Every fragment is checked against the model, and both edges of the stall rule must occur
    for both kinds of accept."""
    links = len(dut.link_valid)
    cycles = knob("AKT_FAULT_STALL_CYCLES", 12000)
    scenario = Scenario(links, cycles, seed_of(301), orbit_len=3, latency=1, window=1, offset=0, late_margin=0,
                        max_delay=0, mean_hits=1.0)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 20
    scenario.backpressure(ready_probability=0.8)
    scenario.build(hits_until_cycle=cycles - 1000)
    env = await configured(dut, "stall_count_edges_in_plain_traffic", scenario, enable_cycle)
    env.watch_ready = True

    # two commands waiting at most, each for a crossing of the last two
    last = cycles - 1500
    while env.cycle < last:
        if len(env.commands) < 2:
            bcid = scenario.bcid(scenario.xing_at(env.cycle + 1) - rng.randrange(2))
            trigger_class = SPY if rng.random() < 0.5 else PHYS
            if rng.random() < 0.35:
                word = command_word(scenario.next_id, bcid, trigger_class, OPCODE_ROI_ACCEPT)
                env.add_commands([(env.cycle + 1, word), (env.cycle + 1, all_links(links))])
            else:
                env.add_commands([(env.cycle + 1, command_word(scenario.next_id, bcid, trigger_class))])
            scenario.next_id += 1
        await RisingEdge(dut.clk)
    env.watch_ready = False
    await env.finish(final=False)

    faces = stall_faces(env, scenario.orbit_len - scenario.latency)
    env.log.info("accepts at the edges of the stall rule: %s", faces)
    missing = [f"{kind} {edge}" for (kind, edge), count in faces.items() if not count]
    if missing:
        env.problems.append(f"no accept at these edges of the stall rule: {', '.join(missing)}")
    env.raise_problems()


# Short resets

# Strobes come every 14 cycles, with the links held within LATE_MARGIN - 2 crossings of NOW as in the spy weight
# test. At 10 these links fall far enough behind to unlock and relock.
BUSY_PERIOD = 14


def busy_scenario(links, seed):
    scenario = Scenario(links, 2400, seed, orbit_len=300, latency=40, mean_hits=4.0, max_delay=2,
                        period=BUSY_PERIOD)
    for plan in scenario.plans:
        plan.max_lag = scenario.late_margin - 2
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.trigger_start(enable_cycle), 2200, mean_spacing=60, spy_fraction=0.4)
    scenario.backpressure(ready_probability=0.8)
    scenario.build()
    return scenario, enable_cycle


async def reset_round(env, watch, name, scenario, start):
    """The first round starts the testbench through start, a later one resets into a new epoch. Gives the
    testbench, its reset watch and the number of problems found before the round."""
    if env is None:
        env = await start()
        return env, ResetWatch(env), 0
    mark = len(env.problems)
    await env.next_round(name, scenario)
    return env, watch, mark


async def check_first_read(env, what, first_read):
    """The read requested for the first cycle after reset is taken then and returns 0."""
    access, value, resp = await env.first_access_response()
    if access["ar"] != 0 or value != 0 or resp != OKAY:
        env.problems.append(f"{what}: the read of {first_read} in the first cycle after reset was taken in cycle "
                            f"{access['ar']} and returned {value:#x} with response {resp}")


async def check_idle_epoch(env, what, first_read):
    """The first-cycle read, and every counter and register 30 cycles into an idle epoch, against the model."""
    await check_first_read(env, what, first_read)
    await env.wait_until_cycle(30)
    await env.finish(final=False)


@cocotb.test()
async def test_short_reset_clears_every_counter(dut):
    """Traffic at about four hits a link a crossing with accepts flowing, then rst for one cycle, and for two and
    three, at several moments, with the block left idle after it. A counter read in the first cycle after the
    reset, and every counter, register and bank counter 30 cycles later, must read as the model gives them, which
    is 0."""
    links = len(dut.link_valid)
    lengths = [1] * knob("AKT_FAULT_ONE_CYCLE_RESETS", 6) + [2, 2, 3, 3]
    env = None
    watch = None
    for index, length in enumerate(lengths):
        scenario, enable_cycle = busy_scenario(links, seed_of(310 + index))
        name = f"short_reset_{length}_round_{index}"
        env, watch, mark = await reset_round(env, watch, name, scenario,
                                             lambda: configured(dut, name, scenario, None))
        await env.enable(at_cycle=enable_cycle)
        moment = enable_cycle + (500 + 97 * index) * BUSY_PERIOD // PERIOD
        await env.wait_until_cycle(moment)
        counter = link_counter_addr(index % links, "HITS_STORED")
        env.request_first_access("read", counter)
        env.budget = 0
        await short_reset(env, watch, length)
        env.check_epoch(env.epochs[-1], None, None, drained=False, partial=True)
        await check_idle_epoch(env, f"round {index}", f"HITS_STORED of link {index % links}")
        label_problems(env, mark, name)
    env.raise_problems()


@cocotb.test()
async def test_short_reset_while_a_bank_reads_an_error(dut):
    """A double error injected into the first hit of a bank, one accept over that crossing, and rst for one cycle
    2 to 40 cycles after the accept, a span that holds the cycles in which the bank reads the cell. ECC_CAPTURE
    read in the first cycle after the reset and 30 cycles later must be 0, and the bank counters must read as the
    model gives them."""
    links = len(dut.link_valid)
    link = 2
    bank = (3 + link) % links
    arm = inject_word(bank, DATA, 3, 7)
    env = None
    watch = None
    delays = range(2, 41, knob("AKT_FAULT_ECC_STEP", 1))
    for index, delay in enumerate(delays):
        scenario = Scenario(links, 700, seed_of(320 + index), orbit_len=400, latency=6, window=2, offset=0,
                            late_margin=2, bc0_xing=2, period=40)
        traffic = EccTraffic(scenario, first_xing=3, last_xing=12)
        traffic.plan(link, 3, 6)
        traffic.keep_quiet(bank, 4, 12)
        accept_after(scenario, 3, 5)
        traffic.build()
        enable_cycle = scenario.bc0_cycle + 20
        name = f"reset_during_bank_read_{delay}"
        env, watch, mark = await reset_round(env, watch, name, scenario,
                                             lambda: configured(dut, name, scenario, None))
        await env.write("ECC_INJECT", arm, expect=OKAY)
        await env.enable(at_cycle=enable_cycle)
        await wait_used(env, "the double error", 300)
        await env.wait_for(lambda: env.epoch.transfers, "the accept", poll=1)
        taken = env.epoch.transfers[0][0]
        await env.wait_until_cycle(taken + delay - 1)
        rise = env.cycle + 1
        env.request_first_access("read", ADDR["ECC_CAPTURE"])
        env.budget = 0
        await short_reset(env, watch, 1)
        env.log.info("rst high about %d cycles after the accept", rise - taken)
        env.check_epoch(env.epochs[-1], None, None, drained=False, partial=True)
        await check_idle_epoch(env, f"reset {delay} cycles after the accept", "ECC_CAPTURE")
        values = [await env.read("ECC_CAPTURE"), await env.read(bank_counter_addr(bank, "DATA_UNCORRECTABLE"))]
        if values != [0, 0]:
            env.problems.append(f"reset {delay} cycles after the accept: ECC_CAPTURE and DATA_UNCORRECTABLE of bank "
                                f"{bank} read {values[0]:#010x} and {values[1]}, reset clears both")
        label_problems(env, mark, name)
    env.raise_problems()


@cocotb.test()
async def test_masked_pixel_through_a_short_reset(dut):
    """A locked link whose MASK entry 0 holds pixel P sends P in every cycle between its headers, and goes on
    sending it through rst of one, two and three cycles. The block is left idle after the reset. A read of the
    entry's count in the first cycle after the reset, and the entries, counts and monitor counters 30 cycles
    later, must read as the model gives them, which is 0, and no checker assertion may fire."""
    links = len(dut.link_valid)
    link = links // 2
    bit = 1 << link
    pixel = make_pixel(3, 100, 700)
    env = None
    watch = None
    for index, length in enumerate((1, 2, 1, 2, 3)):
        scenario = Scenario(links, 1600, seed_of(330 + index), orbit_len=300, latency=40, max_delay=1)
        rng = scenario.rng
        enable_cycle = scenario.bc0_cycle + 20
        last_xing = scenario.xing_at(scenario.cycles) + 1
        scenario.plans[link].silence(1, last_xing)
        scenario.poisson(scenario.trigger_start(enable_cycle), 1400, mean_spacing=200)
        scenario.backpressure(ready_probability=0.9)
        scenario.build()
        header_words(scenario, link, 1, last_xing, phase=2)
        stimulus = scenario.stimulus
        for cycle in range(scenario.cycles):
            if not stimulus.valid[cycle] & bit:
                stimulus.add_word(cycle, link, 0, 0, pixel_word(pixel, rng))
                stimulus.sent_hits[link] += 1
        writes = detection(mask_links=bit) + entry_writes(link, [pixel])
        name = f"masked_pixel_reset_{length}_round_{index}"
        env, watch, mark = await reset_round(env, watch, name, scenario,
                                             lambda: monitored(dut, name, scenario, None))
        for addr, value in writes:
            await env.write(addr, value, expect=OKAY)
        await env.enable(at_cycle=enable_cycle)
        env.free_pixels = {pixel}
        await env.wait_until_cycle(enable_cycle + 400 + 13 * index)

        # the pixel goes on through the reset and into the idle epoch
        idle = Stimulus(200, links)
        for cycle in range(idle.cycles):
            idle.add_word(cycle, link, 0, 0, pixel_word(pixel, rng))
        env.next_stimulus = (idle, [], None)
        word = pixel_word(pixel, rng)
        plain_inputs = env.idle_inputs

        def pixel_inputs():
            plain_inputs()
            dut.link_valid.value = bit
            dut.link_data.value = word << (32 * link)

        env.idle_inputs = pixel_inputs
        env.request_first_access("read", mask_count_addr(link, 0))
        env.budget = 0
        try:
            await short_reset(env, watch, length)
        finally:
            env.idle_inputs = plain_inputs
        env.check_epoch(env.epochs[-1], None, None, drained=False, partial=True)
        await check_first_read(env, f"round {index}", f"MASK_COUNT[{link}][0]")
        await env.wait_until_cycle(30)
        values = await read_all(env, [mask_addr(link, 0), mask_count_addr(link, 0),
                                      monitor_counter_addr(link, "MASKED_HITS")])
        if values != [0, 0, 0]:
            env.problems.append(f"round {index}: MASK, MASK_COUNT and MASKED_HITS of link {link} read {values} "
                                f"after rst of {length} cycles")
        await finish_monitored(env, table_links=(link,), final=False)
        label_problems(env, mark, name)
    env.raise_problems()


# Spy share

@cocotb.test()
async def test_spy_weight_lowered_while_both_contexts_read(dut):
    """SPY_WEIGHT 8 to 16, MAX_TRIG accepts of both classes over the same crossings with WINDOW 5 and about four
    hits a link a crossing, both ports stalled for 100 cycles, then a lower weight written at several cycles of
    the readout that follows. Every fragment is checked against the model, and the run fails if a checker
    assertion fires."""
    links = len(dut.link_valid)
    max_trig = knob("AKT_MAX_TRIG", 16)
    rounds = [(8, 0), (8, 4), (12, 3), (16, 2), (16, 8), (16, 15), (12, 11), (16, 0)]
    spacing = 1000 + 300 * links
    cycles = 3000 + spacing * len(rounds)
    # Strobes come every 14 cycles because a link takes about 12.6 cycles to send a crossing's five words. At 10
    # the links would fall ever further behind NOW and relock on later crossings with the same low bits.
    scenario = Scenario(links, cycles, seed_of(340), orbit_len=300, latency=40, window=5, offset=2, mean_hits=4.0,
                        max_delay=2, period=14)
    for plan in scenario.plans:
        plan.max_lag = scenario.late_margin - 2
    enable_cycle = scenario.bc0_cycle + 20
    first = scenario.trigger_start(enable_cycle) + 300
    stalls = []
    for index in range(len(rounds)):
        cycle = first + spacing * index
        xing = scenario.xing_at(cycle) - scenario.latency
        for count in range(max_trig):
            scenario.accept(cycle + count, xing, SPY if count % 2 else PHYS)
        stalls.append((cycle + 4, cycle + 104))
    scenario.backpressure(ready_probability=1.0, phys_stalls=stalls, spy_stalls=stalls)
    scenario.build(hits_until_cycle=cycles - 1200)
    env = await configured(dut, "spy_weight_lowered_while_both_contexts_read", scenario, enable_cycle)
    env.log.info("%d hits held back at the links to stay within LATE_MARGIN - 2 crossings of NOW",
                 sum(scenario.stimulus.held_back))
    lowered = []
    for index, ((high, low), (_, stall_end)) in enumerate(zip(rounds, stalls)):
        await env.wait_until_cycle(stall_end - 200)
        await env.write("SPY_WEIGHT", high, expect=OKAY)
        await env.wait_until_cycle(stall_end + 3 * index)
        await env.write("SPY_WEIGHT", low, expect=OKAY)
        lowered.append(env.epoch.record.writes[-1][4])
    await env.finish(final=False)

    # both contexts still reading at the lower weight
    per_class = max_trig // 2
    for index, b_cycle in enumerate(lowered):
        for cls, label in ((PHYS, "physics"), (SPY, "spy")):
            ends = [end for _, end in env.epoch.frames[cls][per_class * index:per_class * (index + 1)]]
            if len(ends) < per_class or None in ends or max(ends) <= b_cycle:
                env.problems.append(f"round {index}: no {label} fragment of the round was left to read at the "
                                    f"lower weight's BVALID in cycle {b_cycle}, so the case is not exercised")
    env.raise_problems()


# MAP_CLEAR

async def hold_bready(env, first_cycle, cycles):
    await env.wait_until_cycle(first_cycle)
    env.axil.write_if.b_channel.pause = True
    await env.wait_cycles(cycles)
    env.axil.write_if.b_channel.pause = False


@cocotb.test()
async def test_map_clear_meets_a_nominating_hit(dut):
    """HOT_NOMINATE 2 and HOT_INTERVAL 20 on links with their AUTO_LINKS bits set, each sending nothing but headers
    and two hits of a pixel of its own. The first hit comes well before a MAP_CLEAR of the link whose BVALID rises
    first in cycle B, the second in B - 1, B - 2 or B - 3, which nominate the pixel, or in B, which does not. Each
    case is run with BREADY high and with BREADY holding the write's response back."""
    links = len(dut.link_valid)
    offsets = [-1, -2] if links < 8 else [-1, -2, -3, 0]
    variants = [(offset, held) for held in (False, True) for offset in offsets]
    scenario = Scenario(links, 1000 + 300 * len(variants), seed_of(350), orbit_len=300, latency=40, max_delay=0)
    rng = scenario.rng
    enable_cycle = scenario.bc0_cycle + 20
    first_xing = scenario.xing_at(enable_cycle) + 30
    last_xing = scenario.xing_at(scenario.cycles) + 1
    for link in range(len(variants)):
        scenario.plans[link].silence(1, last_xing)
    scenario.poisson(scenario.trigger_start(enable_cycle), scenario.cycles - 600, mean_spacing=250)
    scenario.backpressure(ready_probability=0.9)
    scenario.build()
    plan = []
    pixels = []
    for link, (offset, held) in enumerate(variants):
        header_words(scenario, link, 1, last_xing, phase=2)
        pixel = make_pixel(link, 40 + 3 * link, 500 + link)
        xing = first_xing + 30 * link
        b_cycle = scenario.cycle_of(xing + 3) + 6
        for cycle in (scenario.cycle_of(xing) + 5, b_cycle + offset):
            scenario.stimulus.add_word(cycle, link, 0, 0, pixel_word(pixel, rng))
            scenario.stimulus.sent_hits[link] += 1
        plan.append((link, offset, held, b_cycle))
        pixels.append(pixel)

    auto = all_links(len(variants))
    env = await monitored(dut, "map_clear_meets_a_nominating_hit", scenario, enable_cycle,
                          detection(interval=20, nominate=2))
    env.free_pixels = set(pixels)
    lead = await write_lead(env, REG["HOT_THRESHOLD"], 64)
    await env.write(REG["AUTO_LINKS"], auto, expect=OKAY)
    for link, offset, held, b_cycle in plan:
        if held:
            cocotb.start_soon(hold_bready(env, b_cycle - 2, 8))
        await write_at(env, REG["MAP_CLEAR"], 1 << link, b_cycle, lead,
                       f"the MAP_CLEAR of link {link}, the second hit in B{offset:+d}"
                       f"{' with BREADY low' if held else ''}")
    await env.wait_cycles(100)
    await finish_monitored(env, final=False)

    # the model must nominate exactly where the specification's rule does
    for link, offset, held, _ in plan:
        want = 1 if offset < 0 else 0
        low, high = model_counter(env, link, "NOMINATIONS")
        if (low, high) != (want, want):
            env.problems.append(f"link {link}, second hit in B{offset:+d}: the model gives {low} to {high} "
                                f"nominations, the rule {want}")
    env.raise_problems()
