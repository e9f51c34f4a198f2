#!/usr/bin/env python3
"""Build and run the Verilator testbenches."""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"
KNOWN = ROOT / "dv" / "known_failures.txt"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Irtl", "-Idv/common", "--x-initial", "unique", "--x-assign", "unique",
    # Large testbench units take minutes to compile optimized, and the tests are short
    "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0",
]


def find_benches(selected):
    benches = []
    for files in sorted((ROOT / "dv").glob("**/files.f")):
        folder = files.parent
        if not (folder / "top").exists() or not (folder / "tests.list").exists():
            continue
        name = str(folder.relative_to(ROOT / "dv"))
        if selected and not any(name == s or name.startswith(s + "/") for s in selected):
            continue
        benches.append(folder)
    return benches


def read_tests(folder):
    tests = []
    for line in (folder / "tests.list").read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split()
        tests.append((parts[0], parts[1:]))
    return tests


def read_known():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    return known


def build(folder, coverage, jobs, build_root):
    name = str(folder.relative_to(ROOT / "dv")).replace("/", "_")
    mdir = build_root / (name + ("_cov" if coverage else ""))
    mdir.mkdir(parents=True, exist_ok=True)
    top = (folder / "top").read_text().strip()
    cmd = ["verilator", *VERILATOR_FLAGS, "--top-module", top,
           "-f", str((folder / "files.f").relative_to(ROOT)),
           "--Mdir", str(mdir), "-o", "sim", "-j", str(jobs)]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    log = mdir / "build.log"
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    print(f"build {folder.relative_to(ROOT)}: {'ok' if result.returncode == 0 else 'FAILED'}"
          f" ({time.time() - start:.0f} s)", flush=True)
    if result.returncode != 0:
        print(log.read_text()[-3000:], flush=True)
        return None
    return mdir


def run_one(folder, mdir, test, args, seed, timeout, coverage):
    outdir = mdir / "out" / test
    outdir.mkdir(parents=True, exist_ok=True)
    # A seed given in tests.list wins over the runner's for the testbench, since the first
    # +seed on the line counts. The runner's seed still sets Verilator's initial values.
    listed = [arg for arg in args if arg.startswith("+seed=")]
    test_seed = int(listed[-1].split("=", 1)[1]) if listed else seed
    args = [arg for arg in args if not arg.startswith("+seed=")]
    cmd = [str(mdir / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
           f"+seed={test_seed}", f"+outdir={outdir}", *args]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{outdir / 'coverage.dat'}")
    start = time.time()
    try:
        result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True, errors="replace")
        output = result.stdout
        passed = (result.returncode == 0 and "TEST PASSED" in output
                  and "TEST FAILED" not in output)
        reason = "" if passed else f"exit {result.returncode}"
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) \
            else (error.stdout or "")
        passed = False
        reason = f"time-out after {timeout} s"
    (outdir / "sim.log").write_text(output)
    post = folder / "post_check"
    if passed and post.exists():
        result = subprocess.run([str(post), str(outdir)], cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace")
        (outdir / "post_check.log").write_text(result.stdout)
        output += result.stdout
        if result.returncode != 0:
            passed = False
            reason = "post_check failed"
    return passed, reason, output, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*", help="bench folders under dv/, e.g. unit/mac top")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--test", help="run only tests whose name contains this")
    parser.add_argument("--build-dir", type=pathlib.Path, default=BUILD,
                        help="folder for the Verilator builds and test outputs")
    options = parser.parse_args()

    benches = find_benches(options.benches)
    if not benches:
        print("no testbench found", flush=True)
        print("0 passed, 1 failed")
        return 1

    build_jobs = options.jobs
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        mdirs = dict(zip(benches, pool.map(lambda f: build(f, options.coverage, build_jobs,
                                                             options.build_dir.resolve()),
                                           benches)))

    known = read_known()
    jobs = []
    for folder in benches:
        for test, args in read_tests(folder):
            if options.test and options.test not in test:
                continue
            jobs.append((folder, test, args))

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {}
        for folder, test, args in jobs:
            key = f"{folder.relative_to(ROOT / 'dv')}/{test}"
            if mdirs[folder] is None:
                results.append((key, False, "build failed", "", 0.0))
                print(f"FAIL  {key}: build failed", flush=True)
                continue
            futures[pool.submit(run_one, folder, mdirs[folder], test, args, options.seed,
                                options.timeout, options.coverage)] = key
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            passed, reason, output, seconds = future.result()
            results.append((key, passed, reason, output, seconds))
            if passed:
                print(f"PASS  {key} ({seconds:.1f} s)", flush=True)
            else:
                tag = "XFAIL" if key in known else "FAIL "
                print(f"{tag} {key}: {reason} ({seconds:.1f} s)", flush=True)
                tail = [line for line in output.splitlines() if line.strip()][-15:]
                for line in tail:
                    print(f"      {line}", flush=True)

    passed = sum(1 for r in results if r[1])
    unexpected = [r[0] for r in results if not r[1] and r[0] not in known]
    expected = [r[0] for r in results if not r[1] and r[0] in known]
    fixed = [r[0] for r in results if r[1] and r[0] in known]
    for key in expected:
        print(f"known failure: {key} ({known[key]})")
    for key in fixed:
        print(f"listed as a known failure but passed: {key}")
    for key in unexpected:
        print(f"failed: {key}")
    print(f"known failures: {len(expected)} (listed in dv/known_failures.txt)")
    print(f"tests: {passed} passed, {len(unexpected)} failed")
    return 0 if not unexpected and results else 1


if __name__ == "__main__":
    sys.exit(main())
