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

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
PROOFS = ROOT / "dv" / "mutants" / "equivalent.txt"
KNOWN = ROOT / "dv" / "mutants" / "known_survivors.txt"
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
    env = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")))
    try:
        result = run_group(
            [sys.executable, "dv/run_tests.py", row["test"], "--jobs", "2", "--stop-on-failure"],
            cwd=copy, timeout=timeout, env=env)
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

    # Start the rows expected to survive first, since they run every test of their bench
    selected.sort(key=lambda row: row["id"] not in proofs and row["id"] not in waivers)

    killed = survived = listed = other = 0
    failures = []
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
