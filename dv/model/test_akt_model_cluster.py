"""Hand-worked cases of clustered links in the reference model."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from akt_check import check_counters, check_fragment, check_link  # noqa: E402
from akt_model import Lane, Model, Record, Trigger  # noqa: E402
from akt_regs import (ERROR, LINK_COUNTERS, PHYS, TRUNCATED, command_word, header_word0, header_word3,  # noqa: E402
                      link_word, split_link_word)


def hit(chip, column, row, tot=0, flags=0):
    return (chip << 28) | (column << 19) | (row << 9) | (tot << 5) | flags


def window_model(cluster_links, link, lists, num_links=16):
    """A model whose link holds closed lists {crossing: (sent hits, stored hits, dropped, flags)}."""
    model = Model(num_links=num_links, cluster_links=cluster_links)
    lane = Lane(link)
    for xing, (sent, stored, dropped, flags) in lists.items():
        hit_list = lane.get_list(xing)
        hit_list.sent = list(sent)
        hit_list.stored = list(stored)
        hit_list.dropped = dropped
        hit_list.flags = flags
        hit_list.closed = True
    model.lanes[link] = lane
    first, last = min(lists), max(lists)
    trigger = Trigger(0, 0, command_word(1, first, PHYS), 0, num_links=num_links)
    trigger.first, trigger.last = first, last
    trigger.lanes = model.lanes
    return model, trigger


def test_policed_third_hit():
    hits = [hit(0, 10, 20), hit(0, 11, 20), hit(0, 12, 20)]
    model, trigger = window_model([4], 4, {100: (hits, hits[:2], 1, TRUNCATED)})
    expectation = model.link_expectation(4, trigger)
    assert expectation.exact and expectation.clustered
    assert expectation.hits == [0x005029FF, 0x00002040]
    assert split_link_word(expectation.word) == {"link": 4, "flags": TRUNCATED, "data_error": 0, "dropped": 1,
                                                "count": 2}


def test_window_of_clustered_lists():
    first = [hit(2, 10, 20, 3), hit(2, 11, 21, 4), hit(2, 13, 20, 2), hit(2, 12, 20, 5)]
    second = [hit(1, 4, 4, 3)]
    model, trigger = window_model([3], 3, {50: (first, first, 0, 0), 51: ([], [], 0, 0), 52: (second, second, 0, 0)})
    expectation = model.link_expectation(3, trigger)
    assert expectation.hits == [0x205029FF, 0x00303081, 0x20682840, 0x10200860]
    assert expectation.word == link_word(3, 0, 0, 4)


def test_flagged_list_ends_the_part_with_its_words_counted():
    first = [hit(0, 1, 1), hit(0, 2, 1)]
    second = [hit(0, 5, 5), hit(0, 5, 6), hit(0, 9, 9)]
    model, trigger = window_model([0], 0, {7: (first, first, 2, ERROR), 8: (second, second, 0, 0)})
    expectation = model.link_expectation(0, trigger)
    assert expectation.hits == [0x000803FF, 0x00002040]
    # 2 dropped by the first list, and the second list's 3 words
    assert split_link_word(expectation.word) == {"link": 0, "flags": ERROR | TRUNCATED, "data_error": 0,
                                                "dropped": 5, "count": 2}


def test_list_past_4095_words_is_not_taken():
    singles = [hit(index % 16, 2 * (index // 16 % 256), 2 * (index // 4096), 1) for index in range(4094)]
    pair = [hit(0, 300, 300), hit(0, 301, 300)]
    model, trigger = window_model([5], 5, {20: (singles, singles, 0, 0), 21: (pair, pair, 0, 0)})
    expectation = model.link_expectation(5, trigger)
    assert len(expectation.hits) == 4094
    assert split_link_word(expectation.word) == {"link": 5, "flags": TRUNCATED, "data_error": 0, "dropped": 2,
                                                "count": 4094}


def test_unclustered_link_beside_a_clustered_one_keeps_its_hits():
    hits = [hit(0, 10, 20), hit(0, 11, 20)]
    model, trigger = window_model([4], 6, {100: (hits, hits, 0, 0)})
    expectation = model.link_expectation(6, trigger)
    assert not expectation.clustered
    assert expectation.hits == hits


def test_part_the_model_does_not_follow():
    hits = [hit(0, 10, 20), hit(0, 11, 20), hit(0, 12, 20), hit(0, 40, 40)]
    model, trigger = window_model([4], 4, {100: (hits, hits, 0, 0)})
    model.lanes[4].lists[100].dropped_exact = False
    model.lanes[4].lists[100].flags_opt = TRUNCATED
    expectation = model.link_expectation(4, trigger)
    assert not expectation.exact
    assert expectation.max_len == 3
    whole = [0x005029FF, 0x00003080, 0x01405000]
    assert check_link(expectation, link_word(4, 0, 0, 3), whole) == []
    # the quota took the last hit's word, or the policer its hit
    assert check_link(expectation, link_word(4, TRUNCATED, 1, 2), whole[:2]) == []
    # three policed hits of the pair leave the first hit alone
    assert check_link(expectation, link_word(4, TRUNCATED, 3, 1), [hits[0]]) == []
    assert check_link(expectation, link_word(4, TRUNCATED, 2, 1), whole[:1])
    assert check_link(expectation, link_word(4, TRUNCATED, 0, 2), whole[:2])
    assert check_link(expectation, link_word(4, 0, 0, 3), [whole[0], 0x00002040, whole[2]])


def test_fragment_header_names_the_clustered_links():
    # the region-of-interest example, with CLUSTER_ENABLE at 0x0010 and at 0x0005
    for enable, clustered in ((0x0010, True), (0x0005, False)):
        links = [link for link in range(16) if enable >> link & 1]
        model = Model(num_links=16, cluster_links=links)
        trigger = Trigger(0, 0, command_word(7, 0xAB, PHYS, 2), 0, mask=0x12, num_links=16)
        trigger.first, trigger.last, trigger.window, trigger.offset, trigger.bcid = 10, 10, 1, 0, 0xAB
        trigger.lanes = model.lanes
        for link in (1, 4):
            model.lanes[link].get_list(10).closed = True
        fragment = model.fragment(trigger)
        header = [header_word0(0xAB, 1, 0, PHYS, False, False, roi=True, clustered=clustered), 7, 0,
                  header_word3(0, 16), 0x00000012] + ([0x00000010] if clustered else [])
        assert fragment.header == header
        assert fragment.header[0] >> 23 & 3 == (3 if clustered else 1)
        words = header + [link_word(1, 0, 0, 0), link_word(4, 0, 0, 0)]
        assert check_fragment(fragment, words, 16) == []
        # a header that says the opposite is refused
        flipped = [words[0] ^ (1 << 24)] + words[1:5] + ([] if clustered else [0x10]) + words[-2:]
        assert check_fragment(fragment, flipped, 16)


def test_word_counters_of_a_clustered_link_are_not_checked():
    expect = Model(num_links=4, cluster_links=[2]).run(Record())
    values = [{name: 0 for name in LINK_COUNTERS} for _ in range(4)]
    values[2]["HITS_STORED"] = 5
    assert check_counters(expect, {}, values, 4) == []
    values[1]["HITS_STORED"] = 5
    assert check_counters(expect, {}, values, 4)
