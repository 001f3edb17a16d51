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
from cocotb_results import (cocotb_config, cocotb_environment, judge, load_known,  # noqa: E402
                            read_results, run_logged, time_out_results)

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


def model_name(top, params, defines, visible, random_init):
    words = [top] + [re.sub(r"[^A-Za-z0-9_]+", "-", word) for word in params + defines]
    if visible != "ports":
        words.append(visible)
    if random_init:
        words.append("random")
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
               "--x-initial", "unique",
               "--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000",
               "-LDFLAGS", f"-Wl,-rpath,{library} -L{library} -lcocotbvpi_verilator"]
    # The top-level testbench reaches only the top ports. Making every signal
    # visible (--public-flat-rw) made the akt_top build a third longer and its
    # runs twice as slow, so only unit testbenches that reach inside ask for it.
    if args.visible == "all":
        command.append("--public-flat-rw")
    else:
        visible = model / "top_ports.vlt"
        rule = f'`verilator_config\npublic_flat_rw -module "{args.top}" -var "*"\n'
        if not visible.exists() or visible.read_text() != rule:
            visible.write_text(rule)
        command.append(str(visible))
    command += args.config
    for filelist in args.filelists:
        command += ["-F", filelist]
    command += args.source
    if args.random_init:
        # The checks start with the first reset; see akt_start_checks.sv
        checks = pathlib.Path(__file__).resolve().parent / "akt_start_checks.sv"
        binding = model / "start_checks_bind.sv"
        rule = f"bind {args.top} akt_start_checks u_start_checks (.rst(rst));\n"
        if not binding.exists() or binding.read_text() != rule:
            binding.write_text(rule)
        command += [str(checks), str(binding)]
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


def build_start_values(models):
    """Shared library that sets the clock and reset before the first evaluation."""
    source = pathlib.Path(__file__).resolve().parent / "start_values.c"
    library = models / "start_values.so"
    if library.exists() and library.stat().st_mtime >= source.stat().st_mtime:
        return library
    root = subprocess.run([VERILATOR, "--getenv", "VERILATOR_ROOT"], capture_output=True,
                          text=True, check=True).stdout.strip()
    built = models / f"start_values.{os.getpid()}.so"
    subprocess.run([os.environ.get("CC", "cc"), "-shared", "-fPIC", "-O1", "-o", str(built),
                    f"-I{root}/include/vltstd", str(source)], check=True)
    built.rename(library)
    return library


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
                        help="start every variable from a random value (the whole model)")
    parser.add_argument("--plusarg", action="append", default=[])
    parser.add_argument("--timeout", type=int, default=3000, help="wall-clock seconds")
    parser.add_argument("--name", default=None, help="run name in the known-failure list")
    parser.add_argument("--known", default=None, help="list of known failures")
    parser.add_argument("--visible", choices=("ports", "all"), default="ports",
                        help="signals the testbench can reach: the top ports, or every signal")
    args = parser.parse_args()
    known = load_known(args.known, args.name)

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
    model = models / model_name(args.top, args.params, args.defines, args.visible, args.random_init)
    model.mkdir(parents=True, exist_ok=True)
    with open(models / (model.name + ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not build_model(args, model):
            return judge(args.module, ["*"], 0, f"model {model.name} did not build", name=args.name)
        start_values = None
        if args.random_init:
            try:
                start_values = build_start_values(models)
            except subprocess.CalledProcessError as error:
                return judge(args.module, ["*"], 0, f"start values library did not build: {error}",
                             name=args.name)
    shutil.copyfile(model / "baseline.dat", build / "baseline.dat")

    env = cocotb_environment(args, results)
    env["COCOTB_TRUST_INERTIAL_WRITES"] = "1"

    # A random start draws every variable, the top ports included, so the
    # start values library is loaded ahead of cocotb to hold the clock low
    # and the reset high until the testbench drives them.
    #
    # A failed assertion is counted and the run goes on, as in the
    # simulator, so that every test reports. The model then exits 1.
    reset_values = "0"
    if start_values is not None:
        env["GPI_USERS"] = f"{start_values},akt_start_values;" + env["GPI_USERS"]
        reset_values = "2"
    command = [str((model / "Vtop").resolve()),
               "+verilator+seed+" + str(args.seed), "+verilator+rand+reset+" + reset_values,
               "+verilator+error+limit+1000000", f"+verilator+coverage+file+{raw}"]
    command += ["+" + plusarg for plusarg in args.plusarg]

    start = time.monotonic()
    returncode, log = run_logged(command, build, env, args.timeout)
    if returncode is None:
        passed, failed, reason = time_out_results(log, args.timeout)
        return judge(args.module, failed, passed, reason, known, args.name)
    print(f"{args.module}: ran {time.monotonic() - start:.0f} s")

    passed, failed, reason = read_results(results, returncode, "model", log)
    if reason is None and not raw.exists():
        failed, reason = ["*"], "no coverage file"

    # Only a passing run leaves coverage.dat behind. A run whose only
    # failures are listed known failures passes, as in make test, and its
    # hits count.
    status = judge(args.module, failed, passed, reason, known, args.name)
    if status == 0 and raw.exists():
        raw.rename(coverage)
    return status


if __name__ == "__main__":
    sys.exit(main())
