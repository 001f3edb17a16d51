"""Shared parts of the cocotb run scripts: environment, results and judging."""
import os
import pathlib
import subprocess
import sys
import xml.etree.ElementTree as ElementTree


def cocotb_config(*args):
    return subprocess.run([sys.executable, "-m", "cocotb_tools.config", *args], check=True,
                          capture_output=True, text=True).stdout.strip()


def cocotb_environment(args, results):
    """Environment for one cocotb test module, from the runners' common options."""
    env = dict(os.environ)
    env["COCOTB_TEST_MODULES"] = args.module
    env["COCOTB_TOPLEVEL"] = args.top
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    env["COCOTB_RESULTS_FILE"] = str(results)
    env["PYGPI_PYTHON_BIN"] = cocotb_config("--python-bin")
    env["GPI_USERS"] = cocotb_config("--libpython") + ";" + cocotb_config("--pygpi-entry-point")
    paths = [str(pathlib.Path(folder).resolve()) for folder in args.module_dir]
    if env.get("PYTHONPATH"):
        paths.append(env["PYTHONPATH"])
    env["PYTHONPATH"] = os.pathsep.join(paths)
    if args.testcase:
        env["COCOTB_TEST_FILTER"] = args.testcase
    return env


def load_known(path, name):
    """Test cases of run `name` in the known-failure list (or * for the run)."""
    known = set()
    if path and name and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            words = line.split("#")[0].split()
            if len(words) >= 2 and words[0] == name:
                known.add(words[1])
    return known


def judge(module, failed, passed, reason=None, known=frozenset(), name=None):
    """Split failures into known ones and new ones, and print the closing lines."""
    if reason:
        print(f"{module}: {reason}")
    new = [case for case in failed if case not in known and "*" not in known]
    listed = [case for case in failed if case not in new]
    for case in listed:
        print(f"KNOWN FAILURE {name} {case}")
    for case in sorted(set(known) - set(failed) - {"*"}):
        print(f"LISTED AS KNOWN BUT DID NOT FAIL {name} {case}")
    if listed:
        print(f"{module}: {len(listed)} known failures")
    print(f"{module}: {passed} passed, {len(new)} failed")
    return 0 if not new else 1


def read_results(results, returncode, program):
    """Passed count, failed case names and a reason from a results file.

    A skipped case counts as a failure. A run without cases fails as a whole,
    and a non-zero exit (a failed bound assertion) counts on its own even
    when every case passed.
    """
    if not results.exists():
        return 0, ["*"], f"{program} exited {returncode} without results"
    passed = 0
    failed = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        case_name = case.get("name")
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case_name)
            print(f"FAIL {case.get('classname')}.{case_name}")
        elif case.find("skipped") is not None:
            failed.append(case_name)
            print(f"SKIPPED (counted as a failure) {case.get('classname')}.{case_name}")
        else:
            passed += 1
    if passed + len(failed) == 0:
        return 0, ["*"], "no test ran"
    if returncode != 0:
        failed.append(f"{program}-exit")
        return passed, failed, f"{program} exited {returncode}"
    return passed, failed, None
