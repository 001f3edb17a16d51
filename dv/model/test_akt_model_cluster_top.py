"""Hand-worked cases of the model's clustering register, cluster counters and bank errors in cluster words."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from akt_ecc import DATA, DATA_CODE, FILLER, POINTER_CODE, CellErrors, cluster_link_part  # noqa: E402
from akt_model import (CLUSTER_ENABLE_ADDR, Injection, Lane, Model, Record, Trigger,  # noqa: E402
                       finder_counts)
from akt_regs import ADDR, OKAY, PHYS, SLVERR, TRUNCATED, command_word, split_link_word  # noqa: E402


def hit(chip, column, row, tot=0, flags=0):
    return (chip << 28) | (column << 19) | (row << 9) | (tot << 5) | flags


# The worked example of the specification: A as 0x205029FF and 0x00303081, then B as its hit word
EXAMPLE = [hit(2, 10, 20, 3), hit(2, 11, 21, 4), hit(2, 13, 20, 2), hit(2, 12, 20, 5)]
EXAMPLE_WORDS = [0x205029FF, 0x00303081, 0x20682840]


def test_finder_counts_of_the_example_a_full_table_and_the_size_limit():
    assert finder_counts(EXAMPLE) == {"CLUSTERS_SENT": 2, "SPLITS_FULL": 0, "SPLITS_SIZE": 0}
    apart = [hit(9, 20 * index, 500, 5) for index in range(6)]
    assert finder_counts(apart) == {"CLUSTERS_SENT": 6, "SPLITS_FULL": 2, "SPLITS_SIZE": 0}
    run = [hit(4, 100 + index % 35, 200 + index // 35, 15) for index in range(70)]
    assert finder_counts(run) == {"CLUSTERS_SENT": 2, "SPLITS_FULL": 0, "SPLITS_SIZE": 1}


def write(model, cycle, addr, data):
    return model.write_register(cycle, addr, data, 0xF)


def test_cluster_enable_is_a_geometry_register_of_the_build_links():
    model = Model(num_links=8, cluster_links=[1], cluster_register=True)
    assert write(model, 10, CLUSTER_ENABLE_ADDR, 1 << 8) == SLVERR
    assert write(model, 11, CLUSTER_ENABLE_ADDR, 0x2) == OKAY
    assert write(model, 12, 0x600, 0) == SLVERR
    assert write(model, 13, ADDR["CTRL"], 1) == OKAY
    model.apply_pending(20, 0)
    assert write(model, 30, CLUSTER_ENABLE_ADDR, 0x3) == SLVERR
    assert model.expect.errors == []
    # without the option the word stays unmapped, as in the build without the register
    assert write(Model(num_links=8), 10, CLUSTER_ENABLE_ADDR, 0x2) == SLVERR


def test_enable_with_another_cluster_set_is_reported():
    model = Model(num_links=4, cluster_links=[1], cluster_register=True)
    assert write(model, 10, CLUSTER_ENABLE_ADDR, 0x4) == OKAY
    write(model, 11, ADDR["CTRL"], 1)
    model.apply_pending(20, 0)
    assert model.expect.errors


def test_early_data_error_in_an_origin_word():
    errors = CellErrors()
    errors.data[0] = DATA_CODE.mask([12, 33])
    words, cut, left_out, data_error, trailer, _ = cluster_link_part([EXAMPLE_WORDS], [3], [errors], [0])
    assert words == [EXAMPLE_WORDS[0] ^ (1 << 12)] + EXAMPLE_WORDS[1:]
    assert (cut, left_out, data_error, trailer) == (None, 0, True, True)


def test_early_pointer_error_in_an_origin_cell_cuts_before_the_pair():
    errors = CellErrors()
    errors.pointer[0] = POINTER_CODE.mask([3, 9])
    words, cut, left_out, data_error, trailer, _ = cluster_link_part([EXAMPLE_WORDS, [hit(1, 1, 1)]], [3, 1],
                                                                     [errors, None], [0, 1])
    assert (words, cut, left_out, data_error, trailer) == ([], 0, 4, True, True)


def test_pointer_error_in_a_size_word_cell_keeps_the_cluster():
    errors = CellErrors()
    errors.pointer[1] = POINTER_CODE.mask([3, 9])
    words, cut, left_out, _, _, _ = cluster_link_part([EXAMPLE_WORDS], [3], [errors], [0])
    assert (words, cut, left_out) == (EXAMPLE_WORDS[:2], 2, 1)


def test_late_pointer_error_in_an_origin_cell_fills_from_the_origin():
    lone = [hit(1, 4 * index, 10) for index in range(48)]
    errors = CellErrors()
    errors.pointer[0] = POINTER_CODE.mask([3, 9])
    words, cut, left_out, data_error, trailer, _ = cluster_link_part([lone, EXAMPLE_WORDS], [48, 3],
                                                                     [None, errors], [0, 1])
    assert words == lone + [FILLER] * 3
    assert (cut, left_out, data_error, trailer) == (None, 0, False, True)


def test_a_size_word_after_an_origin_at_place_47_is_early():
    lone = [hit(1, 4 * index, 10) for index in range(47)]
    errors = CellErrors()
    errors.data[1] = DATA_CODE.mask([0, 1])
    words, _, _, data_error, trailer, _ = cluster_link_part([lone, EXAMPLE_WORDS], [47, 3], [None, errors], [0, 1])
    assert len(words) == 50 and data_error and trailer


def test_clustered_expectation_with_a_bank_error():
    model = Model(num_links=16, cluster_links=[3])
    lane = Lane(3)
    hit_list = lane.get_list(40)
    hit_list.sent = list(EXAMPLE)
    hit_list.stored = list(EXAMPLE)
    hit_list.closed = True
    hit_list.errors = CellErrors()
    hit_list.errors.pointer[0] = POINTER_CODE.mask([3, 9])
    model.lanes[3] = lane
    trigger = Trigger(0, 0, command_word(1, 40, PHYS), 0, num_links=16)
    trigger.first = trigger.last = 40
    trigger.lanes = model.lanes
    expectation = model.link_expectation(3, trigger)
    assert expectation.exact and expectation.hits == [] and expectation.fillers == 3 and expectation.trailer
    assert split_link_word(expectation.word) == {"link": 3, "flags": TRUNCATED, "data_error": 1, "dropped": 3,
                                                "count": 0}
    assert model.expect.errors == []


def test_counters_of_a_run_with_no_traffic_are_zero():
    expect = Model(num_links=4, cluster_links=[2], cluster_register=True).run(Record())
    assert all(0 in counter for counters in expect.cluster_counters for counter in counters.values())


def test_data_injection_lands_on_the_first_cluster_word():
    # an arm while idle takes the first data write of the bank, which is the origin word at the close
    model = Model(num_links=4, cluster_links=[0])
    lane = model.lanes[0]
    hit_list = lane.get_list(8)
    hit_list.stored = list(EXAMPLE)
    injection = Injection(0, DATA, DATA_CODE.mask([12, 33]), 5)
    model.injections.append(injection)
    model.injection = injection
    model.close_write(hit_list, 200)
    assert hit_list.words == EXAMPLE_WORDS
    assert hit_list.errors.data == {0: DATA_CODE.mask([12, 33])}
    assert hit_list.errors.pointer == {}
