"""Region-of-interest accepts in the reference model, against the hand-worked cases."""

import json
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from akt_check import check_counters, check_fragment  # noqa: E402
from akt_model import Model, frame_commands  # noqa: E402
from akt_regs import (ADDR, OPCODE_ACCEPT, OPCODE_ROI_ACCEPT, PHYS, SPY, command_word,  # noqa: E402
                      header_word0)
from test_akt_model import CASES, build_record, decode_hit, number, small_record  # noqa: E402

ROI = 1 << 23
CMD_ERROR = 1 << 22
EXPIRED = 1 << 21


def roi_record(case, masks):
    """The case's record with each accept sent as a region-of-interest accept: its command word one cycle
    before and the mask beat in the accept's own cycle, so that the command is taken where the accept was.
    A mask of None leaves that accept as it is."""
    record = build_record(case)
    commands = []
    accepts = 0
    for cycle, word, low in record.commands:
        if word >> 60 != OPCODE_ACCEPT:
            commands.append((cycle, word, low))
            continue
        mask = masks[accepts % len(masks)]
        accepts += 1
        if mask is None:
            commands.append((cycle, word, low))
            continue
        roi_word = (word & ~(0xF << 60)) | (OPCODE_ROI_ACCEPT << 60)
        commands += [(cycle - 1, roi_word, low), (cycle, mask, 0)]
    record.commands = commands
    return record


def erroneous(mask, num_links):
    return mask == 0 or mask >> num_links != 0


def roi_words(words, mask, num_links):
    """The fragment of a region-of-interest accept, worked from the hand-written fragment of the same accept."""
    low_mask = mask & ((1 << num_links) - 1)
    if erroneous(mask, num_links):
        return [words[0] | ROI | CMD_ERROR | EXPIRED, words[1], words[2], num_links << 16, low_mask]
    if words[0] & EXPIRED:
        return [words[0] | ROI] + words[1:4] + [low_mask]
    parts = []
    position = 4
    for link in range(num_links):
        count = words[position] & 0xFFF
        if (mask >> link) & 1:
            parts.append(words[position:position + 1 + count])
        position += 1 + count
    hits = sum(len(part) - 1 for part in parts)
    return ([words[0] | ROI, words[1], words[2], (words[3] & ~0xFFFF) | hits, low_mask]
            + [word for part in parts for word in part])


MASK_SETS = {
    "one_link_each": lambda links: [1 << link for link in range(links)],
    "every_link": lambda links: [(1 << links) - 1],
    "mixed_with_accepts": lambda links: [0b0101, None, 0b1010, 0b0110, None, 0b1001],
    "erroneous": lambda links: [0, 1 << links, 1 << 63, command_word(5, 3, PHYS), 0b0011],
}


def converted(case, masks):
    """Each hand fragment turned into the one expected of the command sent in its place, per port."""
    record = roi_record(case, masks)
    order = []
    accepts = 0
    for cycle, opcode, trigger_class, bcid, trigger_id in case["commands"]:
        if opcode != OPCODE_ACCEPT:
            continue
        order.append((trigger_class, masks[accepts % len(masks)]))
        accepts += 1
    wanted = {PHYS: [], SPY: []}
    counts = {PHYS: 0, SPY: 0}
    num_links = case["build"]["num_links"]
    extra = {"ROI_ACCEPTS": 0, "CMD_ERRORS": 0, "EXPIRED": 0}
    for trigger_class, mask in order:
        key = "spy" if trigger_class == SPY else "phys"
        words = [number(word) for word in case["expect"][key][counts[trigger_class]]]
        counts[trigger_class] += 1
        if mask is None:
            wanted[trigger_class].append((words, False))
            continue
        extra["ROI_ACCEPTS"] += 1
        if erroneous(mask, num_links):
            extra["CMD_ERRORS"] += 0 if words[0] & CMD_ERROR else 1
            extra["EXPIRED"] += 0 if words[0] & EXPIRED else 1
        wanted[trigger_class].append((roi_words(words, mask, num_links), True))
    return record, wanted, extra


@pytest.mark.parametrize("masks", MASK_SETS, ids=list(MASK_SETS))
@pytest.mark.parametrize("path", CASES, ids=[path.stem for path in CASES])
def test_roi_fragments_from_hand_cases(path, masks):
    case = json.loads(path.read_text())
    num_links = case["build"]["num_links"]
    mask_list = MASK_SETS[masks](num_links)
    record, wanted, extra = converted(case, mask_list)
    expect = Model(**case["build"]).run(record)

    for cls in (PHYS, SPY):
        fragments = expect.fragments[cls]
        assert len(fragments) == len(wanted[cls])
        for fragment, (words, roi) in zip(fragments, wanted[cls]):
            assert check_fragment(fragment, words, num_links, decode_hit) == [], fragment.trigger.describe()
            if not roi:
                assert check_fragment(fragment, [words[0] | ROI] + words[1:4] + [0xF] + words[4:], num_links,
                                      decode_hit)
                continue
            for name, altered in roi_mutations(words, num_links):
                assert check_fragment(fragment, altered, num_links, decode_hit), (name, fragment.trigger.describe())

    hand = case["expect"]
    values = {name: number(value) for name, value in hand["global"].items()}
    for name, more in extra.items():
        values[name] = values.get(name, 0) + more
    link_values = [{name: counts[link] for name, counts in hand["links"].items()} for link in range(num_links)]
    assert check_counters(expect, values, link_values, num_links) == []
    wrong = dict(values, ROI_ACCEPTS=values["ROI_ACCEPTS"] + 1)
    assert check_counters(expect, wrong, link_values, num_links)


def roi_mutations(words, num_links):
    """Altered copies of a region-of-interest fragment, each of which the checker must refuse."""
    yield "flag cleared", [words[0] & ~ROI] + words[1:]
    yield "mask word changed", words[:4] + [words[4] ^ 1] + words[5:]
    yield "mask word dropped", [words[0] & ~ROI] + words[:4][1:] + words[5:]
    if words[0] & EXPIRED:
        return
    yield "hit count off", words[:3] + [words[3] + 1] + words[4:]
    mask = words[4]
    absent = [link for link in range(num_links) if not (mask >> link) & 1]
    if absent:
        # the part of a link outside the mask, placed in link order
        link = absent[0]
        extra = (link << 28) | 1
        hit = (link << 28) | 0x5A5
        position = 5
        for other in range(link):
            if (mask >> other) & 1:
                position += 1 + (words[position] & 0xFFF)
        yield "unmasked part", words[:position] + [extra, hit] + words[position:]


def test_mask_word_example():
    """The example of the specification: bcid 0xAB, id 7, links 1 and 4 of 16, and the same with bit 16 set."""
    transfers = [(10, 0x2000_00AB_0000_0007), (11, 0x0000_0000_0000_0012),
                 (20, 0x2000_00AB_0000_0007), (21, 0x0000_0000_0001_0012)]
    commands, held = frame_commands(transfers, 16)
    assert commands == [(11, 0x2000_00AB_0000_0007, 0x12), (21, 0x2000_00AB_0000_0007, 0x1_0012)]
    assert held is None
    model = Model(num_links=16)
    model.enabled = True
    good = model.command(11, commands[0][1], 0, mask=commands[0][2])
    bad = model.command(21, commands[1][1], 0, mask=commands[1][2])
    assert good.links == [1, 4] and not good.mask_error
    assert bad.mask_error and bad.cmd_error and bad.expired
    fragment = model.fragment(bad)
    assert fragment.expired_header[4] == 0x12
    assert fragment.expired_header[0] == header_word0(0xAB, 3, 1, PHYS, True, True, roi=True)
    assert model.glb["ROI_ACCEPTS"].lo == 2 and model.glb["ACCEPTS"].lo == 2
    assert model.glb["CMD_ERRORS"].lo == 1


def test_framing_of_beats():
    roi = command_word(1, 2, SPY, OPCODE_ROI_ACCEPT)
    accept = command_word(2, 2, PHYS)
    unknown = command_word(3, 2, PHYS, 3)
    transfers = [(1, accept), (2, roi), (3, 0x3), (4, unknown), (5, roi), (6, accept), (7, roi), (8, roi),
                 (9, roi)]
    commands, held = frame_commands(transfers, 4)
    # a command word where the mask belongs is the mask, and a command word may be left held
    assert commands == [(1, accept, None), (3, roi, 0x3), (4, unknown, None), (6, roi, accept), (8, roi, roi)]
    assert held == roi


def enabled_model(num_links=4):
    model = Model(num_links=num_links)
    writes = [(1, ADDR["ORBIT_LEN"], 100, 0xF, 3), (2, ADDR["LATENCY"], 20, 0xF, 4),
              (3, ADDR["LATE_MARGIN"], 4, 0xF, 5), (20, ADDR["CTRL"], 1, 0xF, 23)]
    return model, writes


def test_disable_between_beats_keeps_the_command_word():
    """Command word in cycle 100, disable with B = 153, enable with B = 403, mask beat in cycle 410: one trigger,
    taken in cycle 410 and expired, because the word was kept through the disable."""
    model, writes = enabled_model()
    writes += [(150, ADDR["CTRL"], 0, 0xF, 153), (400, ADDR["CTRL"], 1, 0xF, 403)]
    record = small_record(writes, [], strobes=range(5, 1200, 10))
    record.commands = [(100, command_word(9, 40, PHYS, OPCODE_ROI_ACCEPT), 0), (410, 0b0110, 25)]
    expect = model.run(record)
    assert expect.errors == []
    assert len(expect.triggers) == 1
    trigger = expect.triggers[0]
    assert (trigger.cycle, trigger.mask, trigger.links) == (410, 0b0110, [1, 2])
    assert expect.enable_xings == [3, 41]
    assert trigger.expired and "command word kept through a disable" in trigger.notes
    assert expect.global_counters["ACCEPTS"].lo == 1 and expect.global_counters["ROI_ACCEPTS"].lo == 1
    assert expect.held_word is None


def test_command_word_left_held_at_the_end():
    model, writes = enabled_model()
    record = small_record(writes, [], strobes=range(5, 400, 10))
    word = command_word(9, 30, PHYS, OPCODE_ROI_ACCEPT)
    record.commands = [(100, word, 0)]
    expect = model.run(record)
    assert expect.held_word == word and expect.triggers == []


def stall_trigger(word_cycle, mask_cycle, low_at_word, low_at_mask=0):
    """ORBIT_LEN 100 and LATENCY 20 make the limit 80 strobes, with a strobe every 10 cycles from cycle 5."""
    model, writes = enabled_model()
    record = small_record(writes, [], strobes=range(5, 3000, 10))
    now = (mask_cycle + 5) // 10
    record.commands = [(word_cycle, command_word(9, (now - 21) % 100, PHYS, OPCODE_ROI_ACCEPT), low_at_word),
                       (mask_cycle, 0b0001, low_at_mask)]
    return model.run(record).triggers[0]


def test_stall_count_runs_from_the_command_word():
    """The stall test uses the count at the command word plus every strobe until the mask beat."""
    assert "cmd_tready low too long" in stall_trigger(1500, 1501, 81).notes
    assert "cmd_tready low too long" in stall_trigger(1500, 1501, 90, low_at_mask=0).notes
    # 85 strobes while the master held the mask beat back
    assert "cmd_tready low too long" in stall_trigger(1500, 2352, 0).notes
    quick = stall_trigger(1500, 1501, 0)
    assert not quick.expired and not quick.expired_either, quick.notes
    # 79 strobes, one short of the limit, and 80, at it
    near = stall_trigger(1500, 2292, 0)
    assert near.low_strobes == 79 and not near.expired and not near.expired_either, near.notes
    at = stall_trigger(1500, 2302, 0)
    assert at.low_strobes == 80 and at.expired and "cmd_tready low too long" in at.notes
    # the strobes of the two transfer cycles are not counted
    edges = stall_trigger(1505, 2295, 0)
    assert edges.low_strobes == 78 and not edges.expired_either, edges.notes


def stall_accept(low_strobes):
    model, writes = enabled_model()
    record = small_record(writes, [], strobes=range(5, 3000, 10))
    now = (1500 + 5) // 10
    record.commands = [(1500, command_word(9, (now - 21) % 100, PHYS), low_strobes)]
    return model.run(record).triggers[0]


@pytest.mark.parametrize("low_strobes, expired", [(78, False), (79, False), (80, True), (81, True)])
def test_accept_expires_at_the_stall_limit(low_strobes, expired):
    """With ORBIT_LEN 100 and LATENCY 20 an accept taken after 80 strobes with cmd_tready low is expired, and one
    taken after 79 is not. Neither may go the other way."""
    trigger = stall_accept(low_strobes)
    assert trigger.expired == expired and not trigger.expired_either, trigger.notes
    assert ("cmd_tready low too long" in trigger.notes) == expired


def test_reset_discards_the_command_word():
    """A new model is a new reset period: a mask beat first in it is a command word of opcode 0, unknown."""
    model, writes = enabled_model()
    record = small_record(writes, [], strobes=range(5, 400, 10))
    record.commands = [(100, 0b0011, 0), (101, command_word(4, 5, PHYS), 0)]
    expect = model.run(record)
    assert expect.global_counters["CMD_UNKNOWN"].lo == 1
    assert expect.global_counters["ACCEPTS"].lo == 1 and expect.global_counters["ROI_ACCEPTS"].lo == 0


def test_erroneous_mask_with_bad_bcid_counts_once():
    model, writes = enabled_model()
    record = small_record(writes, [], strobes=range(5, 400, 10))
    record.commands = [(100, command_word(4, 200, SPY, OPCODE_ROI_ACCEPT), 0), (101, 0, 0)]
    expect = model.run(record)
    assert expect.global_counters["CMD_ERRORS"].lo == 1 and expect.global_counters["EXPIRED"].lo == 1
    fragment = expect.fragments[SPY][0]
    assert fragment.expired_header[0] & (ROI | CMD_ERROR | EXPIRED) == ROI | CMD_ERROR | EXPIRED
    assert fragment.expired_header[4] == 0


def unloaded_record(commands):
    """Strobes every 10 cycles from cycle 5 with the only BC0 in cycle 305, so that the counter is not loaded
    before it. Crossing n then has bcid (n - 31) mod 100, and NOW 240 (cycle 2395 on) is bcid 9 of orbit 2."""
    _, writes = enabled_model()
    record = small_record(writes, [], strobes=range(5, 2500, 10))
    record.strobes = [(cycle, int(cycle == 305)) for cycle, _ in record.strobes]
    record.commands = commands
    return record


def test_command_errors_before_the_counter_loads():
    """A bcid not below ORBIT_LEN is a command error whether the counter is loaded or not, and an accept with a
    bad bcid and an erroneous mask counts once. A good bcid before the load is only expired."""
    commands = [(100, command_word(1, 100, PHYS), 0), (110, command_word(2, 4095, SPY), 0),
                (120, command_word(3, 40, PHYS), 0),
                (129, command_word(4, 120, PHYS, OPCODE_ROI_ACCEPT), 0), (130, 0b0011, 0),
                (139, command_word(5, 7, SPY, OPCODE_ROI_ACCEPT), 0), (140, 0, 0),
                (149, command_word(6, 200, PHYS, OPCODE_ROI_ACCEPT), 0), (150, 0, 0),
                (2420, command_word(7, 100, PHYS), 0)]
    model = Model(num_links=4)
    expect = model.run(unloaded_record(commands))
    assert expect.errors == []
    counters = expect.global_counters
    assert (counters["CMD_ERRORS"].lo, counters["CMD_ERRORS"].hi) == (6, 6)
    assert (counters["EXPIRED"].lo, counters["EXPIRED"].hi) == (7, 7)
    assert counters["ACCEPTS"].lo == 7 and counters["ROI_ACCEPTS"].lo == 3
    assert [trigger.cmd_error for trigger in expect.triggers] == [True, True, False, True, True, True, True]
    assert all(trigger.expired for trigger in expect.triggers)
    # the bcid field keeps the accept's bcid and the orbit word is zero
    words = {fragment.trigger.trigger_id: fragment.expired_header
             for cls in (PHYS, SPY) for fragment in expect.fragments[cls]}
    assert words[1][:4] == [header_word0(100, 3, 1, PHYS, True, True), 1, 0, 4 << 16]
    assert words[2][:4] == [header_word0(4095, 3, 1, SPY, True, True), 2, 0, 4 << 16]
    assert words[3][:4] == [header_word0(40, 3, 1, PHYS, True, False), 3, 0, 4 << 16]
    assert words[4] == [header_word0(120, 3, 1, PHYS, True, True, roi=True), 4, 0, 4 << 16, 0b0011]
    assert words[7][:4] == [header_word0(100, 3, 1, PHYS, True, True), 7, 0, 4 << 16]


def test_erroneous_mask_carries_the_orbit_of_t():
    """Header word 2 of an erroneous mask is the orbit of t: bcid 5 at bcid 9 of orbit 2 is in orbit 2, and bcid 50
    at bcid 10 in orbit 1. The checker compares it."""
    commands = [(2402, command_word(8, 5, PHYS, OPCODE_ROI_ACCEPT), 0), (2403, 0, 0),
                (2412, command_word(9, 50, SPY, OPCODE_ROI_ACCEPT), 0), (2413, 1 << 4, 0)]
    model = Model(num_links=4)
    expect = model.run(unloaded_record(commands))
    assert expect.errors == []
    phys, spy = expect.fragments[PHYS][0], expect.fragments[SPY][0]
    assert phys.expired_header == [header_word0(5, 3, 1, PHYS, True, True, roi=True), 8, 2, 4 << 16, 0]
    assert spy.expired_header == [header_word0(50, 3, 1, SPY, True, True, roi=True), 9, 1, 4 << 16, 0]
    assert check_fragment(phys, list(phys.expired_header), 4) == []
    wrong = list(phys.expired_header)
    wrong[2] = 0
    assert check_fragment(phys, wrong, 4) == ["header word 2 0x00000000, expected 0x00000002"]
