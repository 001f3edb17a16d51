"""akeley-tm register map, command and fragment formats, as the specification gives them."""

ADDR = {
    "ID": 0x000,
    "BUILD": 0x004,
    "CTRL": 0x008,
    "RESYNC": 0x00C,
    "STATUS": 0x010,
    "LOCKED": 0x014,
    "BCID": 0x018,
    "ORBIT": 0x01C,
    "NOW": 0x020,
    "HORIZON": 0x024,
    "SEALED": 0x028,
    "COLLECT": 0x02C,
    "USED_CELLS": 0x030,
    "IN_FLIGHT": 0x034,
    "ENABLE_XING": 0x038,
    "ORBIT_LEN": 0x040,
    "LATENCY": 0x044,
    "WINDOW": 0x048,
    "LATE_MARGIN": 0x04C,
    "SPY_WEIGHT": 0x050,
    "POLICE_RATE": 0x054,
    "POLICE_BURST": 0x058,
    "TRIG_BUSY_LEVEL": 0x05C,
    "BUF_BUSY_LEVEL": 0x060,
    "ECC_INJECT": 0x064,
    "ECC_CAPTURE": 0x068,
}
LINK_RESERVE_BASE = 0x080
LINK_CAP_BASE = 0x0C0
GLOBAL_COUNTER_BASE = 0x100
LINK_COUNTER_BASE = 0x200
LINK_COUNTER_STRIDE = 32
BANK_COUNTER_BASE = 0x400
BANK_COUNTER_STRIDE = 32
RETIRED_CELLS_BASE = 0x410

# Pixel monitors
MONITOR_ADDR = {
    "HOT_INTERVAL": 0xF00,
    "HOT_NOMINATE": 0xF04,
    "HOT_THRESHOLD": 0xF08,
    "MASK_LINKS": 0xF0C,
    "AUTO_LINKS": 0xF10,
    "HOT_CLEAR": 0xF14,
    "MAP_CLEAR": 0xF18,
}
MONITOR_COUNTER_BASE = 0x800
MONITOR_COUNTER_STRIDE = 32
MASK_BASE = 0x1000
MASK_LINK_STRIDE = 128
MASK_ENTRY_STRIDE = 8
MASK_COUNT_OFFSET = 4
OCC_BASE = 0x8000
OCC_LINK_STRIDE = 512

MASK_ENTRIES = 16
CANDIDATES = 4
MAP_REGIONS = 128
MAP_READ_WAIT = 16
PIXEL_BITS = 23
MASK_VALID = 1 << 31
MASK_AUTOMATIC = 1 << 30

BLOCK_ID = 0x414B5401

GLOBAL_COUNTERS = [
    "ACCEPTS",
    "FRAGMENTS_PHYS",
    "FRAGMENTS_SPY",
    "EXPIRED",
    "CMD_ERRORS",
    "CMD_UNKNOWN",
    "ORBIT_ERRORS",
    "ROI_ACCEPTS",
]
LINK_COUNTERS = [
    "HITS_STORED",
    "QUOTA_DROPS",
    "POLICE_DROPS",
    "OVERFLOW_DROPS",
    "LATE_HITS",
    "ERRORS",
    "UNLOCKED_DROPS",
]

MONITOR_COUNTERS = [
    "MASKED_HITS",
    "NOMINATIONS",
    "NOMINATIONS_LOST",
    "HOT_MASKED",
    "MASK_FULL",
    "MAP_MISSED",
]

BANK_COUNTERS = [
    "DATA_CORRECTED",
    "DATA_UNCORRECTABLE",
    "POINTER_CORRECTED",
    "POINTER_UNCORRECTABLE",
]

# CTRL and STATUS bits
CTRL_ENABLE = 1 << 0
CTRL_COUNTER_CLEAR = 1 << 1
STATUS_IDLE = 1 << 0
STATUS_LOADED = 1 << 1
STATUS_BUSY = 1 << 2
STATUS_DRAINING = 1 << 3
STATUS_CMD_HELD = 1 << 4

# AXI responses
OKAY = 0
SLVERR = 2

GEOMETRY = {"ORBIT_LEN", "LATENCY", "WINDOW", "LATE_MARGIN"}

# Command word
OPCODE_ACCEPT = 1
OPCODE_ROI_ACCEPT = 2
PHYS = 0
SPY = 1

# List and link-word flags
TRUNCATED = 1 << 0
LATE = 1 << 1
ERROR = 1 << 2
LOST = 1 << 3
EXCUSING = LATE | ERROR | LOST

FRAG_MAGIC = 0xA
FIELD_MAX = 4095
LINK_DROP_MAX = 2047
DATA_ERROR_BIT = 23
ROI_BIT = 23
CLUSTER_BIT = 24
MASKED_BIT = 25


def global_counter_addr(name):
    return GLOBAL_COUNTER_BASE + 4 * GLOBAL_COUNTERS.index(name)


def link_counter_addr(link, name):
    return LINK_COUNTER_BASE + LINK_COUNTER_STRIDE * link + 4 * LINK_COUNTERS.index(name)


def bank_counter_addr(bank, name):
    return BANK_COUNTER_BASE + BANK_COUNTER_STRIDE * bank + 4 * BANK_COUNTERS.index(name)


def retired_cells_addr(bank):
    return RETIRED_CELLS_BASE + BANK_COUNTER_STRIDE * bank


def monitor_counter_addr(link, name):
    return MONITOR_COUNTER_BASE + MONITOR_COUNTER_STRIDE * link + 4 * MONITOR_COUNTERS.index(name)


def mask_addr(link, entry):
    return MASK_BASE + MASK_LINK_STRIDE * link + MASK_ENTRY_STRIDE * entry


def mask_count_addr(link, entry):
    return mask_addr(link, entry) + MASK_COUNT_OFFSET


def occ_addr(link, region):
    return OCC_BASE + OCC_LINK_STRIDE * link + 4 * region


def mask_entry_word(pixel, automatic=False):
    return MASK_VALID | (int(automatic) << 30) | (pixel & ((1 << PIXEL_BITS) - 1))


def pixel_of(hit):
    """Chip, column and row of a hit, bits 31:9."""
    return (hit >> 9) & ((1 << PIXEL_BITS) - 1)


def region_of(pixel):
    """Chip, column bit 8 and row bits 9:8 of a pixel."""
    return ((pixel >> 18) << 2) | ((pixel >> 8) & 3)


def command_word(trigger_id, bcid, trigger_class, opcode=OPCODE_ACCEPT):
    return ((opcode & 0xF) << 60) | ((trigger_class & 1) << 59) | ((bcid & 0xFFF) << 32) | (trigger_id & 0xFFFFFFFF)


def header_word0(bcid, window, offset, trigger_class, expired, cmd_error, roi=False, clustered=False, masked=False):
    return ((FRAG_MAGIC << 28) | (int(masked) << MASKED_BIT) | (int(clustered) << CLUSTER_BIT) | (int(roi) << ROI_BIT)
            | (int(cmd_error) << 22) | (int(expired) << 21) | (trigger_class << 20) | ((offset & 0xF) << 16)
            | ((window & 0xF) << 12) | (bcid & 0xFFF))


def header_word3(hit_words, num_links):
    return ((num_links & 0xFF) << 16) | (hit_words & 0xFFFF)


def link_word(link, flags, dropped, count, data_error=False):
    return (((link & 0xF) << 28) | ((flags & 0xF) << 24) | (int(data_error) << DATA_ERROR_BIT)
            | ((min(dropped, LINK_DROP_MAX) & 0x7FF) << 12) | (count & 0xFFF))


def mask_word(mask, num_links):
    return mask & ((1 << num_links) - 1)


def mask_error(mask, num_links):
    return mask == 0 or mask >> num_links != 0


def split_link_word(word):
    return {
        "link": (word >> 28) & 0xF,
        "flags": (word >> 24) & 0xF,
        "data_error": (word >> DATA_ERROR_BIT) & 1,
        "dropped": (word >> 12) & 0x7FF,
        "count": word & 0xFFF,
    }


def split_header(words):
    w0, w1, w2, w3 = words[:4]
    return {
        "magic": (w0 >> 28) & 0xF,
        "zero0": (w0 >> 26) & 0x3,
        "masked": (w0 >> MASKED_BIT) & 1,
        "clustered": (w0 >> CLUSTER_BIT) & 1,
        "roi": (w0 >> ROI_BIT) & 1,
        "cmd_error": (w0 >> 22) & 1,
        "expired": (w0 >> 21) & 1,
        "class": (w0 >> 20) & 1,
        "offset": (w0 >> 16) & 0xF,
        "window": (w0 >> 12) & 0xF,
        "bcid": w0 & 0xFFF,
        "id": w1,
        "orbit": w2,
        "hits": w3 & 0xFFFF,
        "num_links": (w3 >> 16) & 0xFF,
        "zero3": (w3 >> 24) & 0xFF,
    }


def flag_names(flags, data_error=False):
    names = [name for bit, name in ((TRUNCATED, "truncated"), (LATE, "late"), (ERROR, "error"), (LOST, "lost"))
             if flags & bit]
    if data_error:
        names.append("data error")
    return "+".join(names) if names else "none"
