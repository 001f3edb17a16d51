#!/usr/bin/env python3
"""Equivalence proofs of waived mutants at each shipped build."""
import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run import apply, load  # noqa: E402

BUILDS = (4, 8, 16)
MACROS = ["fakeram7_2048x39", "fakeregfile_128x64"]

# M39 sets a bank's injection used flag at the block reset. The flag reaches
# the rest of the block only through the armed state (match and not used),
# so the flags are left unpaired and the armed states are paired.
PROOFS = {
    "M39": dict(top="akt_bank_tb", size="NUM_BANKS",
                lists=["rtl/akt_common.f", "rtl/macro_models/models.f", "rtl/bank/files.f"],
                sources=["dv/unit/bank/akt_bank_tb.sv", "formal/mutants/akt_inject_armed.sv"],
                unpaired=r"\.u_frontend\.(inject_used_q|u_inject_armed\.used)$",
                seen="u_inject_armed.armed"),
    "M50": dict(top="akt_match_frontend", size="NUM_LINKS",
                lists=["rtl/akt_common.f", "rtl/macro_models/models.f", "rtl/matcher/files.f"],
                sources=[], unpaired=None, seen=None),
    # M80 cuts a lane's step back to 12 bits in the alias sum. A bound module
    # proves with the pairs that the step is below 768 whenever the extension
    # finds a lock, taking ORBIT_LEN to change only with its write strobe as the
    # register block does. The alias sum and its tests are left unpaired, and
    # the lock decision that reads them is paired.
    "M80": dict(top="akt_link_ingress_tb", size="NUM_LINKS",
                lists=["rtl/akt_common.f", "rtl/macro_models/models.f", "rtl/ingress/files.f"],
                sources=["dv/unit/ingress/akt_link_ingress_tb.sv",
                         "formal/mutants/akt_lock_back_bound.sv"],
                unpaired=r"\.u_lane\.(u_lock_back_seen\.)?(check_alias_back|alias_far|lock_unique)$",
                seen=None),
}


def list_files(path):
    """Sources of a file list, through nested -F lists, relative to the root."""
    files = []
    base = path.parent
    for line in path.read_text().splitlines():
        words = line.split("//")[0].split()
        if not words:
            continue
        if words[0] == "-F":
            files += list_files(base / words[1])
        elif not words[0].startswith(("-", "+")):
            files.append(str((base / words[0]).resolve().relative_to(ROOT)))
    return files


def elaborate(name, files, proof, links):
    """Script that reads one copy, flat, and stashes it as `name`. The RAM
    macros are taken out, their inputs becoming outputs and their outputs
    inputs, so both copies read the same data and their macro inputs are
    compared like the ports."""
    blackboxes = " ".join(f"--blackboxed-module {macro}" for macro in MACROS)
    script = [
        f"read_slang -DSYNTHESIS -G {proof['size']}={links} --top {proof['top']} {blackboxes} "
        + " ".join(files),
        f"hierarchy -top {proof['top']}",
        "proc",
        "flatten",
        "memory -nomap",
        "memory_map",
        "opt_clean",
        "expose -evert " + " ".join(f"t:{macro}" for macro in MACROS),
    ]
    if proof["seen"]:
        script.append(f"expose w:*{proof['seen']}")
    # Undriven nets that logic reads become shared inputs; the rest are
    # read by nothing, and a constant keeps them out of the comparison.
    script += ["setundef -undriven -expose", "setundef -undriven -zero",
               f"rename {proof['top']} {name}", f"design -stash {name}"]
    return "\n".join(script)


def yosys(work, name):
    run = subprocess.run(["yosys", "-q", "-l", str(work / f"{name}.log"), str(work / f"{name}.ys")],
                         env=dict(os.environ, TMPDIR="/tmp"), capture_output=True, text=True)
    return run.returncode == 0


def prove(ident, row, links, work):
    proof = PROOFS[ident]
    if work.exists():
        shutil.rmtree(work)
    (work / "gate").mkdir(parents=True)
    files = []
    for filelist in proof["lists"]:
        files += list_files(ROOT / filelist)
    files += proof["sources"]
    if row["path"] not in files:
        return "ERROR", None, f"{row['path']} is not among the sources"

    # The mutant, applied to a copy as the mutant runner does
    mutant = work / "gate" / row["path"]
    mutant.parent.mkdir(parents=True)
    shutil.copy2(ROOT / row["path"], mutant)
    line = apply(work / "gate", row)
    if line is None:
        return "ERROR", None, "the mutant's line is not in the file exactly once"
    gold = [str(ROOT / name) for name in files]
    gate = [str(mutant) if name == row["path"] else str(ROOT / name) for name in files]

    start = time.monotonic()
    blacklist = work / "unpaired.txt"
    blacklist.write_text("")
    if proof["unpaired"]:
        names = work / "names.txt"
        (work / "names.ys").write_text("\n".join([
            elaborate("gold", gold, proof, links), "design -load gold",
            f"select -write {names} -module gold w:*"]) + "\n")
        if not yosys(work, "names"):
            return "ERROR", line, f"elaboration failed, see {work / 'names.log'}"
        unpaired = [name.split("/", 1)[1] for name in names.read_text().split()
                    if re.search(proof["unpaired"], name)]
        if not unpaired:
            return "ERROR", line, "no net to leave unpaired"
        blacklist.write_text("".join(f"{name}\n" for name in unpaired))

    # Both copies start from the same state, all zero. The one-step
    # induction covers every other start in which the pairs agree.
    (work / "miter.ys").write_text("\n".join([
        elaborate("gold", gold, proof, links),
        elaborate("gate", gate, proof, links),
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        f"equiv_make -make_assert -blacklist {blacklist} gold gate miter",
        "hierarchy -top miter",
        "setundef -init -zero",
        "stat",
        f"write_rtlil {work / 'miter.il'}"]) + "\n")
    if not yosys(work, "miter"):
        return "ERROR", line, f"miter failed, see {work / 'miter.log'}"
    checks = re.findall(r"(\d+)\s+\$assert", (work / "miter.log").read_text())
    if not checks or int(checks[-1]) == 0:
        return "ERROR", line, "the miter holds no assertion"

    (work / "miter.sby").write_text("\n".join([
        "[options]", "mode prove", "depth 1", "",
        "[engines]", "smtbmc bitwuzla", "",
        "[script]", "read_rtlil miter.il", "prep -top miter", "",
        "[files]", str(work / "miter.il"), ""]))
    run = subprocess.run(["sby", "-f", "-d", str(work / "sby"), str(work / "miter.sby")],
                         env=dict(os.environ, TMPDIR="/tmp"), capture_output=True, text=True)
    (work / "sby.log").write_text(run.stdout + run.stderr)
    status_file = work / "sby" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    note = f"{int(checks[-1])} pairs, {time.monotonic() - start:.0f} s"
    return status, line, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutants", nargs="*", default=sorted(PROOFS))
    parser.add_argument("--build", default="build/formal/mutants")
    parser.add_argument("--links", type=int, nargs="*", default=list(BUILDS))
    args = parser.parse_args()

    rows = {row["id"]: row for row in load(ROOT / "dv" / "mutants" / "mutants.tsv")}
    failed = 0
    for ident in args.mutants:
        for links in args.links:
            work = pathlib.Path(args.build).resolve() / f"{ident}_links{links}"
            status, line, note = prove(ident, rows[ident], links, work)
            place = f"{rows[ident]['path']}:{line}" if line else rows[ident]["path"]
            print(f"{ident} {place} NUM_LINKS={links}: {status} ({note})", flush=True)
            failed += status != "PASS"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
