"""Unit test of the bank RAM codes: encode, syndrome and correction against the column tables."""
import itertools
import pathlib
import random
import sys

import cocotb
from cocotb.triggers import Timer

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from akt_ecc import CLEAN, CORRECTED, DATA_CODE, POINTER_CODE, UNCORRECTABLE  # noqa: E402

RANDOM_WORDS = 24


def corner_values(code, rng):
    width = code.data_bits
    values = [0, code.data_mask, 0x55555555 & code.data_mask, 0xAAAAAAAA & code.data_mask]
    values += [1 << bit for bit in range(width)]
    values += [code.data_mask ^ (1 << bit) for bit in range(0, width, 5)]
    values += [rng.getrandbits(width) for _ in range(RANDOM_WORDS)]
    return values


def error_masks(code):
    yield 0
    for bit in range(code.width):
        yield 1 << bit
    for first, second in itertools.combinations(range(code.width), 2):
        yield (1 << first) | (1 << second)


class CodecTb:
    def __init__(self, dut, prefix, code):
        self.dut = dut
        self.code = code
        self.value = getattr(dut, f"{prefix}_value")
        self.word = getattr(dut, f"{prefix}_word")
        self.check_bits = getattr(dut, f"{prefix}_check_out")
        self.syndrome = getattr(dut, f"{prefix}_syndrome_out")
        self.fixed = getattr(dut, f"{prefix}_fixed")
        self.corrected = getattr(dut, f"{prefix}_corrected")
        self.uncorrectable = getattr(dut, f"{prefix}_uncorrectable")
        self.counts = {CLEAN: 0, CORRECTED: 0, UNCORRECTABLE: 0}
        self.problems = []

    async def encode(self, value):
        self.value.value = value
        await Timer(1, unit="ns")
        want = self.code.check(value)
        seen = int(self.check_bits.value)
        if seen != want:
            self.problems.append(f"{self.code.name} check bits of {value:#x}: {seen:#x}, expected {want:#x}")
        return self.code.encode(value)

    async def decode(self, stored, mask):
        """The corrected word is compared whole, check bits included, where the code corrects. An
        uncorrectable hit is delivered as read, which the top-level tests check on the fragments."""
        word = stored ^ mask
        self.word.value = word
        await Timer(1, unit="ns")
        outcome, _, syndrome = self.code.decode(word)
        self.counts[outcome] += 1
        fixed = int(self.fixed.value)
        seen = (int(self.syndrome.value), int(self.corrected.value), int(self.uncorrectable.value),
                fixed if outcome != UNCORRECTABLE else None)
        want = (syndrome, int(outcome == CORRECTED), int(outcome == UNCORRECTABLE),
                self.code.fixed_word(word) if outcome != UNCORRECTABLE else None)
        if seen != want and len(self.problems) < 20:
            self.problems.append(f"{self.code.name} word {stored:#x} flipped by {mask:#x}: syndrome, corrected, "
                                 f"uncorrectable, corrected word {seen}, expected {want}")

    async def run(self, rng):
        values = corner_values(self.code, rng)
        masks = list(error_masks(self.code))
        for value in values:
            stored = await self.encode(value)
            for mask in masks:
                await self.decode(stored, mask)
        singles = self.code.width
        doubles = singles * (singles - 1) // 2
        assert len(masks) == 1 + singles + doubles
        return len(values)


async def check_code(dut, prefix, code):
    rng = random.Random(int(cocotb.RANDOM_SEED))
    tb = CodecTb(dut, prefix, code)
    words = await tb.run(rng)
    dut._log.info("%s code: %d words, %s", code.name, words, tb.counts)
    assert not tb.problems, "\n".join(tb.problems)
    singles = code.width
    assert tb.counts[CORRECTED] == words * singles
    assert tb.counts[UNCORRECTABLE] == words * singles * (singles - 1) // 2
    assert tb.counts[CLEAN] == words


@cocotb.test()
async def test_data_code(dut):
    """Every single and double error of the 39-bit data word, on corner and random hits."""
    await check_code(dut, "data", DATA_CODE)


@cocotb.test()
async def test_pointer_code(dut):
    """Every single and double error of the 16-bit pointer word, on corner and random pointers."""
    await check_code(dut, "pointer", POINTER_CODE)


@cocotb.test()
async def test_triple_errors(dut):
    """Three flips are outside the code's promise, but the decoder must still match the column tables, and
    with odd-weight columns no triple error reads as clean."""
    problems = []
    for prefix, code in (("data", DATA_CODE), ("pointer", POINTER_CODE)):
        tb = CodecTb(dut, prefix, code)
        stored = await tb.encode(0x5A5 & code.data_mask)
        for bits in itertools.combinations(range(code.width), 3):
            mask = sum(1 << bit for bit in bits)
            await tb.decode(stored, mask)
        problems += tb.problems
        # odd weight syndromes mean a triple error is never taken for a clean word
        assert tb.counts[CLEAN] == 0
    assert not problems, "\n".join(problems)
