#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run its test."""
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from cocotb_results import TestLog, load_known  # noqa: E402

COPIED = ["rtl", "dv", "tools", "formal", "model", "sw", "Makefile"]

# Outcomes, as the report gives them
KILLED = "killed"
SURVIVED = "survived"
TIME_OUT = "survived (wall-clock time-out)"
STOPPED = "survived (simulator stopped)"
NO_BUILD = "does not build"
LINE_GONE = "line gone"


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
    """Apply the row to its file under `copy`; the line it changed, or None."""
    path = copy / row["path"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = row["line"] - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # Edits above the line move it; it is gone only if its text is
        # no longer in the file exactly once
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    text = lines[number]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return number + 1


def run_command(command, cwd, timeout):
    """Exit code and output of a shell command, or None for the code after a time-out.

    The command runs in a session of its own. A time-out terminates it, and
    the cocotb runner in it then ends the simulator's own session, before
    anything left is killed.
    """
    process = subprocess.Popen(["bash", "-c", command], cwd=cwd, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        return process.returncode, output
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            output, _ = process.communicate(timeout=10)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
        return None, output


def judge_run(returncode, output, log, results, known):
    """Outcome and note of one run from its exit, its output and its tests.

    A failed test kills the mutant whatever follows it, unless it is a
    known failure of the run. A build error or a time-out or stop with no
    failed test is no kill.
    """
    if "*" in known:
        log.failed = []
    log.failed = [name for name in log.failed if name not in known]
    failed = ", ".join(log.failed)
    after = ""
    if returncode is None or "wall-clock time-out" in output:
        after = f"wall-clock time-out in {log.running}" if log.running else "wall-clock time-out"
    elif returncode != 0 and not results.exists() and log.started:
        after = f"simulator stopped in {log.running}" if log.running else "simulator stopped"

    if log.failed:
        return KILLED, f"{failed} failed" + (f", then {after}" if after else "")
    if returncode is None or "wall-clock time-out" in output:
        return TIME_OUT, f"{after}, no test failed before it"
    if returncode != 0 and not log.started:
        return NO_BUILD, "no test started"
    if returncode != 0 and results.exists():
        return KILLED, "every test passed, the simulator exited with a failed assertion"
    if returncode != 0:
        return STOPPED, f"{after}, no test failed before it"
    return SURVIVED, f"{len(log.passed)} tests passed"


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
        if apply(copy, row) is None:
            return LINE_GONE, "its text is not in the file exactly once"
        command = row["test"]
        log_file = results = None
        if command.startswith("make run/"):
            # One run of a test folder; its log and exit code are in the build folder
            name = command.split("make run/", 1)[1].split()[0]
            result = f"build/mutant/test/{name}"
            log_file = copy / result / "log.txt"
            results = copy / result / "results.xml"
            command = (f"{command} BUILD=build/mutant > /dev/null; cat {result}/log.txt; "
                       f"exit $(cat {result}/rc.txt)")
        returncode, output = run_command(command, copy, args.timeout)
        (copy / "mutant.log").write_text(output)
        if log_file is None:
            if returncode is None:
                return TIME_OUT, "the test command ran out of time"
            return (KILLED, "the test command failed") if returncode else (SURVIVED, "")
        # The run's own log is written as the simulator goes, so the tests that
        # failed before a time-out of this script are still in it
        log = TestLog.read(log_file)
        known = load_known(copy / "dv" / "known_failures.txt", name)
        return judge_run(returncode, output, log, results, known)

    report = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (outcome, note) in zip(rows, pool.map(one, rows)):
            report.append((row["id"], f"{row['path']}:{row['line']}", outcome, note))
            print("\t".join(report[-1]), flush=True)
    (build / "report.tsv").write_text(
        "id\tline\toutcome\tseen\n" + "".join("\t".join(line) + "\n" for line in report))

    waived = waivers(args.waivers)
    killed = [line for line in report if line[2] == KILLED]
    unwaived = [line for line in report if line[2] != KILLED and line[0] not in waived]
    for ident, place, outcome, note in report:
        if ident in waived and outcome != KILLED:
            print(f"waived: {ident} {place} {outcome} ({waived[ident]})")
    counts = {outcome: sum(1 for line in report if line[2] == outcome)
              for outcome in (KILLED, SURVIVED, TIME_OUT, STOPPED, NO_BUILD, LINE_GONE)}
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in counts.items())
          + f"; {len(waived)} waived")
    print(f"{len(killed)} passed, {len(unwaived)} failed")
    return 0 if not unwaived else 1


if __name__ == "__main__":
    sys.exit(main())
