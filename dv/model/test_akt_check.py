"""Hand-made parts against the check of a link whose crossings are not followed."""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from akt_check import SentRuns, unflagged_part_problems  # noqa: E402
from akt_regs import ERROR, LATE, LOST, TRUNCATED  # noqa: E402

LINK = 5


def link_word(count, dropped=0, flags=0):
    return (LINK << 28) | (flags << 24) | (dropped << 12) | count


def hit(xing, sequence):
    return (LINK << 28) | ((xing & 0x1FF) << 19) | (sequence << 9) | 0x15


# Two runs in crossing 100, one in 101, then a link_error word and hits of no header
A, B, C = hit(100, 0), hit(100, 1), hit(100, 2)
D, E = hit(101, 3), hit(101, 4)
F = hit(102, 5)
G = hit(103, 6)
WORDS = [
    (100, 1, 0, 0x11), (100, 0, 0, A), (100, 0, 0, B), (100, 0, 0, C),
    (101, 1, 0, 0x2C), (101, 0, 0, D), (101, 0, 0, E),
    (102, 0, 1, 0xDEAD), (102, 0, 0, F),
    (103, 1, 0, 0x07), (103, 1, 0, 0x3A), (103, 0, 0, G),
]


@pytest.fixture
def sent():
    return SentRuns(WORDS)


def check(sent, hits, dropped=0, flags=0, masked=False):
    return unflagged_part_problems(link_word(len(hits), dropped, flags), hits, sent, 100, 102, masked)


def test_runs_end_at_headers_and_errors(sent):
    assert sent.runs == [[A, B, C], [D, E], [], [G]]
    assert sent.header_xings == [100, 101, 103, 103]


# Correct parts

@pytest.mark.parametrize("hits", [[], [A, B, C], [D, E], [A, B, C, D, E], [A, B, C, G], [D, E, G]])
def test_whole_runs_pass(sent, hits):
    assert check(sent, hits) == []


@pytest.mark.parametrize("flag", [TRUNCATED, LATE, ERROR, LOST])
def test_flagged_part_is_not_judged(sent, flag):
    assert check(sent, [B], dropped=7, flags=flag) is None


def test_masked_part_may_leave_out_hits(sent):
    assert check(sent, [A, C, E], masked=True) == []


# Faults without a flag

def test_strict_subset_of_a_run_fails(sent):
    problems = check(sent, [A, B])
    assert len(problems) == 1 and "expected all of 0..2" in problems[0]


def test_first_hit_of_a_run_missing_fails(sent):
    assert check(sent, [B, C, D, E])


def test_extra_hit_of_no_header_fails(sent):
    problems = check(sent, [A, B, C, F])
    assert len(problems) == 1 and "follows no header" in problems[0]


def test_hit_never_sent_fails(sent):
    assert check(sent, [A, B, C, hit(100, 9)])


def test_hit_delivered_twice_fails(sent):
    assert check(sent, [A, B, C, C])


def test_reordered_hits_of_a_run_fail(sent):
    assert check(sent, [A, C, B])


def test_runs_in_the_wrong_order_fail(sent):
    problems = check(sent, [D, E, A, B, C])
    assert any("come after" in line for line in problems)


def test_run_split_by_another_fails(sent):
    assert check(sent, [A, B, D, E, C])


def test_nonzero_dropped_count_fails(sent):
    problems = check(sent, [A, B, C], dropped=1)
    assert problems == ["dropped count 1 with no flag"]


def test_masked_part_still_keeps_order_and_count(sent):
    assert check(sent, [C, A], masked=True)
    assert check(sent, [A, C], dropped=1, masked=True)
    assert check(sent, [A, F], masked=True)


def test_repeated_word_taken_from_the_copy_near_the_window():
    # the same word sent again 512 crossings later, in a run of its own
    words = [(100, 1, 0, 1), (100, 0, 0, A), (100, 0, 0, B), (612, 1, 0, 2), (612, 0, 0, A)]
    runs = SentRuns(words)
    assert unflagged_part_problems(link_word(2), [A, B], runs, 99, 101) == []
    assert unflagged_part_problems(link_word(1), [A], runs, 611, 613) == []
    assert unflagged_part_problems(link_word(1), [A], runs, 99, 101)
