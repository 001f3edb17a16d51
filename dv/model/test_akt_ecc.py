"""Checks of the bank-error part of the model against the specification's examples and hand-worked cases."""

import itertools
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from akt_check import check_fragment  # noqa: E402
from akt_ecc import (CORRECTED, DATA, DATA_CODE, FILLER, POINTER, POINTER_CODE, UNCORRECTABLE, CellErrors,  # noqa: E402
                     inject_refused, inject_word, link_part, outcome_of, trailer_word)
from akt_model import Lane, Model, Record, Trigger  # noqa: E402
from akt_regs import (ADDR, OKAY, PHYS, SLVERR, TRUNCATED, command_word, header_word0, header_word3,  # noqa: E402
                      link_word, split_link_word)


def test_code_tables():
    # Hsiao columns: distinct, odd weight, none equal to a check bit's own column
    for code, weight in ((DATA_CODE, 3), (POINTER_CODE, None)):
        assert len(set(code.columns)) == len(code.columns)
        assert all(bin(column).count("1") % 2 == 1 and bin(column).count("1") >= 3 for column in code.columns)
        if weight:
            assert all(bin(column).count("1") == weight for column in code.columns)
    assert DATA_CODE.width == 39 and POINTER_CODE.width == 16


def test_specification_example():
    assert DATA_CODE.encode(0x00000001) >> 32 == 0x07
    outcome, _, syndrome = DATA_CODE.decode(DATA_CODE.encode(1) ^ 0b11)
    assert (outcome, syndrome) == (UNCORRECTABLE, 0x0C)


def test_every_single_and_double_error():
    for code, values in ((DATA_CODE, (0, 0xFFFFFFFF, 0x12345678, 0x80000001)), (POINTER_CODE, (0, 0x7FF, 0x2A5))):
        for value in values:
            word = code.encode(value)
            assert code.decode(word) == ("clean", value, 0)
            for bit in range(code.width):
                outcome, fixed, syndrome = code.decode(word ^ (1 << bit))
                assert (outcome, fixed) == (CORRECTED, value)
                assert syndrome == code.all_columns[bit]
            for first, second in itertools.combinations(range(code.width), 2):
                outcome, read, _ = code.decode(word ^ (1 << first) ^ (1 << second))
                assert outcome == UNCORRECTABLE
                assert read == (word ^ (1 << first) ^ (1 << second)) & code.data_mask


def test_inject_refusals():
    assert not inject_refused(inject_word(3, DATA, 38), 16, False)
    assert inject_refused(inject_word(3, DATA, 39), 16, False)
    assert inject_refused(inject_word(3, POINTER, 16), 16, False)
    assert not inject_refused(inject_word(3, POINTER, 15, 0), 16, False)
    assert inject_refused(inject_word(3, POINTER, 5, 5), 16, False)
    assert inject_refused(inject_word(3, DATA, 5, 39), 16, False)
    assert inject_refused(inject_word(4, DATA, 1), 4, False)
    assert inject_refused(inject_word(1, DATA, 1), 4, True)
    # a cancel is taken at any time, but its fields must be in range too
    assert not inject_refused(inject_word(3, DATA, 38, 37, arm=False), 4, True)
    assert inject_refused(inject_word(15, DATA, 3, arm=False), 4, True)
    assert inject_refused(inject_word(1, POINTER, 20, arm=False), 4, False)
    assert inject_refused(inject_word(1, POINTER, 2, 2, arm=False), 4, False)
    # BIT1 counts only with DOUBLE
    assert not inject_refused(inject_word(1, POINTER, 2) | (63 << 8), 4, False)
    assert inject_refused(inject_word(1, DATA, 1) | (1 << 6), 16, False)


def hits(link, xing, count):
    return [(link << 28) | ((xing & 0x1FF) << 19) | (sequence << 9) for sequence in range(count)]


def double_pointer():
    return POINTER_CODE.mask([3, 9])


def test_early_pointer_example():
    """Lists of 5 and 100 hits, the link of the fourth cell of the first list uncorrectable."""
    first, second = hits(2, 10, 5), hits(2, 11, 100)
    errors = CellErrors()
    errors.pointer[3] = double_pointer()
    delivered, cut, left_out, data_error, trailer, reads = link_part([first, second], [5, 100], [errors, None],
                                                                     [12, 13])
    assert (cut, left_out, data_error, trailer) == (4, 101, True, True)
    assert delivered == first[:4]
    assert reads.certain[(12, POINTER, UNCORRECTABLE)] == 1
    # the second list may or may not have been read
    assert (13, POINTER, UNCORRECTABLE) not in reads.certain


def test_late_pointer_example():
    first, second = hits(2, 10, 5), hits(2, 11, 100)
    errors = CellErrors()
    errors.pointer[70] = double_pointer()
    delivered, cut, left_out, data_error, trailer, _ = link_part([first, second], [5, 100], [None, errors], [12, 13])
    assert (cut, left_out, data_error, trailer) == (None, 0, False, True)
    assert delivered == first + second[:71] + [FILLER] * 29


def test_last_cell_pointer_changes_nothing():
    first = hits(1, 4, 6)
    errors = CellErrors()
    errors.pointer[5] = double_pointer()
    delivered, cut, _, data_error, trailer, reads = link_part([first], [6], [errors], [5])
    assert (delivered, cut, data_error, trailer) == (first, None, False, False)
    assert reads.certain == {(5, POINTER, UNCORRECTABLE): 1}
    # a part that takes fewer hits of the list never reads that link
    delivered, cut, _, _, trailer, reads = link_part([first], [3], [errors], [5])
    assert (delivered, trailer, reads.certain) == (first[:3], False, {})


def test_data_errors_early_and_late():
    stored = hits(0, 7, 80)
    errors = CellErrors()
    errors.data[2] = DATA_CODE.mask([0])
    errors.data[47] = DATA_CODE.mask([4, 35])
    errors.data[48] = DATA_CODE.mask([1, 2])
    delivered, cut, _, data_error, trailer, reads = link_part([stored], [80], [errors], [7])
    assert cut is None and data_error and trailer
    assert delivered[2] == stored[2]
    assert delivered[47] == stored[47] ^ (1 << 4)
    assert delivered[48] == stored[48] ^ 0b110
    assert reads.certain == {(7, DATA, CORRECTED): 1, (7, DATA, UNCORRECTABLE): 2}
    # a late hit error alone leaves the link word as it is
    late = CellErrors()
    late.data[48] = DATA_CODE.mask([1, 2])
    _, _, _, data_error, trailer, _ = link_part([stored], [80], [late], [7])
    assert (data_error, trailer) == (False, True)


def test_early_and_late_by_place_in_the_part():
    """An error is early by its word's place in the link's part, not by its index in its own list."""
    first, second = hits(5, 20, 44), hits(5, 21, 30)
    errors = CellErrors()
    errors.data[3] = DATA_CODE.mask([7, 8])
    _, _, _, data_error, trailer, _ = link_part([first, second], [44, 30], [None, errors], [9, 10])
    # place 47
    assert (data_error, trailer) == (True, True)
    errors.data = {4: DATA_CODE.mask([7, 8])}
    _, _, _, data_error, trailer, _ = link_part([first, second], [44, 30], [None, errors], [9, 10])
    # place 48
    assert (data_error, trailer) == (False, True)
    errors.data = {}
    errors.pointer[4] = double_pointer()
    delivered, cut, _, _, _, _ = link_part([first, second], [44, 30], [None, errors], [9, 10])
    assert cut is None and delivered == first + second[:5] + [FILLER] * 25
    errors.pointer = {2: double_pointer()}
    delivered, cut, left_out, _, _, _ = link_part([first, second], [44, 30], [None, errors], [9, 10])
    assert (cut, left_out) == (47, 27) and delivered == first + second[:3]


def test_single_errors_change_nothing():
    stored = hits(3, 9, 10)
    errors = CellErrors()
    errors.data[0] = DATA_CODE.mask([38])
    errors.pointer[4] = POINTER_CODE.mask([15])
    delivered, cut, _, data_error, trailer, reads = link_part([stored], [10], [errors], [12])
    assert (delivered, cut, data_error, trailer) == (stored, None, False, False)
    assert reads.certain == {(12, DATA, CORRECTED): 1, (12, POINTER, CORRECTED): 1}


def test_outcome_of_pointer_is_value_free():
    for value in (0, 0x7FF, 0x155):
        assert outcome_of(POINTER, value, POINTER_CODE.mask([0, 11]))[0] == UNCORRECTABLE
        assert outcome_of(POINTER, value, POINTER_CODE.mask([12]))[2] == 1 << 1


def fragment_model(errors_by_list, sizes):
    """A model whose link 2 holds lists of the given sizes in crossings 10 and 11."""
    model = Model(num_links=16)
    lane = Lane(2)
    for (xing, count), errors in zip(sizes, errors_by_list):
        hit_list = lane.get_list(xing)
        hit_list.sent = hits(2, xing, count)
        hit_list.stored = list(hit_list.sent)
        hit_list.closed = True
        hit_list.errors = errors
    model.lanes[2] = lane
    for link in range(16):
        if link != 2:
            model.lanes[link] = Lane(link)
            for xing, _ in sizes:
                model.lanes[link].get_list(xing).closed = True
    trigger = Trigger(0, 0, command_word(0x55, 11, PHYS), 0)
    trigger.first, trigger.last = 10, 11
    trigger.window, trigger.offset = 2, 1
    trigger.lanes = model.lanes
    trigger.end_cycle = 1000
    return model, trigger


def test_fragment_words_of_the_example():
    errors = CellErrors()
    errors.pointer[3] = double_pointer()
    model, trigger = fragment_model([errors, None], [(10, 5), (11, 100)])
    fragment = model.fragment(trigger)
    link = fragment.links[2]
    assert split_link_word(link.word) == {"link": 2, "flags": TRUNCATED, "data_error": 1, "dropped": 101,
                                          "count": 4}
    assert (fragment.fillers, fragment.trailer_mask) == (101, 1 << 2)
    assert fragment.header[3] == header_word3(105, 16)
    words = fragment.header[:3] + [fragment.header[3]]
    for expectation in fragment.links:
        words += [expectation.word] + expectation.hits
    words += [FILLER] * 101 + [trailer_word(1 << 2)]
    assert words[-1] == 0xE0000004
    assert check_fragment(fragment, words, 16) == []
    # the checker refuses a missing trailer, a filler too few and a lost data-error flag
    assert check_fragment(fragment, words[:-1], 16)
    assert check_fragment(fragment, words[:-2] + words[-1:], 16)
    flagless = list(words)
    flagless[4 + 2] &= ~(1 << 23)
    assert check_fragment(fragment, flagless, 16)
    assert model.bank_counters[12]["POINTER_UNCORRECTABLE"].lo == 1


def test_fragment_without_errors_has_no_tail():
    model, trigger = fragment_model([None, None], [(10, 5), (11, 100)])
    fragment = model.fragment(trigger)
    words = list(fragment.header)
    for expectation in fragment.links:
        words += [expectation.word] + expectation.hits
    assert check_fragment(fragment, words, 16) == []
    assert check_fragment(fragment, words + [trailer_word(0)], 16)
    assert fragment.links[2].word == link_word(2, 0, 0, 105)


def test_dropped_count_saturates_at_2047():
    assert split_link_word(link_word(1, TRUNCATED, 4000, 3))["dropped"] == 2047
    assert split_link_word(link_word(1, TRUNCATED, 4000, 3))["data_error"] == 0


def injection_record(arm_cycle, extra_writes=()):
    """BC0 starts crossing 2 and the enable crossing is 3, where bank 5 holds link 2. Every link sends a
    header each crossing, and three hits every eighth crossing, so that writes of one bank lie far apart."""
    record = Record()
    record.strobes = [(10 * index + 3, int(index == 1)) for index in range(60)]
    writes = [(5, "ORBIT_LEN", 300), (7, "LATENCY", 20), (9, "WINDOW", 0x103), (11, "LATE_MARGIN", 4)]
    record.writes = [(cycle, ADDR[name], value, 0xF, cycle + 2) for cycle, name, value in writes]
    record.writes.append((arm_cycle, ADDR["ECC_INJECT"], inject_word(5, DATA, 0, 1), 0xF, arm_cycle + 2))
    record.writes += list(extra_writes)
    record.writes.append((15, ADDR["CTRL"], 1, 0xF, 17))
    record.writes.sort()
    for xing in range(2, 50):
        start = 10 * (xing - 1) + 3 + 2
        for link in range(16):
            record.words.append((start, link, 1, 0, (xing - 2) & 0xFF))
            for sequence in range(3 if xing % 8 == 3 else 0):
                record.words.append((start + 2 + 2 * sequence, link, 0, 0,
                                     (link << 28) | (xing << 19) | (sequence << 9)))
    record.words.sort()
    record.commands = [(200, command_word(0x77, 2, PHYS), 0)]
    record.fragment_ends = {PHYS: [700], 1: []}
    return record


def test_arm_while_idle_takes_the_first_write():
    expect = Model(num_links=16).run(injection_record(12))
    assert expect.errors == []
    injection = expect.injections[0]
    hit_list, index = injection.target
    assert (hit_list.link, hit_list.xing, index) == (2, 3, 0)
    fragment = expect.fragments[PHYS][0]
    assert fragment.trailer_mask == 1 << 2
    assert split_link_word(fragment.links[2].word)["data_error"] == 1
    assert fragment.links[2].hits[0] == hit_list.stored[0] ^ 0b11
    assert expect.bank_counters[5]["DATA_UNCORRECTABLE"].lo == 1
    assert fragment.header[0] == header_word0(2, 3, 1, PHYS, False, False)


def test_second_arm_is_refused_while_pending():
    second = (13, ADDR["ECC_INJECT"], inject_word(6, POINTER, 1), 0xF, 15)
    cancel_and_rearm = [(20, ADDR["ECC_INJECT"], 0, 0xF, 22)]
    expect = Model(num_links=16).run(injection_record(12, [second]))
    responses = [response for cycle, addr, _, response in expect.write_responses if addr == ADDR["ECC_INJECT"]]
    assert responses == [OKAY, SLVERR]
    expect = Model(num_links=16).run(injection_record(12, cancel_and_rearm))
    responses = [response for cycle, addr, _, response in expect.write_responses if addr == ADDR["ECC_INJECT"]]
    assert responses == [OKAY, OKAY]
    assert expect.injections[0].target is None
    assert all(not fragment.trailer_mask for fragment in expect.fragments[PHYS])


def test_arm_during_traffic_next_to_a_write_is_refused_by_the_model():
    expect = Model(num_links=16).run(injection_record(120))
    assert any("may take the injection" in line or "within" in line for line in expect.errors)


def test_late_fillers_in_place_are_checked():
    errors = CellErrors()
    errors.pointer[70] = double_pointer()
    model, trigger = fragment_model([None, errors], [(10, 5), (11, 100)])
    fragment = model.fragment(trigger)
    words = list(fragment.header)
    for expectation in fragment.links:
        words += [expectation.word] + expectation.hits
    words.append(trailer_word(1 << 2))
    assert check_fragment(fragment, words, 16) == []
    assert fragment.header[3] == header_word3(105, 16)
    # the real hit where a filler belongs, a wrong trailer mask, and header word 3 counting the trailer
    position = words.index(FILLER)
    real = list(words)
    real[position] = hits(2, 11, 100)[71]
    assert check_fragment(fragment, real, 16)
    wrong_mask = words[:-1] + [trailer_word(1 << 3)]
    assert check_fragment(fragment, wrong_mask, 16)
    counted = list(words)
    counted[3] += 1
    assert check_fragment(fragment, counted, 16)
