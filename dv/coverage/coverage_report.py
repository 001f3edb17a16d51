#!/usr/bin/env python3
"""Merge the coverage of passing runs and report line and branch coverage of the RTL."""
import argparse
import collections
import os
import pathlib
import subprocess
import sys

VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")


def list_files(filelist):
    """Source files that a file list names, through nested -F and -f."""
    files = []
    base = filelist.parent
    for line in filelist.read_text().splitlines():
        words = line.split("//")[0].split()
        if not words:
            continue
        if words[0] == "-F":
            files += list_files(base / words[1])
        elif words[0] == "-f":
            files += list_files(pathlib.Path(words[1]))
        elif words[0] == "-v":
            files.append(base / words[1])
        elif not words[0].startswith(("-", "+")):
            files.append(base / words[0])
    return [pathlib.Path(os.path.normpath(name)) for name in files]


def read_points(path):
    """Coverage points of one file as (key fields, count)."""
    points = []
    for line in path.read_text(encoding="latin-1").splitlines():
        if not line.startswith("C '"):
            continue
        end = line.rindex("'")
        fields = {}
        for field in line[3:end].split("\x01")[1:]:
            name, _, value = field.partition("\x02")
            fields[name] = value
        points.append((fields, int(line[end + 1:])))
    return points


def normalize(source, target):
    """Key each point by its place in the source alone.

    Verilator keys a point by instance and by the module's name after
    parameters are applied (akt_ingress_queue__L3), so the same branch
    would count once per copy. Dropping both merges the copies: a line or
    branch is covered when any instance in any build ran it.
    """
    lines = ["# SystemC::Coverage-3"]
    for fields, count in read_points(source):
        fields.pop("h", None)
        fields["f"] = os.path.normpath(fields["f"])
        kind, _, module = fields.get("page", "").partition("/")
        fields["page"] = kind + "/" + module.split("__")[0]
        key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
        lines.append(f"C '{key}' {count}")
    target.write_text("\n".join(lines) + "\n", encoding="latin-1")


def read_info(path):
    """Line counts of each file in an lcov file."""
    lines = collections.defaultdict(list)
    name = None
    for line in path.read_text().splitlines():
        tag, _, value = line.partition(":")
        if tag == "SF":
            name = os.path.normpath(value)
        elif tag == "DA":
            lines[name].append(int(value.split(",")[1]))
        elif tag in ("TN", "BRDA", "BRF", "BRH", "LF", "LH", "end_of_record") or not line:
            continue
        else:
            raise ValueError(f"{path}: unexpected line {line!r}")
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def shown(hit, total):
    return f"{percent(hit, total):.1f}" if total else "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="report folder")
    parser.add_argument("--rtl", required=True, help="file list of the counted RTL")
    parser.add_argument("--run", action="append", default=[], help="run folder")
    parser.add_argument("--min-line", type=float, default=None, help="least line coverage, percent")
    parser.add_argument("--min-branch", type=float, default=None, help="least branch coverage, percent")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    merge = out / "merge"
    merge.mkdir(parents=True, exist_ok=True)
    for stale in merge.glob("*.dat"):
        stale.unlink()

    # Runs: a failed run adds its points with zero counts, never its hits
    inputs = []
    failed = []
    for run in map(pathlib.Path, args.run):
        name = run.name
        rc = (run / "rc.txt").read_text().strip() if (run / "rc.txt").exists() else "none"
        baseline = run / "baseline.dat"
        coverage = run / "coverage.dat"
        if baseline.exists():
            inputs.append((baseline, merge / f"{name}.baseline.dat"))
        if rc == "0" and coverage.exists():
            inputs.append((coverage, merge / f"{name}.dat"))
            print(f"{name}: passed, counted")
        else:
            failed.append(name)
            print(f"{name}: failed (exit {rc}), not counted")
    if not inputs:
        print("coverage: no model built, nothing to merge")
        return 1
    for source, target in inputs:
        normalize(source, target)

    merged = out / "merged.dat"
    subprocess.run([VERILATOR_COVERAGE, "--write", str(merged)] + [str(t) for _, t in inputs], check=True)
    subprocess.run([VERILATOR_COVERAGE, "--write-info", str(out / "coverage.info"), str(merged)], check=True)
    subprocess.run([VERILATOR_COVERAGE, "--filter-type", "line", "--write-info", str(out / "line.info"),
                    str(merged)], check=True)

    # Lines come from the lcov file. Branches are counted from the merged
    # points, because the lcov file repeats a branch arm on every line it spans.
    line_counts = read_info(out / "line.info")
    branch_counts = collections.defaultdict(list)
    for fields, count in read_points(merged):
        if fields.get("t") == "branch":
            branch_counts[fields["f"]].append(count)

    rtl = [str(name) for name in list_files(pathlib.Path(args.rtl))]
    rows = []
    total = [0, 0, 0, 0]
    for name in rtl:
        lines = line_counts.get(name, [])
        branches = branch_counts.get(name, [])
        row = [sum(1 for count in lines if count), len(lines),
               sum(1 for count in branches if count), len(branches)]
        total = [a + b for a, b in zip(total, row)]
        rows.append((name, row))

    width = max(len(name) for name in rtl)
    table = [f"{'file':<{width}}  {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}"]
    for name, (lines_hit, lines, branches_hit, branches) in rows + [("total", total)]:
        if lines + branches == 0:
            table.append(f"{name:<{width}}  no coverage points")
            continue
        table.append(f"{name:<{width}}  {lines_hit:>5}/{lines:<5} {shown(lines_hit, lines):>6}"
                     f"  {branches_hit:>5}/{branches:<5} {shown(branches_hit, branches):>6}")
    (out / "coverage.txt").write_text("\n".join(table) + "\n")

    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"line coverage: {line_percent:.1f}% ({total[0]} of {total[1]} lines)")
    print(f"branch coverage: {branch_percent:.1f}% ({total[2]} of {total[3]} branches)")
    print(f"per file: {out / 'coverage.txt'}")

    status = 0
    if failed:
        print(f"coverage: {len(failed)} of {len(args.run)} runs failed: {' '.join(failed)}")
        status = 1
    if args.min_line is not None and line_percent < args.min_line:
        print(f"coverage: line coverage below {args.min_line}%")
        status = 1
    if args.min_branch is not None and branch_percent < args.min_branch:
        print(f"coverage: branch coverage below {args.min_branch}%")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
