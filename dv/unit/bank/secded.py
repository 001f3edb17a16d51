"""Hsiao SECDED codes of the bank RAMs, written from the specification's tables."""
from itertools import combinations

# Data code: the 32 smallest 7-bit values of weight 3, in increasing order
DATA_COLUMNS = sorted(sum(1 << b for b in bits) for bits in combinations(range(7), 3))[:32]
DATA_CHECK_BITS = 7
DATA_BITS = 32

# Pointer code: the table of the specification
LINK_COLUMNS = [0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19, 0x1A, 0x1C, 0x1F]
LINK_CHECK_BITS = 5
LINK_BITS = 11

CLEAN, CORRECTED, UNCORRECTABLE = 0, 1, 2


class Code:
    def __init__(self, columns, data_bits, check_bits):
        self.columns = columns
        self.data_bits = data_bits
        self.check_bits = check_bits
        self.width = data_bits + check_bits
        # Column of every stored bit, check bits included
        self.all_columns = list(columns) + [1 << j for j in range(check_bits)]

    def check(self, data):
        value = 0
        for i, column in enumerate(self.columns):
            if data >> i & 1:
                value ^= column
        return value

    def encode(self, data):
        return data | self.check(data) << self.data_bits

    def syndrome(self, word):
        data = word & ((1 << self.data_bits) - 1)
        return (word >> self.data_bits) ^ self.check(data)

    def decode(self, word):
        """(data, syndrome, status) of a stored word"""
        syndrome = self.syndrome(word)
        data_mask = (1 << self.data_bits) - 1
        if syndrome == 0:
            return word & data_mask, 0, CLEAN
        if syndrome in self.all_columns:
            bit = self.all_columns.index(syndrome)
            return (word ^ (1 << bit)) & data_mask, syndrome, CORRECTED
        return word & data_mask, syndrome, UNCORRECTABLE


DATA = Code(DATA_COLUMNS, DATA_BITS, DATA_CHECK_BITS)
LINK = Code(LINK_COLUMNS, LINK_BITS, LINK_CHECK_BITS)


def _self_check():
    assert len(set(DATA_COLUMNS)) == 32 and DATA_COLUMNS[0] == 0x07 and DATA_COLUMNS[-1] == 0x62
    # The worked example of the specification
    assert DATA.check(1) == 0x07
    assert DATA.syndrome(DATA.encode(1) ^ 0b11) == 0x0C
    assert DATA.decode(DATA.encode(1) ^ 0b11)[2] == UNCORRECTABLE


_self_check()
