"""Hand-worked cases of the pixel monitors in the reference model: masking, the map and hot-pixel detection."""

import json
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from akt_check import (check_counters, check_fragment, check_map, check_monitor_counters,  # noqa: E402
                       check_monitor_reads, check_monitor_write_timing)
from akt_model import Lane, Model, Record, Trigger  # noqa: E402
from akt_monitor import (CONFIRM_CYCLES, COUNT_MAX, COUNTER_MAX, DEFERRED, EMPTY, Tally,  # noqa: E402
                         table_insert, table_write)
from akt_regs import (ADDR, LINK_COUNTERS, MASK_AUTOMATIC, MASK_VALID, MONITOR_ADDR, OKAY,  # noqa: E402
                      OPCODE_ROI_ACCEPT, PHYS, SLVERR, TRUNCATED, command_word, header_word0, header_word3,
                      link_word, mask_addr, mask_count_addr, mask_entry_word, monitor_counter_addr, occ_addr,
                      pixel_of, region_of)
from test_akt_model import build_record, decode_hit  # noqa: E402

FIRST_STROBE = 5
HEADER_DELAY = 2
ORBIT_LEN = 100


def hit(chip, column, row, tot=0, flags=0):
    return (chip << 28) | (column << 19) | (row << 9) | (tot << 5) | flags


class Bench:
    """Four links and a strobe every period cycles with BC0 at the first, so that NOW = x from the strobe of
    crossing x on. The block is enabled with e = 1, WINDOW 3 and OFFSET 1, and every link sends the header of
    crossing x HEADER_DELAY cycles after its strobe, then its hits one a cycle."""

    def __init__(self, xings=40, num_links=4, period=10):
        self.num_links = num_links
        self.xings = xings
        self.period = period
        self.hits = {}
        self.writes = []
        self.commands = []
        self.ends = []
        self.write(0, "ORBIT_LEN", ORBIT_LEN)
        self.write(1, "LATENCY", 20)
        self.write(2, "LATE_MARGIN", 4)
        self.write(3, "CTRL", 1)

    def strobe_cycle(self, xing):
        return FIRST_STROBE + self.period * (xing - 1)

    def header_cycle(self, xing):
        return self.strobe_cycle(xing) + HEADER_DELAY

    def write(self, cycle, register, data, b=None):
        if isinstance(register, str):
            register = ADDR[register] if register in ADDR else MONITOR_ADDR[register]
        self.writes.append((cycle, register, data, 0xF, cycle + 2 if b is None else b))

    def send(self, link, xing, hits):
        self.hits.setdefault((link, xing), []).extend(hits)

    def accept(self, xing, trigger_id, mask=None):
        """A physics accept of the window xing - 1 .. xing + 1, sent once those crossings are closed."""
        cycle = self.strobe_cycle(xing + 4)
        opcode = 1 if mask is None else OPCODE_ROI_ACCEPT
        self.commands.append((cycle, command_word(trigger_id, (xing - 1) % ORBIT_LEN, PHYS, opcode), 0))
        if mask is not None:
            self.commands.append((cycle + 1, mask, 0))
        self.ends.append(cycle + 60)

    def hit_cycle(self, link, xing, index):
        return self.header_cycle(xing) + 1 + index

    def record(self):
        record = Record()
        record.strobes = [(self.strobe_cycle(xing), int(xing == 1)) for xing in range(1, self.xings + 1)]
        for xing in range(1, self.xings + 1):
            for link in range(self.num_links):
                record.words.append((self.header_cycle(xing), link, 1, 0, (xing - 1) % ORBIT_LEN))
                for index, value in enumerate(self.hits.get((link, xing), [])):
                    record.words.append((self.hit_cycle(link, xing, index), link, 0, 0, value))
        record.words.sort(key=lambda word: (word[0], word[1]))
        record.writes = sorted(self.writes)
        record.commands = sorted(self.commands)
        record.fragment_ends = {PHYS: list(self.ends), 1: []}
        return record

    def run(self, **options):
        model = Model(num_links=self.num_links, monitors=True, **options)
        expect = model.run(self.record())
        return model, expect


def fragment_words(xing, trigger_id, parts, num_links=4, extra=(), roi=False, clustered=False, masked=False):
    """A fragment of the window around xing: parts maps each carried link to (flags, dropped, words)."""
    words = []
    for link, (flags, dropped, hits) in sorted(parts.items()):
        words += [link_word(link, flags, dropped, len(hits))] + list(hits)
    total = sum(len(hits) for _, _, hits in parts.values())
    bcid, orbit = (xing - 1) % ORBIT_LEN, (xing - 1) // ORBIT_LEN
    header = [header_word0(bcid, 3, 1, PHYS, False, False, roi, clustered, masked), trigger_id, orbit,
              header_word3(total, num_links)]
    return header + list(extra) + words


def empty_parts(num_links=4):
    return {link: (0, 0, []) for link in range(num_links)}


def counter(model, link, name):
    return model.monitor.links[link].counters[name].final()


# Mask
A, B, C, D = hit(1, 10, 10), hit(1, 20, 10), hit(1, 30, 10), hit(1, 40, 10)
P = hit(3, 100, 200)


def test_masking_from_the_bvalid_cycle_of_the_write():
    """The entry of P is written in the middle of crossing 10 of link 1, with BVALID first high in the cycle of
    its fourth hit. The second P of the crossing and the one of crossing 11 are masked, the first is stored, and
    the masked flag adds the masked-links word without ending the part."""
    bench = Bench()
    bench.write(1, "MASK_LINKS", 0b0010)
    bench.send(1, 10, [A, P, B, P, C])
    bench.send(1, 11, [P, D])
    b_cycle = bench.hit_cycle(1, 10, 3)
    bench.write(b_cycle - 3, mask_addr(1, 0), mask_entry_word(pixel_of(P)), b=b_cycle)
    bench.accept(11, 0x40)
    model, expect = bench.run()
    assert expect.errors == []
    assert expect.write_responses[-1][3] == OKAY

    parts = empty_parts()
    parts[1] = (0, 0, [A, P, B, C, D])
    words = fragment_words(11, 0x40, parts, extra=[0b0010], masked=True)
    fragment = expect.fragments[PHYS][0]
    assert check_fragment(fragment, words, 4) == []
    assert fragment.header[3] == header_word3(5, 4)

    # without the word, with another link named, or with a masked hit delivered
    unmarked = fragment_words(11, 0x40, parts)
    assert check_fragment(fragment, unmarked, 4)
    assert check_fragment(fragment, fragment_words(11, 0x40, parts, extra=[0b0011], masked=True), 4)
    parts[1] = (0, 0, [A, P, B, P, C, D])
    assert check_fragment(fragment, fragment_words(11, 0x40, parts, extra=[0b0010], masked=True), 4)

    assert counter(model, 1, "MASKED_HITS") == (2, 2)
    assert model.monitor.links[1].entry_counts[0].final() == (2, 2)
    assert model.monitor.links[1].tapped.final() == (5, 5)
    # stored + dropped + masked = sent, and the link counters account for the unmasked hits only
    values = [{name: 0 for name in LINK_COUNTERS} for _ in range(4)]
    values[1]["HITS_STORED"] = 5
    assert check_counters(expect, {}, values, 4) == []


def test_masked_list_then_a_truncated_one():
    """With POLICE_RATE 0 and POLICE_BURST 1 link 2 has one token. The masked P of crossing 10 takes none, so Q
    is stored. Both hits of crossing 11 are policed, which ends the part, and crossing 12's hit is added to the
    dropped count."""
    bench = Bench()
    bench.write(0, "POLICE_RATE", 0)
    bench.write(1, "POLICE_BURST", 1)
    bench.write(2, "MASK_LINKS", 0b0100)
    bench.write(2, mask_addr(2, 5), mask_entry_word(pixel_of(P)))
    bench.send(2, 10, [P, A])
    bench.send(2, 11, [B, C])
    bench.send(2, 12, [D])
    bench.accept(11, 0x41)
    model, expect = bench.run()
    assert expect.errors == []
    parts = empty_parts()
    parts[2] = (TRUNCATED, 3, [A])
    words = fragment_words(11, 0x41, parts, extra=[0b0100], masked=True)
    assert check_fragment(expect.fragments[PHYS][0], words, 4) == []
    assert expect.link_counters[2]["POLICE_DROPS"].lo == 3
    assert counter(model, 2, "MASKED_HITS") == (1, 1)
    assert model.monitor.links[2].entry_counts[5].final() == (1, 1)


CLUSTER = [hit(2, 10, 20, 3), hit(2, 11, 21, 4), hit(2, 13, 20, 2), hit(2, 12, 20, 5)]
CLUSTER_WORDS = [0x205029FF, 0x00303081, 0x20682840]


def test_roi_cluster_and_masked_words_in_order():
    """A region-of-interest accept for links 1 and 2, link 1 clustered. Its masked hit would have joined the
    first cluster had it reached the finder. The header words run 0 to 3, the mask word, the cluster mask word
    and the masked-links word."""
    bench = Bench()
    middle = hit(2, 12, 21, 7)
    bench.write(0, "MASK_LINKS", 0b0110)
    bench.write(1, mask_addr(1, 0), mask_entry_word(pixel_of(middle)))
    bench.write(2, mask_addr(2, 0), mask_entry_word(pixel_of(P)))
    bench.send(1, 10, CLUSTER[:1] + [middle] + CLUSTER[1:])
    bench.send(2, 11, [P, A])
    bench.accept(11, 0x42, mask=0b0110)
    model, expect = bench.run(cluster_links=[1])
    assert expect.errors == []
    parts = {1: (0, 0, CLUSTER_WORDS), 2: (0, 0, [A])}
    words = fragment_words(11, 0x42, parts, extra=[0b0110, 0b0010, 0b0110], roi=True, clustered=True, masked=True)
    fragment = expect.fragments[PHYS][0]
    assert check_fragment(fragment, words, 4) == []
    swapped = words[:5] + [words[6], words[5]] + words[7:]
    assert check_fragment(fragment, swapped, 4)


def test_link_left_out_of_the_roi_is_not_named():
    bench = Bench()
    bench.write(0, "MASK_LINKS", 0b0100)
    bench.write(2, mask_addr(2, 0), mask_entry_word(pixel_of(P)))
    bench.send(2, 11, [P, A])
    bench.accept(11, 0x43, mask=0b0001)
    _, expect = bench.run()
    words = fragment_words(11, 0x43, {0: (0, 0, [])}, extra=[0b0001], roi=True)
    assert check_fragment(expect.fragments[PHYS][0], words, 4) == []


def test_duplicate_pixel_refused():
    bench = Bench(xings=5)
    pixel = pixel_of(P)
    bench.write(10, mask_addr(0, 0), mask_entry_word(pixel))
    bench.write(20, mask_addr(0, 1), mask_entry_word(pixel))
    bench.write(30, mask_addr(0, 0), mask_entry_word(pixel))
    bench.write(40, mask_addr(1, 1), mask_entry_word(pixel))
    bench.write(50, mask_addr(0, 2), 0x12)
    bench.write(60, mask_addr(0, 2), MASK_VALID | (1 << 23) | 5)
    bench.write(70, mask_addr(0, 2), MASK_VALID | MASK_AUTOMATIC | 5)
    bench.write(80, mask_count_addr(0, 2), 0)
    bench.write(90, occ_addr(0, 2), 0)
    bench.write(100, monitor_counter_addr(0, "MAP_MISSED"), 0)
    bench.write(110, mask_addr(4, 0), mask_entry_word(5))
    bench.write(120, mask_addr(0, 0), 0)
    bench.write(130, mask_addr(0, 1), mask_entry_word(pixel))
    model, expect = bench.run()
    responses = [response for _, _, _, response in expect.write_responses[4:]]
    assert responses == [OKAY, SLVERR, OKAY, OKAY, SLVERR, SLVERR, OKAY, SLVERR, SLVERR, SLVERR, SLVERR, OKAY,
                         OKAY]
    monitor = model.monitor.links[0]
    assert monitor.table[0] == EMPTY and monitor.table[1] == (True, False, pixel)
    # AUTOMATIC is ignored on a write
    assert monitor.table[2] == (True, False, 5)


def test_mask_write_response_within_eight_cycles():
    model = Model(num_links=4, monitors=True)
    writes = [(10, mask_addr(1, 3), 0, 0xF, 18), (20, mask_addr(1, 3), 0, 0xF, 29),
              (30, MONITOR_ADDR["MASK_LINKS"], 0, 0xF, 60)]
    assert check_monitor_write_timing(model, writes) == [
        f"write of {mask_addr(1, 3):#06x} taken in cycle 20 raised BVALID in cycle 29"]


def test_write_wins_over_an_insert_of_the_same_cycle():
    model = Model(num_links=4, monitors=True)
    monitor = model.monitor
    assert monitor.write(100, 102, ("MASK", 0, 0), mask_entry_word(7)) == DEFERRED
    monitor.schedule(102, monitor.insert, 0, 9, 101, order=-0.5)
    model.apply_pending(103, 0)
    assert monitor.links[0].table[:2] == [(True, False, 7), (True, True, 9)]
    assert monitor.responses[0]["response"] == OKAY

    # an insert of the pixel the write sets is dropped, and counts nothing
    monitor.write(200, 202, ("MASK", 0, 3), mask_entry_word(11))
    monitor.schedule(202, monitor.insert, 0, 11, 201, order=-0.5)
    model.apply_pending(203, 0)
    assert monitor.links[0].table[2:4] == [EMPTY, (True, False, 11)]
    assert counter(model, 0, "HOT_MASKED") == (1, 1)
    assert model.expect.errors == []


def test_write_in_the_span_of_an_insert():
    """An insert lands anywhere in its span. A write to the entry it takes gives another table in each order,
    which the model reports. A write elsewhere gives the same table either way."""
    model = Model(num_links=4, monitors=True)
    monitor = model.monitor
    monitor.schedule(101, monitor.insert, 0, 9, 100, order=-0.5)
    monitor.write(102, 104, ("MASK", 0, 5), mask_entry_word(3))
    model.apply_pending(120, 0)
    assert model.expect.errors == []
    assert monitor.links[0].table[0] == (True, True, 9)

    monitor.schedule(201, monitor.insert, 1, 9, 200, order=-0.5)
    monitor.write(201, 203, ("MASK", 1, 0), mask_entry_word(3))
    model.apply_pending(220, 0)
    assert len(model.expect.errors) == 1 and "order changes the outcome" in model.expect.errors[0]


def test_table_rules():
    table = [EMPTY] * 16
    table, response = table_write(table, 4, mask_entry_word(1))
    assert response == OKAY
    assert table_write(table, 5, mask_entry_word(1))[1] == SLVERR
    assert table_write(table, 4, mask_entry_word(1))[1] == OKAY
    table, outcome = table_insert(table, 2)
    assert outcome == 0
    assert table_insert(table, 1)[1] == "present"
    full = [(True, False, index + 10) for index in range(16)]
    assert table_insert(full, 2) == (full, "full")


def test_hot_clear_frees_automatic_entries():
    model = Model(num_links=4, monitors=True)
    monitor = model.monitor
    monitor.write(10, 12, ("MASK", 2, 0), mask_entry_word(5))
    monitor.schedule(20, monitor.insert, 2, 6, 10, order=-0.5)
    monitor.schedule(20, monitor.insert, 3, 6, 10, order=-0.5)
    model.apply_pending(40, 0)
    links = monitor.links
    links[2].entry_counts[1].add(45, 50)
    assert monitor.write(60, 62, ("HOT_CLEAR", None, None), 0b0100) == OKAY
    model.apply_pending(70, 0)
    assert links[2].table[:2] == [(True, False, 5), EMPTY]
    assert links[3].table[0] == (True, True, 6)
    assert links[2].entry_counts[1].final() == (0, 0)
    # a read shows the confirmation due at the strobe in cycle 10 from cycle 42 on, and may show it before
    assert links[2].words[1].values(15, 16) == {0}
    assert links[2].words[1].values(30, 31) == {mask_entry_word(6, automatic=True), 0}
    assert links[2].words[1].values(42, 61) == {mask_entry_word(6, automatic=True)}
    assert links[2].words[1].values(42, 63) == {mask_entry_word(6, automatic=True), 0}
    assert links[2].words[1].values(63, 70) == {0}
    assert monitor.write(80, 82, ("HOT_CLEAR", None, None), 0b10000) == SLVERR


# Saturation
def test_entry_and_map_counts_saturate():
    entry = Tally(COUNT_MAX, exact_clears=True)
    for cycle in range(COUNT_MAX + 10):
        entry.add(cycle)
    assert entry.final() == (COUNT_MAX, COUNT_MAX)
    model = Model(num_links=4, monitors=True)
    assert all(tally.cap == COUNTER_MAX for tally in model.monitor.links[0].map)
    assert model.monitor.links[0].counters["MASKED_HITS"].cap == COUNTER_MAX
    small = Tally(3)
    for cycle in range(5):
        small.add(cycle)
    assert small.final() == (3, 3)


def detection_model(interval=8, nominate=2, threshold=3):
    model = Model(num_links=4, monitors=True)
    model.monitor.regs.update(HOT_INTERVAL=interval, HOT_NOMINATE=nominate, HOT_THRESHOLD=threshold,
                              AUTO_LINKS=0b1111)
    return model


def test_candidate_count_saturates():
    model = detection_model(nominate=1)
    monitor = model.monitor
    model.now = 10
    for cycle in range(COUNT_MAX + 5):
        monitor.tap(0, cycle, P)
    candidates = monitor.links[0].candidates
    assert len(candidates) == 1
    assert (candidates[0]["low"], candidates[0]["high"]) == (COUNT_MAX, COUNT_MAX)
    assert counter(model, 0, "NOMINATIONS") == (1, 1)


def test_stuck_pixel_at_interval_16_is_confirmed():
    """HOT_INTERVAL 16 and HOT_THRESHOLD 65535, with a pixel firing in every crossing: the candidate's count
    reaches 65536 hits and saturates at 65535 rather than wrapping to 0, so the pixel is confirmed at its end
    crossing."""
    model = Model(num_links=4, monitors=True)
    monitor = model.monitor
    for cycle, (name, value) in enumerate((("HOT_INTERVAL", 16), ("HOT_NOMINATE", 1), ("HOT_THRESHOLD", 0xFFFF),
                                           ("AUTO_LINKS", 0b0010), ("MASK_LINKS", 0b0010))):
        assert model.write_register(cycle, MONITOR_ADDR[name], value, 0xF, cycle + 2) == OKAY
    cycle = 10
    for _ in range((1 << 16) + 2):
        monitor.strobe_at(cycle)
        monitor.hit(1, cycle + 3, P)
        cycle += 10
    monitor.strobe_at(cycle)
    model.apply_pending(cycle + 20, 0)
    # the hit 3 cycles after the confirming strobe may find the candidate freed and the entry not yet there
    assert counter(model, 1, "NOMINATIONS") == (1, 2)
    assert counter(model, 1, "HOT_MASKED") == (1, 1)
    assert monitor.links[1].table[0] == (True, True, pixel_of(P))
    assert model.expect.errors == []


# Detection
def test_interval_number_wraps_after_256_intervals():
    """HOT_NOMINATE 2: one hit in interval 3 and one in interval 3 + 256 share the row's 8-bit number, so the
    second nominates, while a hit in interval 4 would start over."""
    model = detection_model()
    monitor = model.monitor
    model.now = 3 << 8
    monitor.tap(1, 10, P)
    model.now = (3 + 256) << 8
    monitor.tap(1, 20, P)
    assert counter(model, 1, "NOMINATIONS") == (1, 1)
    assert monitor.links[1].candidates[0]["end"] == ((3 + 256) << 8) + 256

    model = detection_model()
    model.now = 3 << 8
    model.monitor.tap(1, 10, P)
    model.now = 4 << 8
    model.monitor.tap(1, 20, P)
    assert counter(model, 1, "NOMINATIONS") == (0, 0)


def test_two_hits_of_one_pixel_nominate_once():
    model = detection_model(nominate=1)
    model.now = 50
    model.monitor.tap(0, 100, P)
    model.monitor.tap(0, 101, P)
    assert counter(model, 0, "NOMINATIONS") == (1, 1)
    candidate = model.monitor.links[0].candidates[0]
    assert (candidate["pixel"], candidate["low"], candidate["end"]) == (pixel_of(P), 2, 50 + 256)


def test_nomination_lost_with_four_candidates():
    model = detection_model(nominate=1)
    model.now = 50
    for index in range(5):
        model.monitor.tap(2, 100 + index, hit(index, 1, 1))
    assert counter(model, 2, "NOMINATIONS") == (4, 4)
    assert counter(model, 2, "NOMINATIONS_LOST") == (1, 1)
    # a pixel in the table is not nominated and counts nothing
    model.monitor.links[2].table[0] = (True, False, pixel_of(hit(9, 1, 1)))
    model.monitor.tap(2, 110, hit(9, 1, 1))
    assert counter(model, 2, "NOMINATIONS_LOST") == (1, 1)


def test_region_count_restarts_at_nomination():
    """HOT_NOMINATE 3: hits of three pixels of one region nominate the third, and three more the sixth."""
    model = detection_model(nominate=3)
    model.now = 40
    pixels = [hit(5, 300, 700 + index) for index in range(6)]
    assert len({region_of(pixel_of(value)) for value in pixels}) == 1
    for index, value in enumerate(pixels):
        model.monitor.tap(3, 100 + index, value)
    assert [candidate["pixel"] for candidate in model.monitor.links[3].candidates] == [pixel_of(pixels[2]),
                                                                                      pixel_of(pixels[5])]


def test_mask_full():
    model = detection_model()
    monitor = model.monitor
    monitor.links[1].table = [(True, False, index + 100) for index in range(16)]
    monitor.insert(50, 1, 7, 49)
    assert counter(model, 1, "MASK_FULL") == (1, 1)
    assert counter(model, 1, "HOT_MASKED") == (0, 0)
    monitor.insert(60, 1, 100, 59)
    assert counter(model, 1, "MASK_FULL") == (1, 1)


def hot_pixel_bench(xings=280, skip=()):
    """Link 0 detects with HOT_INTERVAL 8, HOT_NOMINATE 4 and HOT_THRESHOLD 3, and sends P in every crossing
    from 5 on but those in skip. P's fourth hit, in crossing 8, nominates it with an end crossing of 264, and the
    candidate then counts every hit of P up to crossing 263."""
    bench = Bench(xings=xings)
    bench.write(0, "HOT_INTERVAL", 8)
    bench.write(1, "HOT_NOMINATE", 4)
    bench.write(2, "HOT_THRESHOLD", 3)
    bench.write(4, "AUTO_LINKS", 0b0001)
    bench.write(5, "MASK_LINKS", 0b0001)
    for xing in range(5, xings - 6):
        if xing not in skip:
            bench.send(0, xing, [P])
    return bench


def test_hot_pixel_confirmed_and_masked():
    """The strobe that brings NOW to 264 ends the candidate, and the entry masks every word from 16 cycles after
    it. P's hits of crossings 264 and 265 come 3 and 13 cycles after that strobe, so each may be stored or
    masked, and every later hit is masked."""
    bench = hot_pixel_bench()
    bench.accept(265, 0x50)
    model, expect = bench.run()
    assert expect.errors == []
    monitor = model.monitor.links[0]
    assert monitor.table[0] == (True, True, pixel_of(P))
    strobe = bench.strobe_cycle(264)
    assert monitor.landing[0] == (strobe + 1, strobe + CONFIRM_CYCLES - 1)
    assert counter(model, 0, "NOMINATIONS") == (1, 1)
    assert counter(model, 0, "HOT_MASKED") == (1, 1)
    masked_after = (bench.xings - 6) - 266
    assert counter(model, 0, "MASKED_HITS") == (masked_after, masked_after + 2)

    fragment = expect.fragments[PHYS][0]
    for delivered in ([P, P], [P], []):
        parts = empty_parts()
        parts[0] = (0, 0, delivered)
        assert check_fragment(fragment, fragment_words(265, 0x50, parts, extra=[1], masked=True), 4) == []
    parts = empty_parts()
    parts[0] = (0, 0, [P, P, P])
    assert check_fragment(fragment, fragment_words(265, 0x50, parts, extra=[1], masked=True), 4)
    parts[0] = (0, 0, [P])
    assert check_fragment(fragment, fragment_words(265, 0x50, parts), 4)

    # the entry reads as automatic once it has landed
    word = mask_entry_word(pixel_of(P), automatic=True)
    reads = [(strobe - 20, strobe - 15, mask_addr(0, 0), 0, OKAY),
             (strobe, strobe + 4, mask_addr(0, 0), word, OKAY),
             (strobe + 32, strobe + 36, mask_addr(0, 0), word, OKAY),
             (strobe + 32, strobe + 36, mask_addr(0, 0), 0, OKAY)]
    problems = check_monitor_reads(model, reads)
    assert len(problems) == 1 and "gave 0x0" in problems[0]


def test_restart_on_a_register_write():
    """A HOT_THRESHOLD write in crossing 100 frees the candidate, so nothing is confirmed at 264. P is
    nominated again by its next four hits, and that candidate ends after the run."""
    bench = hot_pixel_bench()
    bench.write(bench.strobe_cycle(100), "HOT_THRESHOLD", 3)
    model, expect = bench.run()
    assert expect.errors == []
    assert counter(model, 0, "NOMINATIONS") == (2, 2)
    assert counter(model, 0, "HOT_MASKED") == (0, 0)
    assert model.monitor.links[0].table[0] == EMPTY

    # a change of another link's MASK_LINKS bit leaves the candidate alone
    bench = hot_pixel_bench()
    bench.write(bench.strobe_cycle(100), "MASK_LINKS", 0b0011)
    model, expect = bench.run()
    assert counter(model, 0, "NOMINATIONS") == (1, 1)
    assert counter(model, 0, "HOT_MASKED") == (1, 1)


def test_hot_clear_or_restart_just_after_a_confirming_strobe():
    """A HOT_CLEAR, or a restart, 5 cycles after the strobe that confirms P may come before or after the
    confirmation. The entry may then hold P or be free, so each later hit of P may or may not be masked, until a
    write to the entry settles it. P stops after crossing 266, as its taps leave the region's count unknown."""
    for name, value in (("HOT_CLEAR", 0b0001), ("HOT_THRESHOLD", 3)):
        bench = hot_pixel_bench(xings=273)
        strobe = bench.strobe_cycle(264)
        bench.write(strobe + 2, name, value, b=strobe + 5)
        settle = bench.strobe_cycle(270)
        bench.write(settle, mask_addr(0, 0), 0, b=settle + 2)
        bench.accept(265, 0x51)
        model, expect = bench.run()
        assert expect.errors == [], name
        hot_masked = (1, 1) if name == "HOT_CLEAR" else (0, 1)
        assert counter(model, 0, "HOT_MASKED") == hot_masked
        assert counter(model, 0, "MASKED_HITS") == (0, 3)
        fragment = expect.fragments[PHYS][0]
        for delivered, masked in (([P, P, P], False), ([P], True), ([], True)):
            parts = empty_parts()
            parts[0] = (0, 0, delivered)
            extra = [1] if masked else []
            assert check_fragment(fragment, fragment_words(265, 0x51, parts, extra=extra, masked=masked), 4) == []
            extra = [] if masked else [1]
            assert check_fragment(fragment, fragment_words(265, 0x51, parts, extra=extra, masked=not masked), 4)
        word = mask_entry_word(pixel_of(P), automatic=True)
        reads = [(strobe + 40, strobe + 44, mask_addr(0, 0), word, OKAY),
                 (strobe + 40, strobe + 44, mask_addr(0, 0), 0, OKAY),
                 (settle + 3, settle + 6, mask_addr(0, 0), 0, OKAY),
                 (settle + 3, settle + 6, mask_addr(0, 0), word, OKAY)]
        problems = check_monitor_reads(model, reads)
        assert problems == [f"read of {mask_addr(0, 0):#06x} in cycles {settle + 3} to {settle + 6} gave "
                            f"{word:#x}, expected one of 0x0"], name


def test_candidates_confirm_in_the_drain_and_go_at_its_end():
    """The block is disabled in crossing 100 with P's candidate held until 264. With no trigger in flight the
    drain ends at once and frees it. With a fragment that leaves only at crossing 280 the drain lasts past 264,
    and P is confirmed in it."""
    bench = hot_pixel_bench()
    bench.write(bench.strobe_cycle(100), "CTRL", 0)
    model, expect = bench.run()
    assert expect.errors == []
    assert counter(model, 0, "NOMINATIONS") == (1, 1)
    assert counter(model, 0, "HOT_MASKED") == (0, 0)
    assert model.monitor.links[0].table[0] == EMPTY

    bench = hot_pixel_bench()
    bench.accept(90, 0x52)
    bench.ends[-1] = bench.strobe_cycle(278)
    bench.write(bench.strobe_cycle(100), "CTRL", 0)
    model, expect = bench.run()
    assert expect.errors == []
    assert counter(model, 0, "HOT_MASKED") == (1, 1)
    assert model.monitor.links[0].table[0] == (True, True, pixel_of(P))
    assert counter(model, 0, "MASKED_HITS") == (0, 0)


def test_hot_clear_unmasks_from_its_bvalid_cycle():
    """Crossings 266 to 269 are masked. From the HOT_CLEAR, P's hits are tapped again, and the fourth of them
    nominates it anew. P is left out of crossings 264 and 265, whose hits might have been tapped, which would
    leave the region's count unknown."""
    bench = hot_pixel_bench(skip={264, 265})
    clear_b = bench.hit_cycle(0, 270, 0)
    bench.write(clear_b - 2, "HOT_CLEAR", 0b0001, b=clear_b)
    model, expect = bench.run()
    assert expect.errors == []
    assert model.monitor.links[0].table[0] == EMPTY
    assert counter(model, 0, "MASKED_HITS") == (4, 4)
    assert counter(model, 0, "NOMINATIONS") == (2, 2)
    reads = [(clear_b + 10, clear_b + 14, mask_count_addr(0, 0), 0, OKAY),
             (clear_b - 8, clear_b - 4, mask_count_addr(0, 0), 3, OKAY),
             (clear_b + 10, clear_b + 14, MONITOR_ADDR["HOT_CLEAR"], 0, OKAY)]
    assert check_monitor_reads(model, reads) == []


def test_map_clear_is_exact():
    """MAP_CLEAR of link 3 with BVALID first high in the cycle of the third hit of crossing 12: the map counts
    that hit and the ones after it, not the two before."""
    bench = Bench()
    hits = [hit(6, 5, index) for index in range(5)]
    bench.send(3, 10, hits[:2])
    bench.send(3, 12, hits)
    b_cycle = bench.hit_cycle(3, 12, 2)
    bench.write(b_cycle - 2, "MAP_CLEAR", 0b1000, b=b_cycle)
    model, expect = bench.run()
    region = region_of(pixel_of(hits[0]))
    occ = [0] * 128
    occ[region] = 3
    assert check_map(model, 3, occ, 0) == []
    occ[region] = 4
    assert check_map(model, 3, occ, 0)
    occ[region] = 2
    assert check_map(model, 3, occ, 1) == []
    # A read across the clear never shows the two hits of crossing 12 before it together with those of
    # crossing 10, and five hits cannot hold a read long enough to cost one.
    reads = [(b_cycle - 1, b_cycle + 3, occ_addr(3, region), 3, OKAY),
             (b_cycle - 1, b_cycle + 3, occ_addr(3, region), 4, OKAY),
             (b_cycle + 20, b_cycle + 24, occ_addr(3, region), 3, OKAY),
             (b_cycle + 20, b_cycle + 24, occ_addr(3, region), 2, OKAY)]
    address = occ_addr(3, region)
    assert check_monitor_reads(model, reads) == [
        f"read of {address:#06x} in cycles {b_cycle - 1} to {b_cycle + 3} gave 4, expected 0..3",
        f"read of {address:#06x} in cycles {b_cycle + 20} to {b_cycle + 24} gave 2, expected 3..3"]


def test_occ_read_may_cost_one_hit():
    """A read of OCC waits while link 1's tap uses the port, and after MAP_READ_WAIT cycles takes it from one
    hit, which MAP_MISSED counts. Read once the traffic stops, the map and MAP_MISSED add up to the tapped
    hits. Six hits in a row cannot hold a read that long, twenty can."""
    bench = Bench(period=40)
    short = [hit(2, 2, index) for index in range(6)]
    burst = [hit(2, 3, index) for index in range(20)]
    bench.send(1, 10, short)
    bench.send(1, 12, burst)
    model, _ = bench.run()
    region = region_of(pixel_of(short[0]))
    first = bench.hit_cycle(1, 10, 0)
    burst_first = bench.hit_cycle(1, 12, 0)
    reads = [(first, first + 20, occ_addr(1, region), 2, OKAY),
             (burst_first, burst_first + 26, occ_addr(1, region), 6, OKAY)]
    assert check_monitor_reads(model, reads) == []
    assert check_monitor_counters(model, [{"MAP_MISSED": 0}, {"MAP_MISSED": 1}, {}, {}]) == []
    assert check_monitor_counters(model, [{}, {"MAP_MISSED": 2}, {}, {}]) == [
        "link 1 MAP_MISSED reads 2, expected 0..1"]
    occ = [0] * 128
    occ[region] = 25
    assert check_map(model, 1, occ, 1) == []
    assert check_map(model, 1, occ, 0)
    occ[region] = 26
    assert check_map(model, 1, occ, 0) == []


def test_register_reads_and_ranges():
    bench = Bench(xings=5)
    bench.write(10, "HOT_INTERVAL", 7)
    bench.write(20, "HOT_INTERVAL", 21)
    bench.write(30, "HOT_INTERVAL", 20, b=34)
    bench.write(40, "HOT_NOMINATE", 0)
    bench.write(41, "HOT_NOMINATE", 0x10000)
    bench.write(42, "HOT_THRESHOLD", 65535)
    bench.write(43, "AUTO_LINKS", 0x10)
    bench.write(44, "MAP_CLEAR", 0x1)
    model, expect = bench.run()
    responses = [response for _, _, _, response in expect.write_responses[4:]]
    assert responses == [SLVERR, SLVERR, OKAY, SLVERR, SLVERR, OKAY, SLVERR, OKAY]
    reads = [(5, 7, MONITOR_ADDR["HOT_INTERVAL"], 12, OKAY),
             (33, 35, MONITOR_ADDR["HOT_INTERVAL"], 12, OKAY),
             (33, 35, MONITOR_ADDR["HOT_INTERVAL"], 20, OKAY),
             (50, 52, MONITOR_ADDR["HOT_NOMINATE"], 128, OKAY),
             (50, 52, MONITOR_ADDR["HOT_THRESHOLD"], 65535, OKAY),
             (50, 52, MONITOR_ADDR["MAP_CLEAR"], 0, OKAY),
             (50, 52, mask_addr(4, 0), 0, SLVERR),
             (50, 52, occ_addr(3, 127), 0, OKAY),
             (50, 52, monitor_counter_addr(2, "MASK_FULL"), 0, OKAY),
             (50, 52, 0x818, 0, SLVERR)]
    assert check_monitor_reads(model, reads) == []
    assert check_monitor_reads(model, [(50, 52, MONITOR_ADDR["HOT_INTERVAL"], 12, OKAY)])


def test_counter_clear_and_model_without_monitors():
    bench = Bench()
    bench.write(1, "MASK_LINKS", 0b0001)
    bench.write(2, mask_addr(0, 0), mask_entry_word(pixel_of(P)))
    bench.send(0, 10, [P, P])
    bench.send(0, 20, [P])
    bench.write(bench.strobe_cycle(15), "CTRL", 3)
    model, expect = bench.run()
    assert counter(model, 0, "MASKED_HITS") == (1, 1)
    assert model.monitor.links[0].entry_counts[0].final() == (3, 3)
    # the registers stay unmapped in a model without them
    assert Model(num_links=4).write_register(10, MONITOR_ADDR["MASK_LINKS"], 1, 0xF) == SLVERR


def test_pixel_and_region_example():
    assert pixel_of(0x59657800) == 0x2CB2BC
    assert region_of(0x2CB2BC) == 46


def test_fragment_example_of_the_specification():
    """Trigger 812 at bcid 1907 on 16 links: link 5 masks P of A, P, B in crossing 1906, so its list holds A
    and B with one masked hit."""
    model = Model(num_links=16, monitors=True)
    a, b = hit(1, 1, 1), hit(3, 3, 3)
    for link in range(16):
        lane = Lane(link)
        for xing in (1906, 1907, 1908):
            hit_list = lane.get_list(xing)
            hit_list.closed = True
            if link == 5 and xing == 1906:
                hit_list.sent = [a, b]
                hit_list.stored = [a, b]
                hit_list.masked = 1
        model.lanes[link] = lane
    trigger = Trigger(0, 0, command_word(812, 1907, PHYS), 0, num_links=16)
    trigger.window, trigger.offset = 3, 1
    trigger.first, trigger.last = 1906, 1908
    trigger.lanes = model.lanes
    fragment = model.fragment(trigger)
    assert fragment.header[0] == 0xA2013773
    words = [0xA2013773, 812, 0, header_word3(2, 16), 0x00000020]
    for link in range(16):
        words += [0x50000002, a, b] if link == 5 else [link << 28]
    assert check_fragment(fragment, words, 16) == []
    assert check_fragment(fragment, words[:4] + words[5:], 16)


def test_detection_example_of_the_specification():
    """Link 3 at the reset values of the detection registers, with the pixel 0x2CB2BC firing in every 20th
    crossing from NOW = 8192, a strobe every 10 cycles and each hit 3 cycles after its strobe. The monitor is
    stepped alone, as a testbench of one monitor would."""
    model = Model(num_links=4, monitors=True)
    monitor = model.monitor
    assert model.write_register(0, MONITOR_ADDR["MASK_LINKS"], 0b1000, 0xF, 2) == OKAY
    assert model.write_register(1, MONITOR_ADDR["AUTO_LINKS"], 0b1000, 0xF, 3) == OKAY
    links = monitor.links
    hot = 0x59657800
    model.now = 8189
    cycle = 10
    masked = []
    for now in range(8190, 14900):
        monitor.strobe_at(cycle)
        assert model.now == now
        if now == 14828:
            assert counter(model, 3, "HOT_MASKED") == (0, 0)
        if now == 14829:
            assert counter(model, 3, "HOT_MASKED") == (1, 1)
        if now >= 8192 and (now - 8192) % 20 == 0:
            verdict = monitor.hit(3, cycle + 3, hot)
            assert verdict in (None, "masked")
            if verdict:
                masked.append(now)
        if now == 10732:
            assert [(candidate["end"], candidate["low"]) for candidate in links[3].candidates] == [(14828, 1)]
        if now == 14827:
            assert links[3].candidates[0]["low"] == 205
        cycle += 10
    assert counter(model, 3, "NOMINATIONS") == (1, 1)
    assert links[3].table[0] == (True, True, 0x2CB2BC)
    assert links[3].words[0].value == 0xC02CB2BC
    assert masked[0] == 14832 and len(masked) == len(range(14832, 14900, 20))
    assert links[3].map[46].final() == (332, 332)
    assert links[3].entry_counts[0].final() == (len(masked), len(masked))
    assert counter(model, 3, "MASKED_HITS") == (len(masked), len(masked))


def test_occ_read_with_the_port_held_costs_exactly_one():
    """Hits in every cycle cycling over eight regions keep the port busy, so a read in the burst costs one."""
    bench = Bench(period=40)
    burst = [hit(index % 8, 1, index) for index in range(30)]
    bench.send(2, 10, burst)
    model, _ = bench.run()
    first = bench.hit_cycle(2, 10, 0)
    reads = [(first + 1, first + 25, occ_addr(2, region_of(pixel_of(burst[0]))), 0, OKAY)]
    assert check_monitor_reads(model, reads) == []
    assert check_monitor_counters(model, [{}, {}, {"MAP_MISSED": 1}, {}]) == []
    assert check_monitor_counters(model, [{}, {}, {"MAP_MISSED": 0}, {}]) == [
        "link 2 MAP_MISSED reads 0, expected 1..1"]


CASES = sorted((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases").glob("*.json"))


@pytest.mark.parametrize("path", CASES, ids=[path.stem for path in CASES])
def test_hand_cases_unchanged_with_the_monitors_at_reset(path):
    """With every monitor register at its reset value the fragments and counters are those of the hand cases."""
    case = json.loads(path.read_text())
    model = Model(monitors=True, **case["build"])
    expect = model.run(build_record(case))
    num_links = case["build"]["num_links"]
    hand = case["expect"]
    for cls, key in ((PHYS, "phys"), (1, "spy")):
        assert len(expect.fragments[cls]) == len(hand[key])
        for fragment, words in zip(expect.fragments[cls], hand[key]):
            words = [int(word, 0) if isinstance(word, str) else word for word in words]
            assert check_fragment(fragment, words, num_links, decode_hit) == []
    link_values = [{name: values[link] for name, values in hand["links"].items()} for link in range(num_links)]
    assert check_counters(expect, hand["global"], link_values, num_links) == []
    assert all(tally.final() == (0, 0) for monitor in model.monitor.links for tally in monitor.counters.values())


def test_counts_of_a_link_the_model_lost_are_left_open():
    model = Model(num_links=4, monitors=True)
    model.monitor.tap(2, 10, P)
    model.diverge(model.lanes[2], "a lock that races h")
    assert counter(model, 2, "MAP_MISSED") == (0, COUNTER_MAX)
    assert model.monitor.links[2].map[region_of(pixel_of(P))].final() == (0, COUNTER_MAX)
    assert counter(model, 1, "MAP_MISSED") == (0, 0)
