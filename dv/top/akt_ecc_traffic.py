"""Planned traffic for the bank-error tests: quiet banks, pauses for arms, and the arms."""

from akt_ecc import DATA, POINTER, inject_word
from akt_model import BANK_CELLS
from akt_regs import PHYS, SPY
from akt_scenario import Scenario
from akt_traffic import build_strobes, hit_word

# A pause in a list leaves room for an arm between two hits. The arm's write starts ARM_AFTER cycles
# after the last hit before the pause, which has reached its bank by then, and the next hit comes PAUSE
# cycles after that last one, so it reaches the bank after the arm's BVALID.
PAUSE = 90
ARM_AFTER = 50
HEADER_PHASE = 3


class ListPlan:
    """Hits of one link in one crossing, with a pause after pause_after of them (which may be all)."""

    def __init__(self, count, pause_after=None):
        self.count = count
        self.pause_after = pause_after


class EccTraffic:
    """Aligned links with a header every crossing, background hits, planned lists and quiet banks."""

    def __init__(self, scenario, first_xing, last_xing, background=2, hits_from=None, busy_banks=None):
        self.scenario = scenario
        self.num_links = scenario.num_links
        self.first_xing = first_xing
        self.last_xing = last_xing
        self.background = background
        self.hits_from = first_xing if hits_from is None else hits_from
        self.busy_banks = busy_banks
        self.lists = {}
        self.quiet = set()
        self.arm_cycles = {}

    def plan(self, link, xing, count, pause_after=None):
        self.lists[(link, xing)] = ListPlan(count, pause_after)
        return (xing + link) % self.num_links

    def keep_quiet(self, bank, first_xing, last_xing):
        for xing in range(first_xing, last_xing + 1):
            self.quiet.add((bank, xing))

    def build(self):
        scenario = self.scenario
        timeline = scenario.timeline
        stimulus = scenario.stimulus
        rng = scenario.rng
        build_strobes(stimulus, timeline)
        for link in range(self.num_links):
            for xing in range(self.first_xing, self.last_xing + 1):
                start = timeline.strobe_cycle(xing) + HEADER_PHASE
                stimulus.add_word(start, link, 1, 0, (rng.getrandbits(24) << 8) | (timeline.bcid(xing) & 0xFF))
                plan = self.lists.get((link, xing))
                if plan is None:
                    bank = (xing + link) % self.num_links
                    quiet = ((bank, xing) in self.quiet or xing < self.hits_from
                             or (self.busy_banks is not None and bank not in self.busy_banks))
                    plan = ListPlan(0 if quiet else self.background)
                # two and three cycles apart in turn, the nominal 0.4 words per cycle
                cycle = start + 2
                last = start
                toggle = 0
                for sequence in range(plan.count + 1):
                    if sequence == plan.pause_after:
                        self.arm_cycles[(link, xing)] = last + ARM_AFTER
                        cycle = last + PAUSE
                    if sequence == plan.count:
                        break
                    stimulus.add_word(cycle, link, 0, 0, hit_word(link, xing, sequence, rng.getrandbits(9)))
                    last = cycle
                    cycle += 2 + toggle
                    toggle ^= 1
                if cycle > timeline.strobe_cycle(xing + 1) + HEADER_PHASE:
                    raise ValueError(f"link {link} crossing {xing}: {plan.count} hits do not fit the period")
        scenario.triggers.sort()
        scenario.built = True


def accept_after(scenario, xing, after_xing, trigger_class=PHYS):
    scenario.accept(scenario.cycle_of(after_xing) + 40, xing, trigger_class)


def bank_error_plan(links, seed):
    """Traffic, accepts and arms of the test of errors in hits and list pointers (16 links)."""
    period = 400
    scenario = Scenario(links, 12500, seed, orbit_len=400, latency=6, window=2, offset=0, late_margin=2,
                        bc0_xing=2, period=period)
    retention = scenario.retention
    traffic = EccTraffic(scenario, first_xing=3, last_xing=26)

    # the arm while idle takes the first data write of bank 5, link 2's first hit in crossing 3
    idle_arm = inject_word(5, DATA, 0, 33)
    # early pointer: lists of 5 and 100 hits, the link of the fourth cell uncorrectable
    early_bank = traffic.plan(2, 6, 5, pause_after=4)
    traffic.plan(2, 7, 100)
    # late pointer: the same lists, the link of cell 70 of the second uncorrectable (place 75)
    traffic.plan(2, 9, 5)
    late_bank = traffic.plan(2, 10, 100, pause_after=71)
    # the link of a list's last cell, written by its close at the next header
    last_bank = traffic.plan(4, 13, 6, pause_after=6)
    traffic.keep_quiet(last_bank, 14, 14)
    # corrected hit, a check bit flipped
    corrected_bank = traffic.plan(6, 16, 10, pause_after=3)
    # late hit, two bits flipped
    late_hit_bank = traffic.plan(8, 19, 80, pause_after=66)
    # corrected pointer
    pointer_bank = traffic.plan(10, 22, 8, pause_after=2)
    # no splice may meet a pointer injection, and no later cell of the early pointer's bank may be
    # taken from its free list, whose order the specification leaves open
    for bank, xing in ((early_bank, 6), (late_bank, 10), (last_bank, 13), (pointer_bank, 22)):
        traffic.keep_quiet(bank, xing - retention - 3, xing - retention + 3)
    traffic.keep_quiet(early_bank, 7, 30)

    # each window is read before the next arm is due
    for xing in (3, 6, 9, 13, 16, 19, 22):
        accept_after(scenario, xing, xing + 2)
    accept_after(scenario, 6, 8, SPY)
    traffic.build()
    arms = [
        ("the early pointer", inject_word(early_bank, POINTER, 3, 9), traffic.arm_cycles[(2, 6)]),
        ("the late pointer", inject_word(late_bank, POINTER, 3, 9), traffic.arm_cycles[(2, 10)]),
        ("the last cell's link", inject_word(last_bank, POINTER, 3, 9), traffic.arm_cycles[(4, 13)]),
        ("the corrected hit", inject_word(corrected_bank, DATA, 38), traffic.arm_cycles[(6, 16)]),
        ("the late hit", inject_word(late_hit_bank, DATA, 5, 20), traffic.arm_cycles[(8, 19)]),
        ("the corrected pointer", inject_word(pointer_bank, POINTER, 15), traffic.arm_cycles[(10, 22)]),
    ]
    return scenario, idle_arm, arms


def free_list_plan(links, seed, bits=(2, 12), background=12, busy_banks=None):
    """Traffic and the arm while idle of the free-list tests: an error in the link of the first cell of bank
    1's first list, which is later the head of the bank's free list. Returns the scenario, the bank, the
    arm, the crossing by which the bank has handed out more than 2048 cells, and the last crossing with
    hits."""
    period = 40
    # the enable crossing is 11 and crossing 12 the first with hits, so bank b's first list is link
    # (b - 12) mod links, and the bank takes background hits a crossing from then on
    allocated = 12 + BANK_CELLS // background + 8
    last_xing = allocated + 20
    scenario = Scenario(links, period * (last_xing + 30) + 2000, seed, orbit_len=400, latency=6, window=2,
                        offset=0, late_margin=2, bc0_xing=10, period=period)
    traffic = EccTraffic(scenario, first_xing=3, last_xing=last_xing, background=background, hits_from=12,
                         busy_banks=busy_banks)
    bank = 1
    # the arm needs its write alone, so the bank's next list waits a crossing
    traffic.keep_quiet(bank, 13, 13)
    accept_after(scenario, 12, 14)
    accept_after(scenario, 30, 32, SPY)
    traffic.build()
    return scenario, bank, inject_word(bank, POINTER, *bits), allocated, last_xing
