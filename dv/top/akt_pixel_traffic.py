"""Pixel traffic for the mask and map tests: hits spread over a link's pixels, and hot and stuck pixels."""

from akt_traffic import COLUMNS, ROWS, hit_word, pixel_hit

CHIPS = 16


def pixel_of(hit):
    return (hit >> 9) & 0x7FFFFF


def make_pixel(chip, column, row):
    return ((chip & 0xF) << 19) | ((column & 0x1FF) << 10) | (row & 0x3FF)


def region_of(pixel):
    """Chip, column bit 8 and row bits 9:8, 128 regions a link."""
    return ((pixel >> 18) << 2) | ((pixel >> 8) & 0x3)


def pixel_word(pixel, rng):
    return (pixel << 9) | rng.getrandbits(9)


class HotPixel:
    """A pixel that fires in a fraction of the crossings from first to last. A stuck pixel takes every hit of its
    link's crossings instead."""

    def __init__(self, pixel, rate, first=1, last=1 << 30, stuck=False):
        self.pixel = pixel
        self.rate = rate
        self.first = first
        self.last = last
        self.stuck = stuck
        self.fired = []

    def active(self, xing):
        return self.first <= xing <= self.last


class PixelTraffic:
    """The hits of one link's crossings, for a LinkPlan's cluster hook.

    build_links asks for every crossing of the plan in order from crossing 1, so the number of calls is the
    crossing. The plan must therefore have no silent crossings. The background is either random pixels spread
    over the link's 8.4 million, or the testbench's own hit encoding, which keeps the window and order checks.
    """

    def __init__(self, link, hot=(), background="random", first_xing=1, until=None):
        self.link = link
        self.until = until
        self.hot = list(hot)
        self.background = background
        self.xing = first_xing
        self.planted = {pixel.pixel for pixel in self.hot}

    def random_hit(self, rng):
        while True:
            hit = pixel_hit(rng.randrange(CHIPS), rng.randrange(COLUMNS), rng.randrange(ROWS), rng.randint(1, 15))
            if pixel_of(hit) not in self.planted:
                return hit

    def crossing(self, rng, count):
        xing = self.xing
        self.xing += 1
        if self.background == "random":
            hits = [self.random_hit(rng) for _ in range(count)]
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
                hits.insert(rng.randint(0, len(hits)), pixel_word(hot.pixel, rng))
                hot.fired.append(xing)
        return hits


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


def quiet_pixel(rng, link, used=()):
    """A pixel of the top half of the rows, where the testbench's encoded hits never land."""
    while True:
        pixel = make_pixel(link & 0xF, rng.randrange(COLUMNS), rng.randrange(ROWS // 2, ROWS))
        if pixel not in used:
            return pixel
