"""Checks of the reference model against hand-worked cases."""

import json
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from akt_check import beats_to_words, check_counters, check_fragment, check_link, words_to_beats  # noqa: E402
from akt_model import Lane, Model, Record, Trigger  # noqa: E402
from akt_regs import (ADDR, ERROR, LATE, OKAY, PHYS, SLVERR, SPY, TRUNCATED, command_word,  # noqa: E402
                      link_word, split_link_word)

CASES = sorted((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases").glob("*.json"))


def number(value):
    return int(value, 0) if isinstance(value, str) else value


def hit_word(link, xing, sequence):
    return (link << 28) | ((xing & 0x1FF) << 19) | (sequence << 9)


def decode_hit(hit):
    return (hit >> 28) & 0xF, (hit >> 19) & 0x1FF, (hit >> 9) & 0x3FF


def build_record(case):
    """Expand a case's compact stimulus into a model record."""
    record = Record()
    strobes = case["strobes"]
    orbit_len = next(number(w[2]) for w in case["writes"] if w[1] == "ORBIT_LEN")
    strobe_cycles = [strobes["first"] + strobes["period"] * index for index in range(strobes["count"])]
    for index, cycle in enumerate(strobe_cycles):
        record.strobes.append((cycle, int(index in strobes["bc0"])))

    def start_of(xing):
        # crossing n begins with strobe n - 1
        return strobes["first"] + strobes["period"] * (xing - 1)

    links = case["links"]
    for link, delay in enumerate(links["delay"]):
        silent = links["silent"].get(str(link), [0, -1])
        for xing in range(links["first_xing"], links["last_xing"] + 1):
            if silent[0] <= xing <= silent[1]:
                continue
            cycle = start_of(xing + delay) + links["offset"]
            bcid = (xing - 1) % orbit_len
            record.words.append((cycle, link, 1, 0, 0x5A5A00 | (bcid & 0xFF)))
            count = links["override"].get(f"{link}:{xing}", (link + xing) % 3)
            for sequence in range(count):
                cycle += links["spacing"]
                record.words.append((cycle, link, 0, 0, hit_word(link, xing, sequence)))
    for link, cycle, xing, first_sequence, count in links["late_hits"]:
        for sequence in range(first_sequence, first_sequence + count):
            record.words.append((cycle, link, 0, 0, hit_word(link, xing, sequence)))
            cycle += links["spacing"]
    record.words.sort(key=lambda word: (word[0], word[1]))

    for cycle, name, value, strb, _ in case["writes"]:
        record.writes.append((cycle, ADDR[name], number(value), strb))
    for cycle, opcode, trigger_class, bcid, trigger_id in case["commands"]:
        record.commands.append((cycle, command_word(number(trigger_id), bcid, trigger_class, opcode), 0))
    record.fragment_ends = {PHYS: case["fragment_ends"]["phys"], SPY: case["fragment_ends"]["spy"]}
    return record


def run_case(path):
    case = json.loads(path.read_text())
    model = Model(**case["build"])
    expect = model.run(build_record(case))
    return case, expect


@pytest.mark.parametrize("path", CASES, ids=[path.stem for path in CASES])
def test_hand_case(path):
    case, expect = run_case(path)
    num_links = case["build"]["num_links"]
    hand = case["expect"]

    responses = [response for _, _, _, response in expect.write_responses]
    wanted = [OKAY if write[4] == "OKAY" else SLVERR for write in case["writes"]]
    assert responses == wanted
    assert expect.enable_xings[0] == hand["enable_xing"]

    for cls, key in ((PHYS, "phys"), (SPY, "spy")):
        fragments = expect.fragments[cls]
        assert len(fragments) == len(hand[key])
        for fragment, words in zip(fragments, hand[key]):
            words = [number(word) for word in words]
            problems = check_fragment(fragment, words, num_links, decode_hit)
            assert problems == [], (fragment.trigger.describe(), problems)

    link_values = [{name: values[link] for name, values in hand["links"].items()} for link in range(num_links)]
    assert check_counters(expect, hand["global"], link_values, num_links) == []


def mutations(words, num_links):
    """Altered copies of a fragment, each of which the checker must refuse."""
    yield "header id", words[:1] + [words[1] ^ 1] + words[2:]
    yield "expired bit", [words[0] ^ (1 << 21)] + words[1:]
    if len(words) == 4:
        return
    position = 4
    for link in range(num_links):
        count = words[position] & 0xFFF
        if count >= 2:
            body = words[position + 1:position + 1 + count]
            swapped = words[:position + 1] + [body[1], body[0]] + body[2:] + words[position + 1 + count:]
            yield f"link {link} hits swapped", swapped
            changed = list(words)
            changed[position + 1] ^= 0x10
            yield f"link {link} hit changed", changed
            shorter = list(words)
            shorter[position] -= 1
            shorter[3] -= 1
            del shorter[position + count]
            yield f"link {link} last hit dropped", shorter
        flagged = list(words)
        flagged[position] ^= 1 << 27
        yield f"link {link} lost flag", flagged
        position += 1 + count


@pytest.mark.parametrize("path", CASES, ids=[path.stem for path in CASES])
def test_altered_fragments_are_refused(path):
    case, expect = run_case(path)
    num_links = case["build"]["num_links"]
    for cls, key in ((PHYS, "phys"), (SPY, "spy")):
        for fragment, words in zip(expect.fragments[cls], case["expect"][key]):
            words = [number(word) for word in words]
            for name, altered in mutations(words, num_links):
                assert check_fragment(fragment, altered, num_links, decode_hit), name


def test_altered_counters_are_refused():
    case, expect = run_case(CASES[0])
    hand = case["expect"]
    num_links = case["build"]["num_links"]
    links = [{name: values[link] for name, values in hand["links"].items()} for link in range(num_links)]
    links[2]["HITS_STORED"] += 1
    assert check_counters(expect, hand["global"], links, num_links)
    links[2]["HITS_STORED"] -= 1
    globals_ = dict(hand["global"], EXPIRED=1)
    assert check_counters(expect, globals_, links, num_links)


def test_truncated_link_example():
    """A window of 3, 2 and 5 hits whose second list lost one hit to the quota."""
    model = Model(num_links=16)
    lane = Lane(4)
    sent = {100: 3, 101: 2, 102: 5}
    for xing, count in sent.items():
        hit_list = lane.get_list(xing)
        hit_list.sent = [0x40000000 | (xing << 19) | (sequence << 9) for sequence in range(count)]
        hit_list.stored = list(hit_list.sent)
        hit_list.closed = True
    second = lane.lists[101]
    second.stored = second.sent[:1]
    second.dropped = 1
    second.flags = TRUNCATED
    model.lanes[4] = lane
    trigger = Trigger(0, 0, command_word(1, 101, PHYS), 0)
    trigger.first, trigger.last = 100, 102
    trigger.lanes = model.lanes
    expectation = model.link_expectation(4, trigger)
    assert expectation.exact
    assert split_link_word(expectation.word) == {"link": 4, "flags": TRUNCATED, "data_error": 0, "dropped": 6,
                                                "count": 4}
    assert expectation.hits == lane.lists[100].sent + second.sent[:1]


def test_loose_link_keeps_prefix_rule():
    model = Model(num_links=4)
    lane = Lane(1)
    for xing, count in ((10, 2), (11, 3)):
        hit_list = lane.get_list(xing)
        hit_list.sent = [0x10000000 | (xing << 19) | (sequence << 9) for sequence in range(count)]
        hit_list.stored = list(hit_list.sent)
        hit_list.closed = True
    lane.lists[10].flags = LATE
    lane.lists[10].dropped_exact = False
    lane.lists[11].flags = ERROR
    lane.lists[11].flags_opt = TRUNCATED
    model.lanes[1] = lane
    trigger = Trigger(0, 0, command_word(1, 10, PHYS), 0)
    trigger.first, trigger.last = 10, 11
    trigger.lanes = model.lanes
    expectation = model.link_expectation(1, trigger)
    assert not expectation.exact
    assert (expectation.min_len, expectation.max_len) == (2, 2)
    assert expectation.flags_req == LATE | ERROR


def test_packing():
    for count in range(1, 8):
        words = list(range(0x100, 0x100 + count))
        beats = words_to_beats(words)
        assert beats[-1][1] == (0x0F if count % 2 else 0xFF)
        assert beats_to_words(beats) == (words, [])
    bad = [(0x1, 0x0F, 0), (0x2, 0xFF, 1)]
    assert beats_to_words(bad)[1]


def test_enable_crossing_and_bcid_extension():
    model = Model(num_links=4)
    model.regs["ORBIT_LEN"] = 3000
    for cycle in range(5, 60, 10):
        model.strobe(cycle, 1 if cycle == 5 else 0)
    assert (model.now, model.bcid, model.orbit) == (6, 5, 0)
    assert model.successor(model.now, 2999, 0) == (model.now + 1, 0)
    assert model.successor(model.now, 2990, 0) == (model.now + 10, 0)
    assert model.successor(model.now, 5, 9) == (model.now + 4, 9)
    model.regs["ORBIT_LEN"] = 2820
    model.bcid = 4
    # low bits 1 at bcid 4 take bcid 1; bcid 2817 of the last orbit matches too, 4 crossings before it
    assert model.latest_with_low_bits(1) == (3, 1)
    assert model.previous_match_distance(1) == 4


def small_record(writes, words, strobes=range(5, 400, 10)):
    record = Record()
    record.strobes = [(cycle, int(cycle == 5)) for cycle in strobes]
    record.writes = list(writes)
    record.words = sorted(words)
    return record


def test_ctrl_takes_effect_at_bvalid():
    """Words count from B + 1 after an enable and up to B - 1 before a disable."""
    model = Model(num_links=4)
    writes = [(1, ADDR["ORBIT_LEN"], 100, 0xF, 3), (2, ADDR["LATENCY"], 20, 0xF, 4),
              (3, ADDR["LATE_MARGIN"], 4, 0xF, 5), (20, ADDR["CTRL"], 1, 0xF, 23), (200, ADDR["CTRL"], 0, 0xF, 203)]
    # link 1 never sends a header, so every hit it sends while enabled is an unlocked drop
    words = [(cycle, 1, 0, 0, hit_word(1, 2, cycle)) for cycle in (21, 22, 23, 24, 202, 203, 204)]
    expect = model.run(small_record(writes, words))
    # strobes in cycles 5 and 15 make NOW 2 in the handshake cycle
    assert expect.enable_xings == [3]
    assert expect.link_counters[1]["UNLOCKED_DROPS"].lo == 2


def unlocked_link_record(last_drop_xing, extra_drops=(), relock=True, disable_cycle=None):
    """Link 0 alone, strobes every 20 cycles and LATE_MARGIN 4, so h is NOW - 4 and passes crossing x at the strobe
    of cycle 20x + 65. The link locks on crossing 2, takes a link_error word in crossing 10 and then sends two hits a
    crossing 12 cycles after each strobe, clear of the 8 cycles in which a close may land, with no header."""
    writes = [(1, ADDR["ORBIT_LEN"], 100, 0xF, 3), (2, ADDR["LATENCY"], 20, 0xF, 4),
              (3, ADDR["LATE_MARGIN"], 4, 0xF, 5), (20, ADDR["CTRL"], 1, 0xF, 23)]
    if disable_cycle is not None:
        writes.append((disable_cycle, ADDR["CTRL"], 0, 0xF, disable_cycle + 3))
    words = []
    for xing in range(2, 11):
        start = 20 * xing - 15
        words += [(start + 2, 0, 1, 0, xing - 1), (start + 3, 0, 0, 0, hit_word(0, xing, 0))]
    words.append((189, 0, 0, 1, 0))
    for xing in range(11, last_drop_xing + 1):
        start = 20 * xing - 15
        words += [(start + 12, 0, 0, 0, hit_word(0, xing, 0)), (start + 13, 0, 0, 0, hit_word(0, xing, 1))]
    words += [(cycle, 0, 0, 0, hit_word(0, 17, 2 + index)) for index, cycle in enumerate(extra_drops)]
    if relock:
        for xing in range(18, 25):
            start = 20 * xing - 15
            words += [(start + 12, 0, 1, 0, xing - 1), (start + 13, 0, 0, 0, hit_word(0, xing, 0))]
    return small_record(writes, words, strobes=range(5, 700, 20))


def test_unlocked_drops_go_to_the_next_close():
    """Unlock in crossing 10, h closes 10 to 13, relock on 18. Crossing 10 closes at the strobe of cycle 285 with the
    eight hits dropped before it, 11 to 13 with the two dropped since the close before, and the relock run 14 to 17
    starts with the two hits dropped after the last close."""
    model = Model(num_links=4)
    expect = model.run(unlocked_link_record(17, extra_drops=(355, 356)))
    lists = model.lanes[0].lists
    assert expect.link_counters[0]["UNLOCKED_DROPS"].lo == 16
    assert [lists[xing].dropped_options() for xing in range(10, 18)] == [[8], [2], [2], [2], [2], [0], [0], [0]]
    assert [lists[xing].flags for xing in range(10, 18)] == [ERROR] * 4 + [ERROR | TRUNCATED] * 4
    assert lists[10].stored == [hit_word(0, 10, 0)]
    assert all(lists[xing].exact for xing in range(10, 18))


def test_unlocked_drops_reach_a_list_after_a_disable():
    """The same unlock with a disable in cycle 300 and no relock: the closes of the drain carry every hit dropped
    before cycle B."""
    model = Model(num_links=4)
    expect = model.run(unlocked_link_record(17, relock=False, disable_cycle=300))
    lists = model.lanes[0].lists
    assert expect.link_counters[0]["UNLOCKED_DROPS"].lo == 10
    assert [lists[xing].dropped_options() for xing in range(10, 13)] == [[8], [2], [0]]


def test_window_over_closes_is_exact_where_each_close_is_not():
    """Drops a cycle after each strobe may fall either side of its close, but a window over crossings 10 to 14 sums
    them between two exact ends, the unlock and the relock."""
    model = Model(num_links=4)
    record = unlocked_link_record(17, extra_drops=(355, 356))
    record.words = sorted(word if not (word[2] == 0 and word[3] == 0 and 200 < word[0] < 350 and word[0] % 20 == 17)
                          else (word[0] - 11, *word[1:]) for word in record.words)
    model.run(record)
    lists = model.lanes[0].lists
    # 298 is certain, 286 and 306 lie within the spans of the closes around it
    assert lists[11].dropped_options() == [1, 2, 3]
    trigger = Trigger(0, 0, command_word(1, 11, PHYS), 0)
    trigger.first, trigger.last = 10, 14
    trigger.lanes = model.lanes
    expectation = model.link_expectation(0, trigger)
    assert expectation.exact
    assert sorted({split_link_word(word)["dropped"] for word in expectation.words}) == [16]


def relock_near_h_record(past_h, relock_xing=20, disable_cycle=None, second_error=False):
    """The unlock of unlocked_link_record with hits up to crossing relock_xing, then in that crossing a relock header
    past_h crossings above h (NOW - 4) at cycle s + 15, two hits of its crossing and a header at s + 18 that moves the
    link on to relock_xing. second_error puts a link_error word between the two hits instead."""
    record = unlocked_link_record(relock_xing, relock=False, disable_cycle=disable_cycle)
    start = 20 * relock_xing - 15
    target = relock_xing - 4 + past_h
    record.words += [(start + 15, 0, 1, 0, target - 1), (start + 16, 0, 0, 0, hit_word(0, target, 0)),
                     (start + 17, 0, 0, 1, 0) if second_error else (start + 17, 0, 0, 0, hit_word(0, target, 1))]
    if disable_cycle is None and not second_error:
        record.words.append((start + 18, 0, 1, 0, relock_xing - 1))
        for xing in range(relock_xing + 1, relock_xing + 6):
            record.words.append((20 * xing - 15 + 12, 0, 1, 0, xing - 1))
    record.words.sort()
    return record


def test_relock_on_h_carries_the_drops_to_its_own_close():
    """A relock on crossing 16, which is h, closes no crossing: the two hits dropped since the close of 15 go to the
    close of 16 by the next header, with error and truncated, and 16 keeps its own two hits."""
    model = Model(num_links=4)
    expect = model.run(relock_near_h_record(0))
    lists = model.lanes[0].lists
    assert expect.link_counters[0]["UNLOCKED_DROPS"].lo == 20
    assert [lists[xing].dropped_options() for xing in range(10, 20)] == [[8], [2], [2], [2], [2], [2], [2], [0],
                                                                         [0], [0]]
    assert [lists[xing].flags for xing in range(10, 20)] == [ERROR] * 6 + [ERROR | TRUNCATED, 0, 0, 0]
    assert lists[16].stored == [hit_word(0, 16, 0), hit_word(0, 16, 1)]
    assert all(lists[xing].exact and lists[xing].closed for xing in range(10, 20))
    # the counts from the unlock on add up to the hits dropped while unlocked
    assert sum(lists[xing].dropped_options()[0] for xing in range(10, 20)) == 20


def test_relock_one_past_h_closes_h_with_the_drops():
    """A relock on crossing 17, one past h, closes 16 under the rule of a relock run, and 17 carries nothing."""
    model = Model(num_links=4)
    model.run(relock_near_h_record(1))
    lists = model.lanes[0].lists
    assert [lists[xing].dropped_options() for xing in (15, 16, 17)] == [[2], [2], [0]]
    assert [lists[xing].flags for xing in (15, 16, 17)] == [ERROR, ERROR | TRUNCATED, 0]
    assert lists[17].stored == [hit_word(0, 17, 0), hit_word(0, 17, 1)]


def test_carried_count_goes_to_the_first_close_after_a_new_unlock():
    """A link_error word right after the relock on h: crossing 16 stays open and h closes it with the carried two
    hits and nothing since, keeping its stored hit."""
    model = Model(num_links=4)
    model.run(relock_near_h_record(0, second_error=True))
    lists = model.lanes[0].lists
    assert lists[16].closed and lists[16].flags == ERROR | TRUNCATED
    assert lists[16].dropped_options() == [2]
    assert lists[16].stored == [hit_word(0, 16, 0)]
    assert lists[17].dropped_options() == [0] and lists[17].flags == ERROR
    # a window over the run of closes by h keeps the carried count
    trigger = Trigger(0, 0, command_word(1, 16, PHYS), 0)
    trigger.first, trigger.last = 16, 18
    trigger.lanes = model.lanes
    expectation = model.link_expectation(0, trigger)
    assert expectation.exact
    assert split_link_word(expectation.word) == {"link": 0, "data_error": 0, "flags": ERROR | TRUNCATED, "dropped": 2, "count": 1}


def test_carried_count_goes_to_a_close_of_the_drain():
    """A disable that takes effect before h reaches crossing 16 again: the drain closes 16 with the carried count."""
    model = Model(num_links=4)
    model.run(relock_near_h_record(0, disable_cycle=401))
    lists = model.lanes[0].lists
    assert lists[16].closed and lists[16].flags == ERROR | TRUNCATED
    assert lists[16].dropped_options() == [2]
    assert lists[16].stored == [hit_word(0, 16, 0), hit_word(0, 16, 1)]


def test_first_lock_after_enable_clears_the_drops_before_it():
    """Every link is unlocked after an enable, and its first lock on e closes no crossing. The link has closed
    nothing since the enable, so the two hits it sent before that lock are counted but go to no list, and the list
    of e closes clean."""
    model = Model(num_links=4)
    writes = [(1, ADDR["ORBIT_LEN"], 100, 0xF, 3), (2, ADDR["LATENCY"], 20, 0xF, 4),
              (3, ADDR["LATE_MARGIN"], 4, 0xF, 5), (20, ADDR["CTRL"], 1, 0xF, 23)]
    # e is 3, whose bcid is 2
    words = [(24, 1, 0, 0, hit_word(1, 2, 0)), (25, 1, 0, 0, hit_word(1, 2, 1)), (28, 1, 1, 0, 2),
             (30, 1, 0, 0, hit_word(1, 3, 0)), (36, 1, 1, 0, 3)]
    expect = model.run(small_record(writes, words))
    first = model.lanes[1].lists[3]
    assert expect.link_counters[1]["UNLOCKED_DROPS"].lo == 2
    assert first.closed and first.flags == 0
    assert first.dropped_options() == [0]
    assert first.stored == [hit_word(1, 3, 0)]
    assert first.exact


def test_first_lock_after_closes_by_h_carries_the_drops():
    """Link 0 sends no header until h has closed crossings 2 to 4 with the error flag, then locks on 5, which is h.
    The link has closed crossings since the enable, so the lock carries the two hits dropped since the close of 4
    to the close of 5, which keeps its own two hits."""
    model = Model(num_links=4)
    writes = [(1, ADDR["ORBIT_LEN"], 100, 0xF, 3), (2, ADDR["LATENCY"], 20, 0xF, 4),
              (3, ADDR["LATE_MARGIN"], 4, 0xF, 5), (20, ADDR["CTRL"], 1, 0xF, 23)]
    # e is 2, crossing n starts with the strobe of cycle 20n - 15, and h closes 2, 3 and 4 at 125, 145 and 165,
    # and a drop up to nine cycles after each of those strobes may go to either close around it. The header of 9
    # must close 5 before h moves on at 185.
    words = [(cycle, 0, 0, 0, hit_word(0, 1, index)) for index, cycle in enumerate((30, 32, 137, 139, 175, 176))]
    words += [(177, 0, 1, 0, 4), (178, 0, 0, 0, hit_word(0, 5, 0)), (180, 0, 0, 0, hit_word(0, 5, 1)),
              (182, 0, 1, 0, 8)]
    words += [(20 * xing - 3, 0, 1, 0, xing - 1) for xing in range(10, 16)]
    expect = model.run(small_record(writes, words, strobes=range(5, 400, 20)))
    lists = model.lanes[0].lists
    assert expect.enable_xings == [2]
    assert expect.link_counters[0]["UNLOCKED_DROPS"].lo == 6
    assert [lists[xing].dropped_options() for xing in range(2, 9)] == [[2], [2], [0], [2], [0], [0], [0]]
    assert [lists[xing].flags for xing in range(2, 9)] == [ERROR] * 3 + [ERROR | TRUNCATED, 0, 0, 0]
    assert lists[5].stored == [hit_word(0, 5, 0), hit_word(0, 5, 1)]
    assert all(lists[xing].exact and lists[xing].closed for xing in range(2, 9))


def relock_on_e_record(unlock, pre_drops=0, drops=2):
    """Link 0 locks on e (3, bcid 2) with its first header in cycle 28, stores three hits, unlocks in cycle 36 (35
    for a RESYNC write), drops hits from cycle 46, after the span in which a resync may land, relocks on e in cycle
    50 while h is still at e, stores one more hit and moves on to crossing 6 in cycle 56. h would pass 3 only at the
    strobe of cycle 75."""
    writes = [(1, ADDR["ORBIT_LEN"], 100, 0xF, 3), (2, ADDR["LATENCY"], 20, 0xF, 4),
              (3, ADDR["LATE_MARGIN"], 4, 0xF, 5), (20, ADDR["CTRL"], 1, 0xF, 23)]
    words = [(24 + index, 0, 0, 0, hit_word(0, 2, index)) for index in range(pre_drops)]
    words += [(28, 0, 1, 0, 2)] + [(30 + 2 * index, 0, 0, 0, hit_word(0, 3, index)) for index in range(3)]
    if unlock == "error":
        words.append((36, 0, 0, 1, 0))
    elif unlock == "order":
        # the successor of 3 with low bits 9 is crossing 10, after NOW
        words.append((36, 0, 1, 0, 9))
    else:
        writes.append((35, ADDR["RESYNC"], 1, 0xF, 37))
    words += [(46 + 2 * index, 0, 0, 0, hit_word(0, 3, 5 + index)) for index in range(drops)]
    words += [(50, 0, 1, 0, 2), (52, 0, 0, 0, hit_word(0, 3, 10)), (56, 0, 1, 0, 5)]
    words += [(10 * xing - 3, 0, 1, 0, xing - 1) for xing in range(7, 30)]
    return small_record(writes, words)


@pytest.mark.parametrize("unlock", ["error", "order", "resync"])
def test_relock_on_e_carries_the_drops_since_the_unlock(unlock):
    """The example of the specification: a link that locks on e with its first header, stores three hits, unlocks,
    drops two hits and relocks on e before h reaches it. The list of e keeps its three hits and the one stored after
    the relock, and gets both flags and a dropped count of 2. The skipped crossings 4 and 5 close clean."""
    model = Model(num_links=4)
    expect = model.run(relock_on_e_record(unlock))
    lists = model.lanes[0].lists
    assert expect.enable_xings == [3]
    assert expect.link_counters[0]["UNLOCKED_DROPS"].lo == 2
    assert expect.link_counters[0]["ERRORS"].lo == (0 if unlock == "resync" else 1)
    assert lists[3].stored == [hit_word(0, 3, index) for index in (0, 1, 2, 10)]
    assert lists[3].flags == ERROR | TRUNCATED
    assert lists[3].dropped_options() == [2]
    assert [lists[xing].flags for xing in (4, 5, 6)] == [0, 0, 0]
    assert [lists[xing].dropped_options() for xing in (4, 5, 6)] == [[0], [0], [0]]
    assert all(lists[xing].exact and lists[xing].closed for xing in (3, 4, 5, 6))

    trigger = Trigger(0, 0, command_word(1, 3, PHYS), 0)
    trigger.first, trigger.last = 3, 5
    trigger.lanes = model.lanes
    expectation = model.link_expectation(0, trigger)
    assert expectation.exact
    assert split_link_word(expectation.word) == {"link": 0, "data_error": 0, "flags": ERROR | TRUNCATED,
                                                "dropped": 2, "count": 4}


def test_first_lock_clears_and_relock_on_e_carries():
    """The same relock with two hits dropped before the first lock: those are counted in UNLOCKED_DROPS and go to
    no list, and the list of e takes only the two dropped after the unlock."""
    model = Model(num_links=4)
    expect = model.run(relock_on_e_record("error", pre_drops=2))
    lists = model.lanes[0].lists
    assert expect.link_counters[0]["UNLOCKED_DROPS"].lo == 4
    assert lists[3].flags == ERROR | TRUNCATED
    assert lists[3].dropped_options() == [2]
    assert lists[3].exact


def test_relock_on_e_with_nothing_dropped_keeps_the_error_flag():
    """A relock on e with no hit dropped since the unlock carries nothing, so the list of e keeps the error flag of
    the unlock and gets no truncated flag."""
    model = Model(num_links=4)
    expect = model.run(relock_on_e_record("error", drops=0))
    lists = model.lanes[0].lists
    assert expect.link_counters[0]["UNLOCKED_DROPS"].lo == 0
    assert lists[3].flags == ERROR
    assert lists[3].dropped_options() == [0]
    assert lists[3].stored == [hit_word(0, 3, index) for index in (0, 1, 2, 10)]
    assert lists[3].exact


def test_command_in_cycle_b_is_an_error():
    model = Model(num_links=4)
    record = small_record([(20, ADDR["CTRL"], 1, 0xF, 23)], [])
    record.commands = [(23, command_word(1, 0, PHYS), 0), (24, command_word(2, 0, PHYS), 0)]
    expect = model.run(record)
    assert len(expect.errors) == 1 and "cycle 23" in expect.errors[0]


def test_policer_readings_agree_on_a_clear_case():
    """POLICE_RATE 128 and POLICE_BURST 2: hits in four cycles in a row, the fourth finds half a token."""
    model = Model(num_links=4)
    model.regs["POLICE_RATE"] = 128
    model.regs["POLICE_BURST"] = 2
    lane = Lane(0)
    lane.start_police(0, 2)
    hit_list = lane.get_list(10)
    verdicts = [model.police(lane, hit_list, cycle) for cycle in range(1, 7)]
    assert verdicts == ["store", "store", "store", "drop", "drop", "drop"]
    # the next list starts afresh once the bucket has refilled
    later = lane.get_list(11)
    assert model.police(lane, later, 40) == "store"


def test_quota_cap_drop_is_certain():
    """A link with a cap of 2 cells per bank holding two certainly retained hits in that bank."""
    model = Model(num_links=4)
    model.e = 0
    model.now = 100
    model.cap[1] = 8
    model.reserve[1] = 0
    lane = model.lanes[1]
    older = lane.get_list(96)
    older.sent = older.stored = [1, 2]
    model.held[1][(96 + 1) % 4] = 2
    assert model.quota(1, lane.get_list(100)) == "drop"
    assert model.quota(1, lane.get_list(101)) == "store"


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-q"]))


def locked_until_six():
    """Register writes, and link 0's words while it is locked on e (2) and sends a header and a hit a crossing up
    to crossing 6."""
    writes = [(1, ADDR["ORBIT_LEN"], 100, 0xF, 3), (2, ADDR["LATENCY"], 20, 0xF, 4),
              (3, ADDR["LATE_MARGIN"], 4, 0xF, 5), (20, ADDR["CTRL"], 1, 0xF, 23)]
    words = []
    for xing in range(2, 7):
        start = 20 * xing - 15
        words += [(start + 7, 0, 1, 0, xing - 1), (start + 8, 0, 0, 0, hit_word(0, xing, 0))]
    return writes, words


def late_close_record(header_delay):
    """Link 0 locks on e (2) and sends a header and a hit a crossing up to crossing 6, then falls silent. With
    LATE_MARGIN 4 and strobes every 20 cycles, h passes 6 at the strobe of cycle 205, which starts crossing 11. The
    link's next header, header_delay cycles after that strobe, has the low bits of 11 and is followed by two hits
    and a header a crossing from 12 on."""
    writes, words = locked_until_six()
    start = 205 + header_delay
    words += [(start, 0, 1, 0, 10), (start + 1, 0, 0, 0, hit_word(0, 11, 0)), (start + 2, 0, 0, 0, hit_word(0, 11, 1))]
    words += [(20 * xing - 15 + 17, 0, 1, 0, xing - 1) for xing in range(12, 18)]
    return small_record(writes, words, strobes=range(5, 400, 20))


def test_header_in_the_lag_of_a_late_close_may_come_first():
    """A header two cycles after the strobe that takes h past the link's crossing may reach the link before h does,
    since h lags its strobe by up to 8 cycles. Either the late close unlocks the link and the header relocks it on
    11, closing 7 to 10 with error and truncated, or the header finds the link still locked and moves it to 11,
    skipping 7 to 10 as clean empty lists and closing 6 without the late flag. The model takes both."""
    model = Model(num_links=4)
    expect = model.run(late_close_record(2))
    lists = model.lanes[0].lists
    assert expect.enable_xings == [2]
    assert expect.link_counters[0]["UNLOCKED_DROPS"].lo == 0
    assert lists[6].flags == LATE and lists[6].header_first == (0, 0)
    assert [lists[xing].flags for xing in range(7, 11)] == [ERROR | TRUNCATED] * 4
    assert [lists[xing].header_first for xing in range(7, 11)] == [(0, 0)] * 4
    assert lists[11].stored == [hit_word(0, 11, 0), hit_word(0, 11, 1)]
    assert lists[11].flags == 0 and lists[11].header_first is None and lists[11].exact

    trigger = Trigger(0, 0, command_word(1, 7, PHYS), 0)
    trigger.first, trigger.last = 6, 8
    trigger.lanes = model.lanes
    expectation = model.link_expectation(0, trigger)
    hits = [hit_word(0, 6, 0)]
    assert check_link(expectation, link_word(0, LATE | ERROR | TRUNCATED, 0, 1), hits) == []
    assert check_link(expectation, link_word(0, 0, 0, 1), hits) == []
    # the two orders do not mix
    assert check_link(expectation, link_word(0, ERROR | TRUNCATED, 0, 1), hits)
    assert check_link(expectation, link_word(0, LATE, 0, 1), hits)

    trigger.first, trigger.last = 10, 12
    expectation = model.link_expectation(0, trigger)
    hits = [hit_word(0, 11, 0), hit_word(0, 11, 1)]
    assert check_link(expectation, link_word(0, ERROR | TRUNCATED, 2, 0), []) == []
    assert check_link(expectation, link_word(0, 0, 0, 2), hits) == []
    assert check_link(expectation, link_word(0, 0, 0, 1), hits[:1])


def test_header_after_the_lag_of_a_late_close_relocks():
    """The same header twelve cycles after the strobe comes after h has passed crossing 6, so the link is unlocked
    and the header relocks it on 11: 6 is late and 7 to 10 close with error and truncated, with no other order."""
    model = Model(num_links=4)
    model.run(late_close_record(12))
    lists = model.lanes[0].lists
    assert lists[6].flags == LATE and lists[6].header_first is None
    assert [lists[xing].flags for xing in range(7, 11)] == [ERROR | TRUNCATED] * 4
    assert all(lists[xing].header_first is None and lists[xing].exact for xing in range(6, 12))
    assert lists[11].stored == [hit_word(0, 11, 0), hit_word(0, 11, 1)]


def late_close_run_record():
    """Link 0 locks on e (2), sends a header and a hit a crossing up to crossing 6 and falls silent. It then sends
    the headers of 7, 8 and 9 two cycles after the strobes of cycles 205, 225 and 245, each of which takes h past
    the crossing the link is in, with two hits of 7 and of 8 in between, and catches up from 10 on."""
    writes, words = locked_until_six()
    for xing, start in ((7, 207), (8, 227)):
        words += [(start, 0, 1, 0, xing - 1), (start + 3, 0, 0, 0, hit_word(0, xing, 0)),
                  (start + 5, 0, 0, 0, hit_word(0, xing, 1))]
    words += [(247 + 2 * step, 0, 1, 0, xing - 1) for step, xing in enumerate(range(9, 14))]
    words += [(20 * xing - 8, 0, 1, 0, xing - 1) for xing in range(14, 18)]
    return small_record(writes, words, strobes=range(5, 400, 20))


def test_late_closes_in_one_window_race_their_headers_apart():
    """Three late closes in a row, each with a header in its lag. Each header may beat h or not, whatever the
    others did, since the link stands locked on the header's crossing either way. The part of window 6..8 thus
    ends at the first late close that h won, and every such mix is accepted."""
    model = Model(num_links=4)
    expect = model.run(late_close_run_record())
    lists = model.lanes[0].lists
    assert expect.enable_xings == [2]
    assert [lists[xing].flags for xing in (6, 7, 8)] == [LATE] * 3
    assert [lists[xing].race for xing in (6, 7, 8)] == [6, 7, 8]
    assert all(lists[xing].exact for xing in range(6, 10))
    assert lists[9].flags == 0 and lists[9].header_first is None

    trigger = Trigger(0, 0, command_word(1, 7, PHYS), 0)
    trigger.first, trigger.last = 6, 8
    trigger.lanes = model.lanes
    expectation = model.link_expectation(0, trigger)
    hits = [hit_word(0, 6, 0)] + [hit_word(0, xing, index) for xing in (7, 8) for index in (0, 1)]

    # h first at 6, at 7 or at 8, the later hits counted as dropped, or no late close at all
    assert check_link(expectation, link_word(0, LATE | TRUNCATED, 4, 1), hits[:1]) == []
    assert check_link(expectation, link_word(0, LATE | TRUNCATED, 2, 3), hits[:3]) == []
    assert check_link(expectation, link_word(0, LATE, 0, 5), hits) == []
    assert check_link(expectation, link_word(0, 0, 0, 5), hits) == []

    # hits past a late close, or a short part with no late flag
    assert check_link(expectation, link_word(0, LATE, 0, 3), hits[:3])
    assert check_link(expectation, link_word(0, TRUNCATED, 2, 3), hits[:3])
    assert check_link(expectation, link_word(0, 0, 0, 3), hits[:3])
