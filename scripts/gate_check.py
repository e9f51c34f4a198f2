#!/usr/bin/env python3
"""Gate-level checks in Icarus"""

import argparse
import os
import random
import re
import subprocess
import sys
import zlib
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
GATE_DIR = REPO / "syn" / "gate"
CELL_MODELS = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
               "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
               "asap7sc7p5t_SIMPLE_RVT_TT_201020.v", "empty.v"]

XGMII_IDLE = 0x07
XGMII_START = 0xFB
XGMII_TERM = 0xFD
PREAMBLE = bytes([0x55] * 6 + [0xD5])
MIN_FRAME = 60
MIN_GAP = 5


def cell_models():
    folder = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    return [str(folder / name) for name in CELL_MODELS]


def simulate(name, netlist, testbench, work, plusargs):
    print(f"gate {name}: compiling {netlist}", flush=True)
    command = ["iverilog", "-g2012", "-o", str(work / "sim.vvp"), "-s", testbench.stem,
               str(testbench), str(GATE_DIR / "fakeram_models.v"), str(netlist)] + cell_models()
    compiled = subprocess.run(command, cwd=work, capture_output=True, text=True, check=False)
    (work / "compile.log").write_text(compiled.stdout + compiled.stderr)
    if compiled.returncode != 0:
        print(compiled.stderr[-3000:])
        return False
    print(f"gate {name}: simulating", flush=True)
    run = subprocess.run(["vvp", "-n", "sim.vvp"] + plusargs, cwd=work, capture_output=True,
                         text=True, check=False)
    (work / "sim.log").write_text(run.stdout + run.stderr)
    for line in run.stdout.splitlines():
        if line.startswith(("gate ", "ERROR")):
            print(line, flush=True)
    return run.returncode == 0


def read_lane(path):
    rows = []
    for line in path.read_text().splitlines():
        cycle, rst_n, start_ok, spec, tx_end, txc, txd = line.split()
        rows.append({"cycle": int(cycle), "rst_n": rst_n, "outputs": start_ok + spec + tx_end,
                     "txc": txc, "txd": txd})
    return rows


def mac_tx_frames(seed):
    generator = random.Random(seed)
    lengths = [42, 60, 61, 64, 67, 123, 8, 1514]
    return [bytes(generator.randrange(256) for _ in range(length)) for length in lengths]


def mac_tx_words(frames):
    lines = []
    for frame in frames:
        for offset in range(0, len(frame), 8):
            chunk = frame[offset:offset + 8]
            last = offset + 8 >= len(frame)
            keep = (1 << len(chunk)) - 1
            data = int.from_bytes(chunk, "little")
            lines.append(f"{(last << 72) | (keep << 64) | data:019x}")
    return lines


def check_mac_tx(rows, frames):
    errors = []

    # Check every output known after reset
    reset_rows = [index for index, row in enumerate(rows) if row["rst_n"] == "0"]
    if not reset_rows:
        return ["reset never applied"]
    before = rows[:reset_rows[0]]
    unknown = sum(1 for row in before if any(bit in "xX" for bit in row["outputs"] + row["txd"]))
    print(f"gate yl_mac_tx: {unknown} of {len(before)} cycles before reset had unknown outputs")
    released = rows[reset_rows[-1] + 1:]
    for row in released:
        text = row["outputs"] + row["txc"] + row["txd"]
        if any(bit in "xXzZ" for bit in text):
            errors.append(f"cycle {row['cycle']}: unknown output {text}")
            break
    if errors or not released:
        return errors + ([] if released else ["reset never released"])

    # Collect the lane bytes and control flags in sending order
    lane = []
    for row in released:
        txd = int(row["txd"], 16)
        txc = int(row["txc"], 16)
        for position in range(8):
            lane.append(((txd >> (8 * position)) & 0xFF, (txc >> position) & 1))

    # Rebuild each frame from /S/ to /T/
    seen = []
    position = 0
    gap = None
    while position < len(lane):
        byte, control = lane[position]
        if control and byte == XGMII_START:
            if gap is not None and gap < MIN_GAP:
                errors.append(f"frame {len(seen)}: gap of {gap} bytes")
            end = position + 1
            while end < len(lane) and not lane[end][1]:
                end += 1
            if end >= len(lane) or lane[end][0] != XGMII_TERM:
                errors.append(f"frame {len(seen)}: no /T/ after its bytes")
                break
            seen.append(bytes(value for value, _ in lane[position + 1:end]))
            position = end
            gap = 0
        elif control and byte == XGMII_IDLE:
            gap = None if gap is None else gap + 1
        elif gap is not None and control:
            errors.append(f"byte {position}: control character {byte:02x} between frames")
        position += 1

    # Compare with the padded frame and its FCS
    if len(seen) != len(frames):
        errors.append(f"{len(seen)} frames on the lane, {len(frames)} sent")
    for number, (sent, got) in enumerate(zip(frames, seen)):
        padded = sent + bytes(max(0, MIN_FRAME - len(sent)))
        expected = PREAMBLE + padded + zlib.crc32(padded).to_bytes(4, "little")
        if got != expected:
            errors.append(f"frame {number} ({len(sent)} bytes): lane bytes differ")
    return errors


def run_mac_tx(netlist, work, seed):
    frames = mac_tx_frames(seed)
    (work / "words.hex").write_text("\n".join(mac_tx_words(frames)) + "\n")
    if not simulate("yl_mac_tx", netlist, GATE_DIR / "tb_mac_tx.v", work, []):
        return ["simulation did not finish"]
    lane_path = work / "lane.txt"
    if not lane_path.exists():
        return ["no lane record"]
    return check_mac_tx(read_lane(lane_path), frames)


def check_toe(log):
    errors = []
    rows = []
    for line in log.splitlines():
        match = re.match(r"cycle (\d+) rst_n (\S) control ([^t]+) txc (\S+) txd (\S+)$", line)
        if match:
            cycle, rst_n, control, txc, txd = match.groups()
            rows.append({"cycle": cycle, "rst_n": rst_n, "known": control.replace(" ", "") + txc + txd})
        elif line.startswith("ERROR"):
            errors.append(line)

    # Check every control output and the lane known after reset
    reset_rows = [index for index, row in enumerate(rows) if row["rst_n"] == "0"]
    if not reset_rows:
        return errors + ["reset never applied"]
    before = rows[:reset_rows[0]]
    unknown = sum(1 for row in before if any(bit in "xX" for bit in row["known"]))
    print(f"gate yl_toe: {unknown} of {len(before)} cycles before reset had unknown outputs")
    released = rows[reset_rows[-1] + 1:]
    for row in released:
        if any(bit in "xXzZ" for bit in row["known"]):
            errors.append(f"cycle {row['cycle']}: unknown control output or lane {row['known']}")
            break
    if "gate yl_toe: 0 errors" not in log:
        errors.append("register test did not finish")
    return errors


def run_toe(netlist, work):
    finished = simulate("yl_toe", netlist, GATE_DIR / "tb_toe.v", work, [])
    log = (work / "sim.log").read_text() if (work / "sim.log").exists() else ""
    return check_toe(log) + ([] if finished else ["simulation did not finish"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", choices=["yl_mac_tx", "yl_toe"])
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--work", type=Path, default=Path("/tmp/yl_gate"))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if not os.environ.get("FLOW_HOME"):
        print("gate: FLOW_HOME must point to the OpenROAD flow folder")
        return 1
    if not args.netlist.exists():
        print(f"gate {args.unit}: FAILED, no netlist {args.netlist}")
        return 1

    work = args.work / args.unit
    work.mkdir(parents=True, exist_ok=True)
    if args.unit == "yl_mac_tx":
        errors = run_mac_tx(args.netlist.resolve(), work, args.seed)
    else:
        errors = run_toe(args.netlist.resolve(), work)
    for error in errors[:20]:
        print(f"gate {args.unit}: {error}")
    print(f"gate {args.unit}: {'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
