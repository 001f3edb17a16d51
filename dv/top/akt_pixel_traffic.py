"""Pixel traffic for the mask and map tests: hits spread over a link's pixels, and hot and stuck pixels."""

from akt_regs import pixel_of
from akt_traffic import COLUMNS, ROWS, hit_word, pixel_hit

CHIPS = 16


def make_pixel(chip, column, row):
    return ((chip & 0xF) << 19) | ((column & 0x1FF) << 10) | (row & 0x3FF)


def pixel_word(pixel, rng):
    return (pixel << 9) | rng.getrandbits(9)


class HotPixel:
    """A pixel that fires in a fraction of the crossings from first to last, with hits hits each time. A stuck
    pixel takes every hit of its link's crossings instead."""

    def __init__(self, pixel, rate, first=1, last=1 << 30, stuck=False, hits=1):
        self.pixel = pixel
        self.rate = rate
        self.first = first
        self.last = last
        self.stuck = stuck
        self.hits = hits
        self.fired = []

    def active(self, xing):
        return self.first <= xing <= self.last


class PixelTraffic:
    """The hits of one link's crossings, for a LinkPlan's cluster hook.

    build_links asks for every crossing of the plan in order from crossing 1, so the number of calls is the
    crossing. The plan must therefore have no silent crossings. The background is random pixels spread over the
    link's 8.4 million, the testbench's own hit encoding, which keeps the window and order checks, clusters from a
    ClusterTraffic, or None.
    """

    def __init__(self, link, hot=(), background="random", first_xing=1, until=None):
        self.link = link
        self.until = until
        self.hot = list(hot)
        self.background = background
        self.xing = first_xing
        self.planted = {pixel.pixel for pixel in self.hot}
        self.drawn = set()

    def random_hit(self, rng):
        while True:
            hit = pixel_hit(rng.randrange(CHIPS), rng.randrange(COLUMNS), rng.randrange(ROWS), rng.randint(1, 15))
            if pixel_of(hit) not in self.planted:
                self.drawn.add(pixel_of(hit))
                return hit

    def crossing(self, rng, count):
        xing = self.xing
        self.xing += 1
        if self.background == "random":
            hits = [self.random_hit(rng) for _ in range(count)]
        elif hasattr(self.background, "crossing"):
            hits = self.background.crossing(rng, count)
        elif self.background == "encoded":
            hits = [hit_word(self.link, xing, sequence, rng.getrandbits(9)) for sequence in range(count)]
        else:
            hits = []
        for hot in self.hot:
            if not hot.active(xing) or (self.until is not None and xing > self.until):
                continue
            if hot.stuck:
                if not count:
                    continue
                hits = [pixel_word(hot.pixel, rng) for _ in range(count)]
                hot.fired.append(xing)
            elif rng.random() < hot.rate:
                for _ in range(hot.hits):
                    hits.insert(rng.randint(0, len(hits)), pixel_word(hot.pixel, rng))
                hot.fired.append(xing)
        return hits


def free_pixels(plans):
    """Every pixel that the links' pixel traffic planted or drew at random. Their hits carry no crossing or
    sequence of the testbench's encoding, so the window and order checks leave them out."""
    pixels = set()
    for plan in plans:
        if isinstance(plan.clusters, PixelTraffic):
            pixels |= plan.clusters.planted | plan.clusters.drawn
    return pixels


def plant(plans, link, hot=(), background="random", mean_hits=None, fixed_hits=None, until=None):
    """Give one link's plan pixel traffic, with no hot pixel after crossing until, and return it."""
    plan = plans[link]
    traffic = PixelTraffic(link, hot, background, until=until)
    plan.clusters = traffic
    if mean_hits is not None:
        plan.mean_hits = mean_hits
    if fixed_hits is not None:
        plan.fixed_hits = fixed_hits
    return traffic


def quiet_pixel(rng, used=()):
    """A pixel of any chip in the top half of the rows, where the testbench's encoded hits never land."""
    while True:
        pixel = make_pixel(rng.randrange(CHIPS), rng.randrange(COLUMNS), rng.randrange(ROWS // 2, ROWS))
        if pixel not in used:
            return pixel


def pixel_cycles(stimulus):
    """The cycles in which each (link, pixel) is presented, in order."""
    cycles = {}
    for cycle, link, header, error, data in stimulus.records():
        if not header and not error:
            cycles.setdefault((link, pixel_of(data)), []).append(cycle)
    return cycles


def nomination_now(cycles, timeline, interval, nominate):
    """NOW of the hit that nominates a pixel alone in its region, by the interval counts, or None."""
    number = None
    count = 0
    for cycle in cycles:
        now = timeline.now_at(cycle)
        if now >> interval != number:
            number = now >> interval
            count = 0
        count += 1
        if count >= nominate:
            return now
    return None


def remove_hits(stimulus, link, pixel, first_cycle, last_cycle):
    """Take one link's hits of a pixel in cycles first_cycle to last_cycle out of the stimulus. Returns how many."""
    bit = 1 << link
    mask = ~(0xFFFFFFFF << (32 * link))
    kept = []
    removed = 0
    for word in stimulus.words:
        cycle, word_link, header, error, data = word
        if (word_link == link and not header and not error and first_cycle <= cycle <= last_cycle
                and pixel_of(data) == pixel):
            stimulus.valid[cycle] &= ~bit
            stimulus.data[cycle] &= mask
            stimulus.sent_hits[link] -= 1
            removed += 1
        else:
            kept.append(word)
    stimulus.words = kept
    return removed
