"""Shared parts of the cocotb run scripts: environment, results and judging."""
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import xml.etree.ElementTree as ElementTree

# cocotb's own line for each test as it starts and ends, colours removed
ANSI_CODE = re.compile(r"\x1b\[[0-9;]*m")
TEST_LINE = re.compile(r"cocotb\.regression\s+(?:running (\S+) \(\d+/\d+\)"
                       r"|(\S+) (passed|failed)\b|(skipping|Failed to initialize) (\S+?)!? )")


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
    paths.append(str(pathlib.Path(__file__).resolve().parent))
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


def read_results(results, returncode, program, log=None):
    """Passed count, failed case names and a reason from a results file.

    A skipped case counts as a failure. A run without cases fails as a whole,
    and a non-zero exit (a failed bound assertion) counts on its own even
    when every case passed. Without a results file, the cases that the log
    shows ending are kept.
    """
    if not results.exists():
        if log is not None and log.started:
            for name in log.failed:
                print(f"FAIL {name} (before the exit)")
            where = f" in {log.running}" if log.running else ""
            return (len(log.passed), log.failed + [f"{program}-exit"],
                    f"{program} exited {returncode}{where} without results, {len(log.passed)} "
                    f"passed and {len(log.failed)} failed before it")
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


class TestLog:
    """Test cases as cocotb logs them: the one running, and the ones that ended."""

    def __init__(self):
        self.running = None
        self.started = 0
        self.passed = []
        self.failed = []

    def feed(self, line):
        found = TEST_LINE.search(ANSI_CODE.sub("", line))
        if not found:
            return
        if found.group(1):
            self.running = found.group(1).rpartition(".")[2]
            self.started += 1
            return
        if found.group(2):
            name, passed = found.group(2), found.group(3) == "passed"
        else:
            name, passed = found.group(5), False
        (self.passed if passed else self.failed).append(name.rpartition(".")[2])
        self.running = None

    @classmethod
    def read(cls, path):
        log = cls()
        if pathlib.Path(path).exists():
            for line in pathlib.Path(path).read_text(errors="replace").splitlines():
                log.feed(line)
        return log


def run_logged(command, cwd, env, timeout):
    """Run the simulator with its output copied through, noting each test as it ends.

    Returns the exit code, or None after a wall-clock time-out, and the
    TestLog. The simulator runs in a session of its own, so that a time-out
    ends it and everything it started. A terminate, hang-up or interrupt
    sent to this script ends that session too, since it no longer reaches
    the simulator.
    """
    log = TestLog()
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, start_new_session=True)

    def stop(number, frame):
        os.killpg(process.pid, signal.SIGKILL)
        raise SystemExit(128 + number)

    handlers = {number: signal.signal(number, stop)
                for number in (signal.SIGTERM, signal.SIGHUP, signal.SIGINT)}

    def copy():
        for raw in process.stdout:
            line = raw.decode(errors="replace")
            sys.stdout.write(line)
            sys.stdout.flush()
            log.feed(line)

    reader = threading.Thread(target=copy, daemon=True)
    reader.start()
    try:
        returncode = process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        returncode = None
    finally:
        for number, handler in handlers.items():
            signal.signal(number, handler)
    reader.join(timeout=10)
    return returncode, log


def time_out_results(log, timeout):
    """Passed count, failed case names and a reason after a wall-clock time-out.

    The cases that failed before it keep their names, so a known failure
    stays known and a mutant run still shows which test caught it. The
    time-out itself counts as one more failure.
    """
    for name in log.failed:
        print(f"FAIL {name} (before the time-out)")
    where = f"in {log.running}" if log.running else "between tests"
    return (len(log.passed), log.failed + ["wall-clock-time-out"],
            f"wall-clock time-out after {timeout} s {where}, {len(log.passed)} passed and "
            f"{len(log.failed)} failed before it")
