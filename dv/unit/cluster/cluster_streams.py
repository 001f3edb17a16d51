"""Lane streams of one link as the link ingress hands them to the finder."""
from akt_cluster import LANE_CLOSE, LANE_HIT
from cluster_bench import FLAG_ERROR, FLAG_LATE, FLAG_LOST, FLAG_TRUNCATED, XING_MASK, close_info

CLUSTER_SIZES = (1, 2, 3, 4, 5, 6)
# mean of about 2.5 pixels
CLUSTER_WEIGHTS = (35, 25, 15, 10, 8, 7)
NEIGHBOURS = [(dc, dr) for dc in (-1, 0, 1) for dr in (-1, 0, 1) if dc or dr]


def hit(chip, column, row, tot=0, flags=0):
    return (chip << 28) | (column << 19) | (row << 9) | (tot << 5) | flags


class Lane:
    """Entries of one link in the order the finder takes them. Hits belong to the open crossing, and a close
    ends a run of crossings from the open one."""

    def __init__(self, xing=0x1000):
        self.xing = xing & XING_MASK
        self.items = []

    def hits(self, words, gap=0):
        for word in words:
            self.items.append((LANE_HIT, self.xing, word))
            self.items += [None] * gap
        return self

    def close(self, run=1, dropped=0, flags=0, run_flagged=0):
        last = (self.xing + run - 1) & XING_MASK
        self.items.append((LANE_CLOSE, last, close_info(dropped, flags, run_flagged)))
        self.xing = (last + 1) & XING_MASK
        return self

    def idle(self, cycles):
        self.items += [None] * cycles
        return self

    def reset(self, cycles=2, xing=None):
        self.items.append(("reset", cycles))
        if xing is not None:
            self.xing = xing & XING_MASK
        return self


def random_cluster(rng, chip=None, column=None, row=None):
    """The hits of one cluster of 1 to 6 touching pixels, in a random order."""
    size = rng.choices(CLUSTER_SIZES, CLUSTER_WEIGHTS)[0]
    chip = rng.randrange(16) if chip is None else chip
    column = rng.randrange(512) if column is None else column
    row = rng.randrange(1024) if row is None else row
    pixels = [(column, row)]
    while len(pixels) < size:
        base_column, base_row = rng.choice(pixels)
        step_column, step_row = rng.choice(NEIGHBOURS)
        pixel = (base_column + step_column, base_row + step_row)
        if 0 <= pixel[0] < 512 and 0 <= pixel[1] < 1024 and pixel not in pixels:
            pixels.append(pixel)
    rng.shuffle(pixels)
    return [hit(chip, pixel_column, pixel_row, rng.randrange(16), random_flags(rng))
            for pixel_column, pixel_row in pixels]


def random_flags(rng):
    return rng.randrange(32) if rng.random() < 0.15 else 0


def random_crossing(rng, clusters):
    """Hits of a crossing with this many clusters. Some crossings crowd their clusters into a small patch of
    one chip, so that clusters touch, bridge and fill the table, and some sit on the chip edges."""
    crowd = rng.random() < 0.3
    chip = rng.randrange(16)
    corner = (rng.choice((0, 500)), rng.choice((0, 1012)))
    groups = []
    for _ in range(clusters):
        if crowd:
            groups.append(random_cluster(rng, chip, corner[0] + rng.randrange(12), corner[1] + rng.randrange(12)))
        elif rng.random() < 0.1:
            groups.append(random_cluster(rng, chip, rng.choice((0, 511)), rng.choice((0, 1023))))
        else:
            groups.append(random_cluster(rng))
    if rng.random() < 0.3:
        hits = [word for group in groups for word in group]
        rng.shuffle(hits)
        return hits
    return [word for group in groups for word in group]


def random_close(rng, lane, run_max=4):
    """A close of the open crossing, sometimes of a run, sometimes flagged as a relock or a late close gives
    it."""
    run = 1 if rng.random() < 0.85 else rng.randint(2, run_max)
    if rng.random() < 0.8:
        lane.close(run)
        return
    flags = rng.choice((FLAG_TRUNCATED, FLAG_LATE, FLAG_ERROR, FLAG_ERROR | FLAG_TRUNCATED, FLAG_LOST))
    lane.close(run, rng.randrange(4096), flags, rng.randint(0, 1))


def full_rate(rng, lane, crossings, clusters_max=6, gap_prob=0.0):
    """Crossings back to back at one entry a cycle: hits, then the close in the next cycle, then the next
    crossing's first hit."""
    for _ in range(crossings):
        for word in random_crossing(rng, rng.randint(0, clusters_max)):
            lane.hits([word])
            if rng.random() < gap_prob:
                lane.idle(rng.randint(1, 3))
        random_close(rng, lane)
    return lane


def babble(rng, lane, cycles):
    """An entry every cycle from a link that sends crossings at random: hits near the last one or anywhere,
    and closes of random runs with random counts and flags."""
    last = None
    for _ in range(cycles):
        if rng.random() < 0.25:
            run = rng.randint(1, 70) if rng.random() < 0.3 else 1
            lane.close(run, rng.randrange(4096), rng.randrange(16), rng.randint(0, 1))
            last = None
            continue
        if last is not None and rng.random() < 0.6:
            chip, column, row = last
            column = min(511, max(0, column + rng.randint(-2, 2)))
            row = min(1023, max(0, row + rng.randint(-2, 2)))
        else:
            chip, column, row = rng.randrange(16), rng.randrange(512), rng.randrange(1024)
        last = (chip, column, row)
        lane.hits([hit(chip, column, row, rng.randrange(16), random_flags(rng))])
    return lane
