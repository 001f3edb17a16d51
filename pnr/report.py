#!/usr/bin/env python3
"""Print the figures of a finished layout and judge it against the sign-off rules."""

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_checks(path, counts=True):
    """Slack per corner, and net counts where the file is the final one."""
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"(setup_slack|hold_slack) (\w+) (-?\d+(?:\.\d+)?)", line)
        if match:
            figures[(match[1], match[2])] = float(match[3])
            continue
        match = re.fullmatch(r"(signal_nets|unrouted_nets) (\d+)", line)
        if match:
            figures[match[1]] = int(match[2])
            continue
        raise ReportError(f"{path}:{number}: cannot read '{line}'")
    wanted = [(kind, corner) for corner in CORNERS for kind in ("setup_slack", "hold_slack")]
    if counts:
        wanted += ["signal_nets", "unrouted_nets"]
    for key in wanted:
        if key not in figures:
            raise ReportError(f"{path}: no {' '.join(key) if isinstance(key, tuple) else key}")
    return figures


def read_drc(path):
    """Violations that the detailed router left, one 'violation type' line each."""
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith((" ", "\t")):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    return count


def read_figures(path, names):
    """Numbers of a metrics file, by our key, each one required."""
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    figures = {}
    for key, name in names.items():
        if not isinstance(metrics.get(name), (int, float)):
            raise ReportError(f"{path}: no {name}")
        figures[key] = metrics[name]
    return figures


def read_metrics(path):
    return read_figures(path, {
        "cells": "finish__design__instance__count",
        "standard_cells": "finish__design__instance__count__stdcell",
        "macros": "finish__design__instance__count__macros",
        "area": "finish__design__instance__area",
        "utilization": "finish__design__instance__utilization",
    })


def read_router_errors(path):
    return int(read_figures(path, {"errors": "detailedroute__route__drc_errors"})["errors"])


def read_route_estimate(path):
    """Figures of the global-route stage, timed on estimated wires over all corners."""
    return read_figures(path, {
        "cells": "globalroute__design__instance__count",
        "macros": "globalroute__design__instance__count__macros",
        "area": "globalroute__design__instance__area",
        "utilization": "globalroute__design__instance__utilization",
        "setup": "globalroute__timing__setup__ws",
        "hold": "globalroute__timing__hold__ws",
    })


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", required=True, help="the flow's work folder")
    parser.add_argument("--design", required=True)
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--stage", choices=("final", "grt"), default="final",
                        help="judge the finished layout, or only the global route")
    args = parser.parse_args()

    flow = pathlib.Path(args.flow)
    reports = flow / "reports" / args.platform / args.design / args.variant
    logs = flow / "logs" / args.platform / args.design / args.variant

    # Each source is read on its own, so that a failed run still shows what it reached
    sources = {
        "estimate": lambda: read_route_estimate(logs / "5_1_grt.json"),
        "estimate_checks": lambda: read_checks(reports / "5_1_checks.rpt", counts=False),
    }
    if args.stage == "final":
        sources.update({
            "design": lambda: read_metrics(logs / "6_report.json"),
            "checks": lambda: read_checks(reports / "6_checks.rpt"),
            "drc": lambda: read_drc(reports / "5_route_drc.rpt"),
            "router_errors": lambda: read_router_errors(logs / "5_2_route.json"),
        })
    found = {}
    errors = []
    for name, reader in sources.items():
        try:
            found[name] = reader()
        except ReportError as error:
            errors.append(str(error))

    estimate = found.get("estimate")
    if estimate:
        print(f"after global route: {estimate['cells']} instances ({estimate['macros']} macros), "
              f"area {estimate['area']:.0f} um2, utilization {100 * estimate['utilization']:.1f} %, "
              f"estimated worst setup slack {estimate['setup']:.1f} ps and hold slack "
              f"{estimate['hold']:.1f} ps over both corners")
    estimate_checks = found.get("estimate_checks")
    if estimate_checks:
        for corner in CORNERS:
            print(f"after global route, corner {corner}: worst setup slack "
                  f"{estimate_checks[('setup_slack', corner)]:.1f} ps, worst hold slack "
                  f"{estimate_checks[('hold_slack', corner)]:.1f} ps")
    design = found.get("design")
    if design:
        print(f"instances {design['cells']} ({design['standard_cells']} standard cells, "
              f"{design['macros']} macros)")
        print(f"area {design['area']:.0f} um2, utilization {100 * design['utilization']:.1f} %")
    checks = found.get("checks")
    if checks:
        for corner in CORNERS:
            print(f"corner {corner}: worst setup slack {checks[('setup_slack', corner)]:.1f} ps, "
                  f"worst hold slack {checks[('hold_slack', corner)]:.1f} ps")
        print(f"unrouted nets {checks['unrouted_nets']} of {checks['signal_nets']}")
    if "router_errors" in found:
        print(f"router DRC violations {found['router_errors']}")
    if "drc" in found:
        print(f"router DRC report entries {found['drc']}")

    faults = [f"layout report: {error}" for error in errors]
    if args.stage == "grt" and estimate_checks and estimate_checks[("setup_slack", "WC")] < 0:
        faults.append("negative setup slack at WC after global route")
    if checks:
        for corner in CORNERS:
            for kind in ("setup", "hold"):
                if checks[(f"{kind}_slack", corner)] < 0:
                    faults.append(f"negative {kind} slack at {corner}")
        if checks["unrouted_nets"]:
            faults.append("unrouted nets")
        if checks["signal_nets"] == 0:
            faults.append("no signal nets")
    if found.get("router_errors") or found.get("drc"):
        faults.append("router DRC violations")
    for fault in faults:
        print(fault)
    label = "layout" if args.stage == "final" else "global route"
    print(f"{label}: " + ("fails" if faults else "passes"))
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
