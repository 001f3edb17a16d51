"""Behavioural directory, banks, trigger source and port sinks around the matcher."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import fragment_model as model

CELL_BITS = 11
TAG_BITS = 6
HIT_BITS = 32
BANK_CELLS = 2048
LIST_SLOTS = 16
SLOT_BITS = 4
SOURCE_BITS = 2
FROM_SLOT, FROM_LINK, FROM_NEXT = 0, 1, 2

# Watchdog. A fragment is given a fixed allowance and the cycles to read and
# send each hit of its window at the env's ready rates, as if fragments ran
# one after another from their release, and the last one a tail on top. A
# hang shows sooner, as a stretch with work due and no accept, walk read,
# beat or read_done.
FRAGMENT_CYCLES = 100
TAIL_CYCLES = 1000
QUIET_CYCLES = 1000

_clock_task = None
_answer_task = None
_answer_env = None


async def _drive_answers(dut):
    """Walk answers change just after the rising edge, as a bank's registered
    outputs do, so logic that uses them in the same cycle sees them."""
    while True:
        await RisingEdge(dut.clk)
        env = _answer_env
        if env is None or env.pending_answers is None:
            continue
        values, reads = env.pending_answers
        env.pending_answers = None
        for name, value in values:
            env.put(name, value)
        for context, count in enumerate(reads):
            env.reads[context] += count


def read(handle):
    """Integer value of a signal, with unknown bits read as 0."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        text = str(value).lower().replace("x", "0").replace("z", "0")
        return int(text, 2)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class ImageBuilder:
    """Fills the directory and bank cells with lists of random hits."""

    def __init__(self, image, rng):
        self.image = image
        self.rng = rng
        self.free = []
        for _ in range(image.num_links):
            cells = list(range(BANK_CELLS))
            rng.shuffle(cells)
            self.free.append(cells)

    def put_list(self, xing, link, count, dropped=0, flags=0, stale=False, hits=None,
                 masked=False):
        """A list of count random hits, or of the given hit words."""
        image = self.image
        if hits is not None:
            count = len(hits)
        xing &= model.XING_MASK
        bank = (xing + link) % image.num_links
        old = image.entries.get((xing, bank))
        if old is not None:
            self.release(bank, old)
        cells = [self.free[bank].pop() for _ in range(count)]
        for index, cell in enumerate(cells):
            following = cells[index + 1] if index + 1 < count else self.rng.randrange(BANK_CELLS)
            hit = self.rng.getrandbits(32) if hits is None else hits[index]
            image.cells[bank][cell] = (hit, following)
        tag = model.ring_tag(xing, image.ring_depth)
        if stale:
            tag = (tag + self.rng.randrange(1, 256)) & 0xFF
        entry = model.DirEntry(head=cells[0] if cells else self.rng.randrange(BANK_CELLS),
                               tail=cells[-1] if cells else 0, count=count,
                               dropped=dropped, flags=flags, tag=tag, masked=masked)
        entry.cells = cells
        image.entries[(xing, bank)] = entry

    def release(self, bank, entry):
        for cell in entry.cells:
            del self.image.cells[bank][cell]
            self.free[bank].append(cell)

    def cells_left(self, bank):
        return len(self.free[bank])


class MatcherEnv:
    """Runs the surroundings of tb_matcher one cycle at a time."""

    def __init__(self, dut, image, rng, dir_latency=3, dir_ready=0.8, bank_ready=0.7,
                 port_ready=(1.0, 1.0), spy_weight=2):
        self.dut = dut
        self.image = image
        self.rng = rng
        self.num_links = image.num_links
        self.dir_latency = dir_latency
        self.dir_ready = dir_ready
        self.bank_ready = bank_ready
        self.port_ready = list(port_ready)
        self.spy_weight = spy_weight

        self.cycle = 0
        self.waiting = [collections.deque(), collections.deque()]
        self.expected = [collections.deque(), collections.deque()]
        self.free_slots = list(range(16))
        self.slot_owner = {}
        self.dir_answers = {}
        self.walk_answers = collections.defaultdict(list)
        self.walk_accepted = [dict() for _ in range(image.num_links)]
        self.pending_answers = None
        self.errors = []
        self.done = []
        self.reads = [0, 0]
        self.hits_expected = [0, 0]
        self.read_done_needed = []
        self.frag_done_count = [0, 0]
        self.last_beats = [0, 0]
        self.presented = {}
        self.reset_end = 0
        self.deadline = 0
        self.last_progress = 0
        self.written = {}
        self.handles = {}
        self.checked_beats = 0
        self.slot_age = [[], []]
        self.order_checks = 0
        # Cells that the fragments in flight may read, by context
        self.readable = [collections.Counter(), collections.Counter()]

    def handle(self, name):
        found = self.handles.get(name)
        if found is None:
            found = self.handles[name] = getattr(self.dut, name)
        return found

    def get(self, name):
        return read(self.handle(name))

    def put(self, name, value):
        # Writes only what changed, to keep the simulator calls down
        if self.written.get(name) != value:
            self.written[name] = value
            self.handle(name).value = value

    # Stimulus

    def add_trigger(self, trigger, release=0):
        self.waiting[trigger.trig_class].append((release, trigger))
        self.deadline = max(self.deadline, self.cycle, release) + self.fragment_budget(trigger)

    def fragment_budget(self, trigger):
        hits = len(self.fragment_cells(trigger))
        per_hit = 1 / self.bank_ready + 1 / (2 * min(self.port_ready))
        return FRAGMENT_CYCLES + 4 * self.dir_latency + round(hits * per_hit)

    def work_due(self):
        return (any(self.expected) or self.read_done_needed
                or any(queue and queue[0][0] <= self.cycle for queue in self.waiting))

    def check_watchdog(self):
        if not self.work_due():
            self.last_progress = self.cycle
            return
        left = f"{self.outstanding()} fragments and {len(self.read_done_needed)} read_done outstanding"
        if self.cycle - self.last_progress > QUIET_CYCLES:
            raise AssertionError(f"watchdog: no accept, walk read, beat or read_done for "
                                 f"{QUIET_CYCLES} cycles at cycle {self.cycle}, {left}")
        if self.cycle > self.deadline + TAIL_CYCLES:
            raise AssertionError(f"watchdog: traffic budget ran out at cycle {self.cycle}, {left}")

    def outstanding(self):
        return sum(len(queue) for queue in self.waiting) + sum(
            len(queue) for queue in self.expected)

    async def start(self, reset_cycles=5):
        # The clock task ends with the test that started it
        global _clock_task
        if _clock_task is None or _clock_task.done():
            _clock_task = cocotb.start_soon(Clock(self.dut.clk, 4, unit="ns").start())
        global _answer_task, _answer_env
        _answer_env = self
        if _answer_task is None or _answer_task.done():
            _answer_task = cocotb.start_soon(_drive_answers(self.dut))
        dut = self.dut
        self.put("rst", 1)
        self.put("spy_weight", self.spy_weight)
        self.put("cluster_enable", self.image.cluster_enable)
        self.drive_idle()
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)
            self.check_reset_outputs()
        self.put("rst", 0)

    def drive_idle(self):
        self.put("trig_rec", 0)
        self.put("control", 0)
        self.put("dir_rsp_xing", 0)
        self.put("dir_rsp_entry", 0)
        self.put("walk_rsp_valid", 0)
        self.put("walk_rsp_hit", 0)
        self.put("walk_rsp_next", 0)
        self.put("walk_rsp_link", 0)
        self.put("walk_rsp_void", 0)
        self.put("walk_rsp_hit_error", 0)
        self.put("walk_rsp_next_status", 0)
        self.put("walk_rsp_tag", 0)

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    def check_reset_outputs(self):
        for name in ("phys_tvalid", "spy_tvalid", "trig_ready", "dir_req_valid",
                     "walk_req_valid", "read_done", "frag_done", "fragment"):
            if self.get(name) != 0:
                self.error(f"{name} high during reset")

    async def reset(self, cycles):
        """Datapath reset in mid-traffic: everything in flight is forgotten."""
        dut = self.dut
        self.put("rst", 1)
        self.pending_answers = None
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.check_reset_outputs()
        for queue in self.waiting + self.expected:
            queue.clear()
        self.free_slots = list(range(16))
        self.slot_owner = {}
        self.dir_answers = {}
        self.walk_answers = collections.defaultdict(list)
        self.walk_accepted = [dict() for _ in range(self.num_links)]
        self.pending_answers = None
        self.read_done_needed = []
        self.reads = [0, 0]
        self.hits_expected = [0, 0]
        self.frag_done_count = [0, 0]
        self.last_beats = [0, 0]
        self.presented = {}
        self.slot_age = [[], []]
        self.readable = [collections.Counter(), collections.Counter()]
        self.put("rst", 0)
        self.reset_end = self.cycle
        self.deadline = self.cycle

    async def run(self, max_cycles, until_idle=True):
        for _ in range(max_cycles):
            await FallingEdge(self.dut.clk)
            self.step()
            if until_idle and self.outstanding() == 0 and not self.read_done_needed:
                break
            if len(self.errors) > 20:
                break
        for _ in range(4):
            await FallingEdge(self.dut.clk)
            self.step()

    # One cycle, at the falling edge: outputs of this cycle are stable, and
    # the inputs written here are taken at the next rising edge.

    def step(self):
        dut = self.dut
        self.cycle += 1
        rng = self.rng
        n = self.num_links
        status = self.get("status")
        self.check_walk_order()

        # Triggers
        trig_ready = status & 3
        valid = 0
        packed = 0
        for trig_class in range(2):
            queue = self.waiting[trig_class]
            if not queue or queue[0][0] > self.cycle:
                continue
            trigger = queue[0][1]
            if trigger not in self.presented:
                if not self.free_slots:
                    continue
                trigger.slot = self.free_slots.pop(0)
                self.presented[trigger] = self.cycle
            valid |= 1 << trig_class
            packed |= trigger.pack() << (trig_class * model.TRIG_REC_BITS)
            if (trig_ready >> trig_class) & 1:
                queue.popleft()
                trigger.accepted = self.cycle
                self.last_progress = self.cycle
                words, total = model.fragment_words(self.image, trigger)
                self.expected[trig_class].append(
                    [trigger, model.beats(words), 0, self.presented.pop(trigger)])
                self.slot_owner[trigger.slot] = trigger
                trigger.cells = self.fragment_cells(trigger)
                self.readable[trig_class].update(trigger.cells)
                self.hits_expected[trig_class] += total
                trigger.reads_needed = self.hits_expected[trig_class]
                trigger.read_done = trigger.expired
                if not trigger.expired:
                    self.read_done_needed.append(trigger)
        control = valid
        self.put("trig_rec", packed)

        # read_done and frag_done of this cycle
        if (status >> 2) & 1:
            slot = (status >> 3) & 0xF
            trigger = self.slot_owner.get(slot)
            if trigger is None or trigger.read_done:
                self.error(f"read_done for slot {slot} without a trigger reading")
            else:
                trigger.read_done = True
                self.read_done_needed.remove(trigger)
                self.last_progress = self.cycle
                if self.reads[trigger.trig_class] < trigger.reads_needed:
                    self.error(f"read_done of trigger {trigger.trig_id} before its reads")
        frag_done = (status >> 7) & 3
        fragment = (status >> 9) & 3
        if frag_done != fragment:
            self.error("frag_done and stat.fragment differ")
        for trig_class in range(2):
            if (frag_done >> trig_class) & 1:
                self.frag_done_count[trig_class] += 1
            if self.frag_done_count[trig_class] != self.last_beats[trig_class]:
                self.error(f"frag_done of class {trig_class} not one cycle after the last beat")

        # Directory
        if (status >> 11) & 1:
            xing = self.get("dir_req_xing")
            ready = rng.random() < self.dir_ready
            control |= int(ready) << 2
            if ready:
                self.dir_answers[self.cycle + self.dir_latency] = xing
        else:
            control |= int(rng.random() < self.dir_ready) << 2
        answer = self.dir_answers.pop(self.cycle, None)
        if answer is not None:
            entries = 0
            for bank in range(n):
                entries |= self.image.entry(answer, bank).pack() << (bank * model.DIR_ENTRY_BITS)
            control |= 1 << 3
            self.put("dir_rsp_xing", answer)
            self.put("dir_rsp_entry", entries)

        # Banks
        request_valid = (status >> 12) & ((1 << n) - 1)
        ready_mask = 0
        links = 0
        for bank in range(n):
            if rng.random() < self.bank_ready:
                ready_mask |= 1 << bank
        control |= ready_mask << 8
        if request_valid:
            cells = self.get("walk_req_cell")
            tags = self.get("walk_req_tag")
            sources = self.get("walk_req_source")
            contexts = set()
            for bank in range(n):
                if not (request_valid >> bank) & 1:
                    continue
                tag = field(tags, bank, TAG_BITS)
                contexts.add(tag >> (TAG_BITS - 1))
                if not (ready_mask >> bank) & 1:
                    continue
                cell = field(cells, bank, CELL_BITS)
                void = self.void_read(bank, tag, field(sources, bank, SOURCE_BITS))
                hit_bad, pointer = False, model.CLEAN
                if void:
                    hit = self.rng.getrandbits(32)
                    following = raw = self.rng.randrange(BANK_CELLS)
                elif cell not in self.image.cells[bank]:
                    self.error(f"walk read of free cell {cell} in bank {bank}, tag {tag}, source "
                               f"{field(sources, bank, SOURCE_BITS)}, before "
                               f"{sorted(self.walk_accepted[bank].items())}")
                    hit, following, raw = 0, 0, 0
                else:
                    hit, following = self.image.cells[bank][cell]
                    hit_bad, pointer = self.image.fault(bank, cell)
                    if not self.readable[tag >> (TAG_BITS - 1)][(bank, cell)]:
                        self.error(f"walk read of cell {cell} in bank {bank}, tag {tag}, outside "
                                   f"the lists of the fragments in flight")
                    raw = following
                    if pointer == model.CORRECTED:
                        raw ^= 1 << self.rng.randrange(CELL_BITS)
                    elif pointer == model.UNCORRECTABLE:
                        raw ^= 3 << self.rng.randrange(CELL_BITS - 1)
                        following = raw
                self.walk_accepted[bank][self.cycle] = (tag, void, pointer)
                self.last_progress = self.cycle
                self.walk_answers[self.cycle + 2].append(
                    (bank, hit, following, tag, void, hit_bad and not void,
                     model.CLEAN if void else pointer))
                links |= raw << (bank * CELL_BITS)
            if len(contexts) > 1:
                self.error("walk requests of both contexts in one cycle")
        for bank in range(n):
            self.walk_accepted[bank].pop(self.cycle - 3, None)
        # Answers for the next cycle, driven at the coming rising edge
        rsp_valid = rsp_hit = rsp_next = rsp_tag = 0
        rsp_void = rsp_hit_error = rsp_status = 0
        reads = [0, 0]
        for bank, hit, following, tag, void, hit_bad, pointer in \
                self.walk_answers.pop(self.cycle + 1, []):
            rsp_valid |= 1 << bank
            rsp_hit |= hit << (bank * HIT_BITS)
            rsp_next |= following << (bank * CELL_BITS)
            rsp_tag |= tag << (bank * TAG_BITS)
            rsp_void |= int(void) << bank
            rsp_hit_error |= int(hit_bad) << bank
            rsp_status |= pointer << (bank * 2)
            if not void:
                reads[tag >> (TAG_BITS - 1)] += 1
        # The next cell of a read accepted now comes on rsp_link in the next cycle;
        # between walk reads it holds no meaning, so the model drives it random
        for bank in range(n):
            if not (request_valid >> bank) & 1 or not (ready_mask >> bank) & 1:
                links |= rng.randrange(BANK_CELLS) << (bank * CELL_BITS)
        self.pending_answers = ([("walk_rsp_valid", rsp_valid), ("walk_rsp_hit", rsp_hit),
                                 ("walk_rsp_next", rsp_next), ("walk_rsp_tag", rsp_tag),
                                 ("walk_rsp_link", links), ("walk_rsp_void", rsp_void),
                                 ("walk_rsp_hit_error", rsp_hit_error),
                                 ("walk_rsp_next_status", rsp_status)], reads)

        # Ports
        for trig_class, prefix in ((0, "phys"), (1, "spy")):
            ready = rng.random() < self.port_ready[trig_class]
            control |= int(ready) << (4 + trig_class)
            valid = (status >> (28 + 2 * trig_class)) & 1
            if not valid or not ready:
                continue
            last = (status >> (29 + 2 * trig_class)) & 1
            keep = (status >> (32 + 8 * trig_class)) & 0xFF
            beat = (self.get(prefix + "_tdata"), keep, last)
            self.take_beat(trig_class, beat)
        self.put("control", control)
        self.check_watchdog()

    def fragment_cells(self, trigger):
        """(bank, cell) of every list of the fragment's links in its window."""
        cells = []
        if trigger.expired:
            return cells
        for link in trigger.fragment_links(self.num_links):
            for index in range(trigger.window):
                xing = (trigger.first + index) & model.XING_MASK
                bank = (xing + link) % self.num_links
                entry = self.image.entries.get((xing, bank))
                if entry is not None:
                    cells += [(bank, cell) for cell in getattr(entry, "cells", [])]
        return cells

    def void_read(self, bank, tag, source):
        """The bank's rule: a read chained from a pointer that was not clean, or
        from a read that was void, or from another read than its slot's own
        last one, is void."""
        if source == FROM_SLOT:
            return False
        before = self.walk_accepted[bank].get(self.cycle - (1 if source == FROM_LINK else 2))
        if before is None or before[0] != tag or before[1]:
            return True
        if source == FROM_LINK:
            return before[2] != model.CLEAN
        return before[2] == model.UNCORRECTABLE

    def check_walk_order(self):
        """Lists are walked in fragment order: where lists of one context wait
        for the same bank, the one given the bank is the first allocated."""
        want = self.get("walk_want")
        events = self.get("walk_events")
        event_bits = LIST_SLOTS + SLOT_BITS + 1
        link_bits = max(1, (self.num_links - 1).bit_length())
        slot_banks = picks = None
        for context in range(2):
            age = self.slot_age[context]
            waiting = field(want, context, LIST_SLOTS)
            if waiting & (waiting - 1):
                if slot_banks is None:
                    slot_banks = self.get("walk_slot_bank")
                    picks = self.get("walk_pick")
                by_bank = collections.defaultdict(set)
                for slot in range(LIST_SLOTS):
                    if (waiting >> slot) & 1:
                        bank = field(slot_banks, context * LIST_SLOTS + slot, link_bits)
                        by_bank[bank].add(slot)
                for bank, slots in by_bank.items():
                    if len(slots) < 2:
                        continue
                    unknown = slots.difference(age)
                    if unknown:
                        self.error(f"context {context}: slots {sorted(unknown)} waiting but never "
                                   f"allocated")
                        continue
                    oldest = next(slot for slot in age if slot in slots)
                    pick = field(picks, context * self.num_links + bank, SLOT_BITS)
                    self.order_checks += 1
                    if pick != oldest:
                        self.error(f"context {context} bank {bank}: slot {pick} offered, "
                                   f"slot {oldest} allocated earlier (waiting {sorted(slots)})")

            # Slot ages for the next cycle
            word = field(events, context, event_bits)
            retiring = word >> (SLOT_BITS + 1)
            if retiring:
                age[:] = [slot for slot in age if not (retiring >> slot) & 1]
            if word & 1:
                slot = (word >> 1) & ((1 << SLOT_BITS) - 1)
                if slot in age:
                    self.error(f"context {context}: slot {slot} allocated while in use")
                    age.remove(slot)
                age.append(slot)

    def take_beat(self, trig_class, beat):
        queue = self.expected[trig_class]
        if not queue:
            self.error(f"class {trig_class}: beat {beat[0]:#x} with no fragment expected")
            return
        entry = queue[0]
        trigger, expected_beats, index, presented = entry
        want = expected_beats[index]
        if beat != want:
            self.error(f"class {trig_class} trigger {trigger.trig_id} beat {index}: "
                       f"got {beat[0]:#018x} keep {beat[1]:#x} last {beat[2]}, "
                       f"want {want[0]:#018x} keep {want[1]:#x} last {want[2]}")
        self.checked_beats += 1
        self.last_progress = self.cycle
        if index == 0:
            trigger.first_beat = self.cycle
        entry[2] = index + 1
        if index + 1 == len(expected_beats):
            queue.popleft()
            self.last_beats[trig_class] += 1
            if not trigger.read_done:
                self.error(f"last beat of trigger {trigger.trig_id} before its read_done")
            self.done.append((trigger, presented, self.cycle, len(expected_beats)))
            self.free_slots.append(trigger.slot)
            del self.slot_owner[trigger.slot]
            self.readable[trig_class].subtract(trigger.cells)
