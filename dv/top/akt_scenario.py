"""Traffic scenarios for the top-level tests."""

import random

from akt_traffic import (PERIOD, PHYS, SPY, Stimulus, Timeline, TriggerPlan, backpressure, build_links,
                         build_strobes, plans_for, poisson_triggers)


class Scenario:
    """One epoch's stimulus: strobes, links, accepts and port backpressure."""

    def __init__(self, num_links, cycles, seed, orbit_len=300, latency=40, window=3, offset=1, late_margin=16,
                 bc0_xing=12, max_delay=8, mean_hits=2.0, gap_probability=0.05, period=PERIOD):
        self.num_links = num_links
        self.cycles = cycles
        self.rng = random.Random(seed)
        self.orbit_len = orbit_len
        self.latency = latency
        self.window = window
        self.offset = offset
        self.late_margin = late_margin
        self.timeline = Timeline(orbit_len, Timeline.bc0_before(orbit_len, bc0_xing), period=period)
        self.bc0_cycle = self.timeline.strobe_cycle(bc0_xing)
        self.stimulus = Stimulus(cycles, num_links)
        self.plans = plans_for(num_links, self.rng, max_delay=max_delay, mean_hits=mean_hits,
                               gap_probability=gap_probability)
        self.triggers = TriggerPlan()
        self.pause = {PHYS: None, SPY: None}
        self.next_id = 0x1000 + (seed & 0xFFF) * 0x10000
        self.built = False

    @property
    def retention(self):
        return self.latency + self.window + self.late_margin

    def xing_at(self, cycle):
        return self.timeline.now_at(cycle)

    def cycle_of(self, xing):
        return self.timeline.strobe_cycle(xing)

    def bcid(self, xing):
        return self.timeline.bcid(xing)

    def max_delay(self):
        return max(plan.delay for plan in self.plans)

    def build(self, hits_until_cycle=None, bc0_mode="orbit", extra_bc0=(), last_xing=None):
        build_strobes(self.stimulus, self.timeline, bc0_mode=bc0_mode, extra_bc0=extra_bc0)
        last = last_xing if last_xing is not None else self.xing_at(self.cycles) + 1
        hits_until = self.xing_at(hits_until_cycle) if hits_until_cycle is not None else None
        build_links(self.stimulus, self.timeline, self.plans, self.rng, 1, last, hits_until_xing=hits_until)
        self.triggers.sort()
        self.built = True
        return self

    def poisson(self, first_cycle, last_cycle, mean_spacing=150, spy_fraction=0.3, spread=2, lead=None):
        """Poisson accepts, each for the crossing lead (LATENCY unless given) before the one it is sent in."""
        lead = self.latency if lead is None else lead
        self.next_id = poisson_triggers(self.triggers, self.timeline, self.rng, first_cycle, last_cycle,
                                        mean_spacing, lead, spy_fraction, self.next_id, spread)

    def accept(self, cycle, xing, trigger_class=PHYS, bcid=None, opcode=1):
        """An accept for the crossing t = xing, sent not before cycle."""
        from akt_regs import command_word
        bcid = self.bcid(xing) if bcid is None else bcid
        self.triggers.add(cycle, command_word(self.next_id, bcid, trigger_class, opcode))
        self.next_id += 1

    def backpressure(self, ready_probability=0.7, phys_stalls=(), spy_stalls=()):
        self.pause = {
            PHYS: backpressure(self.cycles, self.rng, ready_probability, phys_stalls),
            SPY: backpressure(self.cycles, self.rng, ready_probability, spy_stalls),
        }

    def parts(self):
        if not self.built:
            self.build()
        return self.stimulus, self.triggers.items, self.pause

    def trigger_start(self, enable_cycle, margin=6):
        """First cycle at which an accept's window lies after the enable crossing."""
        enable_xing = self.xing_at(enable_cycle) + 1
        return self.cycle_of(enable_xing + self.latency + self.offset + margin)
