#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the design and run its test."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys

from draw_mutants import candidate_lines

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
PROOFS = ROOT / "dv" / "mutants" / "equivalent.txt"
KNOWN = ROOT / "dv" / "mutants" / "known_survivors.txt"
NO_LOGIC = ROOT / "dv" / "mutants" / "no_logic.txt"
WORK = ROOT / "build" / "mutants"


def read_list(path):
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                entries[key] = reason.strip()
    return entries


def run_group(command, cwd, timeout, env=None):
    """Run a command in its own process group and kill the whole group on a time-out."""
    # Kill the group, because a tool's own children outlive a plain kill and hold cores
    with subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True, errors="replace",
                          start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            raise
    return subprocess.CompletedProcess(command, process.returncode, output)


def test_target(test):
    """Split a row's test into its bench and, for one test of a bench, the test's name."""
    if (ROOT / "dv" / test / "tests.list").exists():
        return test, None
    bench, _, name = test.rpartition("/")
    listed = ROOT / "dv" / bench / "tests.list"
    if not bench or not listed.exists():
        return None, f"no testbench {test}"
    names = [line.split()[0] for line in listed.read_text().splitlines()
             if line.strip() and not line.strip().startswith("#")]
    # The runner selects tests by substring, so the name must pick out exactly one
    if name not in names or sum(name in other for other in names) != 1:
        return None, f"{test} does not name exactly one test of {bench}"
    return bench, name


def check_files(rows, enabled):
    """Every RTL file with logic needs two enabled rows, one of them in control."""
    exempt = read_list(NO_LOGIC)
    with_control = {entry[0].name for entry in candidate_lines() if entry[3] == "control"}
    problems = []
    for name in exempt:
        if not (ROOT / "rtl" / name).exists():
            problems.append(f"{name} is listed in no_logic.txt but is not in rtl/")
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        own = [row for row in rows if row["file"] == f"rtl/{path.name}" and row["unit"] in enabled]
        control = [row for row in own if row["kind"] == "control"]
        if path.name in exempt:
            if own:
                problems.append(f"{path.name} has enabled rows but is listed in no_logic.txt")
            continue
        # A file whose every mutable line is datapath needs its two rows without a control one
        if len(own) < 2 or (not control and path.name in with_control):
            problems.append(f"{path.name} has {len(own)} enabled rows, {len(control)} in control")
    return problems


def apply(row, copy):
    target = copy / row["file"]
    if not target.exists():
        return "line gone"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if number < len(lines) and lines[number].strip() == row["old"]:
        index = number
    elif len(matches) == 1:
        index = matches[0]
    else:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def run(row, timeout):
    copy = WORK / f"m{int(row['id']):02d}"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for name in ("rtl", "dv"):
        shutil.copytree(ROOT / name, copy / name)
    problem = apply(row, copy)
    if problem:
        shutil.rmtree(copy, ignore_errors=True)
        return row, problem, ""
    # Stop at the first failing test, which kills the mutant, and share compiled objects
    # between copies, whose paths ccache would otherwise hash
    env = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")),
               CCACHE_BASEDIR=str(copy))
    bench, name = test_target(row["test"])
    if bench is None:
        shutil.rmtree(copy, ignore_errors=True)
        return row, name, ""
    command = [sys.executable, "dv/run_tests.py", bench, "--jobs", "2", "--stop-on-failure"]
    if name:
        command += ["--test", name]
    try:
        result = run_group(command, cwd=copy, timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        shutil.rmtree(copy, ignore_errors=True)
        return row, "wall-clock time-out (not a kill)", ""
    output = result.stdout
    # Keep the log beside the copy and drop the copy, whose builds would fill the disk
    (WORK / f"{copy.name}.log").write_text(output)
    shutil.rmtree(copy, ignore_errors=True)
    if any(line.startswith("build ") and ": FAILED" in line for line in output.splitlines()):
        return row, "does not build", output
    if result.returncode == 1:
        return row, "killed", output
    if result.returncode != 0:
        return row, "tests did not finish (not a kill)", output
    return row, "survived", output


def prove(row, timeout):
    result = subprocess.run(
        [sys.executable, "dv/mutants/prove_equivalent.py", row["id"], "--build-dir",
         str(WORK / "eqy"), "--timeout", str(timeout)],
        cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, errors="replace")
    # Report the proof's own outcome line, which names a time-out
    lines = [line for line in result.stdout.splitlines() if line.startswith(f"mutant {row['id']} ")]
    return result.returncode == 0, lines[-1] if lines else f"exit {result.returncode}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="run only these rows")
    parser.add_argument("--all", action="store_true", help="run every row, not only enabled units")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="mutants run at once, each on two test jobs")
    parser.add_argument("--timeout", type=int, default=900, help="seconds for one row's tests")
    parser.add_argument("--proof-timeout", type=int, default=2400,
                        help="seconds for one eqy proof, which can share two cores with test rows")
    options = parser.parse_args()

    if not TABLE.exists():
        print("mutant table missing")
        print("0 passed, 1 failed")
        return 1
    with open(TABLE, newline="") as handle:
        rows = list(csv.DictReader(handle))
    enabled = read_list(ENABLED)
    waivers = read_list(WAIVERS)
    proofs = read_list(PROOFS)
    known = read_list(KNOWN)
    if len(waivers) > 2:
        print("more than two waived mutants")
        return 1
    selected = [row for row in rows if (options.all or row["unit"] in enabled)
                and (not options.ids or row["id"] in options.ids)]
    print(f"mutants: {len(selected)} of {len(rows)} rows selected", flush=True)

    # Refuse rows whose test names no bench or no single test
    failures = []
    for row in selected:
        bench, problem = test_target(row["test"])
        if bench is None:
            failures.append(f"mutant {row['id']}: {problem}")
            print(f"mutant {row['id']}: {problem}", flush=True)
    selected = [row for row in selected if test_target(row["test"])[0]]

    # Check that every RTL file with logic keeps its rows, on a full run only
    if not options.ids:
        problems = check_files(rows, enabled)
        for problem in problems:
            print(f"rows per file: {problem}", flush=True)
        print(f"rows per file: {len(problems)} files short of two enabled rows or a control row",
              flush=True)
        failures += [f"rows per file: {problem}" for problem in problems]

    # Start the rows expected to survive first, since they run every test of their bench
    selected.sort(key=lambda row: row["id"] not in proofs and row["id"] not in waivers)

    killed = survived = listed = other = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run, row, options.timeout) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, _ = future.result()
            label = f"mutant {row['id']} {row['file']}:{row['line']} {row['operator']}"
            proof = None
            if outcome == "survived" and row["id"] in proofs:
                proof = prove(row, options.proof_timeout)
            if outcome == "killed":
                killed += 1
                if row["id"] in known:
                    outcome = "killed, listed as a known survivor"
            elif proof and proof[0]:
                other += 1
                outcome = "survived, proved equivalent by eqy"
            elif outcome == "survived" and row["id"] in waivers:
                other += 1
                outcome = f"survived, waived: {waivers[row['id']]}"
            elif outcome == "survived" and row["id"] in known:
                listed += 1
                outcome = f"survived, listed as a known issue: {known[row['id']]}"
            elif outcome == "survived":
                survived += 1
                failures.append(label)
                if proof:
                    outcome = f"survived, not proved equivalent ({proof[1]})"
            else:
                other += 1
                failures.append(f"{label}: {outcome}")
            print(f"{label}: {outcome}", flush=True)

    print(f"killed {killed}, survived {survived}, known survivors {listed}, other {other}")
    print(f"mutants: {killed} passed, {len(failures)} failed")
    return 0 if not failures and selected else 1


if __name__ == "__main__":
    sys.exit(main())
