"""Unit tests of cluster pairs in the banks: an origin word and its size word
stored in two cells granted together, or both dropped."""
import cocotb

from bank_model import BANK_CELLS, FLAG_TRUNCATED, is_origin
from secded import CLEAN, CORRECTED, UNCORRECTABLE
from test_bank import BankTb, Walk, random_lists, quota_phases, unpack
from test_bank_ecc import RAM_DATA, RAM_POINTER, EccTb, expected_events, random_bits, \
    walk_by_slot


def clustered_half(tb):
    """Even links clustered, odd links not"""
    return {link for link in range(tb.num_banks) if link % 2 == 0}


def pairs_of(closed):
    """Origin words of a closed list, each with the word after it"""
    return [(i, closed.hits[i + 1]) for i, word in enumerate(closed.hits[:-1])
            if is_origin(word)]


@cocotb.test()
async def test_pairs_stored_together(dut):
    """Clustered and plain links side by side, with walks and splices. Every
    stored origin word is followed in its list by its size word, and the
    cluster code on a plain link is an ordinary hit."""
    tb = BankTb(dut)
    tb.clustered = clustered_half(tb)
    await tb.start()
    closed_lists = []
    on_closed = tb.on_closed

    def keep(closed):
        closed_lists.append(closed)
        on_closed(closed)

    tb.on_closed = keep
    rounds = max(12, 3000 // (12 * tb.num_banks))
    for b in range(tb.num_banks):
        random_lists(tb, b, 0x2000, rounds=rounds, max_hits=24)
    await tb.run_until_idle(60000)
    tb.check_quiet()
    tb.check_conserved()

    pairs = plain_codes = 0
    for closed in closed_lists:
        if closed.link in tb.clustered:
            stored_pairs = pairs_of(closed)
            pairs += len(stored_pairs)
            for index, size in stored_pairs:
                assert not is_origin(size), \
                    f"link {closed.link}: word after the origin at {index} carries the code"
        else:
            plain_codes += sum(is_origin(word) for word in closed.hits)
    dut._log.info("cycles %d lists %d pairs %d plain words with the code %d most pairs %d",
                  tb.cycle, len(closed_lists), pairs, plain_codes, tb.pairs_in_flight)
    assert pairs > 0 and plain_codes > 0
    assert tb.pairs_in_flight > 0, "no pair register was ever set"
    assert all(m.never_used == BANK_CELLS for m in tb.models), "no bank reused a cell"


@cocotb.test()
async def test_pair_refused_with_one_cell_left(dut):
    """A link one cell short of its cap: the origin word and its size word are
    both dropped and counted, and the list stays truncated."""
    tb = BankTb(dut)
    n = tb.num_banks
    tb.clustered = set(range(n))
    tb.reserve = [0] * n
    tb.cap = [3 * n] * n
    tb.net_rate = 1.0
    await tb.start()
    closed = []
    tb.on_closed = closed.append
    for b in range(n):
        link = b
        words = [tb.lone_hit(), tb.lone_hit(), tb.origin_word(), tb.size_word(), tb.lone_hit()]
        for data in words:
            tb.words[b].append(("hit", link, n, data))
        tb.words[b].append(("marker", link, n, 0))
    await tb.run_until_idle(2000)
    tb.check_quiet()
    assert tb.stats["drop"] == 3 * n, f"quota drops {tb.stats['drop']}, expected {3 * n}"
    assert tb.stats["stored"] == 2 * n
    for entry in (c.entry for c in closed):
        assert entry["count"] == 2 and entry["dropped"] == 3, entry
        assert entry["flags"] & FLAG_TRUNCATED
    for b in range(n):
        tb.to_splice[b].extend(c for c in closed if c.bank == b)
    await tb.run_until_idle(2000)
    tb.check_conserved()


@cocotb.test()
async def test_pair_quota_against_model(dut):
    """Reserves, caps and the shared pool with pairs, in phases so that the
    model's quota state is exact when each pair is decided."""
    tb = BankTb(dut)
    n = tb.num_banks
    tb.clustered = clustered_half(tb)
    tb.pair_share = 0.8
    tb.reserve = [tb.rng.choice([0, 1, 2, 3]) * 32 * n for _ in range(n)]
    tb.cap = [tb.rng.choice([0, 47, 96, 201, 2048]) * n for _ in range(n)]
    await tb.start()
    await quota_phases(tb, rounds=6, lists_per_round=24, max_hits=120, splice_share=0.5)
    tb.check_quiet()
    tb.check_conserved()
    dut._log.info("cycles %d stored %d dropped %d cells %d", tb.cycle, tb.stats["stored"],
                  tb.stats["drop"], tb.stats["cells"])
    assert tb.stats["drop"] > 0 and tb.stats["stored"] > 0


@cocotb.test()
async def test_pair_waits_for_second_cell(dut):
    """Every bank runs on its free list, and words come every cycle, so
    origin words meet a prefetch queue with one confirmed cell and wait for
    the second."""
    tb = BankTb(dut)
    n = tb.num_banks
    tb.clustered = set(range(n))
    tb.pair_share = 1.0
    tb.net_rate = 1.0
    tb.walk_rate = 0.0
    tb.splice_rate = 1.0
    await tb.start()
    held = [[] for _ in range(n)]
    tb.on_closed = lambda c: held[c.bank].append(c)
    xing = [0] * n

    def queue_list(bank, hits):
        tb.add_list(bank, (bank - xing[bank]) % n, xing[bank] & 0xFFFF, hits)
        xing[bank] += 1

    # Use up the never-used cells, then give them back through the free list
    for b in range(n):
        for _ in range(BANK_CELLS // 64):
            queue_list(b, 64)
    await tb.run_until_idle(20000)
    assert all(m.never_used == BANK_CELLS for m in tb.models)
    for b in range(n):
        tb.to_splice[b].extend(held[b])
        held[b].clear()
    await tb.run_until_idle(20000)

    # Long lists of pairs popped from the free list
    for b in range(n):
        for _ in range(8):
            queue_list(b, 40)
    await tb.run_until_idle(20000)
    tb.check_quiet()
    dut._log.info("pair waits %d with one confirmed cell %d", tb.counters["pair_wait"],
                  tb.counters["pair_short"])
    assert tb.counters["pair_short"] > 0, "no pair met a single confirmed cell"
    assert tb.stats["drop"] == 0
    for b in range(n):
        tb.to_splice[b].extend(held[b])
    await tb.run_until_idle(20000)
    tb.check_conserved()


@cocotb.test()
async def test_pairs_across_closes(dut):
    """Origin words of several links wait in their pair registers while other
    links of the bank close lists and store hits; a pair right before its
    own close; then a data-path reset with pair registers set."""
    tb = BankTb(dut)
    n = tb.num_banks
    tb.clustered = set(range(n))
    tb.net_rate = 1.0
    tb.walk_rate = 1.0
    await tb.start()
    for b in range(n):
        first, second = b, (b + 1) % n
        words = tb.words[b]
        words.append(("hit", first, 0x40, tb.lone_hit()))
        words.append(("hit", first, 0x40, tb.origin_word()))
        words.append(("hit", second, 0x41, tb.origin_word()))
        words.append(("marker", (b + 2) % n, 0x42, 0))
        words.append(("hit", (b + 3) % n, 0x43, tb.lone_hit()))
        words.append(("marker", (b + 3) % n, 0x43, 0))
        words.append(("hit", second, 0x41, tb.size_word()))
        words.append(("hit", first, 0x40, tb.size_word()))
        words.append(("marker", second, 0x41, 0))
        words.append(("hit", first, 0x40, tb.origin_word()))
        words.append(("hit", first, 0x40, tb.size_word()))
        words.append(("marker", first, 0x40, 0))
    await tb.run_until_idle(2000)
    tb.check_quiet()
    assert tb.pairs_in_flight >= 2, f"pair registers at most {tb.pairs_in_flight}"
    assert tb.walked > 0

    # Reset the data path while origins wait for their size words
    for b in range(n):
        tb.words[b].append(("hit", b, 0x50, tb.origin_word()))
    for _ in range(12):
        await tb.step()
    assert sum(unpack(dut.pair_cells, 5, n)) == n, "origins not waiting in pair registers"
    await tb.reset(3, block=False)
    assert sum(unpack(dut.pair_cells, 5, n)) == 0
    for b in range(n):
        tb.add_list(b, b, 0x60, 9)
    await tb.run_until_idle(2000)
    # The last closes reach the directory after the words have gone, so a
    # second pass finishes their walks and splices
    await tb.run_until_idle(2000)
    tb.check_quiet()
    tb.check_conserved()


@cocotb.test()
async def test_reset_in_clustered_traffic(dut):
    """Reset with pairs in flight, then clustered traffic from the first cycle
    after reset; every cell comes back once the lists are spliced."""
    tb = BankTb(dut)
    tb.clustered = clustered_half(tb)
    await tb.start()
    for b in range(tb.num_banks):
        random_lists(tb, b, 40, rounds=6, max_hits=20)
    for _ in range(600):
        await tb.step()
    assert tb.stats["stored"] > 0
    tb.net_rate = 1.0

    def traffic():
        for b in range(tb.num_banks):
            random_lists(tb, b, 500, rounds=3, max_hits=10)

    await tb.reset(3, traffic)
    await tb.run_until_idle(30000)
    tb.check_quiet()
    tb.check_conserved()


class PairEccTb(EccTb):
    """Error injection into one word of a stored pair"""

    async def send(self, bank, words, limit=2000):
        self.words[bank].extend(words)
        await self.run_until_idle(limit)


async def pair_case(tb, bank, link, ram, bits, target):
    """Store the list lone hit, origin, size, lone hit with the injection
    armed just before the write that `target` names: the data of the origin
    or size word, or the link of the origin or size cell."""
    n = tb.num_banks
    xing = 0x100 + link
    origin = ("hit", link, xing, tb.origin_word())
    size = ("hit", link, xing, tb.size_word())
    head = [("hit", link, xing, tb.lone_hit())]
    tail = [("hit", link, xing, tb.lone_hit()), ("marker", link, xing, 0)]
    # The origin's own write carries its data; the size word's write carries
    # the size data and the origin cell's link; the next append writes the
    # size cell's link.
    if target == "origin":
        before, after = head, [origin, size] + tail
    elif target in ("size", "origin_link"):
        before, after = head + [origin], [size] + tail
    else:
        before, after = head + [origin, size], tail
    await tb.send(bank, before)
    assert sum(unpack(tb.dut.pair_cells, 5, n)) == int(target in ("size", "origin_link"))
    tb.arm(bank, ram, bits)
    await tb.send(bank, after)
    closed = tb.held_lists[bank][-1]
    assert len(closed.cells) == 4 and is_origin(closed.hits[1])
    index = {"origin": 1, "size": 2, "origin_link": 1, "size_link": 2}[target]
    if ram == RAM_DATA:
        tb.expect_lists(bank, [closed], first_data=closed.cells[index])
    else:
        tb.expect_lists(bank, [closed], first_link=closed.cells[index])
    return closed


@cocotb.test()
async def test_pair_errors(dut):
    """Single and double errors in the data of either word of a pair and in
    the link of either of its cells are read back as the codes give them."""
    tb = PairEccTb(dut)
    tb.clustered = set(range(tb.num_banks))
    await tb.start()
    rng = tb.rng
    seen = set()
    for target in ("origin", "size", "origin_link", "size_link"):
        ram = RAM_POINTER if target.endswith("_link") else RAM_DATA
        for flips in (1, 2):
            bank = rng.randrange(tb.num_banks)
            link = rng.randrange(tb.num_banks)
            await tb.reset(2)
            bits = random_bits(rng, 16 if ram == RAM_POINTER else 39, flips)
            closed = await pair_case(tb, bank, link, ram, bits, target)
            assert len(tb.inject_used_cycles) == 1, f"inject_used {tb.inject_used_cycles}"
            reads = await walk_by_slot(tb, closed, 1)
            await tb.settle(2)
            events = tb.data_events if ram == RAM_DATA else tb.pointer_events
            other = tb.pointer_events if ram == RAM_DATA else tb.data_events
            expected = expected_events(tb, reads, ram)
            assert events == expected, f"{target} bits {bits}: events {events}, model {expected}"
            assert len(events) == 1 and other == []
            assert events[0][3] == closed.cells[1 if target.startswith("origin") else 2]
            status = events[0][2]
            assert status == (CORRECTED if flips == 1 else UNCORRECTABLE)
            seen.add((target, status))
            tb.check_quiet()
    assert len(seen) == 8
    assert CLEAN not in {status for _, status in seen}
