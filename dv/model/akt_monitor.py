"""Reference model of the pixel monitors: mask tables, occupancy maps and hot-pixel detection."""

import bisect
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

# A confirmation is made within CONFIRM_CYCLES of the strobe that ends its candidate, and its entry masks every
# word from then on. Reads show the events of a word COUNT_SHOWN cycles after it, and a confirmation
# CONFIRM_SHOWN cycles after its strobe, and may show them earlier.
CONFIRM_CYCLES = 16
COUNT_SHOWN = 16
CONFIRM_SHOWN = 32

# BVALID of a MASK write comes at most this long after both its channels are taken
MASK_WRITE_CYCLES = 8

# An OCC read costs a hit only once the tap holds the port this long, and always when the tap uses the port in
# every cycle, which hits of one region this close together need not
MISS_SPACING = 8

LIMITS = {"HOT_INTERVAL": (8, 20), "HOT_NOMINATE": (1, 0xFFFF), "HOT_THRESHOLD": (1, 0xFFFF)}
RESET = {"HOT_INTERVAL": 12, "HOT_NOMINATE": 128, "HOT_THRESHOLD": 64, "MASK_LINKS": 0, "AUTO_LINKS": 0}
WRITE_ONLY = ("HOT_CLEAR", "MAP_CLEAR")

# The address blocks of the monitors, in which every word that names no register gets SLVERR
BLOCKS = ((0xF00, 0x1000), (MONITOR_COUNTER_BASE, MONITOR_COUNTER_BASE + MONITOR_COUNTER_STRIDE * 16),
          (MASK_BASE, MASK_BASE + MASK_LINK_STRIDE * 16), (OCC_BASE, OCC_BASE + OCC_LINK_STRIDE * 16))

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
        self.loose = False

    def add(self, first, last=None, certain=True):
        self.events.append((first, first if last is None else last, certain))

    def clear(self, cycle):
        self.clears.append(cycle)

    def clear_at(self, cycle):
        before = [clear for clear in self.clears if clear <= cycle]
        return max(before) if before else None

    def at(self, cycle, clear="latest"):
        """(least, most) that a sample in this cycle shows."""
        if self.loose:
            return 0, self.cap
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
        self.unsure = [None] * MASK_ENTRIES
        self.inserts = []
        self.map = [Tally(COUNTER_MAX, exact_clears=True) for _ in range(MAP_REGIONS)]
        self.tapped = Tally(1 << 48, exact_clears=True)
        self.tap_cycles = []
        self.tap_regions = []
        self.rows = [None] * MAP_REGIONS
        self.candidates = []
        self.ended = []
        self.restarts = []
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

    def schedule(self, cycle, action, *arguments, order=-1):
        self.model.pending.append((cycle, order, action, arguments))
        self.model.pending.sort(key=lambda item: (item[0], item[1]))

    def set_detection(self, cycle, name, value):
        self.regs[name] = value
        self.tracks[name].set(value, cycle)
        for monitor in self.links:
            self.restart(monitor, cycle)

    def set_links(self, cycle, name, value):
        changed = self.regs[name] ^ value
        self.regs[name] = value
        self.tracks[name].set(value, cycle)
        for monitor in self.links:
            if changed >> monitor.link & 1:
                self.restart(monitor, cycle)

    def restart(self, monitor, cycle):
        """Free the candidates with no confirmation. One whose end came in the CONFIRM_CYCLES before may have been
        confirmed already."""
        monitor.candidates = []
        monitor.restarts.append(cycle)
        for insert in monitor.inserts:
            self.check_restart(monitor, insert, cycle)

    def check_restart(self, monitor, insert, cycle):
        """A restart in the cycles after a confirming strobe may come before the confirmation, which then does
        not happen: its count becomes possible, and its entry may hold the pixel or be free."""
        if not insert["strobe"] < cycle <= insert["strobe"] + CONFIRM_CYCLES or insert["outcome"] == "present":
            return
        tally, position = insert["event"]
        first, last, _ = tally.events[position]
        tally.events[position] = (first, last, False)
        index = insert["outcome"]
        if index == "full":
            return
        if monitor.table[index] != (True, True, insert["pixel"]) or monitor.landing[index] is None:
            self.error(f"link {monitor.link}: a restart in cycle {cycle} may come before the confirmation of pixel "
                       f"{insert['pixel']:#08x}, whose entry has changed since")
            return
        track = monitor.words[index]
        start, _, old, new = track.changes[insert["track"]]
        track.changes[insert["track"]] = (start, LATER, old, new)
        monitor.unsure[index] = insert["track"]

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

    def loosen(self, link):
        """The model lost track of which of the link's words were locked, so its monitor counts and map are
        left unchecked."""
        monitor = self.links[link]
        for tally in monitor.entry_counts + monitor.map + [monitor.tapped] + list(monitor.counters.values()):
            tally.loose = True

    # Mask table
    def table_operation(self, cycle, link, operation, record=None):
        monitor = self.links[link]
        table, result = table_apply(monitor.table, operation)
        self.check_unsure(monitor, operation, table, result, cycle)
        kept = None
        monitor.inserts = [insert for insert in monitor.inserts if insert["span"][1] >= cycle]
        for insert in monitor.inserts:
            if insert["span"][0] <= cycle:
                insert["operations"].append(operation)
                if not self.check_insert_order(monitor, insert):
                    kept = self.cleared_or_kept(monitor, insert, table)
                    if kept is None:
                        self.error(f"link {monitor.link}: a mask table change in cycle {cycle} meets the automatic "
                                   f"entry of pixel {insert['pixel']:#08x} due in cycles {insert['span'][0]} to "
                                   f"{insert['span'][1]}, and the order changes the outcome")
        for index, (old, new) in enumerate(zip(monitor.table, table)):
            written = operation[0] == "write" and operation[1] == index and result == OKAY
            if old != new or written:
                self.settle(monitor, index, cycle)
                monitor.words[index].set(entry_word(new), cycle)
                monitor.entry_counts[index].clear(cycle)
                monitor.landing[index] = None
        if kept is not None:
            index, pixel = kept
            table[index] = (True, True, pixel)
            monitor.words[index].changes.append((cycle, LATER, 0, entry_word(table[index])))
            monitor.unsure[index] = len(monitor.words[index].changes) - 1
        monitor.table = table
        if record is not None:
            record["response"] = result
            responses = self.model.expect.write_responses
            index = record["index"]
            if index is not None and index < len(responses) and responses[index][3] == DEFERRED:
                responses[index] = responses[index][:3] + (result,)

    def settle(self, monitor, index, cycle):
        """An entry that may or may not hold its pixel is known again from this cycle."""
        change = monitor.unsure[index]
        if change is None:
            return
        start, _, old, new = monitor.words[index].changes[change]
        monitor.words[index].changes[change] = (start, cycle - 1, old, new)
        monitor.unsure[index] = None

    def check_unsure(self, monitor, operation, table, result, cycle):
        """With entries that may be free, a change must give the same outcome either way, apart from those
        entries where it leaves them alone."""
        unsure = [index for index, change in enumerate(monitor.unsure) if change is not None]
        if not unsure:
            return
        absent = [EMPTY if index in unsure else entry for index, entry in enumerate(monitor.table)]
        other, other_result = table_apply(absent, operation)
        if operation[0] == "clear":
            left = []
        else:
            left = [index for index in unsure if operation[0] != "write" or operation[1] != index]

        def seen(entries):
            return [EMPTY if index in left else entry for index, entry in enumerate(entries)]

        if seen(table) != seen(other) or (result != other_result and not isinstance(result, int)):
            self.error(f"link {monitor.link}: a mask table change in cycle {cycle} meets an entry that may or may "
                       f"not hold its pixel, and the outcome depends on it")

    def check_insert_order(self, monitor, insert):
        """An insert lands somewhere in its span, so each software change in that span may come before or after
        it. The model follows one order and needs every order to give the same table and responses."""
        outcomes = set()
        for table, results in insert_orders(insert):
            outcomes.add((tuple(table), tuple(results)))
        return len(outcomes) == 1

    def cleared_or_kept(self, monitor, insert, table):
        """HOT_CLEAR and a confirmation in one span: the clear frees the new entry, or comes first and the
        confirmation takes the lowest entry free after it. Returns that entry and the pixel when the two orders
        differ in that alone."""
        if insert["operations"] != [("clear",)] or not isinstance(insert["outcome"], int):
            return None
        cleared, _ = table_hot_clear(insert["before"])
        kept, outcome = table_insert(cleared, insert["pixel"])
        if not isinstance(outcome, int) or [EMPTY if index == outcome else entry
                                            for index, entry in enumerate(kept)] != table:
            return None
        return outcome, insert["pixel"]

    def compare(self, link, cycle, hit):
        """The mask compare of a hit of a locked link: (None, "masked" or "maybe", the entry)."""
        if not self.regs["MASK_LINKS"] >> link & 1:
            return None, None
        monitor = self.links[link]
        pixel = pixel_of(hit)
        for index, (valid, _, held) in enumerate(monitor.table):
            if valid and held == pixel:
                landing = monitor.landing[index]
                if (landing is not None and cycle <= landing[1]) or monitor.unsure[index] is not None:
                    return "maybe", index
                return "masked", index
        return None, None

    def mask_hit(self, link, cycle, entry, certain=True):
        monitor = self.links[link]
        monitor.entry_counts[entry].add(cycle, cycle + COUNT_SHOWN - 1, certain)
        monitor.counters["MASKED_HITS"].add(cycle, cycle + COUNT_SHOWN - 1, certain)

    # Map and detection
    def tap(self, link, cycle, hit, certain=True):
        monitor = self.links[link]
        pixel = pixel_of(hit)
        region = region_of(pixel)
        monitor.map[region].add(cycle, cycle + COUNT_SHOWN - 1, certain)
        monitor.tapped.add(cycle, cycle + COUNT_SHOWN - 1, certain)
        monitor.tap_cycles.append(cycle)
        monitor.tap_regions.append(region)
        self.detect(monitor, cycle, pixel, region, certain)

    def detect(self, monitor, cycle, pixel, region, certain):
        """Interval counts run on every tapped hit, and nominate only on a link with its AUTO_LINKS bit. A hit
        that may not have been tapped leaves its region's count as a set of values."""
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
        reached = {count for count in counts if count >= nominate}
        if reached:
            unsure = reached != counts
            counts = {0} | (counts - reached)
            if self.regs["AUTO_LINKS"] >> monitor.link & 1:
                # a hit that may not have been counted, or a count that may have stood lower, may nominate
                self.nominate(monitor, cycle, pixel, now, unsure)
        monitor.rows[region] = (number, counts)

    def nominate(self, monitor, cycle, pixel, now, unsure=False):
        """A pixel that a candidate or a settled entry holds is not nominated. In the cycles after its candidate
        ended, it may still be held, so the nomination may or may not be made."""
        if any(candidate["pixel"] == pixel and not candidate["maybe"] for candidate in monitor.candidates):
            return
        for index, (valid, _, held) in enumerate(monitor.table):
            if valid and held == pixel:
                landing = monitor.landing[index]
                if (landing is None or cycle > landing[1]) and monitor.unsure[index] is None:
                    return
                unsure = True
        monitor.ended = [(ended, strobe) for ended, strobe in monitor.ended if cycle <= strobe + CONFIRM_CYCLES - 1]
        unsure = unsure or any(ended == pixel for ended, _ in monitor.ended)
        phantom = next((candidate for candidate in monitor.candidates if candidate["pixel"] == pixel), None)
        if phantom is not None:
            # a candidate that may exist already: this nomination is made only where that one was not
            if not unsure:
                phantom["maybe"] = False
                tally, position = phantom["event"]
                first, last, _ = tally.events[position]
                tally.events[position] = (first, last, True)
            return
        settled = sum(1 for candidate in monitor.candidates if not candidate["maybe"])
        if len(monitor.candidates) < CANDIDATES:
            tally = monitor.counters["NOMINATIONS"]
            tally.add(cycle, cycle + COUNT_SHOWN - 1, not unsure)
            monitor.candidates.append({"pixel": pixel, "low": 1, "high": 1, "maybe": unsure,
                                       "end": now + (1 << self.regs["HOT_INTERVAL"]),
                                       "event": (tally, len(tally.events) - 1)})
        elif settled >= CANDIDATES:
            monitor.counters["NOMINATIONS_LOST"].add(cycle, cycle + COUNT_SHOWN - 1, not unsure)
        else:
            self.error(f"link {monitor.link}: whether the nomination of pixel {pixel:#08x} in cycle {cycle} finds "
                       f"a free candidate is not known")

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
            monitor.ended += [(candidate["pixel"], cycle) for candidate in ending]
            threshold = self.regs["HOT_THRESHOLD"]
            for candidate in ending:
                if candidate["maybe"]:
                    # its pixel was masked by the time it would confirm, unless software freed it since
                    if not any(valid and held == candidate["pixel"] and monitor.unsure[index] is None
                               for index, (valid, _, held) in enumerate(monitor.table)):
                        self.error(f"link {monitor.link}: a candidate that may not exist ends in cycle {cycle} "
                                   f"with its pixel {candidate['pixel']:#08x} out of the table")
                elif candidate["low"] >= threshold:
                    # after the software changes of that cycle, which win over an insert
                    self.schedule(cycle + 1, self.insert, monitor.link, candidate["pixel"], cycle, order=-0.5)
                elif candidate["high"] >= threshold:
                    self.error(f"link {monitor.link}: whether pixel {candidate['pixel']:#08x} reached "
                               f"HOT_THRESHOLD by cycle {cycle} is not known")

    def insert(self, cycle, link, pixel, strobe_cycle):
        """A confirmation due at a strobe. The model places it in the cycle after, and the hits of the pixel in
        the cycles before its entry certainly masks them may or may not be masked."""
        monitor = self.links[link]
        span = (cycle, strobe_cycle + CONFIRM_CYCLES)
        shown = strobe_cycle + CONFIRM_SHOWN - 1
        before = list(monitor.table)
        table, outcome = table_insert(monitor.table, pixel)
        self.check_unsure(monitor, ("insert", pixel), table, outcome, cycle)
        monitor.table = table
        insert = {"span": span, "strobe": strobe_cycle, "before": before, "pixel": pixel, "operations": [],
                  "outcome": outcome, "event": None, "track": None}
        if outcome == "full":
            monitor.counters["MASK_FULL"].add(cycle, shown)
            insert["event"] = (monitor.counters["MASK_FULL"], len(monitor.counters["MASK_FULL"].events) - 1)
        elif outcome != "present":
            monitor.landing[outcome] = (cycle, span[1] - 1)
            monitor.words[outcome].set(entry_word(monitor.table[outcome]), cycle, shown)
            monitor.entry_counts[outcome].clear(cycle)
            monitor.counters["HOT_MASKED"].add(cycle, shown)
            insert["event"] = (monitor.counters["HOT_MASKED"], len(monitor.counters["HOT_MASKED"].events) - 1)
            insert["track"] = len(monitor.words[outcome].changes) - 1
        monitor.inserts.append(insert)
        for restart in monitor.restarts:
            self.check_restart(monitor, insert, restart)

    def start(self):
        for monitor in self.links:
            monitor.candidates = []

    # A testbench that drives one monitor's ports, with no lane, steps the model with these
    def hit(self, link, cycle, hit):
        """A hit of a locked link presented in this cycle: "masked", "maybe" or None, once counted."""
        self.model.apply_pending(cycle, 0)
        verdict, entry = self.compare(link, cycle, hit)
        if verdict != "masked":
            self.tap(link, cycle, hit, certain=verdict is None)
        if verdict is not None:
            self.mask_hit(link, cycle, entry, certain=verdict == "masked")
        return verdict

    def strobe_at(self, cycle):
        """A strobe in this cycle: NOW counts up after the words of the cycle."""
        self.model.apply_pending(cycle, 2)
        self.model.now += 1
        self.strobe(cycle)

    # Reads
    def add_map_misses(self, reads):
        """A read of OCC that waits takes the port after MAP_READ_WAIT cycles, and costs a hit when one needs the
        port then. The tap leaves the port free in every cycle without a hit, so only a read that meets a run of
        MAP_READ_WAIT hits in consecutive cycles can cost one."""
        if self.misses_added:
            return
        self.misses_added = True
        for start, end, addr, _, resp in reads:
            register = self.register_name(addr & ~3 & 0xFFFF)
            if register is None or register[0] != "OCC" or resp != OKAY:
                continue
            monitor = self.links[register[1]]
            if longest_run(monitor.tap_cycles, start, end) >= MAP_READ_WAIT:
                certain = end - start > MAP_READ_WAIT and port_held(monitor, start, end)
                monitor.counters["MAP_MISSED"].add(start, end, certain)
                monitor.miss_reads.append(start)

    def read_expectation(self, addr, start, end):
        """(response, least, most, values) for a read issued in cycle start and answered in cycle end, values
        being the set allowed when it is not a range; None when addr is no monitor register."""
        addr &= ~3 & 0xFFFF
        register = self.register_name(addr)
        if register is None:
            if any(low <= addr < high for low, high in BLOCKS):
                return SLVERR, 0, 0, None
            return None
        name, link, index = register
        first, last = start, end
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


def insert_orders(insert):
    """The table and results of an insert placed at each point among the software changes of its span."""
    operations = insert["operations"]
    for place in range(len(operations) + 1):
        table = insert["before"]
        results = []
        for operation in operations[:place] + [("insert", insert["pixel"])] + operations[place:]:
            table, result = table_apply(table, operation)
            results.append(result if operation[0] != "insert" else result == "full")
        yield table, results


def longest_run(cycles, first, last):
    """The longest run of consecutive cycles in a sorted list, within first..last."""
    position = bisect.bisect_left(cycles, first)
    longest = run = 0
    previous = None
    while position < len(cycles) and cycles[position] <= last:
        cycle = cycles[position]
        if cycle != previous:
            run = run + 1 if previous is not None and cycle == previous + 1 else 1
            longest = max(longest, run)
        previous = cycle
        position += 1
    return longest


def port_held(monitor, first, last):
    """Whether the tap used the map's read port in every cycle first..last: a hit in each, and no two hits of one
    region closer than MISS_SPACING, so that none shares the read of another."""
    cycles = monitor.tap_cycles
    position = bisect.bisect_left(cycles, first - MISS_SPACING)
    seen = {}
    covered = set()
    while position < len(cycles) and cycles[position] <= last:
        cycle, region = cycles[position], monitor.tap_regions[position]
        if region in seen and cycle - seen[region] < MISS_SPACING and cycle >= first:
            return False
        seen[region] = cycle
        covered.add(cycle)
        position += 1
    return all(cycle in covered for cycle in range(first, last + 1))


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
