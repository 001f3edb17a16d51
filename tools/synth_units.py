#!/usr/bin/env python3
"""Cells, macros, registers and area of each unit in a flat netlist.

Registers and macros keep their instance paths in the flat netlist, so they
name their unit. A gate has a made-up name and is counted with the unit of
the nearest register, macro or other named cell that it feeds, found by a
search backwards from all of them at once. Gates that feed none of these
(port logic) go with the unit of the nearest named cell that drives them,
and the rest with the top level.
"""
import argparse
import re
import sys
from collections import deque

# Output pins of the standard cells; macro outputs end in _out
OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "H", "L"}

CELL_RE = re.compile(r"^\s+([A-Za-z][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
PIN_RE = re.compile(r"^\s+\.([A-Za-z0-9_]+)\((.*?)\),?$")
BANK_PART_RE = re.compile(r"^u_banks[./]g_bank\[[0-9]+\][./](u_allocator|u_frontend)[./]")
UNIT_RE = re.compile(r"^(u_[A-Za-z0-9_]+)[./]")
MADE_UP_RE = re.compile(r"^_[0-9]+_$")


def unit_of(name):
    """Unit of an instance path; the rule of the synthesis script."""
    match = BANK_PART_RE.match(name)
    if match:
        return "u_banks/" + match.group(1)
    match = UNIT_RE.match(name)
    if match:
        return match.group(1)
    return None


def nets_of(text):
    text = text.strip()
    if text.startswith("{"):
        text = text[1:-1]
    return [net.strip() for net in text.split(",") if net.strip()]


def read_netlist(path, top):
    """Cells of the top module as (kind, name, input nets, output nets)."""
    cells = []
    module = None
    current = None
    with open(path) as netlist:
        for number, line in enumerate(netlist, 1):
            if line.startswith("module "):
                module = line.split()[1].split("(")[0]
                continue
            if module != top:
                continue
            if current is not None:
                stripped = line.strip()
                if stripped == ");":
                    cells.append(current)
                    current = None
                    continue
                match = PIN_RE.match(line)
                if not match:
                    sys.exit(f"{path}:{number}: pin line not understood: {stripped}")
                pin, nets = match.group(1), nets_of(match.group(2))
                if pin in OUTPUT_PINS or pin.endswith("_out"):
                    current[3].extend(nets)
                else:
                    current[2].extend(nets)
                continue
            match = CELL_RE.match(line)
            if match:
                name = match.group(2)
                if name.startswith("\\"):
                    name = name[1:]
                current = (match.group(1), name, [], [])
    if current is not None:
        sys.exit(f"{path}: netlist ends inside cell {current[1]}")
    if not cells:
        sys.exit(f"{path}: no cells in module {top}")
    return cells


def read_areas(path, top):
    """Area of one cell of each kind, from the top module's part of the
    usage report, which holds every cell of a flat netlist."""
    areas = {}
    section = False
    with open(path) as report:
        for line in report:
            if line.startswith("=== "):
                section = line.strip() == f"=== {top} ==="
                continue
            if not section:
                continue
            fields = line.split()
            if (len(fields) == 3 and fields[0].isdigit() and fields[1] != "-"
                    and fields[2] != "cells"):
                areas[fields[2]] = float(fields[1]) / int(fields[0])
    if not areas:
        sys.exit(f"{path}: no cell counts of {top} found")
    return areas


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("usage")
    parser.add_argument("--top", required=True)
    parser.add_argument("--macros", nargs="+", required=True, help="macro cell names")
    args = parser.parse_args()

    areas = read_areas(args.usage, args.top)
    cells = read_netlist(args.netlist, args.top)
    driver = {}
    for index, cell in enumerate(cells):
        for net in cell[3]:
            driver[net] = index

    # Backwards from every named cell, one level at a time
    owner = [None] * len(cells)
    queue = deque()
    for index, cell in enumerate(cells):
        if not MADE_UP_RE.match(cell[1]):
            owner[index] = unit_of(cell[1]) or "top"
            queue.append(index)
    while queue:
        index = queue.popleft()
        for net in cells[index][2]:
            source = driver.get(net)
            if source is not None and owner[source] is None:
                owner[source] = owner[index]
                queue.append(source)

    # Forwards from the cells placed so far, for logic that feeds only ports
    readers = {}
    for index, cell in enumerate(cells):
        if owner[index] is None:
            for net in cell[2]:
                readers.setdefault(net, []).append(index)
    queue = deque(index for index in range(len(cells)) if owner[index] is not None)
    while queue:
        index = queue.popleft()
        for net in cells[index][3]:
            for reader in readers.get(net, ()):
                if owner[reader] is None:
                    owner[reader] = owner[index]
                    queue.append(reader)

    totals = {}
    macros = set(args.macros)
    for index, cell in enumerate(cells):
        kind = cell[0]
        if kind not in areas:
            sys.exit(f"{args.usage}: no area for cell kind {kind}")
        unit = owner[index] or "top"
        entry = totals.setdefault(unit, [0, 0, 0, 0.0])
        if kind in macros:
            entry[1] += 1
        else:
            entry[0] += 1
            if kind.startswith("DFF"):
                entry[2] += 1
        entry[3] += areas[kind]
    for unit in sorted(totals):
        cell_count, macro_count, registers, area = totals[unit]
        print(f"unit {unit} cells {cell_count} macros {macro_count} registers {registers} "
              f"area_um2 {area:.1f}")


if __name__ == "__main__":
    main()
