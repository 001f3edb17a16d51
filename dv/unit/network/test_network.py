"""Unit tests of the distribution network, checked against the cycle model."""
import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from network_model import BLOCKED_MAX, WORD_BITS, OmegaModel, Word


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.ports = len(dut.in_valid)
        self.stages = self.ports.bit_length() - 1
        self.model = OmegaModel(self.ports)
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.cycle = 0
        self.next_data = 1
        self.in_flight = defaultdict(deque)
        self.accepted = 0
        self.delivered = []
        self.flushed = 0

    def new_word(self, port, bank):
        # The lane's blocked count is noise that the network must clear
        word = Word(bank=bank, link=port, kind=self.rng.getrandbits(1),
                    xing=self.rng.getrandbits(16), data=self.next_data,
                    blocked=self.rng.getrandbits(3))
        self.next_data += 1
        return word

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2500, unit="ps").start())
        await FallingEdge(self.dut.clk)
        for _ in range(3):
            await self.step({}, [1] * self.ports, rst=1)

    def _read_words(self, signal):
        bits = str(signal.value)
        total = len(bits)
        words = []
        for port in range(self.ports):
            chunk = bits[total - (port + 1) * WORD_BITS:total - port * WORD_BITS]
            words.append(chunk)
        return words

    async def step(self, offers, out_ready, rst=0):
        """Drive one cycle. offers maps input port to a Word. Returns the
        ports whose offer was taken and the words delivered as (port, word)."""
        dut = self.dut
        dut.rst.value = rst
        valid = 0
        packed = 0
        for port, word in offers.items():
            valid |= 1 << port
            packed |= word.pack() << (port * WORD_BITS)
        dut.in_valid.value = valid
        dut.in_word.value = packed
        ready_bits = 0
        for port, ready in enumerate(out_ready):
            ready_bits |= int(bool(ready)) << port
        dut.out_ready.value = ready_bits

        await ReadOnly()
        in_ready = int(dut.in_ready.value)
        out_valid = int(dut.out_valid.value)
        chunks = self._read_words(dut.out_word)

        expected_ready = self.model.input_ready(rst)
        expected_out = self.model.outputs(rst)
        for port in range(self.ports):
            got = bool((in_ready >> port) & 1)
            assert got == expected_ready[port], (
                f"cycle {self.cycle}: input {port} ready {got}, model {expected_ready[port]}")
        delivered = []
        for port in range(self.ports):
            got_valid = bool((out_valid >> port) & 1)
            expected = expected_out[port]
            assert got_valid == (expected is not None), (
                f"cycle {self.cycle}: output {port} valid {got_valid}, model {expected}")
            if got_valid:
                word = Word.unpack(int(chunks[port], 2))
                assert word == expected, (
                    f"cycle {self.cycle}: output {port} carries {word}, model {expected}")
                if out_ready[port]:
                    delivered.append((port, word))

        taken = {port: word for port, word in offers.items() if (in_ready >> port) & 1}
        if rst:
            assert not taken and not delivered
            self.flushed += sum(len(queue) for queue in self.in_flight.values())
            self.in_flight.clear()
        for port, word in taken.items():
            self.in_flight[(port, word.bank)].append((word, self.cycle))
            self.accepted += 1
        for port, word in delivered:
            self.check_delivery(port, word)
        self.model.clock(taken, out_ready, rst)

        await FallingEdge(dut.clk)
        self.cycle += 1
        return taken, delivered

    def check_delivery(self, port, word):
        assert word.bank == port, f"cycle {self.cycle}: bank {word.bank} word on port {port}"
        queue = self.in_flight[(word.link, port)]
        assert queue, f"cycle {self.cycle}: {word} delivered but never sent or sent twice"
        sent, sent_cycle = queue.popleft()
        assert sent.identity() == word.identity(), (
            f"cycle {self.cycle}: order broken from lane {word.link} to bank {port}: "
            f"expected {sent}, got {word}")
        latency = self.cycle - sent_cycle
        assert latency >= self.stages, f"cycle {self.cycle}: {word} took {latency} cycles"
        assert word.blocked == min(BLOCKED_MAX, latency - self.stages), (
            f"cycle {self.cycle}: {word} blocked {word.blocked} after {latency} cycles")
        self.delivered.append((port, word, sent_cycle, self.cycle))

    def outstanding(self):
        return sum(len(queue) for queue in self.in_flight.values())

    async def drain(self, limit=500):
        for _ in range(limit):
            if not self.outstanding():
                return
            await self.step({}, [1] * self.ports)
        assert not self.outstanding(), f"{self.outstanding()} words never delivered"


class Lanes:
    """Per-lane offer that may be replaced while it waits, as the queues may."""

    def __init__(self, bench, load, pick_bank, swap=0.1):
        self.bench = bench
        self.load = load
        self.pick_bank = pick_bank
        self.swap = swap
        self.offer = {}

    def offers(self):
        rng = self.bench.rng
        current = {}
        for port in range(self.bench.ports):
            if port in self.offer and rng.random() < self.swap:
                del self.offer[port]
            if port not in self.offer and rng.random() < self.load:
                self.offer[port] = self.bench.new_word(port, self.pick_bank(port))
            if port in self.offer:
                current[port] = self.offer[port]
        return current

    def taken(self, ports):
        for port in ports:
            del self.offer[port]


async def run_traffic(bench, lanes, cycles, ready_of_cycle):
    for _ in range(cycles):
        taken, _ = await bench.step(lanes.offers(), ready_of_cycle())
        lanes.taken(taken)


@cocotb.test()
async def random_traffic(dut):
    """Random destinations and loads with random output backpressure."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ports = bench.ports

    phases = [
        (0.3, lambda port: rng.randrange(ports), 1.0),
        (1.0, lambda port: rng.randrange(ports), 1.0),
        (1.0, lambda port: rng.randrange(ports), 0.7),
        (0.6, lambda port: rng.randrange(ports), 0.4),
        (1.0, lambda port: rng.choice([0, ports - 1]), 0.8),
        (1.0, lambda port: (port * 3 + rng.randrange(2)) % ports, 0.9),
    ]
    for load, pick_bank, ready_share in phases:
        lanes = Lanes(bench, load, pick_bank)
        await run_traffic(bench, lanes, 400,
                          lambda: [rng.random() < ready_share for _ in range(ports)])
        # Bursts of a held output
        held = rng.randrange(ports)
        await run_traffic(bench, lanes, 60,
                          lambda: [port != held for port in range(ports)])
    await bench.drain()

    saturated = sum(1 for _, word, _, _ in bench.delivered if word.blocked == BLOCKED_MAX)
    dut._log.info("accepted %d, delivered %d, ties %d, saturated ties %d, higher count wins %d, "
                  "saturated words %d", bench.accepted, len(bench.delivered), bench.model.ties,
                  bench.model.saturated_contests, bench.model.higher_count_wins, saturated)
    assert len(bench.delivered) == bench.accepted
    assert bench.model.ties > 0 and bench.model.saturated_contests > 0
    assert bench.model.higher_count_wins > 0 and saturated > 0


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-traffic empties the network, then an access right after it."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ports = bench.ports
    lanes = Lanes(bench, 0.9, lambda port: rng.randrange(ports))

    for _ in range(3):
        await run_traffic(bench, lanes, rng.randrange(40, 120),
                          lambda: [rng.random() < 0.6 for _ in range(ports)])
        assert bench.outstanding() > 0, "reset should meet words in flight"
        for _ in range(rng.randrange(1, 4)):
            taken, _ = await bench.step(lanes.offers(), [1] * ports, rst=1)
            lanes.taken(taken)

        # First cycle after reset: every lane offers, none is taken yet
        offers = {port: bench.new_word(port, rng.randrange(ports)) for port in range(ports)}
        taken, delivered = await bench.step(offers, [1] * ports)
        assert not taken and not delivered
        taken, _ = await bench.step(offers, [1] * ports)
        assert len(taken) == ports, "every lane is taken in the second cycle after reset"
        lanes.offer.clear()

    await bench.drain()
    dut._log.info("accepted %d, delivered %d, flushed by reset %d", bench.accepted,
                  len(bench.delivered), bench.flushed)
    assert bench.flushed > 0
    assert len(bench.delivered) + bench.flushed == bench.accepted


async def cyclic_shift_run(bench, cycles, shift_of_cycle):
    """Every lane i sends to bank (c + i) mod N in every cycle. Returns the
    words per port per cycle and checks that nothing waits."""
    ports = bench.ports
    first = None
    last_delivery = None
    start = len(bench.delivered)
    for index in range(cycles):
        shift = shift_of_cycle(index)
        offers = {port: bench.new_word(port, (shift + port) % ports) for port in range(ports)}
        taken, _ = await bench.step(offers, [1] * ports)
        assert len(taken) == ports, f"cycle {bench.cycle - 1}: lanes held back {set(offers) - set(taken)}"
        if first is None:
            first = bench.cycle - 1
    # Nothing waits in a cyclic shift, so the last words leave after the stages
    limit = bench.stages + 8
    for _ in range(limit):
        if not bench.outstanding():
            break
        _, delivered = await bench.step({}, [1] * ports)
        if delivered:
            last_delivery = bench.cycle - 1
    assert not bench.outstanding(), f"{bench.outstanding()} words still in the network after {limit} cycles"
    words = bench.delivered[start:]
    for _, word, sent, arrived in words:
        assert word.blocked == 0 and arrived - sent == bench.stages, (
            f"{word} sent at {sent} arrived at {arrived}")
    assert len(words) == cycles * ports
    # Deliveries span as many cycles as the lanes sent for
    span = last_delivery - (first + bench.stages) + 1
    return len(words) / (ports * span)


@cocotb.test()
async def cyclic_shift_full_rate(dut):
    """Deskewed traffic is a cyclic shift and passes with no blocking."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ports = bench.ports
    await bench.step({}, [1] * ports)

    fixed = rng.randrange(ports)
    rates = {
        "fixed shift": await cyclic_shift_run(bench, 300, lambda index: fixed),
        "shift steps every 10 cycles": await cyclic_shift_run(bench, 600,
                                                              lambda index: index // 10),
        "shift drawn every cycle": await cyclic_shift_run(bench, 600,
                                                          lambda index: rng.randrange(ports)),
    }
    for name, rate in rates.items():
        dut._log.info("throughput, %s: %.4f words per port per cycle", name, rate)
        assert rate == 1.0
    assert bench.model.ties == 0 and bench.model.higher_count_wins == 0


@cocotb.test()
async def uniform_throughput(dut):
    """Random uniform destinations at full input load, outputs always ready.
    The figure is measured only. The cycle model still checks every cycle."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ports = bench.ports
    lanes = Lanes(bench, 1.0, lambda port: rng.randrange(ports), swap=0.0)
    await run_traffic(bench, lanes, 100, lambda: [1] * ports)
    start = bench.accepted
    cycles = 1000
    await run_traffic(bench, lanes, cycles, lambda: [1] * ports)
    rate = (bench.accepted - start) / (ports * cycles)
    await bench.drain()
    dut._log.info("throughput, uniform random banks at full load: %.4f words per port per cycle",
                  rate)
    assert len(bench.delivered) == bench.accepted


@cocotb.test()
async def first_stage_pairs(dut):
    """Two words entering one first-stage element with different bank MSBs
    both go through in the same cycle. With the same MSB one waits a cycle."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ports = bench.ports
    half = ports // 2
    await bench.step({}, [1] * ports)

    for element in range(half):
        for same_msb in (False, True):
            low_msb = rng.randrange(half)
            other = rng.randrange(half) + (0 if same_msb else half)
            upper, lower = (low_msb, other) if rng.random() < 0.5 else (other, low_msb)
            offers = {element: bench.new_word(element, upper),
                      element + half: bench.new_word(element + half, lower)}
            start = len(bench.delivered)
            taken, _ = await bench.step(offers, [1] * ports)
            assert len(taken) == 2
            await bench.drain()
            words = bench.delivered[start:]
            latencies = sorted(arrived - sent for _, _, sent, arrived in words)
            if same_msb:
                assert latencies == [bench.stages, bench.stages + 1], latencies
            else:
                assert latencies == [bench.stages, bench.stages], latencies
                assert all(word.blocked == 0 for _, word, _, _ in words)


@cocotb.test()
async def blocked_count_saturates(dut):
    """Every lane sends to bank 0 while bank 0 holds off. The waiting words
    reach a blocked count of 7 and stay there."""
    bench = Bench(dut)
    await bench.start()
    ports = bench.ports
    lanes = Lanes(bench, 1.0, lambda port: 0, swap=0.0)
    await run_traffic(bench, lanes, 40, lambda: [0] + [1] * (ports - 1))
    await run_traffic(bench, lanes, 100, lambda: [1] * ports)
    await bench.drain()
    counts = [word.blocked for _, word, _, _ in bench.delivered]
    assert counts.count(BLOCKED_MAX) >= 2 * bench.stages, counts
    longest = max(arrived - sent for _, _, sent, arrived in bench.delivered)
    dut._log.info("longest wait %d cycles, %d words at the saturated count", longest,
                  counts.count(BLOCKED_MAX))
    assert longest - bench.stages > BLOCKED_MAX


@cocotb.test()
async def ties_alternate(dut):
    """Lanes 0 and 1 meet only in the last stage. After bank 0 has held off
    long enough, every waiting word has count 7, so each contest is a tie and
    the two lanes must take turns."""
    bench = Bench(dut)
    await bench.start()
    ports = bench.ports
    lanes = Lanes(bench, 1.0, lambda port: 0, swap=0.0)
    send_two = lambda: {port: word for port, word in lanes.offers().items() if port < 2}
    for _ in range(30):
        taken, _ = await bench.step(send_two(), [0] + [1] * (ports - 1))
        lanes.taken(taken)
    held = bench.outstanding()
    assert held == 4 * bench.stages, held
    start = len(bench.delivered)
    # The port is ready on every cycle, so the held words leave about one a cycle
    limit = 2 * held + bench.stages + 8
    for _ in range(limit):
        if len(bench.delivered) - start >= held:
            break
        taken, _ = await bench.step(send_two(), [1] * ports)
        lanes.taken(taken)
    assert len(bench.delivered) - start >= held, (
        f"{len(bench.delivered) - start} of {held} held words left in {limit} cycles")
    words = [word for _, word, _, _ in bench.delivered[start:start + held]]
    sources = [word.link for word in words]
    dut._log.info("sources after release: %s", sources)
    assert all(word.blocked == BLOCKED_MAX for word in words)
    assert all(sources[index] != sources[index + 1] for index in range(held - 1)), sources
    await bench.drain()


# Lane offers per cycle for the 4-port build, one character per lane: the
# bank, or '-' for none. Found by a search over the cycle model for the
# longest stay with every bank ready, it makes one word take 14 cycles.
LONG_WAIT_4 = ["----", "3-2-", "2-22", "----", "311-", "--3-", "-33-", "---3", "33--", "----",
               "--33", "3-3-", "--33", "33--", "-3-2", "---0", "----", "1---", "----", "-11-",
               "1-0-", "01--", "-00-"]

# Delivery bounds with every bank ready: proved for 4 ports, from the
# per-stage argument of the network checker for 8 and 16
DELIVERY_BOUND = {4: 32, 8: 198, 16: 468}


@cocotb.test()
async def longest_wait(dut):
    """With every bank ready, no word stays longer than the delivery bound.
    The 4-port build also replays the known long stay."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ports = bench.ports
    await bench.step({}, [1] * ports)

    if ports == 4:
        start = len(bench.delivered)
        for pattern in LONG_WAIT_4:
            offers = {port: bench.new_word(port, int(bank))
                      for port, bank in enumerate(pattern) if bank != "-"}
            await bench.step(offers, [1] * ports)
        await bench.drain()
        replayed = max(arrived - sent for _, _, sent, arrived in bench.delivered[start:])
        dut._log.info("replayed long stay: %d cycles", replayed)
        assert replayed == 14

    for _ in range(20):
        hot = rng.sample(range(ports), rng.randint(1, 2))
        lanes = Lanes(bench, rng.choice([0.7, 1.0]),
                      lambda port: rng.choice(hot) if rng.random() < 0.8 else rng.randrange(ports))
        await run_traffic(bench, lanes, 100, lambda: [1] * ports)
        await bench.drain()
    longest = max(arrived - sent for _, _, sent, arrived in bench.delivered)
    dut._log.info("longest stay with every bank ready: %d cycles, bound %d", longest,
                  DELIVERY_BOUND[ports])
    assert longest <= DELIVERY_BOUND[ports]
