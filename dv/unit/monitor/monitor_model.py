"""Reference model of one link's pixel monitor: mask table, occupancy map and hot-pixel candidates."""
import collections

MASK_ENTRIES = 16
CANDIDATES = 4
REGIONS = 128
MAP_MAX = (1 << 32) - 1
ENTRY_COUNT_MAX = (1 << 16) - 1
CANDIDATE_COUNT_MAX = (1 << 16) - 1
INTERVAL_COUNT_MASK = (1 << 16) - 1
INTERVAL_NUMBER_MASK = 0xFF
XING_MASK = (1 << 32) - 1
MAP_READ_WAIT = 16

MASKED_HITS = 0
NOMINATIONS = 1
NOMINATIONS_LOST = 2
HOT_MASKED = 3
MASK_FULL = 4
MAP_MISSED = 5
COUNTER_NAMES = ("MASKED_HITS", "NOMINATIONS", "NOMINATIONS_LOST", "HOT_MASKED", "MASK_FULL", "MAP_MISSED")
FOLLOWED = (1 << HOT_MASKED) | (1 << MASK_FULL)

READ_MASK = 0
READ_MASK_COUNT = 1
READ_MAP = 2
READ_NAMES = ("MASK", "MASK_COUNT", "OCC")

HOT_INTERVAL_RESET = 12
HOT_NOMINATE_RESET = 128
HOT_THRESHOLD_RESET = 64

# Port timing of the monitor, in cycles after the request is seen
WRITE_ANSWER = 1
WRITE_APPLY = 2
MASK_READ_ANSWER = 1
MAP_READ_ANSWER = 2
DETECT_DELAY = 2
# The lane compares a word in the cycle after it is presented and hands its
# tap or masked pulse to the monitor two cycles after the compare. A setting
# or pulse seen in cycle B reaches the tap side TAP_LAG cycles later, so that
# it meets the taps of the words presented from B on.
TAP_LAG = 2
# A restart waits for the nominations of the words before B as well, which
# come DETECT_DELAY cycles after their taps, and frees the candidates at the
# end of B + 5.
RESTART_LAG = TAP_LAG + DETECT_DELAY + 1
# A confirmation is made within 16 cycles after the strobe that brings NOW to
# the end crossing, and its entry applies to words presented from then on.
# The lane compares a word one cycle after it is presented, so the table
# holds the entry from 16 cycles after the first cycle with NOW at the end.
CONFIRM_LIMIT = 16


def pixel_of(hit):
    return (hit >> 9) & ((1 << 23) - 1)


def region_of(pixel):
    return (((pixel >> 18) & 0x1F) << 2) | ((pixel >> 8) & 3)


def make_pixel(chip, column, row):
    return ((chip & 0xF) << 19) | ((column & 0x1FF) << 10) | (row & 0x3FF)


def make_hit(pixel, tot=1, flags=0):
    return (pixel << 9) | ((tot & 0xF) << 5) | (flags & 0x1F)


def pixel_in_region(region, index=0):
    """Pixel number index (0 to 65535) of region r."""
    chip = region >> 3
    column = ((region >> 2) & 1) << 8 | (index & 0xFF)
    row = (region & 3) << 8 | ((index >> 8) & 0xFF)
    return make_pixel(chip, column, row)


def before(first, second):
    """Crossing first is before second, modulo 2^32."""
    return ((first - second) & XING_MASK) >> 31 == 1


class ModelError(AssertionError):
    pass


class Entry:
    def __init__(self, pixel=None, automatic=False):
        self.valid = pixel is not None
        self.automatic = automatic and self.valid
        self.pixel = pixel or 0
        self.count = 0

    def word(self):
        return (int(self.valid) << 31) | (int(self.automatic) << 30) | self.pixel

    def view(self):
        return (int(self.valid), int(self.automatic), self.pixel if self.valid else None)


class Candidate:
    def __init__(self, pixel, end, cycle):
        self.pixel = pixel
        self.count = 1
        self.end = end
        self.cycle = cycle
        self.ended = None
        self.optional = False
        self.dropped = False

    def __repr__(self):
        return f"{self.pixel:#08x} count {self.count} end {self.end:#x}"


class Tap:
    def __init__(self, cycle, pixel, now, reached, held, interval):
        self.cycle = cycle
        self.pixel = pixel
        self.now = now
        self.reached = reached
        self.held = held
        self.interval = interval
        self.restarted = False
        self.held_before = False
        self.full_before = False


class MonitorModel:
    """One link's monitor, cycle by cycle at its ports.

    The bench tells the model what it drives in each cycle (end_cycle) and
    hands it the outputs of each cycle (observe). Every change is applied at
    the clock edge that the port timing names. Where the specification
    leaves a choice, the confirmation of a candidate within its 16 cycles
    and what a nomination or a write meets meanwhile, the model takes the
    design's choice from the outputs once it has checked that it is one of
    those allowed.
    """

    def __init__(self):
        self.hot_interval = HOT_INTERVAL_RESET
        self.hot_nominate = HOT_NOMINATE_RESET
        self.hot_threshold = HOT_THRESHOLD_RESET
        self.mask_link = 0
        self.auto_link = 0
        self.settings = collections.deque()
        self.reset()

    def reset(self):
        self.table = [Entry() for _ in range(MASK_ENTRIES)]
        self.mask_on = 0
        self.map = {}
        self.rows = {}
        self.candidates = []
        self.pending = []
        self.detect = collections.deque()
        self.writes = {}
        self.write_targets = {}
        self.read = None
        self.answers = collections.defaultdict(dict)
        self.steps = collections.defaultdict(list)
        self.choices = {}
        self.hot_clear_edge = None
        self.pulses = collections.deque([None] * TAP_LAG)
        self.restarts_line = collections.deque([None] * RESTART_LAG)
        self.changed = {}
        self.freed_ends = {}
        self.tapped = 0
        self.missed = 0
        self.nominated = []
        self.confirmed = []
        self.confirm_delay = 0
        self.log = collections.deque(maxlen=20000)

    # Queries

    def holder(self, pixel, table=None):
        for index, entry in enumerate(table if table is not None else self.table):
            if entry.valid and entry.pixel == pixel:
                return index
        return None

    def lowest_free(self, skip=()):
        for index, entry in enumerate(self.table):
            if not entry.valid and index not in skip:
                return index
        return None

    def lane_match(self, pixel):
        """Entry that masks a hit of this pixel in this cycle, or None."""
        return self.holder(pixel) if self.mask_on else None

    def candidate_of(self, pixel):
        for candidate in self.candidates:
            if candidate.pixel == pixel:
                return candidate
        return None

    def views(self):
        return [entry.view() for entry in self.table]

    def expected(self, cycle):
        """Answers and counter steps due in this cycle, and the nomination whose outcome the design picks."""
        return self.answers.pop(cycle, {}), self.steps.pop(cycle, []), self.choices.pop(cycle, None)

    def confirmed_pixel(self, candidate):
        return candidate.count >= self.hot_threshold and not candidate.dropped

    def waiting(self):
        """Ended candidates, held or freed, whose outcome is not known yet."""
        return [candidate for candidate in self.candidates if candidate.ended is not None] + self.pending

    # One cycle

    def end_cycle(self, cycle, drive):
        """Apply the edge that ends this cycle. drive holds what the bench presented in it."""
        if drive.get("rst"):
            self.reset()
            self.shift_settings(drive)
            return

        # Tap side view of the pulses
        self.pulses.append(drive.get("map_clear"))
        self.restarts_line.append(drive.get("restart"))
        table_drive = drive
        drive = dict(drive, map_clear=self.pulses.popleft(), restart=self.restarts_line.popleft())

        self.take_read(cycle, drive)
        self.take_write(cycle, drive)

        masked = drive.get("masked")
        if masked is not None:
            entry = self.table[masked]
            # A pulse for an entry changed at either of the two edges before
            # belongs to its old contents
            if self.changed.get(masked, -TAP_LAG - 1) < cycle - TAP_LAG:
                entry.count = min(entry.count + 1, ENTRY_COUNT_MAX)
            self.step(cycle + 1, MASKED_HITS)
        pixel = drive.get("tap")
        now = drive["now"]
        if pixel is not None:
            self.tap(cycle, pixel, now, drive.get("missed", False), drive.get("tap_held", False))
        if drive.get("map_clear"):
            self.map = {}
            self.rows = {}
            self.log.append(f"{cycle} map clear")
        for name in ("restart", "datapath_rst", "hot_clear"):
            if table_drive.get(name):
                self.log.append(f"{cycle} {name}")
        for name in ("mask_link", "auto_link", "hot_interval", "hot_nominate", "hot_threshold"):
            if name in drive and drive[name] != getattr(self, name):
                self.log.append(f"{cycle} {name} {drive[name]}")

        if drive.get("restart") or drive.get("datapath_rst"):
            # The restart comes after the last nomination of a word before
            # it, so only a data path reset meets a hit in flight
            for waiting in self.detect if drive.get("datapath_rst") else ():
                waiting.restarted = True
                waiting.held_before = waiting.held_before or self.candidate_of(waiting.pixel) is not None
                waiting.full_before = waiting.full_before or len(self.candidates) >= CANDIDATES
            for candidate in self.candidates:
                if candidate.ended is not None:
                    candidate.optional = True
                    self.pending.append(candidate)
            for candidate in self.pending:
                candidate.optional = True
            self.candidates = []
        while self.detect and self.detect[0].cycle <= cycle - DETECT_DELAY:
            self.detect_tap(cycle, self.detect.popleft(), not drive.get("datapath_rst"))
        for candidate in self.candidates:
            if candidate.ended is None and candidate.end == now:
                candidate.ended = cycle
                self.log.append(f"{cycle} candidate {candidate} ends")

        write = self.writes.pop(cycle, None)
        if write is not None:
            index, set_entry, pixel = write
            self.table[index] = Entry(pixel if set_entry else None)
            self.changed[index] = cycle
            self.write_targets.pop(cycle, None)
        self.hot_clear_edge = None
        if drive.get("hot_clear"):
            self.hot_clear_edge = cycle
            for index, entry in enumerate(self.table):
                if entry.valid and entry.automatic:
                    self.table[index] = Entry()
                    self.changed[index] = cycle

        self.mask_on = drive.get("mask_link", self.mask_link)
        self.mask_link = drive.get("mask_link", self.mask_link)

        self.shift_settings(drive)

    def shift_settings(self, drive):
        """Tap side view of the settings, which lags the ports by the lane's delay."""
        self.settings.append({name: drive[name] for name in ("auto_link", "hot_interval", "hot_nominate",
                                                              "hot_threshold") if name in drive})
        if len(self.settings) > TAP_LAG:
            late = self.settings.popleft()
            self.auto_link = late.get("auto_link", self.auto_link)
            self.hot_interval = late.get("hot_interval", self.hot_interval)
            self.hot_nominate = late.get("hot_nominate", self.hot_nominate)
            self.hot_threshold = late.get("hot_threshold", self.hot_threshold)

    def step(self, cycle, counter):
        if counter in self.steps[cycle]:
            raise ModelError(f"model: two steps of {COUNTER_NAMES[counter]} due in cycle {cycle}")
        self.steps[cycle].append(counter)

    # Writes and reads

    def projected(self):
        """The table once the writes already accepted have taken effect."""
        table = list(self.table)
        for edge in sorted(self.writes):
            index, set_entry, pixel = self.writes[edge]
            table[index] = Entry(pixel if set_entry else None)
        return table

    def take_write(self, cycle, drive):
        request = drive.get("write")
        if request is None:
            return
        index, set_entry, pixel = request
        answer = "done"
        if not set_entry:
            if pixel != 0:
                answer = "refused"
        else:
            other = self.holder(pixel, self.projected())
            if other is not None and other != index:
                answer = "refused"
            elif any(candidate.pixel == pixel and self.confirmed_pixel(candidate) for candidate in self.waiting()):
                answer = "either"
        self.answers[cycle + WRITE_ANSWER]["write"] = (answer, request, cycle)
        if answer != "refused":
            self.writes[cycle + WRITE_APPLY] = request
            self.write_targets[cycle + WRITE_APPLY] = index
        self.log.append(f"{cycle} write {index} {'set' if set_entry else 'free'} {pixel:#x} {answer}")

    def write_answered(self, seen, answer, request, cycle):
        """The design's answer to a write whose outcome depends on a confirmation of the same pixel."""
        index, set_entry, pixel = request
        if seen == "refused":
            del self.writes[cycle + WRITE_APPLY]
            self.write_targets.pop(cycle + WRITE_APPLY, None)
            return
        for candidate in self.waiting():
            if candidate.pixel == pixel:
                candidate.dropped = True

    def take_read(self, cycle, drive):
        request = drive.get("read")
        if request is not None:
            kind, index = request
            if kind == READ_MASK:
                self.answers[cycle + MASK_READ_ANSWER]["read"] = self.table[index & 0xF].word()
            elif kind == READ_MASK_COUNT:
                self.answers[cycle + MASK_READ_ANSWER]["read"] = self.table[index & 0xF].count
            else:
                self.read = (cycle, index)
            return
        if self.read is None:
            return
        start, region = self.read
        tapped = drive.get("tap") is not None
        if tapped and cycle - start <= MAP_READ_WAIT:
            return
        # The read takes the port in this cycle. It sees the taps of earlier
        # cycles and a clear of this one.
        self.answers[cycle + MAP_READ_ANSWER]["read"] = 0 if drive.get("map_clear") else self.map.get(region, 0)
        self.read = None
        if tapped:
            drive["missed"] = True
            self.missed += 1
            self.step(cycle + 1, MAP_MISSED)

    # Map and detection

    def tap(self, cycle, pixel, now, missed, held):
        self.tapped += 1
        region = region_of(pixel)
        self.log.append(f"{cycle} tap {pixel:#08x} region {region} now {now:#x}{' missed' if missed else ''}")
        reached = False
        if not missed:
            self.map[region] = min(self.map.get(region, 0) + 1, MAP_MAX)
            number = (now >> self.hot_interval) & INTERVAL_NUMBER_MASK
            row_number, count = self.rows.get(region, (None, 0))
            if row_number != number:
                count = 0
            count = (count + 1) & INTERVAL_COUNT_MASK
            if count >= self.hot_nominate:
                count = 0
                reached = bool(self.auto_link)
            self.rows[region] = (number, count)
        self.detect.append(Tap(cycle, pixel, now, reached, held, self.hot_interval))

    def detect_tap(self, cycle, tap, may_take):
        candidate = self.candidate_of(tap.pixel)
        if candidate is not None and before(tap.now, candidate.end):
            candidate.count = min(candidate.count + 1, CANDIDATE_COUNT_MAX)
        if not tap.reached or tap.held:
            return
        if candidate is not None and candidate.ended is None:
            return
        ending = [held for held in self.candidates if held.ended is not None]
        waiting_pixel = any(held.pixel == tap.pixel for held in self.pending)
        inserted = any(pixel == tap.pixel and cycle_in >= tap.cycle - TAP_LAG for cycle_in, pixel, _ in self.confirmed)
        if ending or waiting_pixel or inserted or tap.restarted:
            # Within a confirmation's cycles the design may find it held or
            # freed. The specification does not say whether a hit in flight
            # at a data path reset meets the candidates before or after it.
            # The outcome is taken from the counter steps.
            self.choices[tap.cycle + DETECT_DELAY + 1] = (tap, may_take)
            self.log.append(f"{cycle} nomination of {tap.pixel:#08x} of cycle {tap.cycle} waits for the design")
            return
        self.nominate(cycle, tap, may_take)

    def nominate(self, cycle, tap, may_take):
        if len(self.candidates) < CANDIDATES and may_take:
            end = (tap.now + (1 << tap.interval)) & XING_MASK
            self.candidates.append(Candidate(tap.pixel, end, tap.cycle))
            self.nominated.append((tap.cycle, tap.pixel))
            self.log.append(f"{cycle} candidate {tap.pixel:#08x} of cycle {tap.cycle} taken, end {end:#x}")
            self.step(tap.cycle + DETECT_DELAY + 1, NOMINATIONS)
            return
        self.log.append(f"{cycle} nomination of {tap.pixel:#08x} of cycle {tap.cycle} lost")
        self.step(tap.cycle + DETECT_DELAY + 1, NOMINATIONS_LOST)

    def free_ended(self, prefer=None):
        """Take an ended candidate out of its slot, its outcome still to come."""
        ending = [held for held in self.candidates if held.ended is not None]
        if not ending:
            return False
        chosen = next((held for held in ending if held.pixel == prefer), None) or min(ending, key=lambda c: c.ended)
        self.candidates.remove(chosen)
        self.pending.append(chosen)
        return True

    def choose(self, cycle, choice, bits):
        """Check the design's outcome of a nomination made within a confirmation's cycles, and follow it."""
        tap, may_take = choice
        taken, lost = bits >> NOMINATIONS & 1, bits >> NOMINATIONS_LOST & 1
        own = self.candidate_of(tap.pixel)
        # Only an automatic entry may block here. The lane found no entry at
        # the compare, so a MASK write that set the pixel since then took
        # effect after the hit's word and must not block its nomination.
        entry = self.holder(tap.pixel)
        entry_holds = entry is not None and self.table[entry].automatic
        # A word compared before its pixel's confirmation had to be in the
        # table may still find the candidate held, even once it has gone
        ended = self.freed_ends.get(tap.pixel)
        in_between = ended is not None and tap.cycle - TAP_LAG < ended + CONFIRM_LIMIT
        held_somehow = (own is not None or any(held.pixel == tap.pixel for held in self.pending)
                        or entry_holds or in_between)
        if taken and lost:
            return "both NOMINATIONS and NOMINATIONS_LOST"
        if not taken and not lost:
            if not held_somehow and not (tap.restarted and tap.held_before):
                return f"no nomination step for {tap.pixel:#08x}, which no candidate or entry may hold"
            return None
        if own is not None:
            self.free_ended(tap.pixel)
        if taken:
            if not may_take:
                return "a candidate taken while the data path is in reset"
            if len(self.candidates) >= CANDIDATES and not self.free_ended():
                return f"{tap.pixel:#08x} takes a candidate, but all {CANDIDATES} are held"
            if entry_holds:
                return f"{tap.pixel:#08x} takes a candidate while automatic entry {entry} holds it"
            end = (tap.now + (1 << tap.interval)) & XING_MASK
            self.candidates.append(Candidate(tap.pixel, end, tap.cycle))
            self.nominated.append((tap.cycle, tap.pixel))
            self.log.append(f"{cycle} candidate {tap.pixel:#08x} of cycle {tap.cycle} taken, end {end:#x}")
            return None
        if len(self.candidates) < CANDIDATES and may_take and not tap.full_before:
            return f"nomination of {tap.pixel:#08x} lost with a candidate free"
        self.log.append(f"{cycle} nomination of {tap.pixel:#08x} of cycle {tap.cycle} lost")
        return None

    # The design's confirmations

    def observe(self, cycle, table, bits):
        """Follow the confirmations that the outputs of this cycle show. Returns a fault or None."""
        want = self.views()
        inserted = None
        for index, (seen, expected) in enumerate(zip(table, want)):
            if seen == expected:
                continue
            valid, automatic, pixel = seen
            if not (valid and automatic and not self.table[index].valid) or inserted is not None:
                return f"entry {index} is {describe(seen)}, the model has {describe(expected)}"
            fault = self.insert(cycle, index, pixel)
            if fault:
                return fault
            inserted = pixel
        if bits >> HOT_MASKED & 1 and inserted is None:
            fault = self.cleared_insert(cycle)
            if fault:
                return fault
        if inserted is not None and not bits >> HOT_MASKED & 1:
            return f"{inserted:#08x} entered the table with no HOT_MASKED step"
        if bits >> MASK_FULL & 1:
            fault = self.full(cycle)
            if fault:
                return fault
        return self.deadlines(cycle)

    def insert(self, cycle, index, pixel):
        match = next((held for held in self.waiting() if held.pixel == pixel), None)
        if match is None or match.dropped or match.count < self.hot_threshold:
            return f"automatic entry {index} takes {pixel:#08x}, which no confirmation may add"
        if self.holder(pixel) is not None:
            return f"automatic entry {index} takes {pixel:#08x}, which entry {self.holder(pixel)} holds"
        lowest = self.lowest_free()
        reserved = set(self.write_targets.values())
        allowed = {lowest, self.lowest_free(reserved)}
        if index not in allowed:
            return f"{pixel:#08x} enters entry {index}, the lowest free entry is {lowest}"
        self.table[index] = Entry(pixel, automatic=True)
        self.changed[index] = cycle - 1
        self.resolve(match)
        self.confirmed.append((cycle, pixel, index))
        self.confirm_delay = max(self.confirm_delay, cycle - match.ended)
        self.log.append(f"{cycle} {pixel:#08x} seen in entry {index}, {cycle - match.ended} cycles after its end")
        return None

    def cleared_insert(self, cycle):
        """A HOT_MASKED step with no new entry: an insert at the edge of a HOT_CLEAR, which freed it."""
        if self.hot_clear_edge != cycle - 1:
            return "HOT_MASKED with no new entry"
        match = next((held for held in self.waiting() if self.confirmed_pixel(held)), None)
        if match is None:
            return "HOT_MASKED with no confirmation waiting"
        self.resolve(match)
        return None

    def full(self, cycle):
        if self.lowest_free() is not None and self.lowest_free(set(self.write_targets.values())) is not None:
            return f"MASK_FULL with entry {self.lowest_free()} free"
        match = next((held for held in self.waiting()
                      if self.confirmed_pixel(held) and self.holder(held.pixel) is None), None)
        if match is None:
            return "MASK_FULL with no confirmation waiting"
        self.resolve(match)
        self.log.append(f"{cycle} {match.pixel:#08x} finds the table full")
        return None

    def resolve(self, candidate):
        if candidate.ended is not None:
            self.freed_ends[candidate.pixel] = candidate.ended
        if candidate in self.candidates:
            self.candidates.remove(candidate)
        if candidate in self.pending:
            self.pending.remove(candidate)

    def deadlines(self, cycle):
        for candidate in self.waiting():
            if cycle - candidate.ended <= CONFIRM_LIMIT:
                continue
            if (self.confirmed_pixel(candidate) and not candidate.optional
                    and self.holder(candidate.pixel) is None):
                return (f"candidate {candidate}, whose end came in cycle {candidate.ended}, is not in the table "
                        f"{CONFIRM_LIMIT} cycles later"
                        f"{' and MASK_FULL was not counted' if self.lowest_free() is None else ''}")
            self.resolve(candidate)
            self.log.append(f"{cycle} candidate {candidate} freed with no entry")
        return None


def describe(view):
    valid, automatic, pixel = view
    if not valid:
        return "free"
    return f"{'automatic ' if automatic else ''}{pixel:#08x}"
