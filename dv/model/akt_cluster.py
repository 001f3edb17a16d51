"""Reference model of the cluster finder of one clustered link."""

from dataclasses import dataclass, field

OPEN_CLUSTERS = 4
PIXELS_MAX = 63
TOT_MAX = 255
CLUSTER_CODE = 0x1FF
LONE_TOT = 14
DROP_MAX = 4095

LANE_HIT = 0
LANE_CLOSE = 1
XING_LOW_MASK = 0xFFFF

# Why a cluster left the table, which sets how long its words may take
LEAVE_CLOSE = "close"
LEAVE_PUSH = "push"
LEAVE_FULL = "full"


def split_hit(word):
    """(chip, column, row, tot, flags) of a hit word."""
    return (word >> 28) & 0xF, (word >> 19) & 0x1FF, (word >> 9) & 0x3FF, (word >> 5) & 0xF, word & 0x1F


def hit_word(chip, column, row, tot, flags):
    return (chip << 28) | (column << 19) | (row << 9) | (tot << 5) | flags


def origin_word(chip, column, row):
    return (chip << 28) | (column << 19) | (row << 9) | CLUSTER_CODE


def size_word(flags, split, tot, pixels, width, height):
    return (flags << 27) | (split << 26) | (tot << 18) | (pixels << 12) | (width << 6) | height


def split_size(word):
    return {"flags": (word >> 27) & 0x1F, "split": (word >> 26) & 1, "tot": (word >> 18) & 0xFF,
            "pixels": (word >> 12) & 0x3F, "width": (word >> 6) & 0x3F, "height": word & 0x3F}


def is_origin(word):
    return word & CLUSTER_CODE == CLUSTER_CODE


@dataclass
class Cluster:
    chip: int
    column_low: int
    column_high: int
    row_low: int
    row_high: int
    tot: int
    flags: int
    xing: int
    pixels: int = 1
    split: bool = False
    full: bool = False
    hits: list = field(default_factory=list)

    @classmethod
    def open(cls, word, xing):
        chip, column, row, tot, flags = split_hit(word)
        return cls(chip, column, column, row, row, tot, flags, xing, hits=[word])

    def touches(self, chip, column, row):
        return (chip == self.chip and self.column_low - 1 <= column <= self.column_high + 1
                and self.row_low - 1 <= row <= self.row_high + 1)

    def join(self, word):
        _, column, row, tot, flags = split_hit(word)
        self.column_low = min(self.column_low, column)
        self.column_high = max(self.column_high, column)
        self.row_low = min(self.row_low, row)
        self.row_high = max(self.row_high, row)
        self.tot = min(TOT_MAX, self.tot + tot)
        self.flags |= flags
        self.pixels += 1
        self.hits.append(word)

    def words(self):
        if self.pixels == 1:
            word = hit_word(self.chip, self.column_low, self.row_low, self.tot, self.flags)
            if is_origin(word):
                word = hit_word(self.chip, self.column_low, self.row_low, LONE_TOT, self.flags)
            return [word]
        return [origin_word(self.chip, self.column_low, self.row_low),
                size_word(self.flags, int(self.split), self.tot, self.pixels,
                          self.column_high - self.column_low, self.row_high - self.row_low)]


@dataclass
class Word:
    """One entry that leaves the finder. stamp is the stamp of the entry that released it."""
    kind: int
    xing: int
    data: int
    stamp: object
    reason: str
    first: bool = False
    cluster: Cluster = None


class ClusterFinder:
    """Takes one link's lane entries in order and gives the entries the finder sends, in the order it sends them.

    Every entry may carry a stamp (the testbench uses its cycle), which the words it releases and the split
    events it causes keep.
    """

    def __init__(self, open_clusters=OPEN_CLUSTERS, pixels_max=PIXELS_MAX):
        if not 2 <= pixels_max <= 63:
            raise ValueError(f"PIXELS_MAX {pixels_max} outside 2 to 63")
        self.open_clusters = open_clusters
        self.pixels_max = pixels_max
        self.held = []
        self.out = []
        self.events = []
        self.counts = {"sent": 0, "split_full": 0, "split_size": 0}
        self.hits_in = {}
        self.xing = None

    def reset(self):
        """Drop the held clusters. Words already given stay in out; the caller decides which were sent."""
        self.held = []
        self.xing = None

    def take(self, kind, xing, data, stamp=None):
        start = len(self.out)
        if kind == LANE_HIT:
            self.hit(xing, data, stamp)
        else:
            self.close(xing, data, stamp)
        return self.out[start:]

    def run(self, entries):
        """Words of a whole stream of (kind, xing, data) entries, stamped with their index."""
        for index, (kind, xing, data) in enumerate(entries):
            self.take(kind, xing, data, index)
        return self.out

    def hit(self, xing, word, stamp=None):
        if self.xing is not None and xing != self.xing:
            raise ValueError(f"hit of crossing {xing:#x} while clusters of {self.xing:#x} are held")
        self.xing = xing
        self.hits_in[xing] = self.hits_in.get(xing, 0) + 1
        chip, column, row, _, _ = split_hit(word)
        target = next((cluster for cluster in self.held
                       if not cluster.full and cluster.touches(chip, column, row)), None)
        if target is not None:
            target.join(word)
            if target.pixels == self.pixels_max:
                target.full = True
                target.split = True
                self.event("split_size", stamp)
            reason = LEAVE_FULL
        else:
            if len(self.held) == self.open_clusters:
                oldest = self.held[0]
                if not oldest.full:
                    oldest.split = True
                    self.event("split_full", stamp)
                self.leave(stamp, LEAVE_PUSH)
            self.held.append(Cluster.open(word, xing))
            reason = LEAVE_PUSH
        while self.held and self.held[0].full:
            self.leave(stamp, reason)

    def close(self, xing, data, stamp=None):
        while self.held:
            self.leave(stamp, LEAVE_CLOSE)
        self.xing = None
        self.out.append(Word(LANE_CLOSE, xing, data, stamp, LEAVE_CLOSE))

    def leave(self, stamp, reason):
        cluster = self.held.pop(0)
        self.counts["sent"] += 1
        for index, word in enumerate(cluster.words()):
            self.out.append(Word(LANE_HIT, cluster.xing & XING_LOW_MASK, word, stamp, reason, index == 0, cluster))

    def event(self, name, stamp):
        self.counts[name] += 1
        self.events.append((stamp, name))


def cluster_words(hits, open_clusters=OPEN_CLUSTERS, pixels_max=PIXELS_MAX, xing=0):
    """The words the finder sends for the hits of one crossing, up to its close."""
    finder = ClusterFinder(open_clusters, pixels_max)
    for word in hits:
        finder.hit(xing, word)
    finder.close(xing, 0)
    return [word.data for word in finder.out[:-1]]


def parse_clusters(words):
    """Split a clustered link's words into clusters by the reader's rule: (words, pixels) each, or None when an
    origin word is the last word."""
    clusters = []
    index = 0
    while index < len(words):
        if is_origin(words[index]):
            if index + 1 == len(words):
                return None
            clusters.append((tuple(words[index:index + 2]), split_size(words[index + 1])["pixels"]))
            index += 2
        else:
            clusters.append(((words[index],), 1))
            index += 1
    return clusters


def whole_cluster_prefixes(hits, open_clusters=OPEN_CLUSTERS, pixels_max=PIXELS_MAX):
    """Every way a truncated list can end up: (stored words, dropped count) for k hits reaching the finder out of
    the n sent and the first s words of their clusters stored, s ending between two clusters."""
    options = set()
    total = len(hits)
    for taken in range(total + 1):
        words = cluster_words(hits[:taken], open_clusters, pixels_max)
        ends = [0]
        for words_of_cluster, _ in parse_clusters(words):
            ends.append(ends[-1] + len(words_of_cluster))
        for stored in ends:
            options.add((tuple(words[:stored]), min(DROP_MAX, (total - taken) + (len(words) - stored))))
    return options


def accepts_list(hits, stored, dropped, open_clusters=OPEN_CLUSTERS, pixels_max=PIXELS_MAX):
    """Whether a truncated clustered list with no late, error or lost flag may hold these words and count."""
    return (tuple(stored), dropped) in whole_cluster_prefixes(hits, open_clusters, pixels_max)


def part_problems(lists, words, dropped=None, open_clusters=OPEN_CLUSTERS, pixels_max=PIXELS_MAX,
                  drop_max=DROP_MAX):
    """Check a clustered link's part of a fragment against its lists, which the model does not follow word by
    word.

    lists holds, per crossing of the window in order, (hits, loose, flagged): the hits the link sent for it,
    whether the model lost track of which of them reached the finder, and whether the list may carry a flag. A
    followed list gives a whole-cluster prefix of the clusters of its first k hits. A list that lost words or
    hits, or carries a flag, ends the part, and the words of later lists count as dropped. A loose list gives
    any run of whole clusters and any count, so a part with one is checked for its framing only. dropped is the
    link word's count, saturating at drop_max, or None to leave it unchecked. Parts are taken to stay below
    4095 words. Returns a list of problems, empty when the part fits.
    """
    states = {(0, 0, False)}
    counted = True
    for hits, loose, flagged in lists:
        following = set()
        if loose:
            counted = False
            for position, total, ended in states:
                following.add((position, total, True))
                if ended:
                    continue
                following.add((position, total, False))
                for end in cluster_ends(words, position):
                    following.update({(end, total, False), (end, total, True)})
            states = following
            continue
        options = whole_cluster_prefixes(hits, open_clusters, pixels_max)
        whole = tuple(cluster_words(hits, open_clusters, pixels_max))
        for position, total, ended in states:
            for stored, count in options:
                if ended:
                    following.add((position, total + count + len(stored), True))
                    continue
                if tuple(words[position:position + len(stored)]) != stored:
                    continue
                must_end = stored != whole or count > 0
                if must_end or flagged:
                    following.add((position + len(stored), total + count, True))
                if not must_end:
                    following.add((position + len(stored), total + count, False))
        states = following
    ends = [total for position, total, _ in states if position == len(words)]
    if not ends:
        return [f"{len(words)} words are no whole-cluster prefix of the clusters of the window's lists"]
    if dropped is not None and counted and all(min(drop_max, total) != dropped for total in ends):
        options = sorted({min(drop_max, total) for total in ends})
        return [f"dropped count {dropped}, expected one of {options[:8]}"]
    return []


def cluster_ends(words, position):
    """Positions after each whole cluster from position on."""
    ends = []
    while position < len(words):
        position += 2 if is_origin(words[position]) else 1
        if position > len(words):
            break
        ends.append(position)
    return ends
