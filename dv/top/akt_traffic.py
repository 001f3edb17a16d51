"""Link, strobe and trigger models for the top-level testbench, precomputed per test."""

import math

from akt_regs import OPCODE_ACCEPT, OPCODE_ROI_ACCEPT, PHYS, SPY, command_word

PERIOD = 10
LINK_WORDS_PER_CYCLE = 0.4


def hit_word(link, xing, sequence, tail=0):
    return ((link & 0xF) << 28) | ((xing & 0x1FF) << 19) | ((sequence & 0x3FF) << 9) | (tail & 0x1FF)


def decode_hit(hit):
    return (hit >> 28) & 0xF, (hit >> 19) & 0x1FF, (hit >> 9) & 0x3FF


def poisson(rng, mean):
    # Knuth's method, fine for the small means used here
    limit = math.exp(-mean)
    count = 0
    product = rng.random()
    while product > limit:
        count += 1
        product *= rng.random()
    return count


class Timeline:
    """The machine's crossings as the testbench drives them.

    Strobe n - 1 starts crossing n, so NOW equals n from the cycle after it.
    bcid_of_first is the machine bcid of crossing 1.
    """

    def __init__(self, orbit_len, bcid_of_first=0, first_strobe=3, period=PERIOD):
        self.orbit_len = orbit_len
        self.bcid_of_first = bcid_of_first
        self.first_strobe = first_strobe
        self.period = period

    def strobe_cycle(self, xing):
        return self.first_strobe + (xing - 1) * self.period

    def now_at(self, cycle):
        if cycle <= self.first_strobe:
            return 0
        return (cycle - self.first_strobe - 1) // self.period + 1

    def bcid(self, xing):
        return (self.bcid_of_first + xing - 1) % self.orbit_len

    def first_bc0_xing(self, after=1):
        xing = after
        while self.bcid(xing) != 0:
            xing += 1
        return xing

    @staticmethod
    def bc0_before(orbit_len, xing):
        """bcid_of_first that puts BC0 on crossing xing."""
        return (1 - xing) % orbit_len


class LinkPlan:
    """What one link sends: a header every crossing and Poisson hits."""

    def __init__(self, link, delay=0, mean_hits=2.0, fixed_hits=None, gap_probability=0.0, phase=2):
        self.link = link
        self.delay = delay
        self.mean_hits = mean_hits
        self.fixed_hits = fixed_hits
        self.gap_probability = gap_probability
        self.phase = phase
        self.silent = []
        self.hit_counts = {}
        self.extra = []
        self.errors = {}
        self.headers_skipped = set()
        self.header_bits = {}
        # With a ClusterTraffic here, the counts are clusters and the hits are their pixels
        self.clusters = None
        # With a bound here, a crossing's hits that would put the next header more than max_lag crossings
        # behind NOW are not sent, so the link never falls behind h
        self.max_lag = None

    def silence(self, first_xing, last_xing):
        self.silent.append((first_xing, last_xing))

    def is_silent(self, xing):
        return any(first <= xing <= last for first, last in self.silent)


class Stimulus:
    """Per-cycle values for every input the testbench drives, and the words as the model reads them."""

    def __init__(self, cycles, num_links):
        self.cycles = cycles
        self.num_links = num_links
        self.strobe = bytearray(cycles)
        self.bc0 = bytearray(cycles)
        self.valid = [0] * cycles
        self.header = [0] * cycles
        self.error = [0] * cycles
        self.data = [0] * cycles
        self.words = []
        self.sent_hits = [0] * num_links
        self.held_back = [0] * num_links
        self.last_word_cycle = 0

    def add_word(self, cycle, link, header, error, data):
        if cycle >= self.cycles:
            return False
        bit = 1 << link
        if self.valid[cycle] & bit:
            raise ValueError(f"link {link} has two words in cycle {cycle}")
        self.valid[cycle] |= bit
        if header:
            self.header[cycle] |= bit
        if error:
            self.error[cycle] |= bit
        self.data[cycle] |= (data & 0xFFFFFFFF) << (32 * link)
        self.words.append((cycle, link, int(header), int(error), data & 0xFFFFFFFF))
        self.last_word_cycle = max(self.last_word_cycle, cycle)
        return True

    def records(self):
        return sorted(self.words, key=lambda word: (word[0], word[1]))

    def clear_link(self, link):
        """Remove every word of one link."""
        bit = 1 << link
        mask = ~(0xFFFFFFFF << (32 * link))
        kept = []
        for word in self.words:
            if word[1] != link:
                kept.append(word)
                continue
            cycle = word[0]
            self.valid[cycle] &= ~bit
            self.header[cycle] &= ~bit
            self.error[cycle] &= ~bit
            self.data[cycle] &= mask
        self.words = kept
        self.sent_hits[link] = 0


def build_strobes(stimulus, timeline, bc0_mode="orbit", extra_bc0=(), strobe_from=0):
    xing = 1
    while True:
        cycle = timeline.strobe_cycle(xing)
        if cycle >= stimulus.cycles:
            break
        if cycle >= strobe_from:
            stimulus.strobe[cycle] = 1
            if bc0_mode == "orbit" and timeline.bcid(xing) == 0:
                stimulus.bc0[cycle] = 1
        xing += 1
    for xing in extra_bc0:
        cycle = timeline.strobe_cycle(xing)
        if cycle < stimulus.cycles:
            stimulus.bc0[cycle] = 1


def build_links(stimulus, timeline, plans, rng, first_xing, last_xing, hits_until_xing=None):
    """Serialize each link's crossings at no more than 0.4 words per cycle."""
    for plan in plans:
        free = 0
        toggle = 0
        for xing in range(first_xing, last_xing + 1):
            if plan.is_silent(xing):
                continue
            ready = timeline.strobe_cycle(xing + plan.delay) + 1 + plan.phase
            if ready >= stimulus.cycles:
                break
            if plan.fixed_hits is not None:
                count = plan.fixed_hits
            else:
                count = min(poisson(rng, plan.mean_hits), 12)
            count = plan.hit_counts.get(xing, count)
            if hits_until_xing is not None and xing > hits_until_xing:
                count = 0
            words = []
            if xing not in plan.headers_skipped:
                junk = rng.getrandbits(24) << 8
                low_bits = plan.header_bits.get(xing, timeline.bcid(xing) & 0xFF)
                words.append((1, 0, junk | low_bits))
            if plan.clusters is not None:
                words += [(0, 0, hit) for hit in plan.clusters.crossing(rng, count)]
            else:
                for sequence in range(count):
                    words.append((0, 0, hit_word(plan.link, xing, sequence, rng.getrandbits(9))))
            for position in plan.errors.get(xing, ()):
                words.insert(position, (rng.getrandbits(1), 1, rng.getrandbits(32)))
            cycle = max(free, ready)
            deadline = None
            if plan.max_lag is not None:
                # the next header must come by the strobe that takes NOW past xing + 1 + max_lag
                deadline = timeline.strobe_cycle(xing + 2 + plan.max_lag)
            for header, error, data in words:
                if cycle >= stimulus.cycles:
                    break
                if deadline is not None and not header and not error and cycle + 4 > deadline:
                    stimulus.held_back[plan.link] += 1
                    continue
                stimulus.add_word(cycle, plan.link, header, error, data)
                if not header and not error:
                    stimulus.sent_hits[plan.link] += 1
                # two and three cycles apart in turn, 0.4 words per cycle at most
                cycle += 2 + toggle
                toggle ^= 1
                if plan.gap_probability and rng.random() < plan.gap_probability:
                    cycle += 1
            free = cycle
        for cycle, header, error, data in plan.extra:
            stimulus.add_word(cycle, plan.link, header, error, data)


class TriggerPlan:
    """Accepts to present on the command stream, in order, each not before its cycle."""

    def __init__(self):
        self.items = []

    def add(self, cycle, word):
        self.items.append((cycle, word))

    def accept(self, cycle, trigger_id, bcid, trigger_class=PHYS):
        self.add(cycle, command_word(trigger_id, bcid, trigger_class, OPCODE_ACCEPT))

    def roi_accept(self, cycle, trigger_id, bcid, mask, trigger_class=PHYS):
        """Command word and mask beat, presented back to back."""
        self.add(cycle, command_word(trigger_id, bcid, trigger_class, OPCODE_ROI_ACCEPT))
        self.add(cycle, mask & ((1 << 64) - 1))

    def sort(self):
        self.items.sort(key=lambda item: item[0])


def add_babbler(stimulus, timeline, link, rng, first_cycle, last_cycle, bad_probability=0.15):
    """A link at full rate that jumps to random recent crossings and sends random far-off headers.

    Each crossing starts with a header for one of the five latest crossings, always after the one
    before it, and some of the later words are headers from 40 to 250 crossings back, which
    unlock the link. The fresh headers stay clear of h and NOW, so that every lock is decided
    away from the bounds.
    """
    cycle = first_cycle
    toggle = 0
    last_target = None
    last_now = None
    sequence = 0
    while cycle < min(last_cycle, stimulus.cycles):
        now = timeline.now_at(cycle)
        if now != last_now:
            low = now - rng.randint(0, 4)
            target = max(low, last_target + 1) if last_target is not None else low
            if target > now:
                target = now
            if last_target is None or target > last_target:
                stimulus.add_word(cycle, link, 1, 0, (rng.getrandbits(24) << 8) | (timeline.bcid(target) & 0xFF))
                last_target = target
                last_now = now
                cycle += 2 + toggle
                toggle ^= 1
                continue
        if rng.random() < bad_probability:
            back = rng.randint(40, 250)
            stimulus.add_word(cycle, link, 1, 0, (rng.getrandbits(24) << 8) | (timeline.bcid(now - back) & 0xFF))
        else:
            stimulus.add_word(cycle, link, 0, 0, hit_word(link, last_target or 0, sequence, rng.getrandbits(9)))
            stimulus.sent_hits[link] += 1
            sequence = (sequence + 1) & 0x3FF
        cycle += 2 + toggle
        toggle ^= 1


def add_wild_babbler(stimulus, timeline, link, rng, first_cycle, last_cycle, header_probability=0.25):
    """A link at full rate whose headers carry random low bits, in no order at all."""
    cycle = first_cycle
    toggle = 0
    sequence = 0
    while cycle < min(last_cycle, stimulus.cycles):
        if rng.random() < header_probability:
            stimulus.add_word(cycle, link, 1, 0, rng.getrandbits(32))
        else:
            stimulus.add_word(cycle, link, 0, 0, hit_word(link, timeline.now_at(cycle), sequence, rng.getrandbits(9)))
            stimulus.sent_hits[link] += 1
            sequence = (sequence + 1) & 0x3FF
        cycle += 2 + toggle
        toggle ^= 1


def poisson_triggers(plan, timeline, rng, first_cycle, last_cycle, mean_spacing, latency, spy_fraction=0.25,
                     id_base=0x1000, spread=0, roi_fraction=0.0, num_links=16):
    """Triggers with exponential spacing, each for the crossing LATENCY before the one it is sent in.

    Each accept is a region-of-interest accept with probability roi_fraction, its mask drawn uniformly from
    the non-empty sets of the num_links links.
    """
    cycle = first_cycle
    trigger_id = id_base
    while True:
        cycle += max(1, int(rng.expovariate(1.0 / mean_spacing)))
        if cycle >= last_cycle:
            break
        target = timeline.now_at(cycle) - latency - (rng.randint(0, spread) if spread else 0)
        trigger_class = SPY if rng.random() < spy_fraction else PHYS
        # no draw without masks, so the runs written before them keep their stimulus
        if roi_fraction and rng.random() < roi_fraction:
            mask = rng.randrange(1, 1 << num_links)
            plan.roi_accept(cycle, trigger_id, timeline.bcid(target), mask, trigger_class)
        else:
            plan.accept(cycle, trigger_id, timeline.bcid(target), trigger_class)
        trigger_id += 1
    return trigger_id


def backpressure(cycles, rng, ready_probability, stalls=()):
    """Pause pattern for a stream sink: 1 where tready is low."""
    if ready_probability >= 1.0:
        pattern = bytearray(cycles)
    else:
        pattern = bytearray(0 if rng.random() < ready_probability else 1 for _ in range(cycles))
    for first, last in stalls:
        for cycle in range(max(0, first), min(cycles, last)):
            pattern[cycle] = 1
    return pattern


def plans_for(num_links, rng, max_delay=8, mean_hits=2.0, gap_probability=0.05):
    """Links at 75 % load (3 words per crossing) with delays spread up to max_delay crossings."""
    delays = [rng.randint(0, max_delay) for _ in range(num_links)]
    if num_links > 1:
        delays[rng.randrange(num_links)] = max_delay
        delays[rng.randrange(num_links)] = 0
    return [LinkPlan(link, delay=delays[link], mean_hits=mean_hits, gap_probability=gap_probability,
                     phase=rng.randint(1, 3)) for link in range(num_links)]



# Cluster sizes of 1 to 6 pixels, mean 2.58
CLUSTER_SIZE_WEIGHTS = (30, 25, 20, 12, 8, 5)
MEAN_CLUSTER_PIXELS = sum((size + 1) * weight for size, weight in enumerate(CLUSTER_SIZE_WEIGHTS)) / sum(
    CLUSTER_SIZE_WEIGHTS)
NEIGHBOURS = ((1, 0), (-1, 0), (0, 1), (0, -1), (1, 1), (1, -1), (-1, 1), (-1, -1))
COLUMNS = 512
ROWS = 1024


def pixel_hit(chip, column, row, tot, flags=0):
    return ((chip & 0xF) << 28) | ((column & 0x1FF) << 19) | ((row & 0x3FF) << 9) | ((tot & 0xF) << 5) | (flags & 0x1F)


def cluster_pixels(rng, size):
    """Distinct touching pixels, each a neighbour of one before it, so that the finder joins them in this order."""
    pixels = [(rng.randrange(COLUMNS), rng.randrange(ROWS))]
    while len(pixels) < size:
        column, row = rng.choice(pixels)
        step = rng.choice(NEIGHBOURS)
        pixel = (min(COLUMNS - 1, max(0, column + step[0])), min(ROWS - 1, max(0, row + step[1])))
        if pixel not in pixels:
            pixels.append(pixel)
    return pixels


class ClusterTraffic:
    """Clusters of 1 to 6 touching pixels on one chip each. The hits of a crossing's clusters come one cluster
    after the other, or with probability interleave mixed, each cluster's own order kept."""

    def __init__(self, interleave=0.25, flag_probability=0.1, max_clusters=6):
        self.interleave = interleave
        self.flag_probability = flag_probability
        self.max_clusters = max_clusters

    def cluster(self, rng, size=None):
        if size is None:
            size = rng.choices(range(1, len(CLUSTER_SIZE_WEIGHTS) + 1), CLUSTER_SIZE_WEIGHTS)[0]
        chip = rng.randrange(16)
        hits = []
        for column, row in cluster_pixels(rng, size):
            flags = rng.getrandbits(5) if rng.random() < self.flag_probability else 0
            hits.append(pixel_hit(chip, column, row, rng.randint(1, 15), flags))
        return hits

    def crossing(self, rng, count):
        clusters = [self.cluster(rng) for _ in range(min(count, self.max_clusters))]
        if len(clusters) < 2 or rng.random() >= self.interleave:
            return [hit for cluster in clusters for hit in cluster]
        hits = []
        while clusters:
            cluster = rng.choice(clusters)
            hits.append(cluster.pop(0))
            if not cluster:
                clusters.remove(cluster)
        return hits


def cluster_plans(plans, links, mean_hits=2.0, traffic=None):
    """Give the links cluster traffic with mean_hits pixels a crossing."""
    traffic = traffic or ClusterTraffic()
    for plan in plans:
        if plan.link in links:
            plan.clusters = traffic
            plan.mean_hits = mean_hits / MEAN_CLUSTER_PIXELS
            plan.fixed_hits = None
    return traffic
