"""Transaction-level reference model of akeley-tm."""

import bisect
import copy

from akt_cluster import OPEN_CLUSTERS, PIXELS_MAX, ClusterFinder, cluster_words
from akt_ecc import (CAPTURE_VALID, CORRECTED, DATA, INJECT_ARM, POINTER, POINTER_CODE, UNCORRECTABLE, CellErrors,
                     cluster_link_part, inject_mask, inject_refused, link_part, split_inject)
from akt_monitor import Monitors, mask_alternatives, masked_state
from akt_regs import (ADDR, BANK_COUNTERS, CTRL_COUNTER_CLEAR, CTRL_ENABLE, ERROR, FIELD_MAX, GLOBAL_COUNTERS, LATE,
                      LINK_CAP_BASE, LINK_COUNTERS, LINK_DROP_MAX, LINK_RESERVE_BASE, LOST, OKAY, OPCODE_ACCEPT,
                      OPCODE_ROI_ACCEPT, PHYS, SLVERR, SPY, TRUNCATED, header_word0, header_word3, link_word,
                      mask_error, mask_word)

BANK_CELLS = 2048
ALL_FLAGS = TRUNCATED | LATE | ERROR | LOST

# Timing allowances. h may lag the strobe or header that moves it by up to 8
# cycles, and a register write reaches the lanes after a few cycles, so a
# decision that falls in these spans may go either way.
H_LAG = 8
WRITE_LAG = 8

# Collector allowances. We take a crossing as certainly collected only a few
# crossings after its retention ends and well after it sealed, and give a held
# collector this many cycles per crossing to catch up once released.
COLLECT_SLACK = 2
SEAL_SLACK_CYCLES = 200
CATCHUP_CYCLES_PER_XING = 16
RETENTION_SLACK = 4

# A queue that the ring guard may have held can drop words until it drains.
GUARD_SLACK = 2
QUEUE_DRAIN_CYCLES = 400

# A write this close after the last fragment of a drain may see the block
# draining or idle.
DRAIN_SLACK = 16

# Bank writes. A hit or close reaches its bank's RAMs within WRITE_REACH
# cycles of its link word, and link words of two lists of one bank closer than
# that may be written in either order. An injection is placed only on a write
# that is certainly the first after the arm.
WRITE_REACH = 48
BANK_CELLS_PREFETCH = 4

# The clustering registers, taken from the specification until the register header has them
CLUSTER_ENABLE_ADDR = 0x06C
CLUSTER_COUNTER_BASE = 0x600
CLUSTER_COUNTER_STRIDE = 32
CLUSTER_COUNTERS = ["CLUSTERS_SENT", "SPLITS_FULL", "SPLITS_SIZE"]

# A finder sends a close at most 11 cycles after it takes it, so a list closed this long before the data path
# resets has certainly sent its clusters.
CLUSTER_SEND_CYCLES = 25

READ_ONLY = {"ID", "BUILD", "STATUS", "LOCKED", "BCID", "ORBIT", "NOW", "HORIZON", "SEALED", "COLLECT",
             "USED_CELLS", "IN_FLIGHT", "ENABLE_XING"}
CAPTURE_FIELDS_MASK = CAPTURE_VALID
LIMITS = {
    "ORBIT_LEN": (1, 4095),
    "LATENCY": (1, 4095),
    "LATE_MARGIN": (0, 24),
    "SPY_WEIGHT": (0, 16),
    "POLICE_RATE": (0, 256),
    "POLICE_BURST": (1, 4095),
}


class Counter:
    """A counter known to lie between lo and hi."""

    __slots__ = ("lo", "hi")

    def __init__(self):
        self.lo = 0
        self.hi = 0

    def add(self, n=1):
        self.lo += n
        self.hi += n

    def maybe(self, n=1):
        self.hi += n

    def clear(self):
        self.lo = 0
        self.hi = 0

    def __contains__(self, value):
        return min(self.lo, 0xFFFFFFFF) <= value <= min(self.hi, 0xFFFFFFFF)

    def __repr__(self):
        return f"{self.lo}" if self.lo == self.hi else f"{self.lo}..{self.hi}"


class HitList:
    """One link's list of one crossing.

    stored holds the hits we expect stored; when hits_exact is false the real
    list holds a prefix of sent at least min_stored long. flags are certain,
    flags_opt may or may not be set. header_first, when set, holds the flags and
    optional flags the list gets instead if a header beat h to a late close, and
    race names that late close by the crossing of its late list.
    """

    __slots__ = ("link", "xing", "sent", "stored", "stored_cycles", "min_stored", "max_stored", "hits_exact",
                 "dropped", "dropped_exact", "dropped_alt", "flags", "flags_opt", "closed", "maybe_truncating",
                 "drop_reasons", "cut", "quota_drops", "share", "carried", "note", "errors",
                 "close_cycle", "words", "masked", "masked_maybe", "optional", "header_first", "race")

    def __init__(self, link, xing):
        self.link = link
        self.xing = xing
        self.sent = []
        self.stored = []
        self.stored_cycles = []
        self.min_stored = 0
        self.max_stored = None
        self.hits_exact = True
        self.dropped = 0
        self.dropped_exact = True
        self.dropped_alt = None
        self.flags = 0
        self.flags_opt = 0
        self.closed = False
        self.maybe_truncating = False
        self.drop_reasons = set()
        self.cut = None
        self.quota_drops = 0
        self.share = None
        self.carried = []
        self.note = ""
        self.errors = None
        self.close_cycle = None
        self.words = None
        self.masked = 0
        self.masked_maybe = False
        self.optional = []
        self.header_first = None
        self.race = None

    def without(self, masked):
        """A copy in which these (stored index, sent index) hits were masked."""
        stored = {index for index, _ in masked}
        sent = {index for _, index in masked}
        other = copy.copy(self)
        other.stored = [hit for index, hit in enumerate(self.stored) if index not in stored]
        other.stored_cycles = [cycle for index, cycle in enumerate(self.stored_cycles) if index not in stored]
        other.sent = [hit for index, hit in enumerate(self.sent) if index not in sent]
        other.masked = self.masked + len(masked)
        other.masked_maybe = False
        other.optional = []
        return other

    def cells(self):
        """Cells of the list: its words on a clustered link, its hits otherwise."""
        return len(self.words) if self.words is not None else len(self.stored)

    @property
    def exact(self):
        return self.hits_exact and self.dropped_exact and not self.flags_opt

    def annotate(self, note):
        if note and note not in self.note:
            self.note = f"{self.note}, {note}" if self.note else note

    def uncertain_hits(self, note=""):
        if self.hits_exact:
            self.min_stored = len(self.stored)
            self.hits_exact = False
        self.dropped_exact = False
        self.annotate(note)

    def low_count(self):
        return len(self.stored) if self.hits_exact else self.min_stored

    def high_count(self):
        if self.hits_exact:
            return len(self.stored)
        return self.max_stored if self.max_stored is not None else len(self.sent)

    def dropped_options(self):
        base = sorted(self.dropped_alt) if self.dropped_alt else [self.dropped]
        shares = ([self.share] if self.share is not None else []) + self.carried
        if not shares:
            return base
        totals = set(base)
        for share in shares:
            totals = {value + more for value in totals for more in share.options()}
        return sorted({min(FIELD_MAX, value) for value in totals})


class DropLog:
    """Cycles of the words a link dropped since it last unlocked: hits, hits that may have been stored, and refused
    headers."""

    __slots__ = ("hits", "maybe", "headers")

    def __init__(self):
        self.hits = []
        self.maybe = []
        self.headers = []


# a close that sees every word of the lane, as at a relock header
NO_CLOSE = (-1, -1)


class DropShare:
    """The drops of a log that one close of an unlocked link carries: those after the link's previous close and
    before this one. Each close is a span of cycles (first, last), a word in the span going either way."""

    __slots__ = ("log", "after", "before")

    def __init__(self, log, after, before):
        self.log = log
        self.after = after
        self.before = before

    def options(self):
        def count(cycles, first, last):
            return bisect.bisect_right(cycles, last) - bisect.bisect_left(cycles, first)

        inner = (self.after[1] + 1, self.before[0] - 1)
        outer = (self.after[0], self.before[1])
        low = count(self.log.hits, *inner)
        high = count(self.log.hits, *outer) + count(self.log.maybe, *outer)
        # a refused header is dropped like a hit, so it may count too
        headers_low = count(self.log.headers, *inner)
        headers_high = count(self.log.headers, *outer)
        return set(range(low, high + 1)) | set(range(low + headers_low, high + headers_high + 1))


class Lane:
    """One link's lock state and lists."""

    def __init__(self, link, first_xing=0):
        self.link = link
        self.locked = False
        self.cur = None
        self.cur_bcid = None
        self.closed_upto = first_xing
        self.late_mode = False
        self.late_until = -1
        self.late_list = None
        self.open_unlocked = None
        self.drop_log = DropLog()
        self.last_close = NO_CLOSE
        self.carry = []
        self.carry_unsure = False
        self.locked_or_closed = False
        self.resync_until = -1
        self.diverged_from = None
        self.last_block_cycle = None
        self.block_from = None
        self.last_hit_cycle = -1
        self.last_header_cycle = -1
        self.prev_list = None
        self.lists = {}
        self.h_closed = {}
        self.police = []

    def start_police(self, cycle, burst):
        """Four readings of the bucket: gain before or after the take in a cycle, and whether a hit
        dropped only because its list is already truncated still takes a token."""
        self.police = [{"gain_first": gain_first, "sticky_takes": sticky_takes, "tokens": burst * 256,
                        "last": cycle, "truncated": None}
                       for gain_first in (True, False) for sticky_takes in (True, False)]

    def get_list(self, xing):
        hit_list = self.lists.get(xing)
        if hit_list is None:
            hit_list = HitList(self.link, xing)
            self.lists[xing] = hit_list
        return hit_list


def crossing_of(hit_list):
    return hit_list.xing


def frame_commands(transfers, num_links):
    """Group command-stream transfers into commands. Each transfer is (cycle, word, ...); the result holds
    (cycle, word, mask) per command at its last beat, with mask None for an accept or an unknown opcode.
    A command word left without its mask beat is returned as well."""
    commands = []
    held = None
    for transfer in transfers:
        cycle, word = transfer[0], transfer[1]
        if held is not None:
            commands.append((cycle, held, word))
            held = None
        elif word >> 60 == OPCODE_ROI_ACCEPT:
            held = word
        else:
            commands.append((cycle, word, None))
    return commands, held


def is_accept(word, mask):
    return mask is not None or word >> 60 == OPCODE_ACCEPT


class Trigger:
    def __init__(self, index, cycle, word, low_strobes, mask=None, num_links=16):
        self.index = index
        self.cycle = cycle
        self.word = word
        self.mask = mask
        self.num_links = num_links
        self.mask_error = mask is not None and mask_error(mask, num_links)
        self.links = [link for link in range(num_links) if mask is None or (mask_word(mask, num_links) >> link) & 1]
        self.low_strobes = low_strobes
        self.trigger_id = word & 0xFFFFFFFF
        self.bcid = (word >> 32) & 0xFFF
        self.trigger_class = (word >> 59) & 1
        self.expired = False
        self.expired_either = False
        self.cmd_error = False
        self.t = None
        self.orbit = 0
        self.window = 0
        self.offset = 0
        self.first = None
        self.last = None
        self.end_cycle = None
        self.lanes = None
        self.complete_xing = None
        self.complete_strobe_cycle = None
        self.port_index = None
        self.notes = []

    def describe(self):
        kind = "spy" if self.trigger_class == SPY else "phys"
        if self.mask is not None:
            kind += f" mask {self.mask:#x}"
        window = f" window {self.first}..{self.last}" if self.first is not None else ""
        return f"trigger {self.index} (id {self.trigger_id:#x} {kind} bcid {self.bcid}{window}, accepted at cycle {self.cycle})"


class Injection:
    """One arm of ECC_INJECT and the write that took it."""

    def __init__(self, bank, ram, mask, arm_cycle):
        self.bank = bank
        self.ram = ram
        self.mask = mask
        self.arm_cycle = arm_cycle
        self.cancel_cycle = None
        self.target = None
        self.target_cycle = None
        self.description = ""


class BankState:
    """A bank's writes and allocations as the model follows them."""

    def __init__(self):
        self.last_write = {DATA: None, POINTER: None}
        self.allocs = 0
        self.known = True
        self.lists = []
        self.pops = set()
        self.possible_pops = set()
        self.first_collect_allocs = None
        self.pointer_errors = False
        self.retired = (0, 0)
        self.retired_from = None


class LinkExpectation:
    def __init__(self, link):
        self.link = link
        self.exact = True
        self.word = None
        self.words = ()
        self.hits = None
        self.sent = []
        self.min_len = 0
        self.max_len = 0
        self.flags_req = 0
        self.flags_allowed = 0
        self.note = ""
        self.data_error_allowed = False
        self.corrupted = set()
        self.fillers = 0
        self.trailer = False
        self.reads = None
        self.clustered = False
        self.cluster_lists = None
        self.cluster_size = None
        self.masked = False
        self.alternatives = None


class FragmentExpectation:
    def __init__(self, trigger):
        self.trigger = trigger
        self.trigger_class = trigger.trigger_class
        self.header = None
        self.expired_header = None
        self.mask_word = None if trigger.mask is None else mask_word(trigger.mask, trigger.num_links)
        self.may_expire = False
        self.must_expire = False
        self.links = []
        self.fillers = 0
        self.trailer_mask = 0
        self.cluster_mask = None
        self.masked_links = (0, 0)


class Expectation:
    def __init__(self):
        self.fragments = {PHYS: [], SPY: []}
        self.triggers = []
        self.global_counters = {}
        self.link_counters = []
        self.write_responses = []
        self.enable_xings = []
        self.notes = []
        self.errors = []
        self.open_lists = 0
        self.bank_counters = []
        self.retired = []
        self.injections = []


class Record:
    """What the testbench drove and saw in one reset period, by cycle.

    Cycle k is the k-th clock period after rst fell; a value driven in cycle k
    is sampled at the edge that ends it. strobes holds (cycle, bc0), words
    (cycle, link, header, error, data), writes (cycle, addr, data, strb, b) at
    the cycle both write channels completed, with b the first cycle of its
    BVALID (None when not seen), commands (cycle, word, low_strobes), with
    low_strobes the strobes of the run of cycles before the transfer in each
    of which cmd_tready was low, and fragment_ends the cycle of each port's
    last beats in port order.
    """

    def __init__(self):
        self.strobes = []
        self.words = []
        self.writes = []
        self.commands = []
        self.fragment_ends = {PHYS: [], SPY: []}


class Model:
    """arrival_xings bounds, in crossings, how long a hit may take from its link to its bank; the
    quota and used-cell bounds count a crossing as certainly retained only that far from collection.
    Once the model loses track of a link in wild_links, it no longer knows which crossing the link
    filed each hit under, so that link's later parts are checked for their count and flags only.
    cluster_links are the links clustered by CLUSTER_ENABLE. Their
    hits go through the cluster rule, and their lists are followed up to the finder only: the queue and the
    quota drop words after it, which the model leaves to the whole-cluster prefix rule.
    xing_width is the width of a crossing in the build (AKT_XING_W), which sets the lag limits.
    monitors maps the pixel monitors' registers and follows their mask tables, maps and detection (the monitor
    attribute); without it their words are unmapped, as in a build without them."""

    def __init__(self, num_links=16, ring_depth=512, max_trig=16, arrival_xings=12, wild_links=(), cluster_links=(),
                 open_clusters=OPEN_CLUSTERS, pixels_max=PIXELS_MAX, cluster_register=False, xing_width=32,
                 monitors=False):
        self.num_links = num_links
        self.wild_links = set(wild_links)
        self.cluster_links = frozenset(cluster_links)
        self.cluster_size = (open_clusters, pixels_max)
        # With cluster_register, CLUSTER_ENABLE and the cluster counters are mapped, and the value in force at
        # each enable must name exactly cluster_links.
        self.cluster_register = cluster_register
        self.cluster_enable = 0
        self.cluster_counts = [{name: Counter() for name in CLUSTER_COUNTERS} for _ in range(num_links)]
        self.cluster_counts_loose = False
        self.cluster_folded = set()
        self.ring_depth = ring_depth
        self.max_trig = max_trig
        self.arrival_xings = arrival_xings
        self.total_cells = BANK_CELLS * num_links
        self.regs = {
            "ORBIT_LEN": 3564,
            "LATENCY": 400,
            "WINDOW": 3,
            "OFFSET": 1,
            "LATE_MARGIN": 16,
            "SPY_WEIGHT": 2,
            "POLICE_RATE": 256,
            "POLICE_BURST": 64,
            "TRIG_BUSY_LEVEL": max_trig,
            "BUF_BUSY_LEVEL": 1536 * num_links,
        }
        self.reserve = [1024] * num_links
        self.cap = [4096] * num_links

        self.now = 0
        self.now_in_cycle = 0
        self.bcid = 0
        self.orbit = 0
        self.loaded = False
        self.strobe_cycles = [None]
        self.bcid_of = [None]
        self.all_strobes = []

        self.enabled = False
        self.draining = False
        self.enable_pending = False
        self.disable_cycle = None
        self.periods = []
        self.e = 0
        self.h = 0
        self.h_cycles = [0]
        self.h_values = [0]
        self.h_pass = {}
        self.period_start = 0
        self.pending = []

        self.lanes = [Lane(link) for link in range(num_links)]
        self.triggers = []
        self.held_word = None
        self.word_low = 0
        self.word_strobes = []
        self.word_stale = False
        self.active_triggers = []
        self.guard_floor = -(1 << 40)
        self.held = [[0] * num_links for _ in range(num_links)]
        self.held_floor = 0

        # lag of g behind NOW
        self.xing_width = xing_width
        self.lag_expiry = (1 << (xing_width - 1)) - 16
        self.lag_limit = (1 << xing_width) - 1
        self.lag_periods = []

        self.expect = Expectation()
        self.glb = {name: Counter() for name in GLOBAL_COUNTERS}
        self.lnk = [{name: Counter() for name in LINK_COUNTERS} for _ in range(num_links)]
        self.hits_sent = [0] * num_links
        self.headers_dropped = [Counter() for _ in range(num_links)]
        self.uncounted = [0] * num_links
        self.counters_loose = [False] * num_links
        self.clear_cycles = []

        self.banks = [BankState() for _ in range(num_links)]
        self.bank_counters = [{name: Counter() for name in BANK_COUNTERS} for _ in range(num_links)]
        self.injection = None
        self.injections = []

        self.monitor = Monitors(self) if monitors else None

    @property
    def retention(self):
        return self.regs["LATENCY"] + self.regs["WINDOW"] + self.regs["LATE_MARGIN"]

    def age_retention(self, cycle=None):
        """The retention that the age test applies. Once the lag may have stopped it passes every crossing."""
        return 0 if self.lag_state(cycle) is not None else self.retention

    def idle(self):
        return not self.enabled and not self.draining and not self.enable_pending

    # Registers
    def drain_state(self, cycle):
        """Leave the drain once the last fragment taken before it has gone; None while that is too close to call."""
        if not self.draining:
            return True
        ends = [trigger.end_cycle for trigger in self.triggers if trigger.cycle <= self.disable_cycle]
        if any(end is None for end in ends):
            return True
        end = max([self.disable_cycle] + ends)
        if cycle > end + DRAIN_SLACK:
            self.draining = False
            return True
        return None if cycle > end else True

    def drain_end_span(self):
        """Cycles within which the current drain returns the data path to reset, or None while it cannot end."""
        if self.disable_cycle is None:
            return None
        ends = [trigger.end_cycle for trigger in self.triggers if trigger.cycle <= self.disable_cycle]
        if any(end is None for end in ends):
            return None
        end = max([self.disable_cycle] + ends)
        return end, end + DRAIN_SLACK

    def register_name(self, addr):
        """The register at a byte address, the low two bits ignored; None where unmapped."""
        addr &= ~3
        if self.monitor is not None:
            addr &= 0xFFFF
            register = self.monitor.register_name(addr)
            if register is not None:
                return "MONITOR", register
        for base, name in ((LINK_RESERVE_BASE, "LINK_RESERVE"), (LINK_CAP_BASE, "LINK_CAP")):
            if base <= addr < base + 4 * self.num_links:
                return name, (addr - base) // 4
        if self.cluster_register:
            if addr == CLUSTER_ENABLE_ADDR:
                return "CLUSTER_ENABLE", None
            offset = addr - CLUSTER_COUNTER_BASE
            if 0 <= offset < CLUSTER_COUNTER_STRIDE * self.num_links and offset % CLUSTER_COUNTER_STRIDE < 12:
                return "CLUSTER_COUNTER", offset // CLUSTER_COUNTER_STRIDE
        name = next((key for key, value in ADDR.items() if value == addr), None)
        return name, None

    def write_register(self, cycle, addr, data, strb, b_cycle=None, response_index=None):
        """Apply one register write and return the response it must get. A MASK write that sets a pixel returns
        DEFERRED, and its response replaces write_responses[response_index] when it applies."""
        if strb != 0xF:
            return SLVERR
        name, link = self.register_name(addr)
        if name == "MONITOR":
            return self.monitor.write(cycle, b_cycle, link, data, response_index)
        if name in ("LINK_RESERVE", "LINK_CAP"):
            if not self.idle() or data > 32768:
                return SLVERR
            (self.reserve if name == "LINK_RESERVE" else self.cap)[link] = data
            return OKAY
        if name == "CLUSTER_ENABLE":
            if not self.idle() or data >> self.num_links:
                return SLVERR
            self.cluster_enable = data
            return OKAY
        if name is None or name in READ_ONLY or name == "CLUSTER_COUNTER":
            return SLVERR
        if name == "CTRL":
            return self.write_ctrl(cycle, data, b_cycle)
        if name == "ECC_INJECT":
            return self.write_inject(cycle, data, b_cycle)
        if name == "ECC_CAPTURE":
            return SLVERR if data & ~CAPTURE_FIELDS_MASK else OKAY
        if name == "RESYNC":
            if data >> self.num_links:
                return SLVERR
            for link in range(self.num_links):
                if data >> link & 1:
                    self.resync(cycle, link)
            return OKAY
        if name == "WINDOW":
            if not self.idle() or data & ~0xF0F or not 1 <= data & 0xF <= 15:
                return SLVERR
            self.regs["WINDOW"] = data & 0xF
            self.regs["OFFSET"] = (data >> 8) & 0xF
            return OKAY
        low, high = LIMITS.get(name, (0, None))
        if name == "TRIG_BUSY_LEVEL":
            high = self.max_trig
        if name == "BUF_BUSY_LEVEL":
            high = self.total_cells
        if not low <= data <= high:
            return SLVERR
        if name in ("ORBIT_LEN", "LATENCY", "LATE_MARGIN") and not self.idle():
            return SLVERR
        self.regs[name] = data
        if name == "ORBIT_LEN":
            self.loaded = False
        return OKAY

    # Error injection
    def inject_pending(self, cycle):
        """Whether ARM reads 1 for a write taken in this cycle; None when the write that uses it is too close."""
        injection = self.injection
        if injection is None:
            return False
        if injection.target is None:
            return True
        if cycle <= injection.target_cycle:
            return True
        if cycle > injection.target_cycle + WRITE_REACH + 2:
            return False
        return None

    def write_inject(self, cycle, data, b_cycle):
        effect = (b_cycle if b_cycle is not None else cycle + 2) + 1
        arm = bool(data & INJECT_ARM)
        pending = self.inject_pending(cycle)
        if arm and pending is None and not inject_refused(data, self.num_links, False):
            self.expect.errors.append(f"ECC_INJECT armed in cycle {cycle}, too close to the write that used the "
                                      f"last injection to say whether it is refused")
            return None
        if inject_refused(data, self.num_links, bool(pending)):
            return SLVERR
        if not arm:
            if pending and self.injection.target is None:
                self.injection.cancel_cycle = effect
                self.injection = None
            elif pending is None:
                self.expect.errors.append(f"ECC_INJECT cancelled in cycle {cycle}, close to the write that used it")
            return OKAY
        fields = split_inject(data)
        injection = Injection(fields["bank"], fields["ram"], inject_mask(data), effect)
        last = self.banks[injection.bank].last_write[injection.ram]
        if last is not None and last >= effect - WRITE_REACH and self.enabled:
            self.expect.errors.append(f"ECC_INJECT armed in cycle {cycle} within {WRITE_REACH} cycles of a write "
                                      f"of bank {injection.bank}")
        self.injection = injection
        self.injections.append(injection)
        return OKAY

    def bank_write(self, bank, ram, hit_list, index, cycle, certain=True):
        """A write of a bank RAM caused by a link word of this cycle: the hit or the link of cell index."""
        state = self.banks[bank]
        state.last_write[ram] = cycle
        for injection in self.injections:
            if injection.bank != bank or injection.ram != ram:
                continue
            if injection.cancel_cycle is not None and injection.cancel_cycle - WRITE_REACH <= cycle:
                if injection.target is None and cycle <= injection.cancel_cycle:
                    self.expect.errors.append(f"a write of bank {bank} in cycle {cycle} may come before or after "
                                              f"the cancel of the injection")
                continue
            if injection.target is not None:
                if injection.target[0] is not hit_list and cycle <= injection.target_cycle + WRITE_REACH:
                    self.expect.errors.append(f"writes of bank {bank} from two lists in cycles "
                                              f"{injection.target_cycle} and {cycle}: which takes the injection "
                                              f"is not fixed")
                continue
            if cycle < injection.arm_cycle - WRITE_REACH:
                continue
            if cycle <= injection.arm_cycle or not certain or not hit_list.hits_exact:
                self.expect.errors.append(f"a write of bank {bank} in cycle {cycle}, near the arm in cycle "
                                          f"{injection.arm_cycle - 1} or of a list the model does not follow, "
                                          f"may take the injection")
                injection.target = (hit_list, index)
                injection.target_cycle = cycle
                continue
            if ram == POINTER:
                self.check_splices(bank, hit_list, injection.arm_cycle, cycle)
            injection.target = (hit_list, index)
            injection.target_cycle = cycle
            injection.description = (f"bank {bank} {'pointer' if ram else 'data'} RAM, link {hit_list.link} "
                                     f"crossing {hit_list.xing} cell {index}")
            if hit_list.errors is None:
                hit_list.errors = CellErrors()
            cells = hit_list.errors.pointer if ram == POINTER else hit_list.errors.data
            if ram == POINTER:
                state.pointer_errors = True
            cells[index] = cells.get(index, 0) ^ injection.mask
            if self.injection is injection:
                self.injection = None

    def bank_store(self, hit_list, cycle, certain, index=None):
        """The writes of a stored hit or word: its data, and the link of the cell before it."""
        bank = (hit_list.xing + hit_list.link) % self.num_links
        index = len(hit_list.stored) - 1 if index is None else index
        self.bank_write(bank, DATA, hit_list, index, cycle, certain)
        if index:
            self.bank_write(bank, POINTER, hit_list, index - 1, cycle, certain)
        state = self.banks[bank]
        if not certain:
            state.known = False
            return
        if index == 0:
            bisect.insort(state.lists, hit_list, key=crossing_of)
        self.allocate(bank, hit_list, index, cycle)

    def splice_span(self, hit_list):
        """Cycles in which the collector may return a list to the free list."""
        retention = self.age_retention()
        strobes = self.all_strobes
        index = hit_list.xing + retention - 1
        if index >= len(strobes):
            return None
        first = strobes[index]
        late = min(index + COLLECT_SLACK, len(strobes) - 1)
        last = strobes[late] + SEAL_SLACK_CYCLES
        for trigger in self.triggers:
            if trigger.first is not None and trigger.first <= hit_list.xing <= trigger.last:
                end = trigger.end_cycle if trigger.end_cycle is not None else 1 << 40
                last = max(last, end + CATCHUP_CYCLES_PER_XING * (retention + trigger.window))
        return first, last

    def check_splices(self, bank, target_list, arm_cycle, cycle):
        state = self.banks[bank]
        if not state.known:
            self.expect.errors.append(f"a pointer injection into bank {bank}, whose cells the model does not follow")
            return
        for owner in state.lists:
            span = self.splice_span(owner)
            if owner is target_list or span is None:
                continue
            if span[0] <= cycle + WRITE_REACH and span[1] >= arm_cycle - WRITE_REACH:
                self.expect.errors.append(f"the splice of link {owner.link} crossing {owner.xing} into the free "
                                          f"list of bank {bank} may take the pointer injection armed in cycle "
                                          f"{arm_cycle - 1}")

    def free_list_errors(self, cycle):
        """Lists now past their retention can be in the free list and popped from then on."""
        for bank, state in enumerate(self.banks):
            if not state.lists:
                continue
            if state.first_collect_allocs is None and state.lists[0].xing + self.age_retention() <= self.now:
                state.first_collect_allocs = state.allocs
            if state.known and state.pointer_errors:
                self.possible_free_pops(bank, cycle)

    def close_write(self, hit_list, cycle):
        """A close of a non-empty list points its last cell at itself."""
        hit_list.close_cycle = cycle
        certain = hit_list.hits_exact
        if hit_list.link in self.cluster_links:
            certain = self.store_cluster_words(hit_list, cycle)
        if hit_list.cells():
            bank = (hit_list.xing + hit_list.link) % self.num_links
            self.bank_write(bank, POINTER, hit_list, hit_list.cells() - 1, cycle, certain=certain)

    def store_cluster_words(self, hit_list, cycle):
        """The bank writes of a clustered list's words. Its clusters leave at its close (or before, when pushed out
        of the table), so we place every write at the close. Returns whether the words are certain."""
        open_clusters, pixels_max = self.cluster_size
        hit_list.words = cluster_words(hit_list.stored, open_clusters, pixels_max) if hit_list.stored else []
        certain = hit_list.hits_exact and hit_list.dropped_exact
        for index in range(len(hit_list.words)):
            self.bank_store(hit_list, cycle, certain, index)
        return certain

    def allocate(self, bank, hit_list, index, cycle):
        """Follow the bank's cells. The free list is the collected lists of the bank in crossing order, and a
        pop reads the link of the cell it takes. The specification leaves open whether never-used cells go
        first, so the pop of free position p is certain only once the bank has handed out 2048 + p + 1 cells,
        and possible as soon as the pops since the first collection, prefetch included, can reach it."""
        state = self.banks[bank]
        if not state.known:
            return
        state.allocs += 1
        if state.pointer_errors:
            self.possible_free_pops(bank, cycle)
        position = state.allocs - 1 - BANK_CELLS
        if position >= 0 and state.pointer_errors and position not in state.pops:
            state.pops.add(position)
            self.free_pop(bank, position, cycle, certain=True)

    def possible_free_pops(self, bank, cycle):
        state = self.banks[bank]
        collected = sorted((owner for owner in state.lists if owner.xing + self.age_retention() <= self.now),
                           key=lambda owner: owner.xing)
        if not collected or state.first_collect_allocs is None:
            return
        reach = state.allocs - state.first_collect_allocs + BANK_CELLS_PREFETCH
        position = 0
        for owner in collected:
            if position >= reach:
                return
            for index, mask in (owner.errors.pointer.items() if owner.errors else ()):
                key = (id(owner), index)
                if index == owner.cells() - 1 or position + index >= reach or key in state.possible_pops:
                    continue
                outcome = POINTER_CODE.decode(POINTER_CODE.encode(0) ^ mask)[0]
                name = "POINTER_UNCORRECTABLE" if outcome == UNCORRECTABLE else "POINTER_CORRECTED"
                self.bank_counters[bank][name].maybe()
                state.possible_pops.add(key)
                if outcome == UNCORRECTABLE and state.retired_from is None:
                    state.retired_from = cycle
                    state.retired = (0, BANK_CELLS)
            position += owner.cells()

    def free_pop(self, bank, position, cycle, certain):
        state = self.banks[bank]
        offset = position
        for owner in state.lists:
            size = owner.cells()
            if offset >= size:
                offset -= size
                continue
            mask = owner.errors.pointer.get(offset, 0) if owner.errors else 0
            if offset == size - 1:
                # the tail's link was written again by the next splice
                mask = 0
            if not mask:
                return
            outcome = POINTER_CODE.decode(POINTER_CODE.encode(0) ^ mask)
            counter = self.bank_counters[bank]["POINTER_UNCORRECTABLE" if outcome[0] == UNCORRECTABLE
                                                   else "POINTER_CORRECTED"]
            key = (id(owner), offset)
            if key in state.possible_pops:
                counter.lo += 1
            else:
                counter.add()
                state.possible_pops.add(key)
            if outcome[0] == UNCORRECTABLE and certain:
                state.known = False
                if state.retired_from is None:
                    state.retired_from = cycle - WRITE_REACH
                state.retired = (1, BANK_CELLS)
                self.expect.notes.append(f"bank {bank} retires its free cells at about cycle {cycle}")
            return
        self.expect.errors.append(f"bank {bank} pops a free cell past the lists the model knows")

    def geometry_consistent(self):
        window = self.regs["WINDOW"]
        retention = self.retention
        if self.regs["OFFSET"] >= window or self.regs["LATENCY"] < window:
            return False
        if retention > self.ring_depth - 8 or self.regs["ORBIT_LEN"] <= retention:
            return False
        return sum(self.reserve) <= self.total_cells

    def write_ctrl(self, cycle, data, b_cycle):
        """Check a CTRL write at its handshake; its effect comes at the edge that raises BVALID."""
        if data & ~(CTRL_ENABLE | CTRL_COUNTER_CLEAR):
            return SLVERR
        enable = bool(data & CTRL_ENABLE)
        enabled = self.enabled or self.enable_pending
        if enable and not enabled:
            if self.draining or not self.geometry_consistent():
                return SLVERR
        effect = b_cycle if b_cycle is not None else cycle + 2
        if data & CTRL_COUNTER_CLEAR:
            self.pending.append((effect, -1, self.clear_counters, ()))
        if enable and not enabled:
            # e comes from NOW in the handshake cycle; words and commands from B + 1
            self.enable_pending = True
            self.pending.append((effect, 1.5, self.start, (self.now_in_cycle + 1,)))
        elif not enable and enabled:
            self.pending.append((effect, -1, self.stop, ()))
        self.pending.sort(key=lambda item: (item[0], item[1]))
        return OKAY

    def clear_counters(self, cycle):
        self.clear_cycles.append(cycle)
        if self.monitor is not None:
            self.monitor.clear_counters(cycle)
        if self.idle():
            self.fold_cluster_counts(None)
        else:
            self.cluster_counts_loose = True
        for counters in self.cluster_counts:
            for counter in counters.values():
                counter.clear()
        for counters in self.bank_counters:
            for counter in counters.values():
                counter.clear()
        if not self.idle():
            # counting lags the events, so a clear in traffic leaves every counter uncertain
            self.counters_loose = [True] * self.num_links
            self.expect.notes.append(f"counter clear at cycle {cycle} while enabled: link counters not checked")
        for counter in self.glb.values():
            counter.clear()
        for link in range(self.num_links):
            for counter in self.lnk[link].values():
                counter.clear()
            self.hits_sent[link] = 0
            self.uncounted[link] = 0
            self.headers_dropped[link].clear()

    def apply_pending(self, cycle, order):
        while self.pending and (self.pending[0][0], self.pending[0][1]) < (cycle, order):
            effect_cycle, _, action, arguments = self.pending.pop(0)
            action(effect_cycle, *arguments)

    def start(self, cycle, e):
        self.fold_cluster_counts(None)
        if self.cluster_register:
            wanted = sum(1 << link for link in self.cluster_links if link < self.num_links)
            if self.cluster_enable != wanted:
                self.expect.errors.append(f"CLUSTER_ENABLE is {self.cluster_enable:#x} at the enable in cycle "
                                          f"{cycle}, the model was given {wanted:#x}")
        self.enable_pending = False
        self.e = e
        self.expect.enable_xings.append(self.e)
        self.enabled = True
        self.draining = False
        self.h = self.e
        self.period_start = cycle + 1
        self.periods.append([cycle + 1, None])
        self.h_cycles.append(cycle + 1)
        self.h_values.append(self.h)
        self.lanes = [Lane(link, self.e) for link in range(self.num_links)]
        if self.monitor is not None:
            self.monitor.start()
        for lane in self.lanes:
            lane.start_police(cycle, self.regs["POLICE_BURST"])
        self.held = [[0] * self.num_links for _ in range(self.num_links)]
        self.held_floor = self.e
        self.lag_periods.append([cycle, None, None, None])
        # the data path left reset with every cell never-used and none retired
        for state in self.banks:
            state.allocs = 0
            state.known = True
            state.lists = []
            state.pops = set()
            state.possible_pops = set()
            state.first_collect_allocs = None
            state.pointer_errors = False
            state.retired = (0, 0)
            state.retired_from = None

    def stop(self, cycle):
        """ENABLE clears at the start of cycle B: words from B on are ignored, and every link counts as unlocked."""
        self.enabled = False
        self.draining = True
        self.disable_cycle = cycle
        if self.lag_periods:
            self.lag_periods[-1][3] = cycle
        if self.held_word is not None:
            self.word_stale = True
        if self.periods:
            self.periods[-1][1] = cycle
        # Hits still held in a queue when the drain ends are never stored, and the
        # specification counts them nowhere, so those near h may or may not count.
        # A queue offers a word up to three cycles after h has passed its crossing,
        # so a word of the crossing two below h can still be queued.
        floor = self.h_at(cycle - H_LAG) - 2
        for lane in self.lanes:
            lane_floor = floor
            if lane.last_block_cycle is not None and cycle - lane.last_block_cycle <= QUEUE_DRAIN_CYCLES:
                # a queue the ring guard held may still hold words of every crossing since
                lane_floor = min(floor, lane.block_from)
            held = sum(len(hit_list.stored) for xing, hit_list in lane.lists.items() if xing >= lane_floor)
            quota = sum(hit_list.quota_drops for xing, hit_list in lane.lists.items() if xing >= lane_floor)
            self.lnk[lane.link]["HITS_STORED"].lo -= held
            self.lnk[lane.link]["QUOTA_DROPS"].lo -= quota
            self.uncounted[lane.link] += held + quota
        for lane in self.lanes:
            if lane.locked:
                hit_list = lane.lists[lane.cur]
                hit_list.flags |= ERROR
                hit_list.annotate("open at disable")
                lane.open_unlocked = hit_list
                lane.locked = False
            lane.late_mode = False
        self.update_h(cycle + 1)

    # Crossing counter
    def strobe(self, cycle, bc0):
        if bc0 and (not self.loaded or not self.enabled):
            self.orbit = (self.orbit + 1) & 0xFFFFFFFF if self.loaded else 0
            self.bcid = 0
            self.loaded = True
        elif self.loaded:
            if self.bcid == self.regs["ORBIT_LEN"] - 1:
                self.bcid = 0
                self.orbit = (self.orbit + 1) & 0xFFFFFFFF
            else:
                self.bcid += 1
                if bc0:
                    self.glb["ORBIT_ERRORS"].add()
        self.now += 1
        if self.held_word is not None:
            self.word_strobes.append(cycle)
        self.strobe_cycles.append(cycle)
        self.bcid_of.append(self.bcid if self.loaded else None)
        self.update_h(cycle + 1)
        if self.enabled:
            self.follow_lag(cycle)
            self.free_list_errors(cycle)
        if self.monitor is not None:
            self.monitor.strobe(cycle)

    def latest_with_low_bits(self, low):
        """Distance back from NOW to the latest crossing with these low bcid bits, and its bcid."""
        orbit_len = self.regs["ORBIT_LEN"]
        back = (self.bcid - low) & 0xFF
        if self.bcid - back >= 0:
            return back, self.bcid - back
        if low >= orbit_len:
            return None, None
        previous = low + 256 * ((orbit_len - 1 - low) // 256)
        return self.bcid + orbit_len - previous, previous

    def successor(self, xing, base, low):
        """The first crossing after xing (whose bcid is base) with these low bcid bits, and its bcid."""
        if base is None:
            return None, None
        orbit_len = self.regs["ORBIT_LEN"]
        step = ((low - base - 1) & 0xFF) + 1
        if base + step < orbit_len:
            return xing + step, base + step
        if low >= orbit_len:
            return None, None
        return xing + (orbit_len - base) + low, low

    def now_at(self, cycle):
        """NOW during a cycle already processed."""
        return bisect.bisect_left(self.strobe_cycles, cycle, 1) - 1

    # Horizon and closes
    def h_at(self, cycle):
        # h starts at e with each enable
        cycle = max(cycle, self.period_start)
        index = bisect.bisect_right(self.h_cycles, cycle) - 1
        return self.h_values[max(index, 0)]

    def update_h(self, cycle):
        if self.idle():
            return
        floor = self.now - self.regs["LATE_MARGIN"]
        lowest = floor
        if self.enabled and self.loaded:
            lowest = min(lane.cur if lane.locked else floor for lane in self.lanes)
        ideal = max(self.e, floor, lowest)
        if ideal <= self.h:
            return
        old = self.h
        self.h = ideal
        self.h_cycles.append(cycle)
        self.h_values.append(ideal)
        for xing in range(old, ideal):
            self.h_pass[xing] = cycle
        for lane in self.lanes:
            self.close_by_horizon(lane, cycle)

    def close_by_horizon(self, lane, cycle):
        if lane.locked:
            if lane.cur >= self.h:
                previous = lane.prev_list
                floor = self.now - self.regs["LATE_MARGIN"]
                if previous is not None and previous.xing < floor and lane.last_header_cycle >= cycle - 1:
                    # the header that closed it came with the strobe that passes it
                    previous.flags_opt |= LATE
                    previous.annotate("header with the late strobe")
                return
            late_list = lane.lists[lane.cur]
            late_list.flags |= LATE
            late_list.closed = True
            lane.locked_or_closed = True
            self.take_carry(lane, late_list)
            self.close_write(late_list, cycle)
            if lane.last_hit_cycle >= cycle - 1:
                late_list.uncertain_hits("hit with the late strobe")
                late_list.min_stored = max(0, len(late_list.stored) - 1)
            lane.locked = False
            lane.late_mode = True
            lane.late_until = cycle + H_LAG
            lane.late_list = late_list
            lane.closed_upto = lane.cur + 1
            lane.drop_log = DropLog()
            lane.last_close = NO_CLOSE
        # each close while unlocked carries the drops since the link's previous close
        close = (cycle - 1, cycle + H_LAG)
        while lane.closed_upto < self.h:
            xing = lane.closed_upto
            if lane.open_unlocked is not None and lane.open_unlocked.xing == xing:
                # the crossing the link was in when it unlocked keeps its stored hits
                hit_list = lane.open_unlocked
                lane.open_unlocked = None
            else:
                hit_list = lane.get_list(xing)
            hit_list.flags |= ERROR
            hit_list.closed = True
            lane.locked_or_closed = True
            self.close_write(hit_list, cycle)
            hit_list.share = DropShare(lane.drop_log, lane.last_close, close)
            self.take_carry(lane, hit_list)
            lane.last_close = close
            lane.h_closed[xing] = cycle
            lane.closed_upto += 1

    def take_carry(self, lane, hit_list):
        """Give the count carried from a relock that closed no crossing to the link's next close."""
        if not lane.carry:
            return
        hit_list.carried += lane.carry
        options = set([0])
        for share in lane.carry:
            options = {value + more for value in options for more in share.options()}
        if lane.carry_unsure:
            # the relock may have closed a crossing h had only just passed, and then nothing is carried
            hit_list.flags_opt |= (ERROR | TRUNCATED) & ~hit_list.flags
            hit_list.dropped_exact = False
            hit_list.annotate("carried count of a relock near h")
        elif min(options) > 0:
            hit_list.flags |= ERROR | TRUNCATED
            hit_list.flags_opt &= ~(ERROR | TRUNCATED)
        elif max(options) > 0:
            # a count that may be zero may set no flag, as when only refused headers were dropped
            hit_list.flags_opt |= (ERROR | TRUNCATED) & ~hit_list.flags
            hit_list.annotate("carried count may be zero")
        lane.carry = []
        lane.carry_unsure = False

    # Lanes
    def diverge(self, lane, note):
        if lane.diverged_from is None:
            lane.diverged_from = lane.cur if lane.cur is not None else lane.closed_upto
            self.expect.notes.append(f"link {lane.link}: {note}; its later lists are checked by the prefix rule")
        self.counters_loose[lane.link] = True
        if self.monitor is not None:
            self.monitor.loosen(lane.link)

    def unlock(self, lane, cycle, reason):
        hit_list = lane.lists[lane.cur]
        hit_list.flags |= ERROR
        hit_list.annotate(reason)
        lane.open_unlocked = hit_list
        lane.prev_list = None
        lane.locked = False
        lane.drop_log = DropLog()
        lane.last_close = NO_CLOSE
        self.update_h(cycle + 1)

    def resync(self, cycle, link):
        lane = self.lanes[link]
        if not self.enabled:
            return
        lane.resync_until = cycle + 1 + WRITE_LAG
        if lane.late_mode:
            lane.late_mode = False
            if cycle + WRITE_LAG >= lane.late_until:
                self.diverge(lane, f"resync at cycle {cycle} near a late close")
        if lane.locked:
            # Words up to resync_until may land on either side of the resync, and link_word and header mark
            # those as they come, so the open list stays exact without them.
            self.unlock(lane, cycle, "resync")

    # Drops
    def police(self, lane, hit_list, cycle):
        """The policer's verdict over its four readings: store, drop or maybe."""
        rate = self.regs["POLICE_RATE"]
        cap = self.regs["POLICE_BURST"] * 256
        passed = 0
        for bucket in lane.police:
            gained = cycle - bucket["last"] - (0 if bucket["gain_first"] else 1)
            tokens = min(cap, bucket["tokens"] + rate * max(0, gained))
            if bucket["truncated"] == hit_list.xing:
                if bucket["sticky_takes"] and tokens >= 256:
                    tokens -= 256
            elif tokens >= 256:
                tokens -= 256
                passed += 1
            else:
                bucket["truncated"] = hit_list.xing
            if not bucket["gain_first"]:
                tokens = min(cap, tokens + rate)
            bucket["tokens"] = tokens
            bucket["last"] = cycle
        if not lane.police or passed == len(lane.police):
            return "store"
        return "drop" if passed == 0 else "maybe"

    def held_low(self, link, bank):
        """Hits of a link in a bank that are certainly stored and certainly not yet collected."""
        lane = self.lanes[link]
        if self.lag_state() is not None:
            return 0
        first = max(self.now + self.arrival_xings - self.retention + 1, self.e)
        first += (bank - link - first) % self.num_links
        total = 0
        for xing in range(first, self.now + 1, self.num_links):
            hit_list = lane.lists.get(xing)
            if hit_list is not None:
                total += hit_list.low_count()
        return total

    def quota(self, link, hit_list):
        banks = self.num_links
        bank = (hit_list.xing + link) % banks
        reserve = self.reserve[link] // banks
        cap = self.cap[link] // banks
        high = self.held[link][bank]
        if high < reserve:
            return "store"
        if self.held_low(link, bank) >= cap:
            return "drop"
        pool = BANK_CELLS - sum(value // banks for value in self.reserve)
        # other links' words a few crossings behind this one may reach the bank first
        in_flight = 4 * self.arrival_xings
        shared = max(0, high - reserve) + sum(
            max(0, self.held[other][bank] + in_flight - self.reserve[other] // banks)
            for other in range(banks) if other != link)
        if high < cap and shared < pool:
            return "store"
        return "maybe"

    def classify(self, lane, hit_list, cycle):
        """What happens to a hit of a locked link: (store, drop or maybe, the drop reasons it may count under)."""
        police = self.police(lane, hit_list, cycle)
        if police == "drop":
            return "drop", {"POLICE_DROPS"}
        reasons = set()
        if police == "maybe":
            reasons.add("POLICE_DROPS")
        if lane.last_block_cycle is not None and cycle - lane.last_block_cycle <= QUEUE_DRAIN_CYCLES:
            reasons.add("OVERFLOW_DROPS")
        quota = self.quota(lane.link, hit_list)
        retired_from = self.banks[(hit_list.xing + lane.link) % self.num_links].retired_from
        if quota == "store" and retired_from is not None and cycle >= retired_from:
            # a bank that retired its free cells drops hits until the collector returns some
            quota = "maybe"
        if quota == "drop" and not reasons:
            return "drop", {"QUOTA_DROPS"}
        if quota != "store":
            reasons.add("QUOTA_DROPS")
        return ("maybe", reasons) if reasons else ("store", reasons)

    def count_drop(self, counters, reasons, hit_list=None):
        if len(reasons) == 1:
            name = next(iter(reasons))
            counters[name].add()
            if name == "QUOTA_DROPS" and hit_list is not None:
                hit_list.quota_drops += 1
        else:
            for name in reasons:
                counters[name].maybe()

    def store_hit(self, lane, hit_list, cycle, hit):
        if lane.link in self.cluster_links:
            self.store_clustered(lane, hit_list, cycle, hit)
            return
        counters = self.lnk[lane.link]
        outcome, reasons = self.classify(lane, hit_list, cycle)
        if hit_list.cut is not None:
            # truncation is sticky: counted under the reason of the list's first drop
            self.count_drop(counters, hit_list.cut, hit_list)
            if hit_list.hits_exact:
                hit_list.dropped += 1
            return
        if outcome == "drop":
            if hit_list.maybe_truncating:
                # an earlier hit may have cut the list already
                hit_list.max_stored = len(hit_list.stored)
                reasons = reasons | hit_list.drop_reasons
            else:
                hit_list.dropped += 1
            hit_list.flags |= TRUNCATED
            hit_list.flags_opt &= ~TRUNCATED
            hit_list.cut = reasons
            self.count_drop(counters, reasons, hit_list)
            return
        if outcome == "maybe":
            hit_list.uncertain_hits(" or ".join(sorted(name.split("_")[0].lower() for name in reasons)))
            if not hit_list.flags & TRUNCATED:
                hit_list.flags_opt |= TRUNCATED
            if "OVERFLOW_DROPS" in reasons:
                hit_list.flags_opt |= LOST
            hit_list.maybe_truncating = True
            hit_list.drop_reasons |= reasons
        if hit_list.maybe_truncating:
            counters["HITS_STORED"].maybe()
            for name in hit_list.drop_reasons:
                counters[name].maybe()
        else:
            counters["HITS_STORED"].add()
        hit_list.stored.append(hit)
        hit_list.stored_cycles.append(cycle)
        self.bank_store(hit_list, cycle, certain=not hit_list.maybe_truncating and hit_list.hits_exact)
        if hit_list.xing >= self.held_floor:
            self.held[lane.link][(hit_list.xing + lane.link) % self.num_links] += 1

    def store_clustered(self, lane, hit_list, cycle, hit):
        """A hit of a clustered link. Only the policer acts on it before the finder. Its list's stored hits are
        those that reached the finder, and a queue or quota that may drop words after it leaves the list to the
        prefix rule."""
        counters = self.lnk[lane.link]
        police = self.police(lane, hit_list, cycle)
        if hit_list.cut is not None or police == "drop":
            if hit_list.cut is None:
                hit_list.flags |= TRUNCATED
                hit_list.flags_opt &= ~TRUNCATED
                hit_list.cut = {"POLICE_DROPS"}
            if hit_list.hits_exact:
                hit_list.dropped += 1
            counters["POLICE_DROPS"].add()
            return
        if police == "maybe" or hit_list.maybe_truncating:
            hit_list.uncertain_hits("police")
            hit_list.flags_opt |= TRUNCATED & ~hit_list.flags
            hit_list.maybe_truncating = True
            counters["POLICE_DROPS"].maybe()
        blocked = lane.last_block_cycle is not None and cycle - lane.last_block_cycle <= QUEUE_DRAIN_CYCLES
        if blocked or self.quota(lane.link, hit_list) != "store":
            hit_list.dropped_exact = False
            hit_list.flags_opt |= (TRUNCATED | (LOST if blocked else 0)) & ~hit_list.flags
            hit_list.annotate("words after the finder")
        hit_list.stored.append(hit)
        hit_list.stored_cycles.append(cycle)
        # the bank's cells take the list's words, written at its close
        if hit_list.xing >= self.held_floor:
            self.held[lane.link][(hit_list.xing + lane.link) % self.num_links] += 1

    def link_word(self, cycle, link, header, error, data):
        lane = self.lanes[link]
        counters = self.lnk[link]
        if error:
            counters["ERRORS"].add()
            if lane.late_mode:
                # late hits stop at an error word
                lane.late_mode = False
                if cycle <= lane.late_until:
                    self.diverge(lane, f"error word at cycle {cycle} near a late close")
            if lane.locked:
                self.unlock(lane, cycle, "link error")
            return
        self.check_guard(lane, cycle)
        if header:
            self.header(lane, cycle, data & 0xFF)
            lane.last_header_cycle = cycle
            return
        self.hits_sent[link] += 1
        lane.last_hit_cycle = cycle
        if lane.locked:
            hit_list = lane.lists[lane.cur]
            if self.monitor is not None and self.monitor_hit(lane, hit_list, cycle, data):
                return
            hit_list.sent.append(data)
            self.store_hit(lane, hit_list, cycle, data)
        elif lane.late_mode:
            late_list = lane.late_list
            late_list.sent.append(data)
            if cycle <= lane.late_until:
                self.monitor_maybe_locked(lane, late_list, cycle, data)
                late_list.uncertain_hits("hit at the late close")
                late_list.stored.append(data)
                late_list.stored_cycles.append(cycle)
                self.bank_store(late_list, cycle, certain=False)
                counters["HITS_STORED"].maybe()
                counters["LATE_HITS"].maybe()
            else:
                counters["LATE_HITS"].add()
        else:
            open_list = lane.open_unlocked
            if open_list is not None:
                open_list.sent.append(data)
                if cycle <= lane.resync_until:
                    self.monitor_maybe_locked(lane, open_list, cycle, data)
                    open_list.uncertain_hits("resync")
                    open_list.stored.append(data)
                    open_list.stored_cycles.append(cycle)
                    self.bank_store(open_list, cycle, certain=False)
                    counters["HITS_STORED"].maybe()
                    counters["UNLOCKED_DROPS"].maybe()
                    lane.drop_log.maybe.append(cycle)
                    return
            counters["UNLOCKED_DROPS"].add()
            lane.drop_log.hits.append(cycle)

    def monitor_hit(self, lane, hit_list, cycle, hit):
        """The mask compare and the map tap of a hit of a locked link. Returns True when the hit went no further
        as a plain hit: masked, or taken here as a hit that may be masked."""
        monitor = self.monitor
        link = lane.link
        verdict, entry = monitor.compare(link, cycle, hit)
        if verdict is None:
            monitor.tap(link, cycle, hit)
            return False
        if verdict == "masked":
            monitor.mask_hit(link, cycle, entry)
            self.hits_sent[link] -= 1
            hit_list.masked += 1
            return True

        # Its entry may not have landed yet, so the hit is masked, or tapped and stored as any other
        monitor.mask_hit(link, cycle, entry, certain=False)
        monitor.tap(link, cycle, hit, certain=False)
        self.uncounted[link] += 1
        hit_list.masked_maybe = True
        stored = len(hit_list.stored)
        sent = len(hit_list.sent)
        hit_list.sent.append(hit)
        self.store_hit(lane, hit_list, cycle, hit)
        if (len(hit_list.stored) == stored + 1 and hit_list.hits_exact and hit_list.dropped_exact
                and hit_list.cut is None and not hit_list.maybe_truncating and self.regs["POLICE_RATE"] == 256):
            hit_list.optional.append((stored, sent))
        else:
            self.expect.errors.append(f"link {link}: the hit in cycle {cycle} may be masked, and its list is not "
                                      f"followed exactly")
        return True

    def monitor_maybe_locked(self, lane, hit_list, cycle, hit):
        """A hit that may or may not have found its link locked is masked or tapped, or neither. A masked one
        sets the masked flag of its list or of none."""
        if self.monitor is None:
            return
        verdict, entry = self.monitor.compare(lane.link, cycle, hit)
        if verdict is None:
            self.monitor.tap(lane.link, cycle, hit, certain=False)
            return
        self.monitor.mask_hit(lane.link, cycle, entry, certain=False)
        hit_list.masked_maybe = True
        self.uncounted[lane.link] += 1

    def header(self, lane, cycle, low):
        counters = self.lnk[lane.link]
        if cycle <= lane.resync_until and (lane.locked or lane.open_unlocked is not None):
            self.diverge(lane, f"header at cycle {cycle} within the span of a resync")
        raced = None
        if lane.late_mode:
            lane.late_mode = False
            if cycle <= lane.late_until:
                # the header may have closed the list before h did
                late_list = lane.late_list
                late_list.annotate("header at the late close")
                normal, _ = self.successor(late_list.xing, lane.cur_bcid, low)
                relock = self.try_lock(lane, cycle, low, dry_run=True)
                if normal is not None and normal == relock:
                    raced = late_list
                else:
                    late_list.flags &= ~LATE
                    late_list.flags_opt |= LATE
                    if normal != relock:
                        self.diverge(lane, f"header at cycle {cycle} races the late close")
        if lane.locked:
            # the link keeps the bcid it locked with, even one from before BC0 loaded the counter
            target, target_bcid = self.successor(lane.cur, lane.cur_bcid, low)
            if target is None or target > self.now:
                counters["ERRORS"].add()
                self.unlock(lane, cycle, "order error")
                return
            closing = lane.lists[lane.cur]
            closing.closed = True
            lane.locked_or_closed = True
            self.take_carry(lane, closing)
            self.close_write(closing, cycle)
            lane.prev_list = closing
            for xing in range(lane.cur + 1, target):
                lane.get_list(xing).closed = True
            lane.cur = target
            lane.cur_bcid = target_bcid
            lane.closed_upto = target
            lane.get_list(target)
            self.update_h(cycle + 1)
            return
        target = self.try_lock(lane, cycle, low)
        if target is None:
            counters["UNLOCKED_DROPS"].add()
            self.headers_dropped[lane.link].add()
            lane.drop_log.headers.append(cycle)
        elif raced is not None:
            self.allow_header_first(lane, raced, target)

    def allow_header_first(self, lane, late_list, target):
        """A header within the lag of a late close may reach the link before h passes its crossing. The link is
        then still locked, and the header's successor extension takes it to the same target as the relock. The
        late list then closes without the late flag, and the crossings up to the target close empty and with no
        flag, where h and the relock gave them the error and truncated flags. No hit was dropped between the late
        close and this header, so the dropped counts are zero either way."""
        late_list.header_first = (late_list.flags & ~LATE, late_list.flags_opt & ~LATE)
        late_list.race = late_list.xing
        for xing in range(late_list.xing + 1, target):
            skipped = lane.get_list(xing)
            skipped.header_first = (0, 0)
            skipped.race = late_list.xing

    def previous_match_distance(self, candidate_bcid):
        """Crossings back from a bcid to the previous one with the same low bits."""
        remainder = self.regs["ORBIT_LEN"] % 256
        if candidate_bcid >= 256:
            return 256
        if candidate_bcid < remainder:
            return remainder
        return remainder + 256

    def now_after(self, cycle):
        """NOW in a later cycle, from the strobes the testbench drove."""
        return self.now + sum(1 for strobe in self.all_strobes[self.now:self.now + 4] if strobe < cycle)

    def try_lock(self, lane, cycle, low, dry_run=False):
        if not self.loaded or not self.enabled:
            return None
        back, candidate_bcid = self.latest_with_low_bits(low)
        if back is None:
            return None
        target = self.now - back
        previous = target - self.previous_match_distance(candidate_bcid)
        h_low = self.h_at(cycle - H_LAG)
        now_late = self.now_after(cycle + H_LAG)
        margin = self.regs["LATE_MARGIN"]

        # a crossing that h passed only just now may still be open in the block,
        # and then the relock closes it instead, as the first of its run
        recent = [xing for xing in range(h_low, lane.closed_upto) if lane.h_closed.get(xing, -1) >= cycle - H_LAG]
        closed_low = min(recent) if recent else lane.closed_upto

        def decide(h_value, now_value, closed):
            return (target >= self.e and target >= h_value and target >= closed
                    and previous < h_value and previous < now_value - margin)

        verdict = decide(self.h, self.now, lane.closed_upto)
        if any(decide(h_value, now_value, closed) != verdict
               for h_value, closed in ((self.h, lane.closed_upto), (h_low, closed_low))
               for now_value in (self.now, now_late)):
            if dry_run:
                return None
            self.diverge(lane, f"lock at cycle {cycle} races h or NOW")
        if not verdict:
            return None
        if dry_run:
            return target

        for xing in recent:
            hit_list = lane.get_list(xing)
            hit_list.flags_opt |= TRUNCATED
            hit_list.dropped_exact = False
            hit_list.annotate("closed by h as the link relocked")
        first = True
        for xing in range(lane.closed_upto, target):
            if lane.open_unlocked is not None and lane.open_unlocked.xing == xing:
                hit_list = lane.open_unlocked
            else:
                hit_list = lane.get_list(xing)
            had_drops = hit_list.dropped or hit_list.flags & TRUNCATED
            hit_list.flags |= ERROR | TRUNCATED
            hit_list.flags_opt &= ~TRUNCATED
            if first:
                # the words before the locking header are all in, so this close is exact
                hit_list.share = DropShare(lane.drop_log, lane.last_close, (cycle, cycle))
                hit_list.dropped_exact = (hit_list.hits_exact and not recent and not had_drops
                                          and "resync" not in hit_list.note)
            else:
                hit_list.dropped_exact = hit_list.hits_exact and not recent
            hit_list.closed = True
            lane.locked_or_closed = True
            if first:
                self.take_carry(lane, hit_list)
            self.close_write(hit_list, cycle)
            first = False
        if target == lane.closed_upto and lane.locked_or_closed:
            # a relock that closes no crossing carries the drops since the last close to the link's next close
            lane.carry.append(DropShare(lane.drop_log, lane.last_close, (cycle, cycle)))
            lane.carry_unsure = lane.carry_unsure or bool(recent)
        # The first lock since the enable, when it closes no crossing, clears the count instead, because those
        # drops belong to crossings before e. A relock on the crossing the link was in when it unlocked keeps
        # that list open with its stored hits and the error flag of the unlock, and it takes the carry.
        lane.open_unlocked = None
        lane.locked_or_closed = True
        lane.prev_list = None
        lane.locked = True
        lane.cur = target
        lane.cur_bcid = candidate_bcid
        lane.closed_upto = target
        lane.drop_log = DropLog()
        lane.last_close = NO_CLOSE
        lane.get_list(target)
        self.update_h(cycle + 1)
        return target

    # Ring guard and quota
    def collector_floor(self, cycle):
        """A crossing that g is certainly not below."""
        floor = self.now - self.retention - RETENTION_SLACK
        keep = []
        for trigger in self.active_triggers:
            if trigger.end_cycle is not None and trigger.end_cycle < cycle:
                # once released, g has this trigger's backlog of crossings to collect
                backlog = self.now_at(trigger.end_cycle) - self.retention - trigger.first + 1
                if trigger.end_cycle + CATCHUP_CYCLES_PER_XING * max(1, backlog) < cycle:
                    continue
            keep.append(trigger)
            floor = min(floor, trigger.first)
        self.active_triggers = keep
        return floor

    def move_guard_floor(self, cycle):
        floor = self.collector_floor(cycle)
        self.guard_floor = floor
        floor = max(floor, self.e)
        if floor < self.held_floor:
            self.held = [[0] * self.num_links for _ in range(self.num_links)]
            for lane in self.lanes:
                for xing, hit_list in lane.lists.items():
                    if xing >= floor:
                        self.held[lane.link][(xing + lane.link) % self.num_links] += len(hit_list.stored)
        else:
            for xing in range(self.held_floor, floor):
                for lane in self.lanes:
                    hit_list = lane.lists.get(xing)
                    if hit_list is not None:
                        self.held[lane.link][(xing + lane.link) % self.num_links] -= len(hit_list.stored)
        self.held_floor = floor

    def check_guard(self, lane, cycle):
        if lane.locked and lane.cur >= self.guard_floor + self.ring_depth - GUARD_SLACK:
            if lane.last_block_cycle is None or cycle - lane.last_block_cycle > QUEUE_DRAIN_CYCLES:
                lane.block_from = lane.cur
            lane.last_block_cycle = cycle
        if lane.last_block_cycle is not None and cycle - lane.last_block_cycle <= QUEUE_DRAIN_CYCLES:
            if lane.locked:
                hit_list = lane.lists[lane.cur]
                hit_list.flags_opt |= TRUNCATED | LOST
                hit_list.dropped_exact = False
                hit_list.annotate("queue may be full")

    # Triggers
    def command_beat(self, cycle, word, low_strobes):
        """One beat taken on the command stream. A region-of-interest command word is kept until its mask beat,
        which is always taken as the mask and completes the command in its own cycle."""
        if self.held_word is not None:
            first, self.held_word = self.held_word, None
            # the held count adds the strobes from the word's transfer cycle to the cycle before the mask beat's,
            # every one that moved NOW before the mask beat
            inside = sum(1 for strobe in self.word_strobes if self.word_cycle <= strobe < cycle)
            return self.command(cycle, first, low_strobes, mask=word, stall=self.word_low + inside,
                                stale=self.word_stale)
        if word >> 60 == OPCODE_ROI_ACCEPT:
            self.held_word = word
            self.word_cycle = cycle
            self.word_low = low_strobes
            self.word_strobes = []
            self.word_stale = False
            return None
        return self.command(cycle, word, low_strobes)

    def command(self, cycle, word, low_strobes, mask=None, stall=None, stale=False):
        if mask is None and word >> 60 != OPCODE_ACCEPT:
            self.glb["CMD_UNKNOWN"].add()
            return None
        self.glb["ACCEPTS"].add()
        if mask is not None:
            self.glb["ROI_ACCEPTS"].add()
        if stall is None:
            stall = low_strobes
        trigger = Trigger(len(self.triggers), cycle, word, stall, mask, self.num_links)
        self.triggers.append(trigger)
        trigger.window = self.regs["WINDOW"]
        trigger.offset = self.regs["OFFSET"]
        trigger.lanes = self.lanes
        orbit_len = self.regs["ORBIT_LEN"]
        if self.loaded and trigger.bcid < orbit_len:
            # header word 2 carries the orbit of t whenever t exists, an erroneous mask included
            trigger.orbit = (self.orbit - (1 if trigger.bcid > self.bcid else 0)) & 0xFFFFFFFF
        if trigger.mask_error or trigger.bcid >= orbit_len:
            # counted once, whatever else holds, and whether the counter is loaded or not
            trigger.expired = True
            trigger.cmd_error = True
            self.glb["CMD_ERRORS"].add()
            trigger.notes.append("erroneous mask" if trigger.mask_error else "command error")
        elif not self.loaded:
            trigger.expired = True
            trigger.notes.append("counter not loaded")
        else:
            back = (self.bcid - trigger.bcid) % orbit_len
            trigger.t = self.now - back
            trigger.first = trigger.t - trigger.offset
            trigger.last = trigger.first + trigger.window - 1
            trigger.complete_xing = trigger.last + self.regs["LATE_MARGIN"] + 1
            limit = orbit_len - self.regs["LATENCY"]
            if stall >= limit:
                trigger.expired = True
                trigger.notes.append("cmd_tready low too long")
            elif stale:
                trigger.expired = True
                trigger.notes.append("command word kept through a disable")
            elif trigger.first < self.e:
                trigger.expired = True
                trigger.notes.append("window before e")
            else:
                self.classify_collection(trigger, cycle)
            if not trigger.expired:
                self.classify_lag(trigger, cycle)
        if trigger.expired:
            self.glb["EXPIRED"].add()
        else:
            if trigger.expired_either:
                self.glb["EXPIRED"].maybe()
            self.active_triggers.append(trigger)
        return trigger

    # Lag of g behind NOW
    def collector_ceiling(self, after):
        """A crossing that g is certainly not above in cycle after."""
        if self.lag_state(after) is not None:
            ceiling = self.h
        else:
            ceiling = max(self.now - self.retention + 1, self.e)
        for trigger in self.active_triggers:
            if trigger.expired_either or trigger.first is None or trigger.cycle >= after:
                continue
            if trigger.end_cycle is None or trigger.end_cycle >= after:
                ceiling = min(ceiling, trigger.first)
        return ceiling

    def lag_bounds(self, cycle, after):
        """The least and greatest lag of NOW in this cycle over g in cycle after."""
        return self.now - self.collector_ceiling(after), self.now - self.collector_floor(cycle)

    def lag_state(self, cycle=None):
        """Whether the lag has stopped by this cycle, or by the latest strobe when None: None, "maybe" or
        "certain". A disable starts the count again."""
        for start, maybe, certain, disable in reversed(self.lag_periods):
            if cycle is not None and cycle < start:
                continue
            if disable is not None and (cycle is None or cycle >= disable):
                return None
            if certain is not None and (cycle is None or cycle >= certain):
                return "certain"
            if maybe is not None and (cycle is None or cycle >= maybe):
                return "maybe"
            return None
        return None

    def follow_lag(self, cycle):
        """A strobe raises the lag, which reads it two cycles later, and the lag stops for good at lag_limit."""
        if not self.lag_periods or self.lag_periods[-1][2] is not None:
            return
        period = self.lag_periods[-1]
        if self.now - self.collector_floor(cycle) < self.lag_limit:
            return
        if period[1] is None:
            period[1] = cycle + 2
            self.expect.notes.append(f"the lag of g behind NOW may stop in cycle {cycle + 2}")
        if self.now - self.collector_ceiling(cycle + 2) >= self.lag_limit:
            period[2] = cycle + 2

    def classify_lag(self, trigger, cycle):
        """The lag in the cycle after the transfer is NOW at the transfer less g right after it."""
        stopped = self.lag_state(cycle + 1)
        low, high = self.lag_bounds(cycle, cycle + 1)
        if stopped == "certain" or low >= self.lag_expiry:
            trigger.expired = True
            trigger.expired_either = False
            trigger.notes.append("lag stopped" if stopped == "certain" else f"lag of {low} or more")
        elif stopped is not None or high >= self.lag_expiry:
            trigger.expired_either = True
            trigger.notes.append(f"lag of {low} to {high}, at its limit")

    def classify_collection(self, trigger, cycle):
        first = trigger.first
        retention = self.retention
        for older in self.triggers[:trigger.index]:
            if (not older.expired and older.last is not None and older.last >= first + self.ring_depth
                    and (older.end_cycle is None or older.end_cycle >= cycle)):
                # an older trigger waiting for room lets the collector pass this one's window
                trigger.expired_either = True
                trigger.notes.append("an older trigger waits for room in the ring")
                return
        if first + retention > self.now:
            return
        recently = False
        for older in self.triggers[:trigger.index]:
            if older.expired or older.first is None or older.first > first:
                continue
            if older.end_cycle is None or older.end_cycle > cycle + H_LAG:
                if older.expired_either:
                    # it holds the window only if it was not expired itself
                    recently = True
                    continue
                trigger.notes.append("window held by an older trigger in flight")
                return
            # once released, g has the crossings it was held back by to collect
            backlog = max(1, self.now_at(older.end_cycle) - retention - older.first + 1)
            if older.end_cycle + CATCHUP_CYCLES_PER_XING * backlog >= cycle - H_LAG:
                recently = True
        sealed_at = self.h_pass.get(first)
        if (not recently and first + retention + COLLECT_SLACK <= self.now and sealed_at is not None
                and sealed_at + SEAL_SLACK_CYCLES <= cycle):
            trigger.expired = True
            trigger.notes.append("window collected")
            return
        trigger.expired_either = True
        trigger.notes.append("window at the collector")

    # Main loop
    def run(self, record):
        events = []
        for cycle, bc0 in record.strobes:
            events.append((cycle, 2, 0, bc0))
        for index, (cycle, link, header, error, data) in enumerate(record.words):
            events.append((cycle, 0, index, (link, header, error, data)))
        for index, (cycle, word, low) in enumerate(record.commands):
            events.append((cycle, 1, index, (word, low)))
        for index, write in enumerate(record.writes):
            events.append((write[0], 3, index, write))
        events.sort(key=lambda event: (event[0], event[1], event[2]))

        ends = {cls: list(record.fragment_ends.get(cls, [])) for cls in (PHYS, SPY)}
        class_count = {PHYS: 0, SPY: 0}
        guard_now = None
        last_strobe_cycle = None
        self.all_strobes = [cycle for cycle, _ in record.strobes]
        for cycle, kind, _, payload in events:
            self.apply_pending(cycle, kind)
            if guard_now != self.now and self.enabled:
                self.move_guard_floor(cycle)
                guard_now = self.now
            if kind == 0:
                link, header, error, data = payload
                if self.enabled and link < self.num_links:
                    self.link_word(cycle, link, header, error, data)
            elif kind == 1:
                word, low = payload
                if not self.enabled:
                    self.expect.errors.append(f"a command was taken in cycle {cycle}, while the block was "
                                              f"not enabled or in the cycle B of a CTRL write")
                    continue
                trigger = self.command_beat(cycle, word, low)
                if trigger is not None:
                    cls = trigger.trigger_class
                    trigger.port_index = class_count[cls]
                    if class_count[cls] < len(ends[cls]):
                        trigger.end_cycle = ends[cls][class_count[cls]]
                    class_count[cls] += 1
            elif kind == 2:
                self.strobe(cycle, payload)
                last_strobe_cycle = cycle
            else:
                write_cycle, addr, data, strb = payload[:4]
                b_cycle = payload[4] if len(payload) > 4 else None
                # NOW in the cycle of the write is the value before a strobe of that cycle
                self.now_in_cycle = self.now - (1 if last_strobe_cycle == write_cycle else 0)
                known = self.drain_state(write_cycle)
                response = self.write_register(write_cycle, addr, data, strb, b_cycle,
                                               len(self.expect.write_responses))
                self.expect.write_responses.append((write_cycle, addr, data, response if known else None))
        self.apply_pending(1 << 60, 0)
        self.finish()
        return self.expect

    def finish(self):
        for trigger in self.triggers:
            if trigger.complete_xing is not None and 0 < trigger.complete_xing < len(self.strobe_cycles):
                trigger.complete_strobe_cycle = self.strobe_cycles[trigger.complete_xing]
            disable = next((last for first, last in self.periods if last is not None and trigger.cycle <= last), None)
            if (disable is not None and not trigger.expired and trigger.last is not None
                    and self.h_pass.get(trigger.last, disable + 1) > disable):
                trigger.expired_either = True
                trigger.notes.append("window open at disable")
                self.glb["EXPIRED"].maybe()
            fragment = self.fragment(trigger)
            self.expect.fragments[trigger.trigger_class].append(fragment)
            self.expect.triggers.append(trigger)
        # fragments count when their last beat goes, so only those after the last clear
        cleared = self.clear_cycles[-1] if self.clear_cycles else -1
        for cls, name in ((PHYS, "FRAGMENTS_PHYS"), (SPY, "FRAGMENTS_SPY")):
            for fragment in self.expect.fragments[cls]:
                end = fragment.trigger.end_cycle
                if end is None or end > cleared + 2:
                    self.glb[name].add()
                elif end >= cleared - 2:
                    self.glb[name].maybe()
        for lane in self.lanes:
            if lane.diverged_from is not None:
                # order errors depend on lock decisions the model could not follow
                self.lnk[lane.link]["ERRORS"].hi = 1 << 40
        self.expect.global_counters = self.glb
        self.expect.link_counters = self.lnk
        self.expect.bank_counters = self.bank_counters
        # the end of a drain returns every retired cell
        self.expect.retired = [(0, 0) if self.idle() else state.retired for state in self.banks]
        self.expect.injections = self.injections
        for injection in self.injections:
            if injection.target is not None and injection.description:
                self.expect.notes.append(f"injection armed in cycle {injection.arm_cycle - 1} took the write of "
                                         f"{injection.description} in about cycle {injection.target_cycle}")
        self.expect.hits_sent = self.hits_sent
        self.expect.cluster_links = self.cluster_links
        # an epoch that ends enabled reads its counters after its last strobe
        self.fold_cluster_counts(None if not self.enabled else self.strobe_cycles[-1] or 0)
        if self.cluster_counts_loose:
            for counters in self.cluster_counts:
                for counter in counters.values():
                    counter.lo = 0
                    counter.hi = 1 << 40
        self.expect.cluster_counters = self.cluster_counts
        self.expect.headers_dropped = self.headers_dropped
        self.expect.uncounted = self.uncounted
        self.expect.counters_loose = self.counters_loose
        self.expect.h = self.h
        self.expect.e = self.e
        self.expect.periods = self.periods
        self.expect.diverged = [lane.link for lane in self.lanes if lane.diverged_from is not None]
        self.expect.loaded = self.loaded
        self.expect.held_word = self.held_word
        self.expect.now = self.now
        self.expect.bcid = self.bcid
        self.expect.orbit = self.orbit
        self.expect.regs = dict(self.regs)

    def h_bounds(self, start, end, lag=12):
        """The range HORIZON may read in a read issued in cycle start and answered in cycle end."""
        return self.h_at(start - lag), self.h_at(end + 1)

    def now_bounds(self, start, end):
        return self.now_at(start), self.now_at(end + 1)

    def used_cell_bounds(self, start, end, arrival_cycles):
        """Cells that must and that may hold hits during a read: a hit counts as surely stored once it is
        arrival_cycles old, and its crossing as surely kept while it is arrival_xings from collection."""
        now_start = self.now_at(start)
        now_end = self.now_at(end + 1)
        kept_from = now_end + self.arrival_xings - self.retention + 1
        if self.lag_state(end + 1) is not None:
            kept_from = 1 << 40
        floor = now_start - self.retention - RETENTION_SLACK
        for trigger in self.triggers:
            if trigger.first is not None and not trigger.expired and trigger.cycle <= end and (
                    trigger.end_cycle is None or trigger.end_cycle + 200 >= start):
                floor = min(floor, trigger.first)
        low = high = 0
        for lane in self.lanes:
            for xing, hit_list in lane.lists.items():
                if xing < floor:
                    continue
                # a clustered list holds fewer words than hits
                certain = 0 if lane.link in self.cluster_links else hit_list.low_count()
                for index, cycle in enumerate(hit_list.stored_cycles):
                    if cycle > end:
                        break
                    high += 1
                    if index < certain and xing >= kept_from and cycle <= start - arrival_cycles:
                        low += 1
        return low, high

    def fold_cluster_counts(self, end_cycle):
        """Add the finder counts of the current lanes' clustered lists. A list closed CLUSTER_SEND_CYCLES before
        end_cycle (the end of the period, or None once it is over) has certainly sent its clusters, and a list
        whose hits the model lost track of counts from its fewest to its most."""
        periods = [period for period in self.periods if period[1] is not None]
        stop = periods[-1][1] if periods and end_cycle is None else end_cycle
        open_clusters, pixels_max = self.cluster_size
        for lane in self.lanes:
            if lane.link not in self.cluster_links:
                continue
            counters = self.cluster_counts[lane.link]
            for hit_list in lane.lists.values():
                if id(hit_list) in self.cluster_folded or not hit_list.stored:
                    continue
                self.cluster_folded.add(id(hit_list))
                certain = (hit_list.closed and hit_list.close_cycle is not None and stop is not None
                           and hit_list.close_cycle + CLUSTER_SEND_CYCLES <= stop)
                fewest = finder_counts(hit_list.stored[:hit_list.low_count()], open_clusters, pixels_max)
                most = finder_counts(hit_list.stored, open_clusters, pixels_max)
                for name in CLUSTER_COUNTERS:
                    if certain:
                        counters[name].add(fewest[name])
                        counters[name].maybe(most[name] - fewest[name])
                    else:
                        counters[name].maybe(most[name])

    def fragment(self, trigger):
        fragment = FragmentExpectation(trigger)
        roi = trigger.mask is not None
        mask_header = [mask_word(trigger.mask, self.num_links)] if roi else []
        clustered = any(link in self.cluster_links for link in trigger.links)
        if clustered:
            fragment.cluster_mask = sum(1 << link for link in self.cluster_links if link < self.num_links)
        fragment.expired_header = [
            header_word0(trigger.bcid, trigger.window, trigger.offset, trigger.trigger_class, True,
                         trigger.cmd_error, roi),
            trigger.trigger_id,
            trigger.orbit,
            header_word3(0, self.num_links),
        ] + mask_header
        if trigger.expired:
            fragment.must_expire = True
            return fragment
        fragment.may_expire = trigger.expired_either
        total = 0
        required = allowed = 0
        for link in trigger.links:
            expectation = self.link_expectation(link, trigger)
            fragment.links.append(expectation)
            exact = expectation.exact
            if expectation.alternatives is not None:
                exact = (all(other.exact for other in expectation.alternatives)
                         and len({len(other.hits) for other in expectation.alternatives}) == 1)
            total = total + len(expectation.hits) if exact and total is not None else None
            if expectation.masked is not False:
                allowed |= 1 << link
            if expectation.masked:
                required |= 1 << link
            fragment.fillers += expectation.fillers
            if expectation.trailer:
                fragment.trailer_mask |= 1 << link
            if expectation.reads is not None:
                self.count_reads(trigger, expectation.reads, certain=not fragment.may_expire)
        if total is not None:
            total += fragment.fillers
        # the masked-links word follows the header words below, when any carried part has a masked list
        fragment.masked_links = (required, allowed)
        fragment.header = [
            header_word0(trigger.bcid, trigger.window, trigger.offset, trigger.trigger_class, False, False, roi,
                         clustered, masked=bool(required)),
            trigger.trigger_id,
            trigger.orbit,
            header_word3(total, self.num_links) if total is not None else None,
        ] + mask_header + ([fragment.cluster_mask] if clustered else [])
        return fragment

    def count_reads(self, trigger, reads, certain):
        """Add a fragment's error reads to the bank counters, as far as the last counter clear allows."""
        cleared = self.clear_cycles[-1] if self.clear_cycles else None
        end = trigger.end_cycle
        if cleared is not None and end is not None and end + 2 < cleared:
            return
        if cleared is not None and trigger.cycle <= cleared + 2:
            certain = False
        names = {(DATA, CORRECTED): "DATA_CORRECTED", (DATA, UNCORRECTABLE): "DATA_UNCORRECTABLE",
                 (POINTER, CORRECTED): "POINTER_CORRECTED", (POINTER, UNCORRECTABLE): "POINTER_UNCORRECTABLE"}
        for (bank, ram, outcome), count in reads.certain.items():
            counter = self.bank_counters[bank][names[(ram, outcome)]]
            if certain:
                counter.add(count)
            else:
                counter.maybe(count)
        for (bank, ram, outcome), count in reads.possible.items():
            self.bank_counters[bank][names[(ram, outcome)]].maybe(count)

    def window_lists(self, link, trigger):
        lane = trigger.lanes[link]
        lists = []
        for xing in range(trigger.first, trigger.last + 1):
            hit_list = lane.lists.get(xing)
            if hit_list is None or not hit_list.closed or (
                    lane.diverged_from is not None and xing >= lane.diverged_from):
                # a list we cannot follow: any prefix of what was sent, with any flags
                loose = HitList(link, xing)
                if hit_list is not None:
                    loose.sent = list(hit_list.sent)
                    loose.stored = list(hit_list.stored)
                loose.uncertain_hits("not followed by the model")
                loose.min_stored = 0
                loose.flags_opt = ALL_FLAGS
                loose.masked_maybe = True
                if hit_list is not None:
                    loose.masked = hit_list.masked
                if hit_list is None or not hit_list.closed:
                    self.expect.open_lists += 1
                hit_list = loose
            lists.append(hit_list)
        return lists

    def link_expectation(self, link, trigger):
        """A link's part. Where a header may have beaten h to a late close, or hits may or may not have been
        masked, one part for each way they can go."""
        lists = self.window_lists(link, trigger)
        variants = header_first_variants(lists)
        if len(variants) == 1:
            return self.masked_expectation(link, trigger, lists)
        alternatives = []
        for variant in variants:
            expectation = self.masked_expectation(link, trigger, variant)
            alternatives += expectation.alternatives or [expectation]
        return combined_expectation(alternatives)

    def masked_expectation(self, link, trigger, lists):
        choices = mask_alternatives(lists)
        if choices is None:
            expectation = self.part_expectation(link, trigger, lists)
            expectation.masked = masked_state(lists)
            return expectation
        if not choices:
            self.expect.errors.append(f"link {link} of {trigger.describe()}: too many hits that may be masked")
            choices = [lists]
        alternatives = []
        for alternative in choices:
            expectation = self.part_expectation(link, trigger, alternative)
            expectation.masked = masked_state(alternative)
            alternatives.append(expectation)
        if any(hit_list.errors for hit_list in lists):
            self.expect.errors.append(f"link {link} of {trigger.describe()}: a bank error in a list with hits "
                                      f"that may be masked")
        return combined_expectation(alternatives)

    def part_expectation(self, link, trigger, lists):
        if link in self.cluster_links:
            return self.clustered_link_expectation(link, trigger, lists)
        expectation = LinkExpectation(link)
        expectation.sent = [hit for hit_list in lists for hit in hit_list.sent]
        lane = trigger.lanes[link]
        if link in self.wild_links and lane.diverged_from is not None and trigger.last >= lane.diverged_from:
            expectation.exact = False
            expectation.sent = None
            expectation.max_len = FIELD_MAX
            expectation.flags_allowed = ALL_FLAGS
            expectation.note = "crossings of a wild link the model lost track of"
            return expectation

        if all(hit_list.exact for hit_list in lists):
            hits = []
            dropped = {0}
            flags = 0
            added = 0
            ended = False
            takes = []
            for hit_list, options in zip(lists, joined_dropped_options(lists)):
                flags |= hit_list.flags
                dropped = {total + more for total in dropped for more in options}
                if ended:
                    added += len(hit_list.stored)
                    takes.append(0)
                    continue
                take = hit_list.stored[:FIELD_MAX - len(hits)]
                takes.append(len(take))
                added += len(hit_list.stored) - len(take)
                hits += take
                if hit_list.flags or len(hits) >= FIELD_MAX:
                    ended = True
            data_error = False
            if any(hit_list.errors for hit_list in lists):
                hits, cut, left_out, data_error, trailer, reads = link_part(
                    [hit_list.stored for hit_list in lists], takes, [hit_list.errors for hit_list in lists],
                    [(hit_list.xing + link) % self.num_links for hit_list in lists])
                expectation.fillers = left_out
                expectation.trailer = trailer
                expectation.reads = reads
                expected = [hit for hit_list, take in zip(lists, takes) for hit in hit_list.stored[:take]]
                expectation.corrupted = {index for index, (hit, want) in enumerate(zip(hits, expected))
                                         if hit != want}
                added += left_out
            if added:
                flags |= TRUNCATED
            expectation.hits = hits
            expectation.words = [link_word(link, flags, min(LINK_DROP_MAX, total + added), len(hits), data_error)
                                 for total in sorted(dropped)]
            expectation.word = expectation.words[0]
            return expectation

        expectation.exact = False
        if any(hit_list.errors for hit_list in lists):
            self.expect.errors.append(f"link {link} of {trigger.describe()}: a bank error in a list the model does "
                                      f"not follow exactly")
        low = high = 0
        low_done = high_done = False
        required = allowed = 0
        may_end = False
        may_add = False
        notes = []
        for hit_list in lists:
            if may_end and hit_list.high_count():
                may_add = True
            required |= hit_list.flags
            allowed |= hit_list.flags | hit_list.flags_opt
            if hit_list.flags | hit_list.flags_opt:
                may_end = True
            if hit_list.note:
                notes.append(f"crossing {hit_list.xing}: {hit_list.note}")
            if not low_done:
                low += hit_list.low_count()
                low_done = bool(hit_list.flags or hit_list.flags_opt or not hit_list.hits_exact)
            if not high_done:
                high += hit_list.high_count()
                high_done = bool(hit_list.flags)
        if may_add or high >= FIELD_MAX:
            # stored counts moved to the dropped count set truncated too
            allowed |= TRUNCATED
        expectation.min_len = min(low, FIELD_MAX)
        expectation.max_len = min(high, FIELD_MAX)
        expectation.flags_req = required
        expectation.flags_allowed = allowed
        expectation.note = "; ".join(notes)
        return expectation


    def clustered_link_expectation(self, link, trigger, lists):
        """A clustered link's part: the cluster words of each list's hits, with whole lists cut at 4095 words."""
        expectation = LinkExpectation(link)
        expectation.clustered = True
        expectation.cluster_size = self.cluster_size
        expectation.sent = [hit for hit_list in lists for hit in hit_list.sent]
        open_clusters, pixels_max = self.cluster_size
        if all(hit_list.exact for hit_list in lists):
            words = []
            word_lists = []
            takes = []
            dropped = {0}
            flags = 0
            added = 0
            ended = False
            for hit_list, options in zip(lists, joined_dropped_options(lists)):
                flags |= hit_list.flags
                dropped = {total + more for total in dropped for more in options}
                list_words = cluster_words(hit_list.stored, open_clusters, pixels_max)
                word_lists.append(list_words)
                if ended or len(words) + len(list_words) > FIELD_MAX:
                    added += len(list_words)
                    takes.append(0)
                    ended = True
                    continue
                words += list_words
                takes.append(len(list_words))
                if hit_list.flags:
                    ended = True
            data_error = False
            if any(hit_list.errors for hit_list in lists):
                expected = words
                words, _, left_out, data_error, trailer, reads = cluster_link_part(
                    word_lists, takes, [hit_list.errors for hit_list in lists],
                    [(hit_list.xing + link) % self.num_links for hit_list in lists])
                expectation.fillers = left_out
                expectation.trailer = trailer
                expectation.reads = reads
                expectation.corrupted = {index for index, (word, want) in enumerate(zip(words, expected))
                                         if word != want}
                added += left_out
            if added:
                flags |= TRUNCATED
            expectation.hits = words
            expectation.words = [link_word(link, flags, min(LINK_DROP_MAX, total + added), len(words), data_error)
                                 for total in sorted(dropped)]
            expectation.word = expectation.words[0]
            return expectation

        expectation.exact = False
        if any(hit_list.errors for hit_list in lists):
            self.expect.errors.append(f"link {link} of {trigger.describe()}: a bank error in a clustered list, "
                                      f"which the model does not follow")
        expectation.cluster_lists = clustered_part(link, trigger, lists)
        expectation.max_len = min(FIELD_MAX, sum(len(cluster_words(hit_list.sent, open_clusters, pixels_max))
                                                 for hit_list in lists))
        for hit_list in lists:
            expectation.flags_req |= hit_list.flags
            expectation.flags_allowed |= hit_list.flags | hit_list.flags_opt
        # a part that ends early adds the later lists to its dropped count
        expectation.flags_allowed |= TRUNCATED
        expectation.note = "; ".join(f"crossing {hit_list.xing}: {hit_list.note}" for hit_list in lists
                                     if hit_list.note)
        return expectation


def combined_expectation(alternatives):
    """One part that accepts any of these, masked only where they all agree on it."""
    combined = copy.copy(alternatives[0])
    combined.alternatives = alternatives
    masked = {expectation.masked for expectation in alternatives}
    combined.masked = masked.pop() if len(masked) == 1 else None
    return combined


def header_first_variants(lists):
    """A window's lists once for each way the late closes in it that a header may have beaten can go. Each race is
    decided on its own, since the link stands locked on the same crossing after it either way, so one window can
    hold a late close that the header beat and a later one that it did not."""
    races = []
    for hit_list in lists:
        if hit_list.header_first is not None and hit_list.race not in races:
            races.append(hit_list.race)
    if not races:
        return [lists]
    variants = [lists]
    for index, race in enumerate(races):
        won = []
        for variant in variants:
            other = []
            for hit_list in variant:
                if hit_list.race == race and hit_list.header_first is not None:
                    hit_list = copy.copy(hit_list)
                    hit_list.flags, hit_list.flags_opt = hit_list.header_first
                    hit_list.header_first = None
                other.append(hit_list)
            won.append(other)
        pending = set(races[index + 1:])
        distinct = {}
        for variant in variants + won:
            distinct.setdefault(variant_key(variant, pending), variant)
        variants = list(distinct.values())
    return variants


def variant_key(lists, pending):
    """What a link's part can take from these lists where variants differ. Only flags differ, and the part ends
    at the first list with a certain flag. Past it only the flags summed over the lists count, and we leave out
    the lists of races still to be decided, which every variant still holds alike."""
    head = []
    end = len(lists)
    for index, hit_list in enumerate(lists):
        head.append((hit_list.flags, hit_list.flags_opt))
        if hit_list.flags:
            end = index + 1
            break
    flags = flags_opt = 0
    for hit_list in lists[end:]:
        if hit_list.header_first is None or hit_list.race not in pending:
            flags |= hit_list.flags
            flags_opt |= hit_list.flags_opt
    return tuple(head), flags, flags_opt


def finder_counts(hits, open_clusters=OPEN_CLUSTERS, pixels_max=PIXELS_MAX):
    """The cluster counters one list's hits give once its close has made every cluster leave."""
    finder = ClusterFinder(open_clusters, pixels_max)
    for hit in hits:
        finder.hit(0, hit)
    finder.close(0, 0)
    return {"CLUSTERS_SENT": finder.counts["sent"], "SPLITS_FULL": finder.counts["split_full"],
            "SPLITS_SIZE": finder.counts["split_size"]}


def clustered_part(link, trigger, lists):
    """Per list of the window: its hits, whether the model lost track of which reached the finder, and whether
    it may carry a flag. A list closed while the link was unlocked can hold hits from both sides of the unlock,
    with dropped ones between them, so it is left loose."""
    lane = trigger.lanes[link]
    part = []
    for hit_list in lists:
        original = lane.lists.get(hit_list.xing)
        lost = (original is None or not original.closed
                or (lane.diverged_from is not None and hit_list.xing >= lane.diverged_from))
        flags = hit_list.flags | hit_list.flags_opt
        part.append((list(hit_list.sent), lost or bool(flags & ERROR), bool(flags)))
    return part


def joined_dropped_options(lists):
    """Each list's dropped options, where a run of consecutive closes of one unlocked link counts as one: a word
    near a close inside the run goes to one list or the next, so only the run's ends are uncertain."""
    result = []
    index = 0
    while index < len(lists):
        first = lists[index]
        end = index + 1
        while (first.share is not None and end < len(lists) and lists[end].share is not None
               and lists[end].share.log is first.share.log
               and lists[end].share.after == lists[end - 1].share.before
               and not lists[end].dropped_alt and not lists[end].dropped and not lists[end - 1].dropped_alt
               and not lists[end].carried):
            end += 1
        if end - index == 1:
            result.append(first.dropped_options())
        else:
            joined = HitList(first.link, first.xing)
            joined.dropped = first.dropped
            joined.share = DropShare(first.share.log, first.share.after, lists[end - 1].share.before)
            joined.carried = list(first.carried)
            result.append(joined.dropped_options())
            result += [[0]] * (end - index - 1)
        index = end
    return result


def readout_cycles(trigger):
    """Cycles from the later of the accept and window-complete to the last beat."""
    if trigger.end_cycle is None:
        return None
    start = trigger.cycle
    if trigger.complete_strobe_cycle is not None:
        start = max(start, trigger.complete_strobe_cycle)
    return trigger.end_cycle - start
