"""Hand-worked cases of the cluster rule."""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from akt_cluster import (LANE_CLOSE, LANE_HIT, LEAVE_CLOSE, LEAVE_FULL, LEAVE_PUSH, ClusterFinder,  # noqa: E402
                         accepts_list, cluster_words, parse_clusters, part_problems, size_word,
                         whole_cluster_prefixes)


def hit(chip, column, row, tot=0, flags=0):
    return (chip << 28) | (column << 19) | (row << 9) | (tot << 5) | flags


def words_of(hits, open_clusters=4, pixels_max=63):
    return [f"{word:#010x}" for word in cluster_words(hits, open_clusters, pixels_max)]


def hexes(*words):
    return [f"{word:#010x}" for word in words]


# Worked examples of the specification

def test_example_of_the_rule():
    hits = [0x20502860, 0x20582A80, 0x20682840, 0x206028A0]
    assert hits == [hit(2, 10, 20, 3), hit(2, 11, 21, 4), hit(2, 13, 20, 2), hit(2, 12, 20, 5)]
    finder = ClusterFinder()
    for index, word in enumerate(hits):
        assert finder.take(LANE_HIT, 0x1234, word, index) == []
    out = finder.take(LANE_CLOSE, 0x1234, 0x5, 4)
    assert [(word.kind, word.xing, word.data) for word in out] == [
        (LANE_HIT, 0x1234, 0x205029FF), (LANE_HIT, 0x1234, 0x00303081), (LANE_HIT, 0x1234, 0x20682840),
        (LANE_CLOSE, 0x1234, 0x5)]
    assert [word.first for word in out] == [True, False, True, False]
    assert finder.counts == {"sent": 2, "split_full": 0, "split_size": 0}


def test_policed_third_hit_leaves_a_pair():
    hits = [hit(0, 10, 20), hit(0, 11, 20), hit(0, 12, 20)]
    assert words_of(hits[:2]) == hexes(0x005029FF, 0x00002040)
    assert words_of(hits) == hexes(0x005029FF, 0x00003080)
    assert accepts_list(hits, [0x005029FF, 0x00002040], 1)
    assert accepts_list(hits, [0x005029FF, 0x00003080], 0)
    assert not accepts_list(hits, [0x005029FF, 0x00002040], 0)
    assert not accepts_list(hits, [0x005029FF], 2)
    # a one-word list is the first hit alone (k = 1), never an origin word without its size word
    assert {stored for stored, _ in whole_cluster_prefixes(hits) if len(stored) == 1} == {(0x00502800,)}


def test_ring_example_sends_seven_entries():
    hits = [hit(1, 0, row) for row in range(3)] + [hit(1, 10, row) for row in range(3)]
    hits += [hit(1, 20, 0), hit(1, 30, 0)]
    finder = ClusterFinder()
    for word in hits:
        finder.hit(7, word)
    assert finder.out == []
    finder.close(7, 0)
    assert [word.kind for word in finder.out] == [LANE_HIT] * 6 + [LANE_CLOSE]
    assert [pixels for _, pixels in parse_clusters([word.data for word in finder.out[:-1]])] == [3, 3, 1, 1]


# Shapes

def test_single_pixels_leave_as_their_hit_words():
    hits = [hit(3, 100, 200, 7, 0x04), hit(3, 300, 200, 1), hit(4, 100, 201, 2)]
    assert words_of(hits) == hexes(*hits)


def test_pairs_by_side_and_corner():
    assert words_of([hit(0, 9, 9, 2), hit(0, 10, 9, 3)]) == hexes(0x004813FF, 0x00142040)
    assert words_of([hit(0, 9, 9, 2), hit(0, 9, 10, 3)]) == hexes(0x004813FF, 0x00142001)
    assert words_of([hit(0, 9, 9, 2), hit(0, 10, 10, 3)]) == hexes(0x004813FF, 0x00142041)
    # the origin is the box's lowest corner, whichever hit came first
    assert words_of([hit(0, 10, 10, 3), hit(0, 9, 9, 2)]) == hexes(0x004813FF, 0x00142041)


def test_l_shape():
    hits = [hit(0, 5, 5), hit(0, 5, 6), hit(0, 5, 7), hit(0, 6, 7), hit(0, 7, 7)]
    assert words_of(hits) == hexes(0x00280BFF, 0x00005082)


def test_diagonals():
    assert words_of([hit(0, 5, 5), hit(0, 6, 6), hit(0, 7, 7)]) == hexes(0x00280BFF, 0x00003082)
    assert words_of([hit(0, 5, 5), hit(0, 7, 7)]) == hexes(0x00280A00, 0x00380E00)
    assert words_of([hit(0, 7, 5), hit(0, 6, 6), hit(0, 5, 7)]) == hexes(0x00280BFF, 0x00003082)


def test_grown_box_takes_a_pixel_that_touches_no_hit():
    assert words_of([hit(0, 5, 5), hit(0, 6, 6), hit(0, 7, 4)]) == hexes(0x002809FF, 0x00003082)


def test_bridging_hit_joins_the_older_cluster():
    hits = [hit(0, 10, 10, 1), hit(0, 12, 10, 1), hit(0, 11, 10, 1)]
    assert words_of(hits) == hexes(0x005015FF, 0x00082040, 0x00601420)
    # older by opening, not by position
    hits = [hit(0, 12, 10, 1), hit(0, 10, 10, 1), hit(0, 11, 10, 1)]
    assert words_of(hits) == hexes(0x005815FF, 0x00082040, 0x00501420)


def test_chips_never_share_a_cluster():
    assert words_of([hit(2, 5, 5), hit(3, 5, 6)]) == hexes(0x20280A00, 0x30280C00)


def test_same_pixel_twice_counts_twice():
    assert words_of([hit(0, 9, 9, 2), hit(0, 9, 9, 2)]) == hexes(0x004813FF, 0x00102000)


def test_same_pixel_in_adjacent_crossings():
    finder = ClusterFinder()
    finder.hit(0x12345, hit(1, 4, 4, 3))
    finder.close(0x12345, 0)
    finder.hit(0x12346, hit(1, 4, 4, 3))
    finder.close(0x12346, 0)
    assert [(word.kind, word.xing, word.data) for word in finder.out] == [
        (LANE_HIT, 0x2345, 0x10200860), (LANE_CLOSE, 0x12345, 0),
        (LANE_HIT, 0x2346, 0x10200860), (LANE_CLOSE, 0x12346, 0)]


# Chip edges

def test_edges_join_without_wrapping():
    assert words_of([hit(0, 0, 5), hit(0, 0, 6)]) == hexes(0x00000BFF, 0x00002001)
    assert words_of([hit(0, 0, 0), hit(0, 1, 1)]) == hexes(0x000001FF, 0x00002041)
    assert words_of([hit(0, 511, 1023), hit(0, 510, 1022)]) == hexes(0x0FF7FDFF, 0x00002041)
    assert words_of([hit(0, 1, 1), hit(0, 0, 0)]) == hexes(0x000001FF, 0x00002041)


def test_opposite_edges_stay_apart():
    assert words_of([hit(0, 0, 0), hit(0, 511, 0)]) == hexes(0x00000000, 0x0FF80000)
    assert words_of([hit(0, 5, 0), hit(0, 5, 1023)]) == hexes(0x00280000, 0x002FFE00)
    assert words_of([hit(0, 511, 1023), hit(0, 0, 0)]) == hexes(0x0FFFFE00, 0x00000000)


# Words

def test_lone_hit_with_the_code_is_sent_with_tot_14():
    assert hit(3, 7, 9, 15, 0x1F) == 0x303813FF
    assert words_of([0x303813FF]) == hexes(0x303813DF)
    # in a larger cluster the hit keeps its ToT and flags
    assert words_of([0x303813FF, hit(3, 8, 9, 15, 0x1F)]) == hexes(0x303813FF, 0xF8782040)
    # ToT 15 with fewer flags has no code and leaves unchanged
    assert words_of([hit(3, 7, 9, 15, 0x1E)]) == hexes(0x303813FE)


def test_tot_sum_saturates():
    hits = [hit(0, column, 0, 15) for column in range(20)]
    assert words_of(hits) == hexes(0x000001FF, 0x03FD44C0)
    assert words_of(hits[:17]) == hexes(0x000001FF, 0x03FD1400)


def test_flags_are_ored():
    assert words_of([hit(0, 1, 1, 0, 0x01), hit(0, 1, 2, 0, 0x10)]) == hexes(0x000803FF, 0x88002001)


def test_size_word_never_carries_the_code():
    for width in range(63):
        for height in range(63):
            word = size_word(0x1F, 1, 255, 63, width, height)
            assert word & 0x1FF != 0x1FF
    assert size_word(0x1F, 1, 255, 63, 62, 0) == 0xFFFFFF80


# Splits

def test_full_table_pushes_out_the_oldest():
    hits = [hit(0, column, 0, 1) for column in (0, 10, 20, 30, 40)]
    finder = ClusterFinder()
    for index, word in enumerate(hits[:4]):
        assert finder.take(LANE_HIT, 9, word, index) == []
    pushed = finder.take(LANE_HIT, 9, hits[4], 4)
    assert [(word.data, word.stamp, word.reason) for word in pushed] == [(0x00000020, 4, LEAVE_PUSH)]
    assert finder.events == [(4, "split_full")]
    rest = finder.take(LANE_CLOSE, 9, 0, 5)
    assert hexes(*[word.data for word in rest[:-1]]) == hexes(0x00500020, 0x00A00020, 0x00F00020, 0x01400020)
    assert finder.counts == {"sent": 5, "split_full": 1, "split_size": 0}


def test_pushed_out_pair_has_the_split_flag():
    hits = [hit(0, 0, 0), hit(0, 1, 0)] + [hit(0, column, 0) for column in (20, 30, 40, 50)]
    assert words_of(hits)[:2] == hexes(0x000001FF, 0x04002040)
    assert words_of(hits[:-1])[:2] == hexes(0x000001FF, 0x00002040)


def test_size_limit():
    hits = [hit(1, 5, row, 1) for row in range(64)]
    finder = ClusterFinder()
    for index, word in enumerate(hits):
        finder.take(LANE_HIT, 3, word, index)
    assert [(f"{word.data:#010x}", word.stamp, word.reason) for word in finder.out] == [
        ("0x102801ff", 62, LEAVE_FULL), ("0x04fff03e", 62, LEAVE_FULL)]
    assert finder.events == [(62, "split_size")]
    finder.close(3, 0)
    assert hexes(*[word.data for word in finder.out[2:-1]]) == hexes(0x10287E20)


def test_full_cluster_waits_behind_an_open_oldest():
    finder = ClusterFinder(open_clusters=2, pixels_max=3)
    hits = [hit(0, 0, 0), hit(0, 10, 0), hit(0, 10, 1), hit(0, 10, 2), hit(0, 10, 3)]
    for index, word in enumerate(hits[:4]):
        assert finder.take(LANE_HIT, 1, word, index) == []
    assert finder.events == [(3, "split_size")]
    out = finder.take(LANE_HIT, 1, hits[4], 4)
    assert [(f"{word.data:#010x}", word.reason) for word in out] == [
        ("0x00000000", LEAVE_PUSH), ("0x005001ff", LEAVE_PUSH), ("0x04003002", LEAVE_PUSH)]
    assert finder.events == [(3, "split_size"), (4, "split_full")]
    out = finder.take(LANE_CLOSE, 1, 0, 5)
    assert [(f"{word.data:#010x}", word.reason) for word in out] == [("0x00500600", LEAVE_CLOSE),
                                                                     ("0x00000000", LEAVE_CLOSE)]


def test_full_cluster_never_matches():
    # the fourth hit touches the full cluster and opens its own
    assert words_of([hit(0, 4, 4), hit(0, 4, 5), hit(0, 4, 6), hit(0, 4, 7)], pixels_max=3) == hexes(
        0x002009FF, 0x04003002, 0x00200E00)


# Mode changes as the lane gives them to the finder

def test_close_of_a_run_sends_the_held_clusters():
    finder = ClusterFinder()
    finder.hit(40, hit(0, 1, 1))
    finder.hit(40, hit(0, 2, 1))
    finder.close(44, (1 << 16) | (0x5 << 12) | 3)
    assert [(word.kind, word.xing) for word in finder.out] == [(LANE_HIT, 40), (LANE_HIT, 40), (LANE_CLOSE, 44)]
    assert finder.out[-1].data == 0x15003


def test_relock_on_the_same_crossing_keeps_joining():
    finder = ClusterFinder()
    finder.hit(40, hit(0, 1, 1))
    finder.hit(40, hit(0, 2, 2))
    assert finder.out == []
    finder.close(40, 0x4000)
    assert [word.data for word in finder.out[:-1]] == [0x000803FF, 0x00002041]


def test_reset_drops_held_clusters():
    finder = ClusterFinder()
    finder.hit(40, hit(0, 1, 1))
    finder.reset()
    finder.hit(41, hit(0, 1, 2))
    finder.close(41, 0)
    assert [(word.xing, word.data) for word in finder.out[:-1]] == [(41, hit(0, 1, 2))]


def test_hit_of_another_crossing_without_a_close_is_refused():
    finder = ClusterFinder()
    finder.hit(40, hit(0, 1, 1))
    with pytest.raises(ValueError):
        finder.hit(41, hit(0, 1, 1))


# Truncated parts

def test_part_of_whole_and_truncated_lists():
    first = [hit(0, 1, 1), hit(0, 2, 1)]
    second = [hit(0, 10, 1), hit(0, 11, 1), hit(0, 30, 1)]
    whole = cluster_words(first) + cluster_words(second)
    assert part_problems([(first, False, False), (second, False, False)], whole, 0) == []
    # the second list's last cluster cut: one word dropped
    cut = whole[:4]
    assert part_problems([(first, False, False), (second, False, False)], cut, 1) == []
    assert part_problems([(first, False, False), (second, False, False)], cut, 0)
    # a cut inside a cluster is refused
    assert part_problems([(first, False, False), (second, False, False)], whole[:3], 2)
    # a truncated first list ends the part, and the second list's words count as dropped
    assert part_problems([(first, False, False), (second, False, False)], [], 2 + 3) == []
    assert part_problems([(first, False, False), (second, False, False)], whole[2:], 2)


def test_loose_list_is_checked_for_framing():
    known = [hit(0, 1, 1), hit(0, 2, 1)]
    assert part_problems([([], True, True), (known, False, False)], [0x11111111, 0x00080200], None) == []
    assert part_problems([([], True, True)], [0x11111111, 0x000803FF], None)
