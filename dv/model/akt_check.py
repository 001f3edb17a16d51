"""Comparison of observed fragments and counters with the model's expectations."""

from akt_cluster import part_problems
from akt_ecc import FILLER, TRAILER_MAGIC
from akt_monitor import MASK_WRITE_CYCLES
from akt_regs import (BANK_COUNTERS, CLUSTER_BIT, EXCUSING, FIELD_MAX, FRAG_MAGIC, GLOBAL_COUNTERS, LINK_COUNTERS,
                      LINK_DROP_MAX, MASKED_BIT, MONITOR_COUNTERS, ROI_BIT, TRUNCATED, flag_names, split_header,
                      split_link_word)

# Flags of a link word that excuse missing hits and a dropped count
INEXACT = EXCUSING | TRUNCATED

# Counters that count words on a clustered link
WORD_COUNTERS = {"HITS_STORED", "QUOTA_DROPS", "OVERFLOW_DROPS"}


def beats_to_words(beats):
    """Unpack (tdata, tkeep, tlast) beats into 32-bit words; returns words and packing errors."""
    words = []
    errors = []
    for index, (tdata, tkeep, tlast) in enumerate(beats):
        last = index == len(beats) - 1
        if bool(tlast) != last:
            errors.append(f"beat {index}: tlast {tlast} on {'the last' if last else 'an inner'} beat")
        if tkeep == 0xFF:
            words += [tdata & 0xFFFFFFFF, (tdata >> 32) & 0xFFFFFFFF]
        elif tkeep == 0x0F and last:
            words.append(tdata & 0xFFFFFFFF)
        else:
            errors.append(f"beat {index}: tkeep {tkeep:#04x}")
            words += [tdata & 0xFFFFFFFF, (tdata >> 32) & 0xFFFFFFFF]
    return words, errors


def words_to_beats(words):
    beats = []
    for index in range(0, len(words), 2):
        pair = words[index:index + 2]
        last = index + 2 >= len(words)
        if len(pair) == 2:
            beats.append((pair[0] | (pair[1] << 32), 0xFF, int(last)))
        else:
            beats.append((pair[0], 0x0F, 1))
    return beats


def header_length(words):
    if not words:
        return 4
    return 4 + ((words[0] >> ROI_BIT) & 1) + ((words[0] >> CLUSTER_BIT) & 1) + ((words[0] >> MASKED_BIT) & 1)


def split_fragment(words, num_links, tail=None):
    """Split a fragment's words into its header and per-link (word, hits); None where it is malformed. A
    region-of-interest fragment has its mask word in header["mask"] and parts for the links of that mask only.
    The filler words and the error trailer after the last link go into tail when it is given."""
    length = header_length(words)
    if len(words) < length:
        return None, None, [f"fragment of {len(words)} words"]
    header = split_header(words)
    header["mask"] = words[4] if header["roi"] else None
    header["cluster_mask"] = words[4 + header["roi"]] if header["clustered"] else None
    header["masked_links"] = words[length - 1] if header["masked"] else None
    links = []
    errors = []
    position = length
    if header["expired"]:
        if len(words) != length:
            errors.append(f"expired fragment has {len(words)} words")
        return header, links, errors
    if header["mask"] is None:
        order = range(num_links)
    else:
        order = [link for link in range(num_links) if (header["mask"] >> link) & 1]
    for link in order:
        if position >= len(words):
            errors.append(f"fragment ends before link {link}")
            return header, None, errors
        fields = split_link_word(words[position])
        hits = words[position + 1:position + 1 + fields["count"]]
        if len(hits) != fields["count"]:
            errors.append(f"link {link}: count {fields['count']} runs past the end")
            return header, None, errors
        links.append((words[position], hits))
        position += 1 + fields["count"]
    rest = words[position:]
    if tail is not None:
        tail += rest
    elif rest:
        errors.append(f"{len(rest)} words after the last link")
    return header, links, errors


def check_fragment(expectation, words, num_links, decode=None):
    """Return a list of mismatch lines; empty when the fragment is as expected."""
    trigger = expectation.trigger
    problems = []
    tail = []
    header, links, errors = split_fragment(words, num_links, tail)
    problems += errors
    if header is None:
        return problems
    if header["magic"] != FRAG_MAGIC or header["zero0"] or header["zero3"]:
        problems.append(f"header word 0 {words[0]:#010x} or word 3 {words[3]:#010x} has bad fixed bits")
    if header["num_links"] != num_links:
        problems.append(f"header NUM_LINKS {header['num_links']}, expected {num_links}")
    if header["mask"] != expectation.mask_word:
        # the parts of other links cannot be compared
        seen = "none" if header["mask"] is None else f"{header['mask']:#010x}"
        want = "none" if expectation.mask_word is None else f"{expectation.mask_word:#010x}"
        problems.append(f"mask word {seen}, expected {want} (header word 0 {words[0]:#010x})")
        return problems
    if header["cluster_mask"] != expectation.cluster_mask:
        seen = "none" if header["cluster_mask"] is None else f"{header['cluster_mask']:#010x}"
        want = "none" if expectation.cluster_mask is None else f"{expectation.cluster_mask:#010x}"
        problems.append(f"cluster mask word {seen}, expected {want} (header word 0 {words[0]:#010x})")
        return problems

    if header["expired"]:
        if not (expectation.must_expire or expectation.may_expire):
            problems.append(f"expired, but the model expects data ({'; '.join(trigger.notes) or 'in time'})")
        expected = expectation.expired_header
        for index in range(len(expected)):
            if words[index] != expected[index]:
                problems.append(f"header word {index} {words[index]:#010x}, expected {expected[index]:#010x}")
        return problems
    if expectation.must_expire:
        problems.append(f"not expired, but the model expects it expired ({'; '.join(trigger.notes)})")
        return problems

    # bit 25 of word 0 goes with the masked-links word, checked below
    masked_bit = 1 << MASKED_BIT
    for index in [0, 1, 2] + list(range(4, len(expectation.header))):
        seen, want = words[index], expectation.header[index]
        if index == 0:
            seen, want = seen & ~masked_bit, want & ~masked_bit
        if seen != want:
            problems.append(f"header word {index} {words[index]:#010x}, expected {expectation.header[index]:#010x}")
    masked = header["masked_links"] if header["masked"] else 0
    required, allowed = expectation.masked_links
    if header["masked"] and not masked:
        problems.append("header word 0 has the masked bit and the masked-links word is zero")
    if masked & ~allowed or required & ~masked:
        problems.append(f"masked-links word {masked:#010x}, expected every link of {required:#010x} and none "
                        f"outside {allowed:#010x}")
    if links is None:
        return problems
    problems += check_tail(expectation, tail)
    fillers = sum(1 for word in tail if word == FILLER)
    total = sum(len(hits) for _, hits in links) + fillers
    if header["hits"] != total:
        problems.append(f"header hit count {header['hits']}, the link words and filler words sum to {total}")
    if expectation.header[3] is not None and words[3] != expectation.header[3]:
        problems.append(f"header word 3 {words[3]:#010x}, expected {expectation.header[3]:#010x}")

    for (word, hits), link_expectation in zip(links, expectation.links):
        link = link_expectation.link
        problems += [f"link {link}: {line}" for line in check_link(link_expectation, word, hits,
                                                                   bool(masked >> link & 1))]
        if decode is not None and not link_expectation.clustered:
            # filler words and hits delivered with an uncorrectable error carry no testbench encoding
            checked = [hit for index, hit in enumerate(hits)
                       if index not in link_expectation.corrupted and hit != FILLER]
            problems += [f"link {link}: {line}" for line in check_hit_invariants(link, checked, trigger, decode)]
    return problems


def check_tail(expectation, tail):
    """Filler words and the error trailer after the last link's part."""
    want = [FILLER] * expectation.fillers
    if expectation.trailer_mask:
        want.append((TRAILER_MAGIC << 28) | expectation.trailer_mask)
    if tail == want:
        return []
    seen_fillers = sum(1 for word in tail if word == FILLER)
    seen_trailer = [f"{word:#010x}" for word in tail if word != FILLER]
    return [f"after the last link {seen_fillers} filler words and {seen_trailer or 'no trailer'}, expected "
            f"{expectation.fillers} and {[f'{word:#010x}' for word in want[expectation.fillers:]] or 'no trailer'}"]


def check_link(expectation, word, hits, masked=None):
    """masked tells whether the fragment names the link in its masked-links word. A part whose hits may or may
    not have been masked passes when one of its alternatives with that flag does."""
    if expectation.alternatives is not None:
        choices = [other for other in expectation.alternatives if masked is None or other.masked in (None, masked)]
        if not choices:
            return [f"the masked-links word {'names' if masked else 'leaves out'} the link, which the model does "
                    f"not allow"]
        results = [check_link_alone(other, word, hits) for other in choices]
        return [] if any(not result for result in results) else results[0]
    return check_link_alone(expectation, word, hits)


def check_link_alone(expectation, word, hits):
    fields = split_link_word(word)
    problems = []
    if fields["link"] != expectation.link:
        problems.append(f"link word names link {fields['link']}")
    if expectation.exact:
        if word not in (expectation.words or [expectation.word]):
            want = split_link_word(expectation.word)
            problems.append(
                f"link word {word:#010x} (count {fields['count']}, dropped {fields['dropped']}, "
                f"{flag_names(fields['flags'], fields['data_error'])}), expected {expectation.word:#010x} "
                f"(count {want['count']}, dropped {want['dropped']}, {flag_names(want['flags'], want['data_error'])})")
        if hits != expectation.hits:
            problems.append(first_difference(hits, expectation.hits))
        return problems

    sent = expectation.sent
    count = fields["count"]
    flags = fields["flags"]
    if fields["data_error"] and not expectation.data_error_allowed:
        problems.append("data-error flag set with no bank error in the link's lists")
    if sent is None:
        # which crossing the link filed each hit under is not known
        if count > expectation.max_len or flags & ~expectation.flags_allowed:
            problems.append(f"count {count} or flags {flag_names(flags)} out of range")
        return problems
    if expectation.cluster_lists is not None:
        return problems + check_clustered_link(expectation, fields, hits)
    if hits != sent[:len(hits)]:
        problems.append("hits are not a prefix of what the link sent in the window: " +
                        first_difference(hits, sent[:len(hits)]))
    if not expectation.min_len <= count <= expectation.max_len:
        problems.append(f"count {count} outside {expectation.min_len}..{expectation.max_len} "
                        f"({expectation.note or 'no note'})")
    if flags & expectation.flags_req != expectation.flags_req:
        problems.append(f"flags {flag_names(flags)} lack {flag_names(expectation.flags_req & ~flags)}")
    if flags & ~expectation.flags_allowed:
        problems.append(f"flags {flag_names(flags)} include {flag_names(flags & ~expectation.flags_allowed)} "
                        f"({expectation.note or 'no note'})")
    if not flags & EXCUSING:
        expected_total = min(len(sent), FIELD_MAX) if len(sent) <= FIELD_MAX else None
        saturated = fields["dropped"] == LINK_DROP_MAX and count + fields["dropped"] <= len(sent)
        if expected_total is not None and count + fields["dropped"] != len(sent) and not saturated:
            problems.append(f"stored {count} + dropped {fields['dropped']} != {len(sent)} sent, "
                            f"with no late, error or lost flag")
        if count < len(sent) and not flags & TRUNCATED:
            problems.append(f"{len(sent) - count} hits missing without the truncated flag")
    return problems


def check_clustered_link(expectation, fields, hits):
    """A clustered part the model does not follow word by word: its count, flags, and a whole-cluster prefix of
    the clusters of each list's hits, with the dropped count when no flag excuses it."""
    problems = []
    count = fields["count"]
    flags = fields["flags"]
    if not expectation.min_len <= count <= expectation.max_len:
        problems.append(f"count {count} outside {expectation.min_len}..{expectation.max_len} "
                        f"({expectation.note or 'no note'})")
    if flags & expectation.flags_req != expectation.flags_req:
        problems.append(f"flags {flag_names(flags)} lack {flag_names(expectation.flags_req & ~flags)}")
    if flags & ~expectation.flags_allowed:
        problems.append(f"flags {flag_names(flags)} include {flag_names(flags & ~expectation.flags_allowed)}")
    dropped = None if flags & EXCUSING else fields["dropped"]
    open_clusters, pixels_max = expectation.cluster_size
    problems += part_problems(expectation.cluster_lists, hits, dropped, open_clusters, pixels_max, LINK_DROP_MAX)
    return problems


def check_hit_invariants(link, hits, trigger, decode):
    """Window, link, uniqueness and order of delivered hits, from the testbench's hit encoding."""
    problems = []
    window = {xing & 0x1FF for xing in range(trigger.first, trigger.last + 1)}
    order = {xing & 0x1FF: index for index, xing in enumerate(range(trigger.first, trigger.last + 1))}
    seen = set()
    previous = None
    for hit in hits:
        decoded = decode(hit)
        if decoded is None:
            continue
        hit_link, xing_bits, sequence = decoded
        if hit_link != link:
            problems.append(f"hit {hit:#010x} of link {hit_link}")
        if xing_bits not in window:
            problems.append(f"hit {hit:#010x} of crossing bits {xing_bits:#x} outside the window")
            continue
        if hit in seen:
            problems.append(f"hit {hit:#010x} delivered twice")
        seen.add(hit)
        position = (order[xing_bits], sequence)
        if previous is not None and position <= previous:
            problems.append(f"hit {hit:#010x} out of order")
        previous = position
    return problems


def first_difference(seen, expected):
    for index, (got, want) in enumerate(zip(seen, expected)):
        if got != want:
            return f"hit {index} is {got:#010x}, expected {want:#010x} ({len(seen)} seen, {len(expected)} expected)"
    return f"{len(seen)} hits seen, {len(expected)} expected"


class SentRuns:
    """The hits of one link as sent, one run per header: the hits after it up to the next header or link_error
    word. words are (xing, header, error, data) in the order sent, with xing the crossing (NOW) of each word."""

    def __init__(self, words):
        self.runs = []
        self.header_xings = []
        self.places = {}
        run = None
        for xing, header, error, data in words:
            if error:
                run = None
            elif header:
                run = []
                self.runs.append(run)
                self.header_xings.append(xing)
            elif run is not None:
                self.places.setdefault(data, []).append((xing, len(self.runs) - 1, len(run)))
                run.append(data)

    def place(self, hit, first, last):
        """(run, position) of a hit, None when no header was followed by it. A word sent more than once is taken
        from the copy sent nearest the window first..last."""
        places = self.places.get(hit)
        if not places:
            return None

        def distance(place):
            xing = place[0]
            return first - xing if xing < first else max(0, xing - last)

        _, run, position = min(places, key=distance)
        return run, position


def unflagged_part_problems(word, hits, sent, first, last, masked=False):
    """None when the link word has the lost, error, late or truncated flag. Otherwise the part must have a
    dropped count of 0 and hold, for every header whose hits it carries, all the hits sent after that header, in
    the order sent and with the headers in the order sent. When masked (the masked-links word names the link), a
    header's hits may be any of them in that order, as the mask removes hits of the list."""
    fields = split_link_word(word)
    if fields["flags"] & INEXACT:
        return None
    problems = []
    if fields["dropped"]:
        problems.append(f"dropped count {fields['dropped']} with no flag")

    # group the hits by the header they follow
    groups = []
    for index, hit in enumerate(hits):
        place = sent.place(hit, first, last)
        if place is None:
            problems.append(f"hit {index} ({hit:#010x}) follows no header that the link sent")
            continue
        run, position = place
        if groups and groups[-1][0] == run:
            groups[-1][1].append(position)
        else:
            groups.append((run, [position]))

    for index, (run, positions) in enumerate(groups):
        whole = sent.runs[run]
        name = f"header {run} (sent in crossing {sent.header_xings[run]}, {len(whole)} hits)"
        if index and run <= groups[index - 1][0]:
            problems.append(f"hits of {name} come after hits of header {groups[index - 1][0]}")
        if masked:
            if any(later <= earlier for earlier, later in zip(positions, positions[1:])):
                problems.append(f"{name}: hits at positions {positions}, out of order")
        elif positions != list(range(len(whole))):
            problems.append(f"{name}: hits at positions {positions}, expected all of 0..{len(whole) - 1}")
    return problems


def check_bank_registers(expect, bank_values, retired_values):
    """Bank error counters and RETIRED_CELLS against the model."""
    problems = []
    for bank, values in enumerate(bank_values):
        for name in BANK_COUNTERS:
            if values[name] not in expect.bank_counters[bank][name]:
                problems.append(f"bank {bank} {name} reads {values[name]}, expected {expect.bank_counters[bank][name]}")
    for bank, value in enumerate(retired_values):
        low, high = expect.retired[bank]
        if not low <= value <= high:
            problems.append(f"RETIRED_CELLS[{bank}] reads {value}, expected {low}..{high}")
    return problems


def check_counters(expect, global_values, link_values, num_links):
    """Compare counter reads with the model's ranges and check that every hit is counted once."""
    problems = []
    for name in GLOBAL_COUNTERS:
        if name in global_values and global_values[name] not in expect.global_counters[name]:
            problems.append(f"{name} reads {global_values[name]}, expected {expect.global_counters[name]}")
    for link in range(num_links):
        values = link_values[link]
        clustered = link in getattr(expect, "cluster_links", ())
        for name in LINK_COUNTERS:
            if expect.counters_loose[link] and name != "ERRORS":
                continue
            if clustered and name in WORD_COUNTERS:
                continue
            if values[name] not in expect.link_counters[link][name]:
                problems.append(f"link {link} {name} reads {values[name]}, expected "
                                f"{expect.link_counters[link][name]}")
        accounted = sum(values[name] for name in LINK_COUNTERS if name != "ERRORS")
        sent = expect.hits_sent[link]
        headers = expect.headers_dropped[link]
        uncounted = expect.uncounted[link]
        if clustered:
            # words and hits do not add up on a clustered link
            continue
        if expect.counters_loose[link]:
            if accounted < sent - uncounted:
                problems.append(f"link {link}: counters account for {accounted} words, {sent} hits were sent")
        elif not headers.lo + sent - uncounted <= accounted <= headers.hi + sent:
            problems.append(f"link {link}: counters account for {accounted} words, expected {sent} hits "
                            f"({uncounted} of them queued at a disable) and {headers} refused headers")
    return problems


def check_monitor_reads(model, reads):
    """Reads of the pixel monitors' registers against the model: (start, end, addr, value, resp) as the testbench
    keeps them, start the cycle the read was issued and end the cycle of its response."""
    monitor = model.monitor
    monitor.add_map_misses(reads)
    problems = []
    for start, end, addr, value, resp in reads:
        want = monitor.read_expectation(addr, start, end)
        if want is None:
            continue
        response, low, high, values = want
        if resp != response:
            problems.append(f"read of {addr:#06x} in cycles {start} to {end} got response {resp}, expected "
                            f"{response}")
        elif values is not None and value not in values:
            problems.append(f"read of {addr:#06x} in cycles {start} to {end} gave {value:#x}, expected one of "
                            f"{', '.join(f'{item:#x}' for item in sorted(values))}")
        elif values is None and not low <= value <= high:
            problems.append(f"read of {addr:#06x} in cycles {start} to {end} gave {value}, expected {low}..{high}")
    return problems


def check_monitor_counters(model, link_values, reads=()):
    """The six monitor counters of each link, read once traffic has stopped; link_values[link][name]."""
    monitor = model.monitor
    monitor.add_map_misses(reads)
    problems = []
    for link, values in enumerate(link_values):
        for name in MONITOR_COUNTERS:
            if name not in values:
                continue
            low, high = monitor.links[link].counters[name].final()
            if not low <= values[name] <= high:
                problems.append(f"link {link} {name} reads {values[name]}, expected {low}..{high}")
    return problems


def check_map(model, link, occ_values, map_missed):
    """A link's 128 OCC values and its MAP_MISSED, read once traffic has stopped."""
    return model.monitor.map_problems(link, occ_values, map_missed)


def check_monitor_write_timing(model, writes):
    """BVALID of a MASK write rises at most 8 cycles after both its channels were taken. writes are the record's
    (cycle, addr, data, strb, b) tuples."""
    problems = []
    for write in writes:
        cycle, addr = write[0], write[1]
        b_cycle = write[4] if len(write) > 4 else None
        register = model.monitor.register_name(addr & ~3 & 0xFFFF)
        if register is None or register[0] != "MASK" or b_cycle is None:
            continue
        if b_cycle - cycle > MASK_WRITE_CYCLES:
            problems.append(f"write of {addr:#06x} taken in cycle {cycle} raised BVALID in cycle {b_cycle}")
    return problems
