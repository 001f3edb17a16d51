"""Cycle model of the omega distribution network, written from the unit's rules."""
from collections import deque
from dataclasses import dataclass, replace

# net_word_t, most significant field first
FIELDS = (("bank", 4), ("link", 4), ("kind", 1), ("xing", 16), ("data", 32), ("blocked", 3))
WORD_BITS = sum(width for _, width in FIELDS)
BLOCKED_MAX = 7
BUFFER_DEPTH = 2


@dataclass(frozen=True)
class Word:
    bank: int
    link: int
    kind: int
    xing: int
    data: int
    blocked: int = 0

    def pack(self):
        value = 0
        for name, width in FIELDS:
            value = (value << width) | (getattr(self, name) & ((1 << width) - 1))
        return value

    @staticmethod
    def unpack(value):
        fields = {}
        for name, width in reversed(FIELDS):
            fields[name] = value & ((1 << width) - 1)
            value >>= width
        return Word(**fields)

    def identity(self):
        return (self.bank, self.link, self.kind, self.xing, self.data)


class OmegaModel:
    """One list of buffers per stage input position. Position p of stage s is
    input p % 2 of element p // 2, and element outputs use the same numbering.
    Every stage input is the shuffled (rotated left) output position of the
    stage before."""

    def __init__(self, ports):
        self.ports = ports
        self.stages = ports.bit_length() - 1
        assert 1 << self.stages == ports
        self.ties = 0
        self.saturated_contests = 0
        self.higher_count_wins = 0
        self.reset()

    def reset(self):
        self.buffers = [[deque() for _ in range(self.ports)] for _ in range(self.stages)]
        self.ready = [[False] * self.ports for _ in range(self.stages)]
        self.toggle = [[0] * self.ports for _ in range(self.stages)]

    def shuffle(self, position):
        top = position >> (self.stages - 1)
        return ((position << 1) | top) & (self.ports - 1)

    def input_ready(self, rst):
        return [bool(not rst and self.ready[0][self.shuffle(port)]) for port in range(self.ports)]

    def _route_bit(self, stage):
        return self.stages - 1 - stage

    def _choose(self, stage, output_position):
        """Input position that gets this element output, and whether two met."""
        base = output_position & ~1
        out_bit = output_position & 1
        bit = self._route_bit(stage)
        wanting = []
        for position in (base, base + 1):
            queue = self.buffers[stage][position]
            if queue and (queue[0].bank >> bit) & 1 == out_bit:
                wanting.append(position)
        if not wanting:
            return None, None
        if len(wanting) == 1:
            return wanting[0], None
        first, second = (self.buffers[stage][p][0].blocked for p in wanting)
        if first == second:
            return base + self.toggle[stage][output_position], "tie"
        return (wanting[0] if first > second else wanting[1]), "higher"

    def outputs(self, rst):
        """Valid word at each network output (None if not valid)."""
        result = []
        last = self.stages - 1
        for port in range(self.ports):
            source, _ = self._choose(last, port)
            if rst or source is None:
                result.append(None)
            else:
                result.append(self.buffers[last][source][0])
        return result

    def clock(self, accepted, out_ready, rst):
        """Advance one edge. accepted maps input port to the word taken."""
        if rst:
            self.reset()
            return
        moves = []
        for stage in range(self.stages):
            for output_position in range(self.ports):
                source, kind = self._choose(stage, output_position)
                if source is None:
                    continue
                if stage == self.stages - 1:
                    downstream_ready = out_ready[output_position]
                else:
                    downstream_ready = self.ready[stage + 1][self.shuffle(output_position)]
                if not downstream_ready:
                    continue
                if kind == "tie":
                    self.ties += 1
                    self.toggle[stage][output_position] ^= 1
                    if self.buffers[stage][source][0].blocked == BLOCKED_MAX:
                        self.saturated_contests += 1
                elif kind == "higher":
                    self.higher_count_wins += 1
                moves.append((stage, source, output_position))

        leaving = []
        for stage, source, output_position in moves:
            leaving.append((stage, output_position, self.buffers[stage][source].popleft()))

        for stage in range(self.stages):
            for position in range(self.ports):
                queue = self.buffers[stage][position]
                for index, word in enumerate(queue):
                    queue[index] = replace(word, blocked=min(BLOCKED_MAX, word.blocked + 1))

        for stage, output_position, word in leaving:
            if stage + 1 < self.stages:
                self.buffers[stage + 1][self.shuffle(output_position)].append(word)
        for port, word in accepted.items():
            assert self.ready[0][self.shuffle(port)], "word taken without ready"
            self.buffers[0][self.shuffle(port)].append(replace(word, blocked=0))

        for stage in range(self.stages):
            for position in range(self.ports):
                depth = len(self.buffers[stage][position])
                assert depth <= BUFFER_DEPTH, f"model buffer overflow at {stage}/{position}"
                self.ready[stage][position] = depth < BUFFER_DEPTH
