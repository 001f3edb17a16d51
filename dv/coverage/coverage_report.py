#!/usr/bin/env python3
"""Merge the coverage of passing runs and report line, branch and cover-point coverage of the RTL."""
import argparse
import collections
import os
import pathlib
import re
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


def read_exclusions(path):
    """Excluded places as (file, first line, last line, kind, reason).

    One a line: file, line or range (12 or 12-20), kind (line, branch or
    all), then the reason. A line without a reason is an error.
    """
    exclusions = []
    problems = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 3)
        found = re.fullmatch(r"(\d+)(?:-(\d+))?", words[1]) if len(words) > 1 else None
        if len(words) < 4 or not found or words[2] not in ("line", "branch", "all"):
            problems.append(f"{path}:{number}: expected FILE LINE[-LINE] line|branch|all REASON")
            continue
        first = int(found.group(1))
        last = int(found.group(2) or first)
        exclusions.append((os.path.normpath(words[0]), first, last, words[2], words[3]))
    return exclusions, problems


def excluded(exclusions, name, line, kind, used):
    for index, (file, first, last, what, _) in enumerate(exclusions):
        if file == name and first <= line <= last and what in (kind, "all"):
            used.add(index)
            return True
    return False


def read_info_lines(path):
    """Line numbers and counts of each file in an lcov file."""
    lines = collections.defaultdict(list)
    name = None
    for line in path.read_text().splitlines():
        tag, _, value = line.partition(":")
        if tag == "SF":
            name = os.path.normpath(value)
        elif tag == "DA":
            number, count = value.split(",")[:2]
            lines[name].append((int(number), int(count)))
    return lines


def plan_points(path):
    """Cover points that the test plan names, as module.label."""
    return set(re.findall(r"\b(akt_\w+\.c_\w+)\b", path.read_text()))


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
    parser.add_argument("--exclude", default=None, help="exclusion file, one place and reason a line")
    parser.add_argument("--plan", default=None, help="test plan that names the cover points")
    args = parser.parse_args()

    exclusions, problems = [], []
    if args.exclude:
        exclusions, problems = read_exclusions(pathlib.Path(args.exclude))
    for problem in problems:
        print(problem)
    used = set()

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
    read_info(out / "line.info")
    line_counts = collections.defaultdict(list)
    for name, pairs in read_info_lines(out / "line.info").items():
        for number, count in pairs:
            if not excluded(exclusions, name, number, "line", used):
                line_counts[name].append(count)
    branch_counts = collections.defaultdict(list)
    missed_branches = collections.defaultdict(set)
    cover_points = {}
    for fields, count in read_points(merged):
        kind = fields.get("t")
        if kind == "branch":
            if excluded(exclusions, fields["f"], int(fields["l"]), "branch", used):
                continue
            branch_counts[fields["f"]].append(count)
            if not count:
                missed_branches[fields["f"]].add(int(fields["l"]))
        elif kind == "user" and fields["f"].startswith("rtl" + os.sep):
            module = fields.get("page", "").partition("/")[2]
            label = fields.get("o", "cover")
            name = f"{module}.{label}" if label != "cover" else f"{module}:{fields['l']}"
            place = f"{fields['f']}:{fields['l']}"
            hits, _ = cover_points.get(name, (0, place))
            cover_points[name] = (hits + count, place)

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
    table.append("")
    table.append("Lines of missed branches")
    for name in rtl:
        if missed_branches.get(name):
            table.append(f"{name}: {' '.join(str(line) for line in sorted(missed_branches[name]))}")
    table.append("")
    table.append("Cover points")
    for name, (hits, place) in sorted(cover_points.items()):
        table.append(f"{name:<60} {hits:>10}  {place}")
    (out / "coverage.txt").write_text("\n".join(table) + "\n")

    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"line coverage: {line_percent:.1f}% ({total[0]} of {total[1]} lines)")
    print(f"branch coverage: {branch_percent:.1f}% ({total[2]} of {total[3]} branches)")
    print(f"per file: {out / 'coverage.txt'}")

    missed = sorted(name for name, (hits, _) in cover_points.items() if not hits)
    print(f"cover points: {len(cover_points) - len(missed)} of {len(cover_points)} hit")
    for name in missed:
        print(f"coverage: cover point never hit: {name} ({cover_points[name][1]})")

    status = 0
    if problems:
        status = 1
    for index, (file, first, last, kind, _) in enumerate(exclusions):
        if index not in used:
            print(f"coverage: exclusion {file} {first}-{last} {kind} matches no point")
            status = 1
    if not cover_points:
        print("coverage: no cover point in the merged data")
        status = 1
    if missed:
        status = 1
    if args.plan:
        named = plan_points(pathlib.Path(args.plan))
        modules = {name.split(".")[0] for name in named}
        for name in sorted(named - set(cover_points)):
            print(f"coverage: {args.plan} names {name}, which the model does not have")
            status = 1
        for name in sorted(cover_points):
            if name.split(".")[0].endswith("_cover") and name not in named:
                print(f"coverage: cover point {name} is not in {args.plan}")
                status = 1
        if not modules:
            print(f"coverage: {args.plan} names no cover point")
            status = 1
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
