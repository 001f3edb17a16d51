#!/usr/bin/env python3
"""Run one cocotb test module on a Verilator model built for line and branch coverage."""
import argparse
import fcntl
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

from coverage_report import list_files

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from cocotb_results import cocotb_config, cocotb_environment, judge, read_results  # noqa: E402

VERILATOR = os.environ.get("VERILATOR", "verilator")


def top_defaults(top, filelists, sources):
    """Plain integer defaults of the top module's parameters."""
    files = [pathlib.Path(source) for source in sources]
    for filelist in filelists:
        files += list_files(pathlib.Path(filelist))
    header = re.compile(r"^\s*module\s+" + re.escape(top) + r"\b[^#;]*#\((.*?)\)\s*\(", re.M | re.S)
    for name in files:
        if name.suffix not in (".sv", ".v"):
            continue
        found = header.search(name.read_text())
        if found:
            return dict(re.findall(r"parameter\s+(?:int\s+)?(\w+)\s*=\s*(\d+)\s*(?=[,)\n])",
                                   found.group(1)))
    return {}


def model_name(top, params, defines):
    words = [top] + [re.sub(r"[^A-Za-z0-9_]+", "-", word) for word in params + defines]
    return ".".join(words)


def zero_counts(source, target):
    """Copy a coverage file with every count set to zero."""
    lines = []
    for line in source.read_text(encoding="latin-1").splitlines():
        if line.startswith("C '"):
            line = line[:line.rindex("'") + 1] + " 0"
        lines.append(line)
    target.write_text("\n".join(lines) + "\n", encoding="latin-1")


def build_model(args, model):
    """Verilate and compile one parameter set, unless it is up to date."""
    library = cocotb_config("--lib-dir")
    harness = pathlib.Path(cocotb_config("--share")) / "lib" / "verilator" / "verilator.cpp"
    command = [VERILATOR, "--cc", "--exe", "-Mdir", str(model), "--top-module", args.top,
               "--prefix", "Vtop", "-o", "Vtop", "--vpi", "--timescale", "1ns/1ps", "--assert",
               "--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000",
               "-LDFLAGS", f"-Wl,-rpath,{library} -L{library} -lcocotbvpi_verilator"]
    # The testbench reaches only the top ports. Making every signal visible
    # instead (--public-flat-rw) made the akt_top build a third longer and
    # its runs twice as slow.
    visible = model / "top_ports.vlt"
    rule = f'`verilator_config\npublic_flat_rw -module "{args.top}" -var "*"\n'
    if not visible.exists() or visible.read_text() != rule:
        visible.write_text(rule)
    command.append(str(visible))
    command += args.config
    for filelist in args.filelists:
        command += ["-F", filelist]
    command += args.source
    command += ["-G" + param for param in args.params]
    command += ["-D" + define for define in args.defines]
    command.append(str(harness))

    # The model builder skips its step when the command and the sources are
    # unchanged, and make then finds nothing to compile.
    compile_command = ["make", "-C", str(model), "-f", "Vtop.mk", "-j", str(args.jobs),
                       f"OPT_FAST={args.opt}"]
    log = model / "build.log"
    start = time.monotonic()
    with open(log, "w") as out:
        for step in (command, compile_command):
            out.write(" ".join(step) + "\n")
            out.flush()
            if subprocess.run(step, stdout=out, stderr=subprocess.STDOUT).returncode != 0:
                print(log.read_text()[-6000:])
                return False
    print(f"model {model.name}: ready after {time.monotonic() - start:.0f} s")

    # Every point of the model with a zero count, so that a run which fails
    # still leaves its points in the total. Without GPI users the model
    # starts no test and ends at time zero.
    baseline = model / "baseline.dat"
    if not baseline.exists() or baseline.stat().st_mtime < (model / "Vtop").stat().st_mtime:
        raw = model / "baseline.raw.dat"
        raw.unlink(missing_ok=True)
        env = {key: value for key, value in os.environ.items() if key != "GPI_USERS"}
        subprocess.run([str(model / "Vtop"), f"+verilator+coverage+file+{raw}"],
                       cwd=model, env=env, capture_output=True, timeout=300)
        if not raw.exists():
            print(f"model {model.name}: no coverage file from the empty run")
            return False
        zero_counts(raw, baseline)
        raw.unlink()
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", required=True, help="cocotb test module name")
    parser.add_argument("--module-dir", action="append", default=[],
                        help="folder added to PYTHONPATH")
    parser.add_argument("--build", required=True, help="run folder")
    parser.add_argument("--models", required=True, help="folder of models, one per parameter set")
    parser.add_argument("--config", action="append", default=[], help="Verilator configuration file")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--opt", default="-O1", help="compiler optimization of the model")
    parser.add_argument("-f", dest="filelists", action="append", default=[])
    parser.add_argument("--source", action="append", default=[])
    parser.add_argument("-G", dest="params", action="append", default=[])
    parser.add_argument("-D", dest="defines", action="append", default=[])
    parser.add_argument("--seed", default="1")
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--random-init", default=None,
                        help="accepted for the same run lines; the model starts from zero")
    parser.add_argument("--plusarg", action="append", default=[])
    parser.add_argument("--timeout", type=int, default=3000, help="wall-clock seconds")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    results = build / "results.xml"
    coverage = build / "coverage.dat"
    raw = build / "coverage.raw.dat"
    for stale in (results, coverage, raw, build / "baseline.dat"):
        if stale.exists():
            stale.unlink()

    # Runs of one parameter set share a model, so a value that repeats the
    # default is dropped
    defaults = top_defaults(args.top, args.filelists, args.source)
    args.params = [param for param in args.params
                   if defaults.get(param.partition("=")[0]) != param.partition("=")[2]]
    models = pathlib.Path(args.models).resolve()
    model = models / model_name(args.top, args.params, args.defines)
    model.mkdir(parents=True, exist_ok=True)
    with open(models / (model.name + ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not build_model(args, model):
            return judge(args.module, ["*"], 0, f"model {model.name} did not build")
    shutil.copyfile(model / "baseline.dat", build / "baseline.dat")

    env = cocotb_environment(args, results)
    env["COCOTB_TRUST_INERTIAL_WRITES"] = "1"

    # Start from zero even where the run asks for a random start. Random
    # start values in this model include the clock, the reset and the edge
    # detectors, so the clocked assertions fire once at time zero, before
    # the testbench has driven reset. The simulator runs check the random
    # start.
    #
    # A failed assertion is counted and the run goes on, as in the
    # simulator, so that every test reports. The model then exits 1.
    command = [str((model / "Vtop").resolve()),
               "+verilator+seed+" + str(args.seed), "+verilator+rand+reset+0",
               "+verilator+error+limit+1000000", f"+verilator+coverage+file+{raw}"]
    command += ["+" + plusarg for plusarg in args.plusarg]

    start = time.monotonic()
    try:
        run = subprocess.run(command, cwd=build, env=env, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return judge(args.module, ["*"], 0, f"wall-clock time-out after {args.timeout} s")
    print(f"{args.module}: ran {time.monotonic() - start:.0f} s")

    passed, failed, reason = read_results(results, run.returncode, "model")
    if reason is None and not raw.exists():
        failed, reason = ["*"], "no coverage file"

    # Only a passing run leaves coverage.dat behind
    if not failed:
        raw.rename(coverage)
    return judge(args.module, failed, passed, reason)


if __name__ == "__main__":
    sys.exit(main())
