"""Reference model of the fragment format, written from the unit contracts."""

MAX_HITS = 4095
MAX_LINK_DROPPED = 2047
MAGIC = 0xA

TRUNCATED = 0x1
LATE = 0x2
ERROR = 0x4
LOST = 0x8

XING_MASK = (1 << 32) - 1
MAX_LINKS = 16
ALL_LINKS = (1 << MAX_LINKS) - 1
ROI_BIT = 23

# Bank errors: check outcomes, the words of the part a link word waits for,
# and the words a fragment with errors adds
CLEAN = 0
CORRECTED = 1
UNCORRECTABLE = 2
EARLY_WORDS = 48
FILLER = 0xFFFFFFFF
TRAILER_MAGIC = 0xE
DATA_ERROR_BIT = 23

# Clustering: header word 0 flag, and the code of an origin word in bits 8:0
CLUSTERED_BIT = 24
CLUSTER_CODE = 0x1FF

# Masked hits: header word 0 flag of a fragment with a masked-links word
MASKED_BIT = 25


class DirEntry:
    """One list as the directory holds it."""

    def __init__(self, head=0, tail=0, count=0, dropped=0, flags=0, tag=0, masked=False):
        self.head = head
        self.tail = tail
        self.count = count
        self.dropped = dropped
        self.flags = flags
        self.tag = tag
        # The link's mask removed at least one hit of this list
        self.masked = masked

    def pack(self):
        # dir_entry_t: tag, masked, flags, dropped, count, tail, head (MSB first)
        value = self.tag & 0xFF
        value = (value << 1) | int(self.masked)
        value = (value << 4) | (self.flags & 0xF)
        value = (value << 12) | (self.dropped & 0xFFF)
        value = (value << 12) | (self.count & 0xFFF)
        value = (value << 11) | (self.tail & 0x7FF)
        value = (value << 11) | (self.head & 0x7FF)
        return value


DIR_ENTRY_BITS = 59


def ring_tag(xing, ring_depth):
    # The bank writes the tag from the marker's 16-bit crossing
    return ((xing & 0xFFFF) >> (ring_depth.bit_length() - 1)) & 0xFF


class Trigger:
    """A window-complete trigger as the trigger unit hands it over."""

    def __init__(self, trig_id, trig_class, first, window, offset=0, bcid=0, orbit=0,
                 expired=False, cmd_error=False, slot=0, roi=False, links=ALL_LINKS):
        self.trig_id = trig_id
        self.trig_class = trig_class
        self.first = first & XING_MASK
        self.window = window
        self.offset = offset
        self.bcid = bcid
        self.orbit = orbit
        self.expired = expired
        self.cmd_error = cmd_error
        self.slot = slot
        # A region-of-interest trigger's mask as taken; every link for an accept
        self.roi = roi
        self.links = links if roi else ALL_LINKS

    def pack(self):
        # trig_rec_t: slot, id, orbit, bcid, first, window, offset, class,
        # expired, cmd_error, roi, links (MSB first)
        value = self.slot & 0xF
        value = (value << 32) | (self.trig_id & XING_MASK)
        value = (value << 32) | (self.orbit & XING_MASK)
        value = (value << 12) | (self.bcid & 0xFFF)
        value = (value << 32) | self.first
        value = (value << 4) | (self.window & 0xF)
        value = (value << 4) | (self.offset & 0xF)
        value = (value << 1) | (self.trig_class & 1)
        value = (value << 1) | int(self.expired)
        value = (value << 1) | int(self.cmd_error)
        value = (value << 1) | int(self.roi)
        value = (value << MAX_LINKS) | (self.links & ALL_LINKS)
        return value

    def fragment_links(self, num_links):
        """Links whose parts the fragment holds, in link order."""
        return [link for link in range(num_links) if (self.links >> link) & 1]


TRIG_REC_BITS = 4 + 32 + 32 + 12 + 32 + 4 + 4 + 4 + MAX_LINKS


class BufferImage:
    """Directory entries and bank cells that the model reads."""

    def __init__(self, num_links, ring_depth):
        self.num_links = num_links
        self.ring_depth = ring_depth
        self.entries = {}
        self.cells = [dict() for _ in range(num_links)]
        # CLUSTER_ENABLE: links whose lists hold cluster words
        self.cluster_enable = 0
        # (bank, cell): (hit uncorrectable, check outcome of the cell's link)
        self.faults = {}

    def entry(self, xing, bank):
        found = self.entries.get((xing & XING_MASK, bank))
        if found is None:
            return DirEntry(tag=ring_tag(xing & XING_MASK, self.ring_depth))
        return found

    def list_hits(self, bank, entry):
        return [hit for hit, _ in self.list_cells(bank, entry)]

    def list_cells(self, bank, entry):
        """(hit, cell) of each cell of a list, in list order."""
        result = []
        cell = entry.head
        for _ in range(entry.count):
            hit, following = self.cells[bank][cell]
            result.append((hit, cell))
            cell = following
        return result

    def fault(self, bank, cell):
        return self.faults.get((bank, cell), (False, CLEAN))


def origin_flags(hits):
    """Framing of a clustered list from its first word: True for each origin
    word. The word after an origin word is its size word, whatever it holds."""
    result = []
    size_next = False
    for hit in hits:
        origin = not size_next and (hit & CLUSTER_CODE) == CLUSTER_CODE
        result.append(origin)
        size_next = origin
    return result


def link_part(image, trigger, link):
    """Link word, words that follow it, and the bank errors that act on them:
    (word, words, pad, error, reads)."""
    clustered = bool((image.cluster_enable >> link) & 1)
    taken_lists = []
    dropped = 0
    added = 0
    flags = 0
    ended = False
    taken_total = 0
    for index in range(trigger.window):
        xing = (trigger.first + index) & XING_MASK
        bank = (xing + link) % image.num_links
        entry = image.entry(xing, bank)
        if entry.tag != ring_tag(xing, image.ring_depth):
            cells, list_dropped, list_flags = [], 0, ERROR
        else:
            cells, list_dropped, list_flags = image.list_cells(bank, entry), entry.dropped, \
                entry.flags
        flags |= list_flags
        dropped += list_dropped
        if ended:
            added += len(cells)
            continue
        room = MAX_HITS - taken_total
        # A clustered list that does not fit is left out whole
        taken = [] if clustered and len(cells) > room else cells[:room]
        taken_total += len(taken)
        if taken:
            taken_lists.append((bank, taken))
        added += len(cells) - len(taken)
        if list_flags or len(taken) < len(cells):
            ended = True
    if added:
        flags |= TRUNCATED

    # Bank errors, list by list in place order
    words = []
    data_error = False
    error = False
    pad = 0
    reads = 0
    cut = False
    for bank, taken in taken_lists:
        stop = len(taken)
        for index, (_, cell) in enumerate(taken[:-1]):
            if image.fault(bank, cell)[1] == UNCORRECTABLE:
                stop = index + 1
                break
        reads += stop
        if cut:
            continue
        origins = origin_flags([hit for hit, _ in taken]) if clustered else [False] * len(taken)
        early = False
        for index, (hit, cell) in enumerate(taken):
            place = len(words)
            hit_bad, pointer = image.fault(bank, cell)
            # A size word is early or late with its origin word
            if index == 0 or not origins[index - 1]:
                early = place < EARLY_WORDS
            origin = origins[index]
            if not (origin and early and index + 1 == stop and stop < len(taken)):
                words.append(FILLER if origin and index + 1 == stop and stop < len(taken)
                             else hit)
            if hit_bad:
                error = True
                data_error = data_error or early
            if index + 1 == stop and stop < len(taken):
                error = True
                if early:
                    cut = True
                    pad = taken_total - len(words)
                    dropped += pad
                    flags |= TRUNCATED
                    data_error = True
                else:
                    words += [FILLER] * (len(taken) - stop)
                break
    dropped = min(MAX_LINK_DROPPED, dropped + added)
    word = (link << 28) | (flags << 24) | (int(data_error) << DATA_ERROR_BIT) | (dropped << 12) \
        | len(words)
    return word, words, pad, error, reads


def masked_links(image, trigger, parts):
    """Links of the fragment with a list in the window that carries the
    masked flag. The flag ends no part, so every list of the window counts."""
    result = 0
    for link in range(image.num_links):
        if not (parts >> link) & 1:
            continue
        for index in range(trigger.window):
            xing = (trigger.first + index) & XING_MASK
            entry = image.entry(xing, (xing + link) % image.num_links)
            if entry.tag == ring_tag(xing, image.ring_depth) and entry.masked:
                result |= 1 << link
    return result


def fragment_words(image, trigger):
    parts = 0 if trigger.expired else trigger.links & ((1 << image.num_links) - 1)
    clustered = (parts & image.cluster_enable) != 0
    masked = masked_links(image, trigger, parts)
    info = (MAGIC << 28) | (int(masked != 0) << MASKED_BIT) \
        | (int(clustered) << CLUSTERED_BIT) | (int(trigger.roi) << ROI_BIT) \
        | (int(trigger.cmd_error) << 22) \
        | (int(trigger.expired) << 21) | (trigger.trig_class << 20) \
        | ((trigger.offset & 0xF) << 16) | ((trigger.window & 0xF) << 12) | (trigger.bcid & 0xFFF)
    body = []
    total = 0
    reads = 0
    pad = 0
    mask = 0
    if trigger.roi:
        body.append(trigger.links & ((1 << image.num_links) - 1))
    if clustered:
        body.append(image.cluster_enable & ((1 << image.num_links) - 1))
    if masked:
        body.append(masked)
    if not trigger.expired:
        for link in trigger.fragment_links(image.num_links):
            word, words, link_pad, error, link_reads = link_part(image, trigger, link)
            body.append(word)
            body += words
            total += len(words) + link_pad
            pad += link_pad
            reads += link_reads
            mask |= int(error) << link
    if mask:
        body += [FILLER] * pad + [(TRAILER_MAGIC << 28) | mask]
    size = (image.num_links << 16) | total
    return [info, trigger.trig_id & XING_MASK, trigger.orbit & XING_MASK, size] + body, reads


def beats(words):
    """64-bit beats as (data, keep, last)."""
    result = []
    for index in range(0, len(words), 2):
        last = index + 2 >= len(words)
        if index + 1 < len(words):
            result.append((words[index] | (words[index + 1] << 32), 0xFF, last))
        else:
            result.append((words[index], 0x0F, last))
    return result
