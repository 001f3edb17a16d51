"""The bank RAM codes and the fragment rules for bank errors, as the specification gives them."""

# Columns of the data bits, from the specification's code table
DATA_COLUMNS = (0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19, 0x1A, 0x1C, 0x23, 0x25, 0x26, 0x29, 0x2A, 0x2C,
                0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46, 0x49, 0x4A, 0x4C, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62)
POINTER_COLUMNS = (0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19, 0x1A, 0x1C, 0x1F)

CLEAN = "clean"
CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"

DATA = 0
POINTER = 1

EARLY_WORDS = 48
FILLER = 0xFFFFFFFF
TRAILER_MAGIC = 0xE


class Code:
    """A systematic Hsiao code: data bits in place, check bits above them."""

    def __init__(self, name, columns, check_bits):
        self.name = name
        self.columns = columns
        self.data_bits = len(columns)
        self.check_bits = check_bits
        self.width = self.data_bits + check_bits
        self.data_mask = (1 << self.data_bits) - 1
        # every stored bit's column, check bits included
        self.all_columns = tuple(columns) + tuple(1 << j for j in range(check_bits))

    def check(self, data):
        value = 0
        for bit, column in enumerate(self.columns):
            if data >> bit & 1:
                value ^= column
        return value

    def encode(self, data):
        data &= self.data_mask
        return data | (self.check(data) << self.data_bits)

    def syndrome(self, word):
        return (word >> self.data_bits) ^ self.check(word & self.data_mask)

    def decode(self, word):
        """(outcome, corrected data, syndrome) of a stored word."""
        syndrome = self.syndrome(word)
        data = word & self.data_mask
        if syndrome == 0:
            return CLEAN, data, 0
        if syndrome in self.all_columns:
            bit = self.all_columns.index(syndrome)
            word ^= 1 << bit
            return CORRECTED, word & self.data_mask, syndrome
        return UNCORRECTABLE, data, syndrome

    def fixed_word(self, word):
        """The whole stored word after correction; unchanged when clean or uncorrectable."""
        syndrome = self.syndrome(word)
        if syndrome in self.all_columns:
            return word ^ (1 << self.all_columns.index(syndrome))
        return word

    def mask(self, bits):
        value = 0
        for bit in bits:
            if not 0 <= bit < self.width:
                raise ValueError(f"bit {bit} outside the {self.name} word")
            value ^= 1 << bit
        return value


DATA_CODE = Code("data", DATA_COLUMNS, 7)
POINTER_CODE = Code("pointer", POINTER_COLUMNS, 5)
CODES = {DATA: DATA_CODE, POINTER: POINTER_CODE}


def outcome_of(ram, value, mask):
    """What a read of a word stored with these bits flipped finds: (outcome, data as read or corrected, syndrome)."""
    code = CODES[ram]
    return code.decode(code.encode(value) ^ mask)


def trailer_word(link_mask):
    return (TRAILER_MAGIC << 28) | (link_mask & 0xFFFF)


# ECC_INJECT fields
INJECT_BIT0_SHIFT = 0
INJECT_BIT1_SHIFT = 8
INJECT_DOUBLE = 1 << 16
INJECT_RAM_SHIFT = 20
INJECT_BANK_SHIFT = 24
INJECT_ARM = 1 << 31
INJECT_FIELDS = 0x3F | (0x3F << 8) | INJECT_DOUBLE | (1 << 20) | (0xF << 24) | INJECT_ARM

# ECC_CAPTURE fields
CAPTURE_VALID = 1 << 31


def inject_word(bank, ram, bit0, bit1=None, arm=True):
    word = (bit0 & 0x3F) | ((ram & 1) << INJECT_RAM_SHIFT) | ((bank & 0xF) << INJECT_BANK_SHIFT)
    if bit1 is not None:
        word |= ((bit1 & 0x3F) << INJECT_BIT1_SHIFT) | INJECT_DOUBLE
    if arm:
        word |= INJECT_ARM
    return word


def split_inject(word):
    double = bool(word & INJECT_DOUBLE)
    return {
        "bit0": word & 0x3F,
        "bit1": (word >> INJECT_BIT1_SHIFT) & 0x3F,
        "double": double,
        "ram": (word >> INJECT_RAM_SHIFT) & 1,
        "bank": (word >> INJECT_BANK_SHIFT) & 0xF,
        "arm": bool(word & INJECT_ARM),
    }


def inject_refused(word, num_links, pending):
    """Whether a write of ECC_INJECT gets SLVERR, given whether an injection is pending. The field ranges
    hold for a cancel too."""
    if word & ~INJECT_FIELDS:
        return True
    fields = split_inject(word)
    width = CODES[fields["ram"]].width
    if fields["bank"] >= num_links or fields["bit0"] >= width:
        return True
    if fields["double"] and (fields["bit1"] >= width or fields["bit1"] == fields["bit0"]):
        return True
    return fields["arm"] and pending


def inject_mask(word):
    fields = split_inject(word)
    bits = [fields["bit0"]] + ([fields["bit1"]] if fields["double"] else [])
    return CODES[fields["ram"]].mask(bits)


def capture_word(bank, ram, cell, syndrome, uncorrectable):
    return (CAPTURE_VALID | (int(uncorrectable) << 25) | ((ram & 1) << 24) | ((bank & 0xF) << 20)
            | ((cell & 0x7FF) << 8) | (syndrome & 0x7F))


def split_capture(word):
    return {
        "syndrome": word & 0x7F,
        "cell": (word >> 8) & 0x7FF,
        "bank": (word >> 20) & 0xF,
        "ram": (word >> 24) & 1,
        "uncorrectable": (word >> 25) & 1,
        "valid": (word >> 31) & 1,
        "reserved": word & ~(0x7F | (0x7FF << 8) | (0xF << 20) | (3 << 24) | CAPTURE_VALID),
    }


class CellErrors:
    """Flipped bits of the cells of one list: data[index] and pointer[index] are XOR masks of the stored
    words, pointer[index] being the link of cell index."""

    def __init__(self):
        self.data = {}
        self.pointer = {}

    def __bool__(self):
        return bool(self.data or self.pointer)


class Reads:
    """Error events of a fragment's reads: per (bank, ram, outcome), a certain count and a possible extra."""

    def __init__(self):
        self.certain = {}
        self.possible = {}

    def add(self, bank, ram, outcome, certain=True):
        if outcome == CLEAN:
            return
        key = (bank, ram, outcome)
        target = self.certain if certain else self.possible
        target[key] = target.get(key, 0) + 1


def link_part(lists, take_counts, errors, bank_of):
    """Apply the bank-error rules to one link's part.

    lists holds the stored hits of each list in window order, take_counts how many hits the part takes of
    each (the part as given by Fragments), errors a CellErrors per list (or None), and bank_of each list's
    bank. An error is early when its cell's word has place 0 to 47 in the part. Returns (words, early cut
    or None, left out, data error flag, trailer bit, reads), where the early cut is the number of words
    that follow the link word when an early pointer error ends the part.
    """
    reads = Reads()
    hits = []
    data_error = False
    trailer = False
    cut = None
    first_place = 0
    for position, (stored, take, cell_errors) in enumerate(zip(lists, take_counts, errors)):
        bank = bank_of[position]
        cell_errors = cell_errors or CellErrors()
        certain = cut is None
        places = range(first_place, first_place + take)
        first_place += take
        for index, place in zip(range(take), places):
            hit = stored[index]
            outcome, value, _ = DATA_CODE.decode(DATA_CODE.encode(hit) ^ cell_errors.data.get(index, 0))
            reads.add(bank, DATA, outcome, certain)
            last = index == take - 1
            link_mask = cell_errors.pointer.get(index, 0)
            # the link is checked on every read; the last cell's link is not followed
            pointer_outcome = POINTER_CODE.decode(POINTER_CODE.encode(0) ^ link_mask)[0] if link_mask else CLEAN
            reads.add(bank, POINTER, pointer_outcome, certain)
            if cut is not None:
                if pointer_outcome == UNCORRECTABLE and not last:
                    break
                continue
            hits.append(value)
            if outcome == UNCORRECTABLE:
                trailer = True
                if place < EARLY_WORDS:
                    data_error = True
            if pointer_outcome == UNCORRECTABLE and not last:
                trailer = True
                if place < EARLY_WORDS:
                    cut = len(hits)
                    data_error = True
                    break
                hits += [FILLER] * (take - index - 1)
                break
    total = sum(take_counts)
    left_out = total - len(hits) if cut is not None else 0
    return hits, cut, left_out, data_error, trailer, reads


def cluster_link_part(lists, take_counts, errors, bank_of):
    """link_part for a clustered link, whose lists hold cluster words. Each list is framed from its first word:
    the word after an origin word is its size word, and any other word whose bits 8:0 are all ones (as
    corrected, or as read when uncorrectable) is an origin word. A cluster's two words are early or late by the
    place of the origin word. An uncorrectable pointer in an origin word's cell cuts before that word when it
    is early, and makes it a filler word in place as well when it is late. Returns what link_part returns."""
    reads = Reads()
    words = []
    data_error = False
    trailer = False
    cut = None
    for position, (stored, take, cell_errors) in enumerate(zip(lists, take_counts, errors)):
        bank = bank_of[position]
        cell_errors = cell_errors or CellErrors()
        certain = cut is None
        size_next = False
        origin_place = None
        for index in range(take):
            outcome, value, _ = DATA_CODE.decode(DATA_CODE.encode(stored[index]) ^ cell_errors.data.get(index, 0))
            reads.add(bank, DATA, outcome, certain)
            last = index == take - 1
            link_mask = cell_errors.pointer.get(index, 0)
            pointer_outcome = POINTER_CODE.decode(POINTER_CODE.encode(0) ^ link_mask)[0] if link_mask else CLEAN
            reads.add(bank, POINTER, pointer_outcome, certain)
            if cut is not None:
                if pointer_outcome == UNCORRECTABLE and not last:
                    break
                continue
            if size_next:
                origin = False
                place = origin_place
                size_next = False
            else:
                origin = value & 0x1FF == 0x1FF
                place = len(words)
                if origin:
                    origin_place = place
                    size_next = True
            early = place < EARLY_WORDS
            if outcome == UNCORRECTABLE:
                trailer = True
                if early:
                    data_error = True
            if pointer_outcome == UNCORRECTABLE and not last:
                trailer = True
                if not origin:
                    words.append(value)
                if early:
                    cut = len(words)
                    data_error = True
                    break
                words += [FILLER] * (take - index - (0 if origin else 1))
                break
            words.append(value)
    total = sum(take_counts)
    left_out = total - len(words) if cut is not None else 0
    return words, cut, left_out, data_error, trailer, reads
