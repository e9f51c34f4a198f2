#!/usr/bin/env python3
"""Build and run the Verilator testbenches."""

import argparse
import heapq
import os
import pathlib
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"
KNOWN = ROOT / "dv" / "known_failures.txt"
TIMEOUT = "wall-clock time-out"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Irtl", "-Idv/common", "--x-initial", "unique", "--x-assign", "unique",
]

# Build the evaluation code at -O1 and the constructors and initial code at -O0. The
# top-level tests run about six times faster than at -O0, which repays the longer build.
# The host testbench stays at -O0 because gcc takes many minutes over its largest
# evaluation functions at -O1, and its tests are short.
UNOPTIMIZED = {"unit/host"}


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
    level = "-O0" if str(folder.relative_to(ROOT / "dv")) in UNOPTIMIZED else "-O1"
    cmd = ["verilator", *VERILATOR_FLAGS, "-MAKEFLAGS", f"OPT_FAST={level} OPT_SLOW=-O0",
           "--top-module", top,
           "-f", str((folder / "files.f").relative_to(ROOT)),
           "--Mdir", str(mdir), "-o", "sim", "-j", str(jobs)]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    # Share compiled objects between builds through ccache where it is installed
    env = dict(os.environ)
    if shutil.which("ccache"):
        cmd += ["-MAKEFLAGS", "OBJCACHE=ccache"]
        env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    log = mdir / "build.log"
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, env=env)
    print(f"build {folder.relative_to(ROOT)}: {'ok' if result.returncode == 0 else 'FAILED'}"
          f" ({time.time() - start:.0f} s)", flush=True)
    if result.returncode != 0:
        print(log.read_text()[-3000:], flush=True)
        return None
    return mdir


def run_one(folder, mdir, test, args, seed, timeout, coverage):
    outdir = mdir / "out" / test
    if outdir.exists():
        shutil.rmtree(outdir)
    outdir.mkdir(parents=True)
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
        reason = f"{TIMEOUT} after {timeout} s"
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


class Queue:
    """Builds first, then tests in bench order, shared by every worker."""

    def __init__(self):
        self.items = []
        self.count = 0
        self.busy = 0
        self.stopped = False
        self.cond = threading.Condition()

    def put(self, rank, work):
        with self.cond:
            heapq.heappush(self.items, (rank, self.count, work))
            self.count += 1
            self.cond.notify()

    def get(self):
        with self.cond:
            while not self.items and self.busy:
                self.cond.wait()
            if not self.items:
                self.cond.notify_all()
                return None
            self.busy += 1
            return heapq.heappop(self.items)[2]

    def done(self):
        with self.cond:
            self.busy -= 1
            self.cond.notify_all()

    def stop(self):
        with self.cond:
            self.stopped = True
            dropped = [item[2] for item in self.items]
            self.items = []
            return dropped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*", help="bench folders under dv/, e.g. unit/mac top")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage and keep each test's data")
    parser.add_argument("--stop-on-failure", action="store_true",
                        help="run no further test once one has failed its checks")
    parser.add_argument("--test", help="run only tests whose name contains this")
    parser.add_argument("--build-dir", type=pathlib.Path, default=BUILD,
                        help="folder for the Verilator builds and test outputs")
    options = parser.parse_args()

    benches = find_benches(options.benches)
    if not benches:
        print("no testbench found", flush=True)
        print("0 passed, 1 failed")
        return 1

    start = time.time()
    built = [start]
    known = read_known()
    build_root = options.build_dir.resolve()
    queue = Queue()
    lock = threading.Lock()
    results = []
    not_run = []

    # Queue the builds, the top-level bench first because it takes longest
    order = sorted(range(len(benches)), key=lambda i: (benches[i].parent != ROOT / "dv", i))
    for rank, index in enumerate(order):
        queue.put((0, rank), ("build", benches[index]))

    def record(key, passed, reason, output, seconds):
        with lock:
            results.append((key, passed, reason, output, seconds))
            if passed:
                print(f"PASS  {key} ({seconds:.1f} s)", flush=True)
                return
            tag = "XFAIL" if key in known else "FAIL "
            print(f"{tag} {key}: {reason} ({seconds:.1f} s)", flush=True)
            tail = [line for line in output.splitlines() if line.strip()][-15:]
            for line in tail:
                print(f"      {line}", flush=True)

    def failed_checks(key, reason):
        return key not in known and reason not in ("build failed",) \
            and not reason.startswith(TIMEOUT)

    def work():
        while True:
            item = queue.get()
            if item is None:
                return
            try:
                if item[0] == "build":
                    folder = item[1]
                    mdir = build(folder, options.coverage, options.jobs, build_root)
                    with lock:
                        built.append(time.time())
                    rank = order.index(benches.index(folder))
                    for number, (test, args) in enumerate(read_tests(folder)):
                        if options.test and options.test not in test:
                            continue
                        key = f"{folder.relative_to(ROOT / 'dv')}/{test}"
                        if mdir is None:
                            record(key, False, "build failed", "", 0.0)
                        elif not queue.stopped:
                            queue.put((1, rank, number), ("test", folder, mdir, test, args, key))
                        else:
                            not_run.append(key)
                else:
                    _, folder, mdir, test, args, key = item
                    passed, reason, output, seconds = run_one(
                        folder, mdir, test, args, options.seed, options.timeout, options.coverage)
                    record(key, passed, reason, output, seconds)
                    if not passed and options.stop_on_failure and failed_checks(key, reason):
                        dropped = queue.stop()
                        not_run.extend(entry[-1] for entry in dropped if entry[0] == "test")
            except Exception as error:
                # A crash of the runner fails the run, whichever item it hit
                record(f"{item[1].relative_to(ROOT / 'dv')} {item[0]}", False,
                       f"runner error: {error!r}", "", 0.0)
            finally:
                queue.done()

    # Run builds and tests on one set of workers, a bench's tests as soon as it is built
    workers = [threading.Thread(target=work) for _ in range(max(1, options.jobs))]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()

    passed = sum(1 for r in results if r[1])
    unexpected = [r for r in results if not r[1] and r[0] not in known]
    expected = [r[0] for r in results if not r[1] and r[0] in known]
    fixed = [r[0] for r in results if r[1] and r[0] in known]
    for key in expected:
        print(f"known failure: {key} ({known[key]})")
    for key in fixed:
        print(f"listed as a known failure but passed: {key}")
    for key, _, reason, _, _ in unexpected:
        print(f"failed: {key} ({reason})")
    if not_run:
        print(f"not run after the first failure: {len(not_run)} tests")
    print(f"time: builds done after {max(built) - start:.0f} s, tests after "
          f"{time.time() - start:.0f} s")
    print(f"known failures: {len(expected)} (listed in dv/known_failures.txt)")
    print(f"tests: {passed} passed, {len(unexpected) + len(not_run)} failed")

    # Exit 1 when a test failed its checks, 2 when tests only failed to build or finish
    if any(failed_checks(key, reason) for key, _, reason, _, _ in unexpected):
        return 1
    return 2 if unexpected or not_run or not results else 0


if __name__ == "__main__":
    sys.exit(main())
