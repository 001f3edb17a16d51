#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run its test.

A mutant is killed when its test fails, a cycle watchdog included. A mutant
that does not build, or whose test runs out of wall-clock time, is not a kill.
"""
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

COPIED = ["rtl", "dv", "tools", "formal", "model", "sw", "Makefile"]


def load(table):
    rows = []
    for line in pathlib.Path(table).read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        ident, path, number, operator, old, new, test = line.split("\t")
        rows.append(dict(id=ident, path=path, line=int(number), operator=operator,
                         old=old, new=new, test=test))
    return rows


def waivers(path):
    """Survivors waived with a reason: mutant id, then the reason."""
    table = {}
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split(None, 1)
                table[ident] = reason
    return table


def apply(copy, row):
    path = copy / row["path"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    number = row["line"] - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # Edits above the line move it; it is gone only if its text is
        # no longer in the file exactly once
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    text = lines[number]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    build = root / args.build
    build.mkdir(parents=True, exist_ok=True)
    rows = [row for row in load(args.table) if not args.only or row["id"] in args.only]

    def one(row):
        copy = build / row["id"]
        if copy.exists():
            shutil.rmtree(copy)
        copy.mkdir()
        for name in COPIED:
            source = root / name
            if source.is_dir():
                shutil.copytree(source, copy / name, ignore=shutil.ignore_patterns("build"))
            elif source.exists():
                shutil.copy2(source, copy / name)
        if not apply(copy, row):
            return "line gone"
        command = row["test"]
        if command.startswith("make run/"):
            # One run of a test folder; its log and exit code are in the build folder
            name = command.split("make run/", 1)[1].split()[0]
            result = f"build/mutant/test/{name}"
            command = (f"{command} BUILD=build/mutant > /dev/null; cat {result}/log.txt; "
                       f"exit $(cat {result}/rc.txt)")
        try:
            run = subprocess.run(["bash", "-c", command], cwd=copy,
                                 capture_output=True, text=True, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            return "survived (wall-clock time-out)"
        log = run.stdout + run.stderr
        (copy / "mutant.log").write_text(log)
        if "without results" in log and run.returncode != 0:
            return "does not build"
        if "wall-clock time-out" in log:
            return "survived (wall-clock time-out)"
        return "killed" if run.returncode != 0 else "survived"

    report = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in zip(rows, pool.map(one, rows)):
            report.append(f"{row['id']}\t{row['path']}:{row['line']}\t{outcome}")
            print(report[-1], flush=True)
    survivors = sum(1 for line in report if "survived" in line)
    (build / "report.tsv").write_text("\n".join(report) + "\n")
    killed = sum(1 for line in report if line.endswith("killed"))
    waived = waivers(args.waivers)
    unwaived = [line for line in report if not line.endswith("killed")
                and line.split("\t")[0] not in waived]
    for line in report:
        if line.split("\t")[0] in waived and not line.endswith("killed"):
            print(f"waived: {line} ({waived[line.split(chr(9))[0]]})")
    print(f"mutants: {killed} killed, {survivors} survived, {len(waived)} waived")
    print(f"{killed} passed, {len(unwaived)} failed")
    return 0 if not unwaived else 1


if __name__ == "__main__":
    sys.exit(main())
