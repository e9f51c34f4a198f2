#!/usr/bin/env python3
"""Route units on ASAP7"""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
CONFIG = REPO / "syn" / "unit" / "config.mk"
TOP_CONFIG = REPO / "syn" / "top" / "config.mk"
REPORT_SCRIPT = REPO / "syn" / "unit" / "route_report.tcl"

SLACK_KEYS = [
    f"{corner}_{check}_{figure}"
    for corner in ("wc", "bc")
    for check in ("setup", "hold")
    for figure in ("wns", "tns", "failing")
]
KEYS = ["cells", "routed_nets", "unrouted_nets", "drc_violations"] + SLACK_KEYS


def flow_command(unit, work, cores, sessions):
    # The top has its own config and SDC, every unit shares the unit ones
    if unit == "yl_toe":
        design = [f"DESIGN_CONFIG={TOP_CONFIG}", f"TOP_SESSIONS={sessions}"]
    else:
        design = [f"DESIGN_CONFIG={CONFIG}", f"UNIT={unit}"]
    return [
        "make", "--no-print-directory", "-f",
        os.path.join(os.environ["FLOW_HOME"], "Makefile"),
        *design, f"WORK_HOME={work}", f"NUM_CORES={cores}",
    ]


def run_logged(command, log_path):
    with open(log_path, "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                env=dict(os.environ, TMPDIR="/tmp"), check=False)
    return result.returncode


def read_results(log_path):
    results = {}
    for line in Path(log_path).read_text(errors="replace").splitlines():
        match = re.match(r"^result (\w+) (-?[\d.]+)$", line)
        if match:
            results[match.group(1)] = float(match.group(2))
    return results


def misses(results):
    found = []
    for key in KEYS:
        if key not in results:
            found.append(f"{key} not reported")
    if found:
        return found
    if results["routed_nets"] <= 0:
        found.append("no routed net")
    if results["unrouted_nets"] > 0:
        found.append(f"{results['unrouted_nets']:.0f} unrouted nets")
    if results["drc_violations"] > 0:
        found.append(f"{results['drc_violations']:.0f} router DRC violations")
    for corner in ("wc", "bc"):
        for check in ("setup", "hold"):
            worst = results[f"{corner}_{check}_wns"]
            if worst < 0:
                found.append(f"{check} slack {worst:.1f} ps at {corner.upper()}")
    return found


def label(unit, sessions):
    # Name the reduced top by its session count
    return f"{unit}_s{sessions}" if unit == "yl_toe" else unit


def route_unit(unit, work_root, cores, sessions):
    work = work_root / label(unit, sessions)
    work.mkdir(parents=True, exist_ok=True)
    base = f"asap7/{unit}/base"
    flow = flow_command(unit, work, cores, sessions)
    start = time.time()

    # Run the stock flow to the final report
    print(f"pnr {unit}: synthesis to detailed route and extraction in {work}", flush=True)
    target = work / "logs" / base / "6_report.log"
    if run_logged(flow + [str(target)], work / "flow.log") != 0:
        print(f"pnr {unit}: flow FAILED, see {work / 'flow.log'}", flush=True)
        return None, [f"flow failed ({work / 'flow.log'})"], time.time() - start

    # Extract the sign-off figures
    print(f"pnr {unit}: timing at WC and BC, routed nets and DRC", flush=True)
    report_log = work / "route_report.log"
    run_logged(flow + [f"RUN_SCRIPT={REPORT_SCRIPT}", "RUN_LOG_NAME_STEM=route_report", "run"],
               report_log)
    results = read_results(report_log)
    return results, misses(results), time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--work", default="/tmp/yl_pnr", help="work folder, one subfolder per unit")
    parser.add_argument("--cores", type=int, default=3)
    parser.add_argument("--top-sessions", type=int, default=2, help="sessions of the reduced top")
    args = parser.parse_args()

    if not os.environ.get("FLOW_HOME"):
        print("pnr: FLOW_HOME must point to the OpenROAD flow folder")
        return 1

    rows = []
    failed = 0
    for unit in args.units:
        results, found, seconds = route_unit(unit, Path(args.work), args.cores, args.top_sessions)
        minutes = seconds / 60
        if found:
            failed += 1
            print(f"pnr {unit}: FAILED after {minutes:.0f} min: {'; '.join(found)}", flush=True)
        else:
            print(f"pnr {unit}: passed in {minutes:.0f} min", flush=True)
        rows.append((label(unit, args.top_sessions), results or {}, found, minutes))

    # Summarize every unit
    print()
    header = ("unit", "cells", "routed", "DRC", "WC setup", "WC hold", "BC setup", "BC hold",
              "min", "result")
    print("{:<16}{:>8}{:>8}{:>6}{:>18}{:>18}{:>18}{:>18}{:>6}  {}".format(*header))
    for unit, results, found, minutes in rows:
        def figure(key, digits=0):
            return f"{results[key]:.{digits}f}" if key in results else "-"

        def slack(corner, check):
            worst = f"{corner}_{check}_wns"
            total = f"{corner}_{check}_tns"
            if worst not in results or total not in results:
                return "-"
            return f"{results[worst]:.1f}/{results[total]:.1f}"

        print("{:<16}{:>8}{:>8}{:>6}{:>18}{:>18}{:>18}{:>18}{:>6.0f}  {}".format(
            unit, figure("cells"), figure("routed_nets"), figure("drc_violations"),
            slack("wc", "setup"), slack("wc", "hold"), slack("bc", "setup"), slack("bc", "hold"),
            minutes, "passed" if not found else "FAILED"))
    print("slack as worst/total in ps")
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
