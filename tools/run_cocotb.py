#!/usr/bin/env python3
"""Run one cocotb test module on the Poppy simulator and judge its results."""
import argparse
import os
import pathlib
import subprocess
import sys
import xml.etree.ElementTree as ElementTree


def cocotb_config(*args):
    return subprocess.run([sys.executable, "-m", "cocotb_tools.config", *args], check=True,
                          capture_output=True, text=True).stdout.strip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", required=True, help="cocotb test module name")
    parser.add_argument("--module-dir", action="append", default=[],
                        help="folder added to PYTHONPATH")
    parser.add_argument("--build", required=True, help="build folder")
    parser.add_argument("-f", dest="filelists", action="append", default=[])
    parser.add_argument("--source", action="append", default=[])
    parser.add_argument("-G", dest="params", action="append", default=[])
    parser.add_argument("-D", dest="defines", action="append", default=[])
    parser.add_argument("--seed", default="1")
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--random-init", default=None,
                        help="module whose two-state registers start random")
    parser.add_argument("--plusarg", action="append", default=[])
    parser.add_argument("--timeout", type=int, default=3000, help="wall-clock seconds")
    parser.add_argument("--name", default=None, help="run name in the known-failure list")
    parser.add_argument("--known", default=None,
                        help="list of known failures: run name, test name or *, reason")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    results = build / "results.xml"
    if results.exists():
        results.unlink()

    env = dict(os.environ)
    env["COCOTB_TEST_MODULES"] = args.module
    env["COCOTB_TOPLEVEL"] = args.top
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    env["COCOTB_RESULTS_FILE"] = str(results)
    env["PYGPI_PYTHON_BIN"] = cocotb_config("--python-bin")
    env["GPI_USERS"] = cocotb_config("--libpython") + ";" + cocotb_config("--pygpi-entry-point")
    paths = [str(pathlib.Path(d).resolve()) for d in args.module_dir]
    if env.get("PYTHONPATH"):
        paths.append(env["PYTHONPATH"])
    env["PYTHONPATH"] = os.pathsep.join(paths)
    if args.testcase:
        env["COCOTB_TEST_FILTER"] = args.testcase

    command = ["poppy", "sim", "--timescale", "1ns/1ps",
               "-vpi", cocotb_config("--lib-name-path", "vpi", "icarus"),
               "--top", args.top, "--seed", str(args.seed)]
    for filelist in args.filelists:
        command += ["-F", str(pathlib.Path(filelist).resolve())]
    command += [str(pathlib.Path(source).resolve()) for source in args.source]
    command += ["-G" + param for param in args.params]
    command += ["-D" + define for define in args.defines]
    command += ["+" + plusarg for plusarg in args.plusarg]
    if args.random_init:
        command += ["--two-state=random:" + str(args.seed), "--two-state-module", args.random_init]

    known = set()
    if args.known and args.name and pathlib.Path(args.known).exists():
        for line in pathlib.Path(args.known).read_text().splitlines():
            words = line.split("#")[0].split()
            if len(words) >= 2 and words[0] == args.name:
                known.add(words[1])

    def judge(names_failed, passed, reason=None):
        """Split failures into known ones and new ones, and print the closing lines."""
        if reason:
            print(f"{args.module}: {reason}")
        new = [name for name in names_failed if name not in known and "*" not in known]
        listed = [name for name in names_failed if name not in new]
        for name in listed:
            print(f"KNOWN FAILURE {args.name} {name}")
        for name in sorted(known - set(names_failed) - {"*"}):
            print(f"LISTED AS KNOWN BUT DID NOT FAIL {args.name} {name}")
        if listed:
            print(f"{args.module}: {len(listed)} known failures")
        print(f"{args.module}: {passed} passed, {len(new)} failed")
        return 0 if not new else 1

    try:
        run = subprocess.run(command, cwd=build, env=env, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return judge(["*"], 0, f"wall-clock time-out after {args.timeout} s")

    if not results.exists():
        return judge(["*"], 0, f"simulator exited {run.returncode} without results")

    passed = 0
    failed = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        name = case.get("name")
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(name)
            print(f"FAIL {case.get('classname')}.{name}")
        elif case.find("skipped") is not None:
            failed.append(name)
            print(f"SKIPPED (counted as a failure) {case.get('classname')}.{name}")
        else:
            passed += 1
    if passed + len(failed) == 0:
        return judge(["*"], 0, "no test ran")
    if run.returncode != 0:
        # A failed bound assertion makes the simulator exit non-zero even when
        # every test case passed, so it counts on its own
        print(f"{args.module}: simulator exited {run.returncode}")
        failed.append("simulator-exit")
    return judge(failed, passed)


if __name__ == "__main__":
    sys.exit(main())
