#!/usr/bin/env python3
"""Coverage report for the RTL."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
FILELIST = ROOT / "rtl" / "yl_toe.f"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
PLAN = ROOT / "doc" / "verification.rst"
THRESHOLD = 90.0
KINDS = ("line", "branch")


def find_tests(selected):
    tests = []
    for files in sorted((ROOT / "dv").glob("**/files.f")):
        folder = files.parent
        if not (folder / "top").exists() or not (folder / "tests.list").exists():
            continue
        name = str(folder.relative_to(ROOT / "dv"))
        if selected and not any(name == s or name.startswith(s + "/") for s in selected):
            continue
        for line in (folder / "tests.list").read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                tests.append((name, line.split()[0]))
    return tests


def read_points(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            key, _, value = item.partition("\x02")
            if key:
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(errors):
    exclusions = []
    if not EXCLUSIONS.exists():
        return exclusions
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        where = f"{EXCLUSIONS.relative_to(ROOT)}:{number}"
        if len(parts) != 4 or not all(parts):
            errors.append(f"{where}: expected 'file | source text | point | reason'")
            continue
        file, text, kind, reason = parts
        source = ROOT / file
        if not source.exists():
            errors.append(f"{where}: {file} does not exist")
            continue
        found = [index for index, source_line in
                 enumerate(source.read_text().splitlines(), 1) if text in source_line]
        if len(found) != 1:
            errors.append(f"{where}: '{text}' found on {len(found)} lines of {file}, expected 1")
            continue
        exclusions.append({"where": where, "file": file, "line": found[0], "kind": kind,
                           "reason": reason, "used": 0})
    return exclusions


def excluded(exclusions, file, line, kind, comment):
    for entry in exclusions:
        if entry["file"] == file and entry["line"] == line and entry["kind"] in (kind, comment):
            entry["used"] += 1
            return True
    return False


def read_plan_points():
    names = []
    inside = False
    for line in PLAN.read_text().splitlines():
        if re.match(r"^[=\-~^]{4,}$", line):
            continue
        if line.strip() == "Cover points":
            inside = True
            continue
        if inside and re.match(r"^\S", line) and not line.startswith(".."):
            if names:
                break
            continue
        if inside:
            match = re.match(r"^   \* - (.*)", line) or re.match(r"^       (``.*)", line)
            if match:
                names += re.findall(r"``([^`]+)``", match.group(1))
    return names


def read_log_covers(build, tests):
    hits = collections.Counter()
    for bench, test in tests:
        log = build / (bench.replace("/", "_") + "_cov") / "out" / test / "sim.log"
        if not log.exists():
            continue
        for line in log.read_text(errors="replace").splitlines():
            match = re.match(r"^\s*cover (.+?)\s+(\d+)\s*$", line)
            if match:
                hits[match.group(1)] += int(match.group(2))
    return hits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=pathlib.Path, help="build folder of run_tests.py --coverage")
    parser.add_argument("benches", nargs="*", help="report on these testbenches only")
    options = parser.parse_args()
    build = options.build.resolve()
    errors = []

    # Collect one data file per test
    tests = find_tests(options.benches)
    data = []
    finished = []
    for bench, test in tests:
        path = build / (bench.replace("/", "_") + "_cov") / "out" / test / "coverage.dat"
        if path.exists():
            data.append(path)
            finished.append((bench, test))
        else:
            errors.append(f"missing coverage data of {bench}/{test}")
    print(f"coverage: {len(data)} of {len(tests)} tests left coverage data", flush=True)
    if not data:
        print("coverage: nothing to report")
        print("coverage: FAILED")
        return 1

    # Merge with the Verilator tool
    merged = build / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not merged.exists():
        print(result.stdout)
        print("coverage: verilator_coverage could not merge the data")
        print("coverage: FAILED")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-points", str(merged)], cwd=ROOT, stdout=subprocess.DEVNULL,
                   stderr=subprocess.DEVNULL)
    print(f"coverage: merged into {merged}", flush=True)

    # Fold instances onto source points
    exclusions = read_exclusions(errors)
    counts = {}
    user = collections.Counter()
    for fields, count in read_points(merged):
        kind = fields.get("t")
        if kind in ("user", "covergroup"):
            hierarchy = fields.get("h", "")
            user[fields.get("o", "") if kind == "user" else hierarchy] += count
            if kind == "covergroup":
                user[hierarchy.split(".", 1)[-1]] += count
            continue
        file = fields.get("f", "")
        if kind not in KINDS or not file.startswith("rtl/"):
            continue
        key = (file, int(fields.get("l", 0)), fields.get("n"), kind, fields.get("o", ""))
        if key not in counts:
            counts[key] = [0, fields.get("S", "")]
        counts[key][0] += count

    # Count lines and branches per file
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    skipped = collections.Counter()
    missed = []
    for (file, line, _, kind, comment), (count, source) in sorted(counts.items()):
        if excluded(exclusions, file, line, kind, comment):
            skipped[file] += 1
            if count:
                errors.append(f"{file}:{line} {comment} is excluded but was reached {count} times")
            continue
        if kind == "branch":
            branches[file][1] += 1
            branches[file][0] += count > 0
            if count == 0:
                missed.append(f"{file}:{line} branch {comment}")
            continue
        for number in span(source) or {line}:
            lines[file][number] = lines[file].get(number, True) and count > 0
        if count == 0:
            missed.append(f"{file}:{line} line {comment} ({source})")
    for entry in exclusions:
        print(f"coverage: excluded {entry['file']}:{entry['line']} {entry['kind']}"
              f" ({entry['reason']})")
        if not entry["used"]:
            errors.append(f"{entry['where']}: exclusion matches no coverage point")

    # List modules without points
    files = sorted(set(lines) | set(branches))
    structural = []
    if not options.benches:
        for name in FILELIST.read_text().split():
            path = ROOT / name
            if name not in files and path.exists() and re.search(r"^module\b", path.read_text(),
                                                                  re.MULTILINE):
                structural.append(name)

    # Print the table
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"\n{'file':34} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>8}")
    line_total = [0, 0]
    branch_total = [0, 0]
    for file in files:
        line_hit = sum(lines[file].values())
        line_all = len(lines[file])
        branch_hit, branch_all = branches[file]
        line_total = [line_total[0] + line_hit, line_total[1] + line_all]
        branch_total = [branch_total[0] + branch_hit, branch_total[1] + branch_all]
        print(f"{file:34} {f'{line_hit}/{line_all}':>15} {percent(line_hit, line_all):6.1f}"
              f" {f'{branch_hit}/{branch_all}':>15} {percent(branch_hit, branch_all):6.1f}"
              f" {skipped[file]:>8}")
    for file in structural:
        print(f"{file:34} {'no points':>15}")
    line_percent = percent(*line_total)
    branch_percent = percent(*branch_total)
    print(f"{'total':34} {f'{line_total[0]}/{line_total[1]}':>15} {line_percent:6.1f}"
          f" {f'{branch_total[0]}/{branch_total[1]}':>15} {branch_percent:6.1f}"
          f" {sum(skipped.values()):>8}")
    (build / "missed.txt").write_text("".join(item + "\n" for item in missed))
    print(f"\ncoverage: {len(missed)} points missed, listed in {build / 'missed.txt'}")

    # Check the cover points of the test plan
    plan = read_plan_points()
    logged = read_log_covers(build, finished)
    missed_covers = []
    for name in plan:
        pattern = re.compile(re.sub(r"<[^>]+>", ".+", re.escape(name)))
        hits = sum(count for label, count in list(logged.items()) + list(user.items())
                   if pattern.fullmatch(label))
        print(f"cover {name:44} {hits}")
        if hits == 0:
            missed_covers.append(name)
    if not plan:
        errors.append("no cover points found in the test plan")
    if not line_total[1] or not branch_total[1]:
        errors.append("no line or branch points found in rtl/")

    # Decide
    for name in missed_covers:
        errors.append(f"cover point never hit: {name}")
    if line_percent < THRESHOLD:
        errors.append(f"line coverage {line_percent:.1f}% is below {THRESHOLD:.0f}%")
    if branch_percent < THRESHOLD:
        errors.append(f"branch coverage {branch_percent:.1f}% is below {THRESHOLD:.0f}%")
    for error in errors:
        print(f"coverage: {error}")
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%,"
          f" cover points {len(plan) - len(missed_covers)} of {len(plan)} hit,"
          f" {'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
