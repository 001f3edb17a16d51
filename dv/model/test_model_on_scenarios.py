"""The model on the testbench's own scenarios, fed an ideal record, must predict exact fragments."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "top"))

from akt_check import check_fragment, words_to_beats, beats_to_words  # noqa: E402
from akt_model import Model, Record  # noqa: E402
from akt_regs import ADDR, PHYS, SPY, header_word3  # noqa: E402
from akt_scenario import Scenario  # noqa: E402
from akt_traffic import decode_hit  # noqa: E402


def ideal_record(scenario, enable_cycle, readout=300):
    """Writes before the first BC0, every accept taken when offered, each fragment done readout cycles later."""
    record = Record()
    stimulus = scenario.stimulus
    record.strobes = [(cycle, stimulus.bc0[cycle]) for cycle in range(stimulus.cycles) if stimulus.strobe[cycle]]
    record.words = stimulus.records()
    writes = [("ORBIT_LEN", scenario.orbit_len), ("LATENCY", scenario.latency),
              ("WINDOW", scenario.window | (scenario.offset << 8)), ("LATE_MARGIN", scenario.late_margin)]
    record.writes = [(10 + 5 * index, ADDR[name], value, 0xF) for index, (name, value) in enumerate(writes)]
    record.writes.append((enable_cycle, ADDR["CTRL"], 1, 0xF))
    cycle = 0
    ends = {PHYS: [], SPY: []}
    for earliest, word in scenario.triggers.items:
        cycle = max(cycle + 1, earliest)
        record.commands.append((cycle, word, 0))
        cls = (word >> 59) & 1
        ends[cls].append(max(cycle + readout, ends[cls][-1] + 1 if ends[cls] else 0))
    record.fragment_ends = ends
    return record


def ideal_words(fragment, num_links):
    if fragment.must_expire:
        return list(fragment.expired_header)
    words = list(fragment.header[:3])
    body = []
    total = 0
    for link in fragment.links:
        assert link.exact, link.note
        body += [link.word] + link.hits
        total += len(link.hits)
    return words + [header_word3(total, num_links)] + body


def run(num_links, seed, **options):
    scenario = Scenario(num_links, 7000, seed, orbit_len=300, latency=40, **options)
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.trigger_start(enable_cycle), 5200, mean_spacing=120, spy_fraction=0.3)
    scenario.build(hits_until_cycle=5500)
    expect = Model(num_links).run(ideal_record(scenario, enable_cycle))
    return scenario, expect


def test_main_path_scenarios_are_exact():
    for num_links, seed in ((16, 1), (8, 2), (4, 3)):
        scenario, expect = run(num_links, seed)
        fragments = expect.fragments[PHYS] + expect.fragments[SPY]
        assert len(fragments) > 20
        for fragment in fragments:
            assert not fragment.must_expire and not fragment.may_expire, fragment.trigger.notes
            words = ideal_words(fragment, num_links)
            unpacked, errors = beats_to_words(words_to_beats(words))
            assert errors == [] and unpacked == words
            assert check_fragment(fragment, words, num_links, decode_hit) == []
        assert not expect.notes
        for link in range(num_links):
            counters = expect.link_counters[link]
            stored = counters["HITS_STORED"]
            assert stored.lo == stored.hi
            for name in ("QUOTA_DROPS", "POLICE_DROPS", "OVERFLOW_DROPS", "LATE_HITS", "ERRORS"):
                assert counters[name].hi == 0, (link, name)
            # every hit sent from the lock on is stored
            assert stored.lo + counters["UNLOCKED_DROPS"].lo - expect.headers_dropped[link].lo == expect.hits_sent[link]


def test_every_fragment_hit_is_in_its_window():
    scenario, expect = run(16, 4)
    for fragment in expect.fragments[PHYS]:
        first, last = fragment.trigger.first, fragment.trigger.last
        for link in fragment.links:
            for hit in link.hits:
                hit_link, bits, _ = decode_hit(hit)
                assert hit_link == link.link
                assert bits in {xing & 0x1FF for xing in range(first, last + 1)}


if __name__ == "__main__":
    import pytest
    sys.exit(pytest.main([__file__, "-q"]))


def test_disable_and_enable_again():
    scenario = Scenario(16, 7000, 9, orbit_len=300, latency=40)
    enable_cycle = scenario.bc0_cycle + 20
    scenario.poisson(scenario.trigger_start(enable_cycle), 2380, mean_spacing=120)
    scenario.poisson(scenario.trigger_start(3300), 5200, mean_spacing=120)
    scenario.build(hits_until_cycle=5500)
    record = ideal_record(scenario, enable_cycle)
    record.writes += [(2400, ADDR["CTRL"], 0, 0xF), (2410, ADDR["LATENCY"], 41, 0xF), (3300, ADDR["CTRL"], 1, 0xF)]
    record.writes.sort()
    expect = Model(16).run(record)
    responses = [response for _, _, _, response in expect.write_responses]
    assert responses[-3:] == [0, 2, 0]
    assert len(expect.enable_xings) == 2
    for fragment in expect.fragments[PHYS] + expect.fragments[SPY]:
        assert not fragment.must_expire and not fragment.may_expire, fragment.trigger.notes
        assert check_fragment(fragment, ideal_words(fragment, 16), 16, decode_hit) == []
