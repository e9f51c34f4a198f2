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

# Files a routed unit must leave, below results/ and reports/ of its work folder
OUTPUTS = [
    ("results", "6_final.odb"),
    ("results", "6_final.spef"),
    ("results", "6_final.v"),
    ("reports", "6_finish.rpt"),
    ("reports", "route_setup_wc.rpt"),
    ("reports", "route_hold_bc.rpt"),
]
REPORT_FILES = ["route_setup_wc.rpt", "route_hold_bc.rpt"]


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


def session_count(unit, flow):
    # Ask the flow which session count the config gives the unit
    printed = subprocess.run(flow + ["print-VERILOG_TOP_PARAMS"], capture_output=True, text=True,
                             check=False)
    match = re.search(r"NumSessions\s+(\d+)", printed.stdout)
    return int(match.group(1)) if match else None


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
    # Name the reduced top and the reduced units by their session count
    return f"{unit}_s{sessions}" if sessions else unit


def missing_outputs(work, base):
    return [f"{folder}/{base}/{name} missing" for folder, name in OUTPUTS
            if not (work / folder / base / name).is_file()]


def route_unit(unit, work_root, cores, top_sessions):
    start = time.time()
    sessions = top_sessions if unit == "yl_toe" else session_count(
        unit, flow_command(unit, work_root, cores, top_sessions))
    name = label(unit, sessions)
    work = work_root / name
    work.mkdir(parents=True, exist_ok=True)
    base = f"asap7/{unit}/base"
    flow = flow_command(unit, work, cores, top_sessions)

    # Run the stock flow to the final report
    print(f"pnr {name}: synthesis to detailed route and extraction in {work}", flush=True)
    target = work / "logs" / base / "6_report.log"
    if run_logged(flow + [str(target)], work / "flow.log") != 0:
        print(f"pnr {name}: flow FAILED, see {work / 'flow.log'}", flush=True)
        return name, None, [f"flow failed ({work / 'flow.log'})"], time.time() - start

    # Extract the sign-off figures
    # Remove the reports of an earlier run so that only this run's can count.
    print(f"pnr {name}: timing at WC and BC, routed nets and DRC", flush=True)
    for report in REPORT_FILES:
        (work / "reports" / base / report).unlink(missing_ok=True)
    report_log = work / "route_report.log"
    status = run_logged(
        flow + [f"RUN_SCRIPT={REPORT_SCRIPT}", "RUN_LOG_NAME_STEM=route_report", "run"], report_log)
    results = read_results(report_log)
    found = misses(results)
    if status != 0:
        found.append(f"report script failed ({report_log})")
    found += missing_outputs(work, base)
    return name, results, found, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--work", default="/tmp/yl_pnr", help="work folder, one subfolder per unit")
    parser.add_argument("--cores", type=int, default=3)
    parser.add_argument("--top-sessions", type=int, default=2, help="sessions of the reduced top")
    parser.add_argument("--sign-off", default="", metavar="UNITS",
                        help="every unit of the layout sign-off, separated by spaces; "
                             "a run that leaves one out fails as partial")
    args = parser.parse_args()
    units = list(dict.fromkeys(args.units))
    sign_off = args.sign_off.split()
    left_out = [unit for unit in sign_off if unit not in units]

    if not os.environ.get("FLOW_HOME"):
        print("pnr: FLOW_HOME must point to the OpenROAD flow folder")
        return 1

    # Say up front whether the run can sign off the layout
    if left_out:
        print(f"pnr: partial run, {len(left_out)} of the {len(sign_off)} sign-off units left "
              "out, so the run fails whatever its results", flush=True)
    elif sign_off:
        print(f"pnr: sign-off run of {len(sign_off)} units", flush=True)

    rows = []
    failed = 0
    for unit in units:
        name, results, found, seconds = route_unit(unit, Path(args.work), args.cores,
                                                   args.top_sessions)
        minutes = seconds / 60
        if found:
            failed += 1
            print(f"pnr {name}: FAILED after {minutes:.0f} min: {'; '.join(found)}", flush=True)
        else:
            print(f"pnr {name}: passed in {minutes:.0f} min", flush=True)
        rows.append((name, results or {}, "passed" if not found else "FAILED", minutes))
    rows += [(unit, {}, "not run", 0) for unit in left_out]

    # Summarize every unit
    print()
    header = ("unit", "cells", "routed", "DRC", "WC setup", "WC hold", "BC setup", "BC hold",
              "min", "result")
    print("{:<16}{:>8}{:>8}{:>6}{:>18}{:>18}{:>18}{:>18}{:>6}  {}".format(*header))
    for unit, results, outcome, minutes in rows:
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
            minutes, outcome))
    print("slack as worst/total in ps")
    print(f"{len(units) - failed} passed, {failed} failed")
    if left_out:
        print(f"partial run, not a layout sign-off, left out: {' '.join(left_out)}")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
