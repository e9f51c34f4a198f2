#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the design with eqy."""

import argparse
import csv
import pathlib
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.csv"
PROOFS = HERE / "equivalent.txt"
CONFIGS = HERE / "eqy"

sys.path.insert(0, str(ROOT / "scripts"))
from run_mutants import apply, read_list, run_group  # noqa: E402


def prove(row, build, timeout, jobs=2):
    config = CONFIGS / f"m{int(row['id']):02d}.eqy"
    if not config.exists():
        return "no proof script"
    folder = build / f"m{int(row['id']):02d}"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    # Gold is the design, gate a copy with the mutant applied
    for side in ("gold", "gate"):
        copy = folder / side
        (copy / "rtl").mkdir(parents=True)
        for source in list((ROOT / "rtl").glob("*.sv")) + list((ROOT / "rtl").glob("*.svh")):
            shutil.copy(source, copy / "rtl")
        for source in CONFIGS.glob("*.sv"):
            shutil.copy(source, copy)
    problem = apply(row, folder / "gate")
    if problem:
        return problem
    shutil.copy(config, folder / "proof.eqy")

    try:
        result = run_group(["eqy", "-f", "proof.eqy", "-d", "work", "-j", str(jobs)], cwd=folder,
                           timeout=timeout)
    except FileNotFoundError:
        return "eqy not found"
    except subprocess.TimeoutExpired:
        shutil.rmtree(folder, ignore_errors=True)
        return "time-out (not a proof)"
    (build / f"{folder.name}.log").write_text(result.stdout)
    # The log is kept; the proof's work folder is dropped to save disk
    shutil.rmtree(folder, ignore_errors=True)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return "equivalent"
    return "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant rows, default every row in equivalent.txt")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "eqy"))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--jobs", type=int, default=2)
    options = parser.parse_args()

    with open(TABLE, newline="") as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle)}
    ids = options.ids or list(read_list(PROOFS))
    build = pathlib.Path(options.build_dir).resolve()

    passed = failed = 0
    for key in ids:
        if key not in rows:
            print(f"mutant {key}: no such row", flush=True)
            failed += 1
            continue
        row = rows[key]
        print(f"mutant {key} {row['file']}:{row['line']}: proving", flush=True)
        outcome = prove(row, build, options.timeout, options.jobs)
        print(f"mutant {key} {row['file']}:{row['line']}: {outcome}", flush=True)
        if outcome == "equivalent":
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and ids else 1


if __name__ == "__main__":
    sys.exit(main())
