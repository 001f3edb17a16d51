#!/usr/bin/env python3
"""Run one cocotb test module on the Poppy simulator and judge its results."""
import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "dv"))
from cocotb_results import (cocotb_config, cocotb_environment, judge,  # noqa: E402
                            load_known, read_results, run_logged, time_out_results)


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

    env = cocotb_environment(args, results)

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

    known = load_known(args.known, args.name)

    returncode, log = run_logged(command, build, env, args.timeout)
    if returncode is None:
        passed, failed, reason = time_out_results(log, args.timeout)
    else:
        passed, failed, reason = read_results(results, returncode, "simulator", log)
    return judge(args.module, failed, passed, reason, known, args.name)


if __name__ == "__main__":
    sys.exit(main())
