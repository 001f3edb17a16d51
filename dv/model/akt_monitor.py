"""Reference model of the pixel monitors: mask tables, occupancy maps and hot-pixel detection."""

import itertools

from akt_regs import (CANDIDATES, MAP_REGIONS, MAP_READ_WAIT, MASK_AUTOMATIC, MASK_BASE, MASK_COUNT_OFFSET,
                      MASK_ENTRIES, MASK_ENTRY_STRIDE, MASK_LINK_STRIDE, MASK_VALID, MONITOR_ADDR,
                      MONITOR_COUNTER_BASE, MONITOR_COUNTER_STRIDE, MONITOR_COUNTERS, OCC_BASE, OCC_LINK_STRIDE, OKAY,
                      PIXEL_BITS, SLVERR, pixel_of, region_of)

PIXEL_MASK = (1 << PIXEL_BITS) - 1
MASK_RESERVED = ((1 << 30) - 1) & ~PIXEL_MASK
COUNTER_MAX = 0xFFFFFFFF
COUNT_MAX = 0xFFFF
INTERVAL_NUMBER_MASK = 0xFF
LATER = 1 << 60

# Timing allowances. An automatic entry lands within CONFIRM_CYCLES of the strobe that ends its candidate, and a
# counter takes the event of a link word at most COUNT_LAG cycles after the word.
CONFIRM_CYCLES = 8
COUNT_LAG = 8

# An OCC read is answered at most this long after its address is taken
OCC_READ_CYCLES = MAP_READ_WAIT + 8

LIMITS = {"HOT_INTERVAL": (8, 20), "HOT_NOMINATE": (1, 0xFFFF), "HOT_THRESHOLD": (1, 0xFFFF)}
RESET = {"HOT_INTERVAL": 12, "HOT_NOMINATE": 128, "HOT_THRESHOLD": 64, "MASK_LINKS": 0, "AUTO_LINKS": 0}
WRITE_ONLY = ("HOT_CLEAR", "MAP_CLEAR")

# A register write whose response is given when it applies
DEFERRED = "deferred"

EMPTY = (False, False, 0)


class Tally:
    """A count of events, each taken in some cycle of its span (first, last), and clears. A clear in cycle c
    removes what was taken before c. With exact_clears the clear goes by the first cycle of the span, the cycle
    of the word that brought the event."""

    def __init__(self, cap, exact_clears=False):
        self.cap = cap
        self.exact_clears = exact_clears
        self.events = []
        self.clears = []

    def add(self, first, last=None, certain=True):
        self.events.append((first, first if last is None else last, certain))

    def clear(self, cycle):
        self.clears.append(cycle)

    def clear_at(self, cycle):
        before = [clear for clear in self.clears if clear <= cycle]
        return max(before) if before else None

    def at(self, cycle, clear="latest"):
        """(least, most) that a sample in this cycle shows."""
        if clear == "latest":
            clear = self.clear_at(cycle)
        low = high = 0
        for first, last, certain in self.events:
            if clear is None:
                kept = maybe_kept = True
            elif self.exact_clears:
                kept = maybe_kept = first >= clear
            else:
                kept, maybe_kept = first >= clear, last >= clear
            if certain and kept and last < cycle:
                low += 1
            if maybe_kept and first < cycle:
                high += 1
        return min(low, self.cap), min(high, self.cap)

    def bounds(self, first, last):
        """(least, most) that a sample anywhere in cycles first..last shows."""
        low, high = self.at(first)
        for clear in self.clears:
            if first < clear <= last:
                low = 0
                high = max(high, self.at(clear - 1)[1])
        return low, max(high, self.at(last)[1])

    def final(self):
        return self.at(LATER)


class Track:
    """A register value over time. A change lands in some cycle of its span."""

    def __init__(self, value):
        self.initial = value
        self.changes = []

    @property
    def value(self):
        return self.changes[-1][3] if self.changes else self.initial

    def set(self, value, first, last=None):
        self.changes.append((first, first if last is None else last, self.value, value))

    def values(self, first, last):
        """Values that a sample anywhere in cycles first..last may show."""
        current = self.initial
        result = set()
        for start, end, old, new in self.changes:
            if end < first:
                current = new
            elif start <= last:
                result |= {old, new}
        return result | {current}


def entry_word(entry):
    valid, automatic, pixel = entry
    return (MASK_VALID if valid else 0) | (MASK_AUTOMATIC if automatic else 0) | pixel


def table_write(table, index, data):
    """A MASK write at the cycle it applies: (table, response). A pixel held by another valid entry is refused."""
    valid = bool(data & MASK_VALID)
    pixel = data & PIXEL_MASK
    if valid and any(entry[0] and entry[2] == pixel for other, entry in enumerate(table) if other != index):
        return table, SLVERR
    table = list(table)
    table[index] = (True, False, pixel) if valid else EMPTY
    return table, OKAY


def table_hot_clear(table):
    return [EMPTY if entry[1] else entry for entry in table], OKAY


def table_insert(table, pixel):
    """An automatic insert: (table, outcome), the outcome being "present", "full" or the entry taken."""
    if any(valid and held == pixel for valid, _, held in table):
        return table, "present"
    free = next((index for index, entry in enumerate(table) if not entry[0]), None)
    if free is None:
        return table, "full"
    table = list(table)
    table[free] = (True, True, pixel)
    return table, free


def table_apply(table, operation):
    if operation[0] == "write":
        return table_write(table, operation[1], operation[2])
    if operation[0] == "clear":
        return table_hot_clear(table)
    return table_insert(table, operation[1])


class LinkMonitor:
    """One link's mask table, map and candidates."""

    def __init__(self, link):
        self.link = link
        self.table = [EMPTY] * MASK_ENTRIES
        self.words = [Track(0) for _ in range(MASK_ENTRIES)]
        self.entry_counts = [Tally(COUNT_MAX, exact_clears=True) for _ in range(MASK_ENTRIES)]
        self.landing = [None] * MASK_ENTRIES
        self.inserts = []
        self.map = [Tally(COUNTER_MAX, exact_clears=True) for _ in range(MAP_REGIONS)]
        self.tapped = Tally(1 << 48, exact_clears=True)
        self.tap_cycles = []
        self.rows = [None] * MAP_REGIONS
        self.candidates = []
        self.counters = {name: Tally(COUNTER_MAX) for name in MONITOR_COUNTERS}
        self.miss_reads = []


class Monitors:
    """The pixel monitors of every link, driven by the model in cycle order. Software changes to the table, the
    map and the detection registers apply to the words of their write's BVALID cycle on."""

    def __init__(self, model):
        self.model = model
        self.num_links = model.num_links
        self.links = [LinkMonitor(link) for link in range(self.num_links)]
        self.regs = dict(RESET)
        self.tracks = {name: Track(value) for name, value in RESET.items()}
        self.responses = []
        self.misses_added = False

    def error(self, text):
        self.model.expect.errors.append(text)

    # Registers
    def register_name(self, addr):
        """(name, link, index) of a monitor register, or None."""
        name = next((key for key, value in MONITOR_ADDR.items() if value == addr), None)
        if name is not None:
            return name, None, None
        offset = addr - MONITOR_COUNTER_BASE
        if 0 <= offset < MONITOR_COUNTER_STRIDE * self.num_links:
            counter = offset % MONITOR_COUNTER_STRIDE // 4
            if counter < len(MONITOR_COUNTERS):
                return "MONITOR_COUNTER", offset // MONITOR_COUNTER_STRIDE, counter
            return None
        offset = addr - MASK_BASE
        if 0 <= offset < MASK_LINK_STRIDE * self.num_links:
            within = offset % MASK_LINK_STRIDE
            name = "MASK_COUNT" if within % MASK_ENTRY_STRIDE == MASK_COUNT_OFFSET else "MASK"
            return name, offset // MASK_LINK_STRIDE, within // MASK_ENTRY_STRIDE
        offset = addr - OCC_BASE
        if 0 <= offset < OCC_LINK_STRIDE * self.num_links:
            return "OCC", offset // OCC_LINK_STRIDE, offset % OCC_LINK_STRIDE // 4
        return None

    def write(self, cycle, b_cycle, register, data, response_index=None):
        """Check a write at its handshake and schedule its effect at its BVALID cycle. A MASK write that sets a
        pixel is answered only when it applies, against the table of that cycle."""
        name, link, index = register
        effect = b_cycle if b_cycle is not None else cycle + 2
        if name in ("MONITOR_COUNTER", "MASK_COUNT", "OCC"):
            return SLVERR
        if name in LIMITS:
            low, high = LIMITS[name]
            if not low <= data <= high:
                return SLVERR
            self.schedule(effect, self.set_detection, name, data)
            return OKAY
        if name in ("MASK_LINKS", "AUTO_LINKS", "HOT_CLEAR", "MAP_CLEAR"):
            if data >> self.num_links:
                return SLVERR
            action = {"MASK_LINKS": self.set_links, "AUTO_LINKS": self.set_links, "HOT_CLEAR": self.hot_clear,
                      "MAP_CLEAR": self.map_clear}[name]
            if name in ("MASK_LINKS", "AUTO_LINKS"):
                self.schedule(effect, action, name, data)
            else:
                self.schedule(effect, action, data)
            return OKAY
        # MASK
        if data & MASK_RESERVED or (not data & MASK_VALID and data & PIXEL_MASK):
            return SLVERR
        record = {"cycle": cycle, "effect": effect, "link": link, "entry": index, "data": data, "response": None,
                  "index": response_index}
        self.responses.append(record)
        self.schedule(effect, self.table_operation, link, ("write", index, data & (MASK_VALID | PIXEL_MASK)),
                      record)
        return DEFERRED

    def schedule(self, cycle, action, *arguments):
        self.model.pending.append((cycle, -1, action, arguments))
        self.model.pending.sort(key=lambda item: (item[0], item[1]))

    def set_detection(self, cycle, name, value):
        self.regs[name] = value
        self.tracks[name].set(value, cycle)
        for monitor in self.links:
            monitor.candidates = []

    def set_links(self, cycle, name, value):
        changed = self.regs[name] ^ value
        self.regs[name] = value
        self.tracks[name].set(value, cycle)
        for monitor in self.links:
            if changed >> monitor.link & 1:
                monitor.candidates = []

    def hot_clear(self, cycle, links):
        for monitor in self.links:
            if links >> monitor.link & 1:
                self.table_operation(cycle, monitor.link, ("clear",))

    def map_clear(self, cycle, links):
        for monitor in self.links:
            if links >> monitor.link & 1:
                for tally in monitor.map:
                    tally.clear(cycle)
                monitor.tapped.clear(cycle)
                monitor.rows = [None] * MAP_REGIONS

    def clear_counters(self, cycle):
        for monitor in self.links:
            for tally in monitor.counters.values():
                tally.clear(cycle)

    # Mask table
    def table_operation(self, cycle, link, operation, record=None):
        monitor = self.links[link]
        table, result = table_apply(monitor.table, operation)
        monitor.inserts = [insert for insert in monitor.inserts if insert["span"][1] >= cycle]
        for insert in monitor.inserts:
            if insert["span"][0] <= cycle:
                insert["operations"].append(operation)
                self.check_insert_order(monitor, insert, cycle)
        for index, (old, new) in enumerate(zip(monitor.table, table)):
            written = operation[0] == "write" and operation[1] == index and result == OKAY
            if old != new or written:
                monitor.words[index].set(entry_word(new), cycle)
                monitor.entry_counts[index].clear(cycle)
                monitor.landing[index] = None
        monitor.table = table
        if record is not None:
            record["response"] = result
            responses = self.model.expect.write_responses
            index = record["index"]
            if index is not None and index < len(responses) and responses[index][3] == DEFERRED:
                responses[index] = responses[index][:3] + (result,)

    def check_insert_order(self, monitor, insert, cycle):
        """An insert lands somewhere in its span, so each software change in that span may come before or after
        it. The model follows one order and needs every order to give the same table and responses."""
        outcomes = set()
        operations = insert["operations"]
        for place in range(len(operations) + 1):
            table = insert["before"]
            results = []
            for operation in operations[:place] + [("insert", insert["pixel"])] + operations[place:]:
                table, result = table_apply(table, operation)
                results.append(result if operation[0] != "insert" else result == "full")
            outcomes.add((tuple(table), tuple(results)))
        if len(outcomes) > 1:
            self.error(f"link {monitor.link}: a mask table change in cycle {cycle} meets the automatic entry of "
                       f"pixel {insert['pixel']:#08x} landing in cycles {insert['span'][0]} to {insert['span'][1]}, "
                       f"and the order changes the outcome")

    def compare(self, link, cycle, hit):
        """The mask compare of a hit of a locked link: (None, "masked" or "maybe", the entry)."""
        if not self.regs["MASK_LINKS"] >> link & 1:
            return None, None
        monitor = self.links[link]
        pixel = pixel_of(hit)
        for index, (valid, _, held) in enumerate(monitor.table):
            if valid and held == pixel:
                landing = monitor.landing[index]
                if landing is not None and cycle <= landing[1]:
                    return "maybe", index
                return "masked", index
        return None, None

    def mask_hit(self, link, cycle, entry, certain=True):
        monitor = self.links[link]
        monitor.entry_counts[entry].add(cycle, cycle + COUNT_LAG, certain)
        monitor.counters["MASKED_HITS"].add(cycle, cycle + COUNT_LAG, certain)

    # Map and detection
    def tap(self, link, cycle, hit, certain=True):
        monitor = self.links[link]
        pixel = pixel_of(hit)
        region = region_of(pixel)
        monitor.map[region].add(cycle, cycle + COUNT_LAG, certain)
        monitor.tapped.add(cycle, cycle + COUNT_LAG, certain)
        monitor.tap_cycles.append(cycle)
        if self.regs["AUTO_LINKS"] >> link & 1:
            self.detect(monitor, cycle, pixel, region, certain)

    def detect(self, monitor, cycle, pixel, region, certain):
        now = self.model.now
        number = (now >> self.regs["HOT_INTERVAL"]) & INTERVAL_NUMBER_MASK
        row = monitor.rows[region]
        counts = {0} if row is None or row[0] != number else row[1]
        counts = {count + 1 for count in counts} | (set() if certain else set(counts))
        for candidate in monitor.candidates:
            if candidate["pixel"] == pixel:
                candidate["high"] = min(COUNT_MAX, candidate["high"] + 1)
                if certain:
                    candidate["low"] = min(COUNT_MAX, candidate["low"] + 1)
        nominate = self.regs["HOT_NOMINATE"]
        if nominate in counts:
            if len(counts) > 1:
                self.error(f"link {monitor.link}: whether the hit in cycle {cycle} brings region {region} to "
                           f"HOT_NOMINATE is not known")
            counts = {0} | (counts - {nominate})
            self.nominate(monitor, cycle, pixel, now)
        monitor.rows[region] = (number, counts)

    def nominate(self, monitor, cycle, pixel, now):
        if any(candidate["pixel"] == pixel for candidate in monitor.candidates):
            return
        for index, (valid, _, held) in enumerate(monitor.table):
            if valid and held == pixel:
                landing = monitor.landing[index]
                if landing is not None and cycle <= landing[1]:
                    self.error(f"link {monitor.link}: pixel {pixel:#08x} is nominated in cycle {cycle}, while its "
                               f"automatic entry may not have landed")
                return
        if len(monitor.candidates) >= CANDIDATES:
            monitor.counters["NOMINATIONS_LOST"].add(cycle, cycle + COUNT_LAG)
            return
        monitor.candidates.append({"pixel": pixel, "low": 1, "high": 1,
                                   "end": now + (1 << self.regs["HOT_INTERVAL"])})
        monitor.counters["NOMINATIONS"].add(cycle, cycle + COUNT_LAG)

    def strobe(self, cycle):
        """Candidates whose end crossing NOW has reached are freed, and the hot ones confirmed."""
        now = self.model.now
        drain = None if self.model.enabled else self.model.drain_end_span()
        for monitor in self.links:
            if drain is not None and cycle >= drain[1]:
                # the end of the drain freed them
                monitor.candidates = []
            ending = [candidate for candidate in monitor.candidates if candidate["end"] <= now]
            if not ending:
                continue
            if drain is not None and cycle + CONFIRM_CYCLES >= drain[0]:
                self.error(f"link {monitor.link}: candidates end in cycle {cycle}, near the end of the drain")
            monitor.candidates = [candidate for candidate in monitor.candidates if candidate["end"] > now]
            threshold = self.regs["HOT_THRESHOLD"]
            for candidate in ending:
                if candidate["low"] >= threshold:
                    self.schedule(cycle + 1, self.insert, monitor.link, candidate["pixel"], cycle)
                elif candidate["high"] >= threshold:
                    self.error(f"link {monitor.link}: whether pixel {candidate['pixel']:#08x} reached "
                               f"HOT_THRESHOLD by cycle {cycle} is not known")

    def insert(self, cycle, link, pixel, strobe_cycle):
        monitor = self.links[link]
        span = (cycle, strobe_cycle + CONFIRM_CYCLES)
        before = list(monitor.table)
        monitor.table, outcome = table_insert(monitor.table, pixel)
        if outcome == "full":
            monitor.counters["MASK_FULL"].add(cycle, span[1] + COUNT_LAG)
        elif outcome != "present":
            monitor.landing[outcome] = span
            monitor.words[outcome].set(entry_word(monitor.table[outcome]), *span)
            monitor.entry_counts[outcome].clear(cycle)
            monitor.counters["HOT_MASKED"].add(cycle, span[1] + COUNT_LAG)
        monitor.inserts.append({"span": span, "before": before, "pixel": pixel, "operations": []})

    def start(self):
        for monitor in self.links:
            monitor.candidates = []

    # Reads
    def add_map_misses(self, reads):
        """A read of OCC that waits takes the port after MAP_READ_WAIT cycles, and costs a hit when one needs the
        port then. Only a read with hits of its link while it waits can cost one."""
        if self.misses_added:
            return
        self.misses_added = True
        for start, end, addr, _, resp in reads:
            register = self.register_name(addr & ~3 & 0xFFFF)
            if register is None or register[0] != "OCC" or resp != OKAY:
                continue
            monitor = self.links[register[1]]
            if any(start <= cycle <= end for cycle in monitor.tap_cycles):
                monitor.counters["MAP_MISSED"].add(start, end, certain=False)
                monitor.miss_reads.append(start)

    def read_expectation(self, addr, start, end):
        """(response, least, most, values) for a read issued in cycle start and answered in cycle end, values
        being the set allowed when it is not a range; None when addr is no monitor register."""
        register = self.register_name(addr & ~3 & 0xFFFF)
        if register is None:
            return None
        name, link, index = register
        first, last = start - 1, end
        if name in WRITE_ONLY:
            return OKAY, 0, 0, None
        if name in self.tracks:
            return OKAY, None, None, self.tracks[name].values(first, last)
        monitor = self.links[link]
        if name == "MASK":
            return OKAY, None, None, monitor.words[index].values(first, last)
        if name == "MASK_COUNT":
            return (OKAY,) + monitor.entry_counts[index].bounds(first, last) + (None,)
        if name == "MONITOR_COUNTER":
            return (OKAY,) + monitor.counters[MONITOR_COUNTERS[index]].bounds(first, last) + (None,)
        low, high = monitor.map[index].bounds(first, last)
        missed = sum(1 for cycle in monitor.miss_reads if cycle <= end)
        return OKAY, max(0, low - missed), high, None

    def map_problems(self, link, occ_values, map_missed):
        """Every tapped hit is in the map or in MAP_MISSED, read once traffic has stopped."""
        monitor = self.links[link]
        problems = []
        low, high = monitor.tapped.final()
        total = sum(occ_values) + map_missed
        if not low <= total <= high:
            problems.append(f"link {link}: the map holds {sum(occ_values)} and MAP_MISSED {map_missed}, "
                            f"{low}..{high} hits were tapped")
        for region, value in enumerate(occ_values):
            least, most = monitor.map[region].final()
            if not max(0, least - map_missed) <= value <= most:
                problems.append(f"link {link}: OCC[{region}] reads {value}, expected {least}..{most} "
                                f"less at most {map_missed} missed")
        return problems


def mask_alternatives(lists, limit=64):
    """The window's lists once for each way the hits that may be masked can go, or None when no hit may be.
    The hits of one pixel after its entry lands are masked, so in each list the hits that may be masked are kept
    up to a point and masked from there."""
    if not any(hit_list.optional for hit_list in lists):
        return None
    choices = [range(len(hit_list.optional) + 1) for hit_list in lists]
    combinations = list(itertools.islice(itertools.product(*choices), limit + 1))
    if len(combinations) > limit:
        return []
    result = []
    for combination in combinations:
        alternative = []
        for hit_list, kept in zip(lists, combination):
            if not hit_list.optional:
                alternative.append(hit_list)
                continue
            alternative.append(hit_list.without(hit_list.optional[kept:]))
        result.append(alternative)
    return result


def masked_state(lists):
    """Whether the lists carry the masked flag: True, False, or None when it is not known."""
    if any(hit_list.masked for hit_list in lists):
        return True
    if any(hit_list.masked_maybe for hit_list in lists):
        return None
    return False
