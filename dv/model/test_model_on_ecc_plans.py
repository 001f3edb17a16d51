"""The model on the bank-error test's plan, fed an ideal record: every arm must land on one known write and
the fragments must show the planned outcomes."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "top"))

from akt_check import check_fragment  # noqa: E402
from akt_ecc import FILLER, trailer_word  # noqa: E402
from akt_ecc_traffic import bank_error_plan, free_list_plan  # noqa: E402
from akt_model import Model, Record  # noqa: E402
from akt_regs import ADDR, PHYS, SPY, split_link_word  # noqa: E402
from akt_traffic import decode_hit  # noqa: E402


def ideal_record(scenario, idle_arm, arms, readout=300):
    record = Record()
    stimulus = scenario.stimulus
    record.strobes = [(cycle, stimulus.bc0[cycle]) for cycle in range(stimulus.cycles) if stimulus.strobe[cycle]]
    record.words = stimulus.records()
    writes = [("ORBIT_LEN", scenario.orbit_len), ("LATENCY", scenario.latency),
              ("WINDOW", scenario.window | (scenario.offset << 8)), ("LATE_MARGIN", scenario.late_margin)]
    record.writes = [(10 + 5 * index, ADDR[name], value, 0xF, 12 + 5 * index)
                     for index, (name, value) in enumerate(writes)]
    record.writes.append((40, ADDR["ECC_INJECT"], idle_arm, 0xF, 42))
    enable = scenario.bc0_cycle + 20
    record.writes.append((enable, ADDR["CTRL"], 1, 0xF, enable + 2))
    for _, word, cycle in arms:
        record.writes.append((cycle + 3, ADDR["ECC_INJECT"], word, 0xF, cycle + 5))
    record.writes.sort()
    ends = {PHYS: [], SPY: []}
    for cycle, word in scenario.triggers.items:
        record.commands.append((cycle, word, 0))
        cls = (word >> 59) & 1
        ends[cls].append(cycle + readout)
    record.fragment_ends = ends
    return record


def ideal_words(fragment):
    words = list(fragment.header)
    for link in fragment.links:
        assert link.exact, link.note
        words += [link.word] + link.hits
    words += [FILLER] * fragment.fillers
    if fragment.trailer_mask:
        words.append(trailer_word(fragment.trailer_mask))
    return words


def test_bank_error_plan():
    scenario, idle_arm, arms = bank_error_plan(16, 60)
    expect = Model(16).run(ideal_record(scenario, idle_arm, arms))
    assert expect.errors == []
    targets = [(injection.target[0].link, injection.target[0].xing, injection.target[1])
               for injection in expect.injections]
    # link 2's first hit, the link of cells 3 and 70, the last cell of six, hits 3 and 66, the link of cell 1
    assert targets == [(2, 3, 0), (2, 6, 3), (2, 10, 70), (4, 13, 5), (6, 16, 3), (8, 19, 66), (10, 22, 1)]
    phys = expect.fragments[PHYS]
    outcomes = [(fragment.trailer_mask, fragment.fillers) for fragment in phys]
    assert outcomes == [(1 << 2, 0), (1 << 2, 101), (1 << 2, 0), (0, 0), (0, 0), (1 << 8, 0), (0, 0)]
    early = split_link_word(phys[1].links[2].word)
    assert early == {"link": 2, "flags": 1, "data_error": 1, "dropped": 101, "count": 4}
    late = phys[2].links[2]
    assert split_link_word(late.word)["count"] == 105 and late.hits[5 + 71:] == [FILLER] * 29
    assert expect.fragments[SPY][0].fillers == 101
    for fragment in phys + expect.fragments[SPY]:
        assert check_fragment(fragment, ideal_words(fragment), 16, decode_hit) == []
    counters = expect.bank_counters
    assert counters[5]["DATA_UNCORRECTABLE"].lo == 1
    assert counters[8]["POINTER_UNCORRECTABLE"].lo == counters[8]["POINTER_UNCORRECTABLE"].hi == 2
    assert counters[12]["POINTER_UNCORRECTABLE"].lo == 1
    assert counters[1]["POINTER_UNCORRECTABLE"].lo == 1
    assert counters[6]["DATA_CORRECTED"].lo == 1
    assert counters[11]["DATA_UNCORRECTABLE"].lo == 1
    assert counters[0]["POINTER_CORRECTED"].lo == 1


def test_free_list_plan():
    links = 4
    scenario, bank, idle_arm, _, _ = free_list_plan(links, 62)
    model = Model(links)
    expect = model.run(ideal_record(scenario, idle_arm, []))
    assert expect.errors == []
    hit_list, index = expect.injections[0].target
    assert ((hit_list.xing + hit_list.link) % links, hit_list.xing, index) == (bank, 12, 0)
    fragment = expect.fragments[PHYS][0]
    part = split_link_word(fragment.links[hit_list.link].word)
    # the rest of the list and the link's list of crossing 13 are left out
    assert part["count"] == 1 and part["data_error"] == 1 and fragment.fillers == 11 + 12
    # one walk and one pop of the bad link. Which cells the bank hands out first is left open, so the pop
    # may come as soon as the list is collected, and the model loses count of the bank's cells from there
    counter = expect.bank_counters[bank]["POINTER_UNCORRECTABLE"]
    assert (counter.lo, counter.hi) == (1, 2)
    assert model.banks[bank].retired_from is not None


def test_free_list_single_error_is_popped_once():
    links = 16
    scenario, bank, single, _, _ = free_list_plan(links, 64, bits=(14,), background=14, busy_banks=(1, 2))
    model = Model(links)
    expect = model.run(ideal_record(scenario, single, []))
    assert expect.errors == []
    fragment = expect.fragments[PHYS][0]
    assert not fragment.trailer_mask and not fragment.fillers
    # certain once 2049 cells have been handed out, whichever cells go first
    counter = expect.bank_counters[bank]["POINTER_CORRECTED"]
    assert (counter.lo, counter.hi) == (2, 2)
    assert expect.retired[bank] == (0, 0)
