#!/usr/bin/env python3
"""Draw mutant lines across the units and append them to the mutant table."""

import argparse
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Units and the test that must catch a fault in them
UNITS = {
    "yl_mac_tx": "unit/mac",
    "yl_mac_rx": "unit/mac",
    "yl_rx_parse": "unit/rx_parse",
    "yl_rx_match": "unit/rx_parse",
    "yl_rx_options": "unit/rx_parse",
    "yl_tcp_state": "unit/tcp_state",
    "yl_tcp_event": "unit/tcp_state",
    "yl_tcp_elig": "unit/tcp_state",
    "yl_rtx": "unit/rtx",
    "yl_rtx_banks": "unit/rtx",
    "yl_rtx_records": "unit/rtx",
    "yl_rtx_timers": "unit/rtx",
    "yl_tx_sched": "unit/tx",
    "yl_spec_tx": "unit/spec",
    "yl_spec_arm": "unit/spec",
    "yl_spec_late": "unit/spec",
    "yl_spec_tpl": "unit/spec",
    "yl_spec_hdr": "unit/tx",
    "yl_spec_build": "unit/tx",
    "yl_host": "unit/host",
    "yl_host_regs": "unit/host",
    "yl_host_ingress": "unit/host",
    "yl_host_egress": "unit/host",
    "yl_host_events": "unit/host",
    "yl_fifo": "unit/host",
    "yl_ram_sp": "unit/rtx",
    "yl_ram_1r1w": "unit/rtx",
    "yl_crc32_pkg": "unit/mac",
    "yl_rst_sync": "top",
    "yl_rtx_writer": "unit/rtx",
    "yl_tcp_check": "unit/tcp_state",
    "yl_tcp_pkg": "unit/tcp_state",
    "yl_spec_pkg": "unit/spec",
    "yl_toe": "top",
    "yl_pkg": "top/e2e_basic",
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("bitand_to_bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor_to_bitand", r"(?<![|])\|(?![|])", "&"),
    ("swap_select", r"\? ([^:;?]+?) : ((?:[^:;?()\[\]]|\[[^\]]*\]|\([^;()]*\))+)(?=\)*;)",
     r"? \2 : \1"),
    ("negate_if", r"\bif \(([\w.]+(?:\[[^\]]*\])?)\)", r"if (!\1)"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|req|gnt|grant|busy|pending|en|start|"
                     r"last|first|open|armed|flight|full|empty|kill|abort|drop)\w*|\s\?\s")


def candidate_lines():
    lines = []
    for path in sorted((ROOT / "rtl").glob("yl_*.sv")):
        if path.stem not in UNITS:
            continue
        in_assert = False
        skipped = []
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()

            # Leave out the ASAP7 macro hookup, which no test compiles, and simulation-only code
            if stripped.startswith(("`ifdef", "`ifndef")):
                words = stripped.split()
                name = words[1] if len(words) > 1 else ""
                branches = {("`ifdef", "YL_ASAP7"): (True, False),
                            ("`ifndef", "SYNTHESIS"): (True, True)}
                skipped.append(list(branches.get((words[0], name), (False, False))))
                continue
            if stripped.startswith("`else") and skipped:
                skipped[-1][0] = skipped[-1][1]
                continue
            if stripped.startswith("`endif") and skipped:
                skipped.pop()
                continue
            if any(branch[0] for branch in skipped):
                continue
            if not stripped or stripped.startswith("//") or "`YL_" in stripped:
                continue
            if stripped.startswith(("input", "output", "logic", "localparam", "parameter",
                                    "import", "module", "typedef", "`include")):
                continue
            if in_assert or "assert" in stripped or "cover" in stripped:
                in_assert = stripped.endswith("\\")
                continue
            if any(re.search(pattern, stripped) for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(stripped) else "data"
                lines.append((path, number, text, kind))
    return lines


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return name, text[:match.start()] + match.expand(replacement) + text[match.end():]
    return None, None


def shuf(items, count):
    data = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "-n", str(count)], input=data, text=True,
                            stdout=subprocess.PIPE, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", nargs="*", help="draw only from these units")
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw every line from one kind, for a unit that lacks the other")
    options = parser.parse_args()

    rows = []
    if TABLE.exists():
        with open(TABLE, newline="") as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}

    lines = [entry for entry in candidate_lines()
             if (str(entry[0].relative_to(ROOT)), str(entry[1])) not in taken and
             (not options.units or entry[0].stem in options.units)]
    control = [entry for entry in lines if entry[3] == "control"]
    data = [entry for entry in lines if entry[3] == "data"]
    half = options.count // 2
    if options.kind:
        half = options.count if options.kind == "control" else 0
    if len(control) < half or len(data) < options.count - half:
        print(f"not enough candidate lines: {len(control)} control, {len(data)} data")
        return 1

    # Draw half the lines from control logic and half from the datapath, or all from one kind
    drawn = shuf(control, half) + shuf(data, options.count - half)
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for path, number, text, kind in drawn:
        operator, new = mutate(text)
        rows.append({
            "id": next_id,
            "unit": path.stem,
            "file": str(path.relative_to(ROOT)),
            "line": number,
            "kind": kind,
            "operator": operator,
            "old": text.strip(),
            "new": new.strip(),
            "test": UNITS[path.stem],
        })
        print(f"mutant {next_id}: {path.name}:{number} {operator}")
        next_id += 1

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} mutants added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
