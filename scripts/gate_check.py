#!/usr/bin/env python3
"""Gate-level checks in Icarus"""

import argparse
import os
import random
import re
import struct
import subprocess
import sys
import zlib
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
GATE_DIR = REPO / "syn" / "gate"
CHECK_PCAP = REPO / "dv" / "scripts" / "check_pcap.py"
CELL_MODELS = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
               "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
               "asap7sc7p5t_SIMPLE_RVT_TT_201020.v", "empty.v"]

XGMII_IDLE = 0x07
XGMII_START = 0xFB
XGMII_TERM = 0xFD
PREAMBLE = bytes([0x55] * 6 + [0xD5])
MIN_FRAME = 60
MIN_GAP = 5
CLOCK_PS = 2353
VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--x-initial", "unique", "--x-assign", "unique",
                   "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0"]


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


def session_setup(seed):
    generator = random.Random(seed)
    setup = {
        "local_mac": 0x021E7C000001, "remote_mac": 0x02E5C0001003,
        "local_ip": 0x0A000001, "remote_ip": 0x0A000104,
        "local_port": 40021, "remote_port": 9001,
        "iss": generator.getrandbits(32), "peer_iss": generator.getrandbits(32),
        "bind_first": generator.getrandbits(32), "bind_second": generator.getrandbits(32),
        "order_len": 40, "tpl_len": 32, "field_offset": 4, "field_width": 4,
    }
    setup["order"] = bytes(generator.randrange(256) for _ in range(setup["order_len"]))
    setup["template"] = bytes(generator.randrange(256) for _ in range(setup["tpl_len"]))
    return setup


def session_plusargs(setup):
    hex_keys = ["local_mac", "remote_mac", "local_ip", "remote_ip", "local_port", "remote_port",
                "iss", "peer_iss", "bind_first", "bind_second"]
    decimal_keys = ["order_len", "tpl_len", "field_offset", "field_width"]
    return ([f"+{key}={setup[key]:x}" for key in hex_keys]
            + [f"+{key}={setup[key]}" for key in decimal_keys])


def read_frames(path, errors):
    frames = []
    for line in path.read_text().split("\n"):
        if line.strip():
            cycle, aborted, data = (line.split() + [""])[:3]

            # Report an unknown byte, then check the frame with zero in its place
            unknown = re.search(r"[^0-9a-fA-F]", data)
            if unknown:
                errors.append(f"{path.name} frame {len(frames)} (cycle {cycle}): unknown byte "
                              f"{unknown.start() // 2}")
                data = re.sub(r"[^0-9a-fA-F]", "0", data)
            frames.append((int(cycle), aborted == "1", bytes.fromhex(data)))
    return frames


def write_capture(path, frames):
    with open(path, "wb") as handle:
        handle.write(struct.pack("<IHHiIII", 0xA1B23C4D, 2, 4, 0, 0, 65535, 1))
        for cycle, _, frame in frames:
            nanoseconds = cycle * CLOCK_PS // 1000
            handle.write(struct.pack("<IIII", nanoseconds // 10**9, nanoseconds % 10**9,
                                     len(frame), len(frame)))
            handle.write(frame)


def ones_sum(data):
    if len(data) % 2:
        data += b"\x00"
    total = sum(struct.unpack(f">{len(data) // 2}H", data))
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def same_ones(first, second):
    return first == second or {first, second} == {0, 0xFFFF}


def bound_payload(setup, value):
    payload = bytearray(setup["template"])
    offset, width = setup["field_offset"], setup["field_width"]
    payload[offset:offset + width] = (value & ((1 << (8 * width)) - 1)).to_bytes(width, "big")
    return payload


def check_segment(number, frame, setup, seq, ack, flags, payload):
    """Compare one transmitted frame with the session model."""
    errors = []
    if len(frame) < 58:
        return [f"frame {number}: {len(frame)} bytes, too short for its headers"], b""
    local_mac = setup["local_mac"].to_bytes(6, "big")
    remote_mac = setup["remote_mac"].to_bytes(6, "big")
    if frame[0:6] != remote_mac or frame[6:12] != local_mac or frame[12:14] != b"\x08\x00":
        errors.append(f"frame {number}: Ethernet addresses or type")
    version, total_length = frame[14], struct.unpack(">H", frame[16:18])[0]
    addresses = struct.unpack(">II", frame[26:34])
    if version != 0x45 or frame[23] != 6 or addresses != (setup["local_ip"], setup["remote_ip"]):
        errors.append(f"frame {number}: IPv4 header")
    ports = struct.unpack(">HH", frame[34:38])
    got_seq, got_ack = struct.unpack(">II", frame[38:46])
    header = 4 * (frame[46] >> 4)
    got_flags = frame[47]
    got_payload = frame[34 + header:14 + total_length] if payload is not None else b""
    if ports != (setup["local_port"], setup["remote_port"]):
        errors.append(f"frame {number}: ports {ports}")
    if (got_seq, got_ack, got_flags) != (seq, ack, flags):
        errors.append(f"frame {number}: seq {got_seq:08x} ack {got_ack:08x} flags {got_flags:02x}, "
                      f"expected {seq:08x} {ack:08x} {flags:02x}")
    return errors, got_payload


def check_session(work, setup):
    errors = []
    tx_frames = read_frames(work / "tx_frames.txt", errors)
    rx_frames = read_frames(work / "rx_frames.txt", errors)
    print(f"gate session: {len(tx_frames)} frames out, {len(rx_frames)} frames from the peer")
    if len(tx_frames) != 5:
        return errors + [f"{len(tx_frames)} frames sent, expected 5"]

    # Compare every frame with the session model
    iss, peer_iss = setup["iss"], setup["peer_iss"]
    data_seq = (iss + 1) & 0xFFFFFFFF
    spec_seq = (data_seq + setup["order_len"]) & 0xFFFFFFFF
    cancel_seq = (spec_seq + setup["tpl_len"]) & 0xFFFFFFFF
    expected = [("SYN", iss, 0, 0x02, None), ("ACK", data_seq, peer_iss + 1, 0x10, b""),
                ("order", data_seq, peer_iss + 1, 0x18, setup["order"]),
                ("armed", spec_seq, peer_iss + 1, 0x18, None),
                ("cancelled", cancel_seq, peer_iss + 1, 0x18, None)]
    for number, ((name, seq, ack, flags, payload), (_, aborted, frame)) in enumerate(
            zip(expected, tx_frames)):
        found, got_payload = check_segment(number, frame, setup, seq, ack & 0xFFFFFFFF, flags,
                                           b"" if payload is not None or name == "armed" else None)
        errors += found
        if aborted != (name == "cancelled"):
            errors.append(f"frame {number} ({name}): ended with /E/ is {aborted}")
        if payload is not None and got_payload != payload:
            errors.append(f"frame {number} ({name}): payload differs")
        if name == "SYN" and frame[54:58] != bytes([2, 4, 0x05, 0xB4]):
            errors.append("SYN: MSS option")
        if name == "armed":
            bound = bound_payload(setup, setup["bind_first"])
            fixup = len(bound) - 2
            if got_payload[:fixup] != bound[:fixup]:
                errors.append("armed frame: payload or bound field differs")
            if not same_ones(ones_sum(bytes(got_payload)), ones_sum(setup["template"])):
                errors.append("armed frame: fixup word does not keep the template sum")
        if name == "cancelled":
            sent = frame[54:-4]
            bound = bound_payload(setup, setup["bind_second"])
            if len(sent) >= len(bound) - 2 or bytes(bound[:len(sent)]) != sent:
                errors.append(f"cancelled frame: {len(sent)} payload bytes before /E/ differ "
                              "or reach the fixup word")
            (work / "tx_aborted.txt").write_text(f"{number}\n")
        print(f"gate session: frame {number} ({name}) {len(frame)} bytes checked")

    # Check the captures as the RTL tests do
    write_capture(work / "tx.pcap", tx_frames)
    write_capture(work / "rx.pcap", rx_frames)
    result = subprocess.run([sys.executable, str(CHECK_PCAP), str(work)], capture_output=True,
                            text=True, check=False)
    (work / "check_pcap.log").write_text(result.stdout + result.stderr)
    for line in result.stdout.splitlines():
        print(f"gate session: {line.strip()}")
    if result.returncode != 0 or "check_pcap: PASSED" not in result.stdout:
        errors.append("check_pcap.py failed")
    return errors


def compile_session(netlist, work, sessions):
    testbench = GATE_DIR / "tb_session.v"
    if netlist is None:
        command = ["verilator", *VERILATOR_FLAGS, f"-I{REPO / 'rtl'}", f"-DYL_RTL_SESSIONS={sessions}",
                   "--top-module", "tb_session", "--Mdir", str(work / "obj"), "-o", "sim",
                   "-f", str(work / "rtl.f"), str(testbench)]
        files = [str(REPO / line.strip()) for line in (REPO / "rtl" / "yl_toe.f").read_text().split()
                 if line.strip()]
        (work / "rtl.f").write_text("\n".join(files) + "\n")
        run = [str(work / "obj" / "sim"), "+verilator+rand+reset+2", "+verilator+seed+7"]
    else:
        command = ["iverilog", "-g2012", "-o", str(work / "sim.vvp"), "-s", "tb_session",
                   str(testbench), str(GATE_DIR / "fakeram_models.v"), str(netlist)] + cell_models()
        run = ["vvp", "-n", str(work / "sim.vvp")]
    print(f"gate session: compiling {'the RTL' if netlist is None else netlist}", flush=True)
    compiled = subprocess.run(command, cwd=work, capture_output=True, text=True, check=False)
    (work / "compile.log").write_text(compiled.stdout + compiled.stderr)
    if compiled.returncode != 0:
        print(compiled.stderr[-3000:])
        return None
    return run


def run_session(netlist, work, seed, sessions):
    setup = session_setup(seed)
    for name in ("tx_frames.txt", "rx_frames.txt", "tx_aborted.txt", "tx.pcap", "rx.pcap"):
        (work / name).unlink(missing_ok=True)
    (work / "order.hex").write_text("\n".join(f"{value:02x}" for value in setup["order"]) + "\n")
    (work / "template.hex").write_text("\n".join(f"{value:02x}" for value in setup["template"]) + "\n")
    run = compile_session(netlist, work, sessions)
    if run is None:
        return ["compile failed"]

    # Simulate and echo the progress lines
    print("gate session: simulating", flush=True)
    errors = []
    finished = False
    with open(work / "sim.log", "w") as log:
        process = subprocess.Popen(run + session_plusargs(setup), cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True)
        for line in process.stdout:
            log.write(line)
            if line.startswith(("gate session:", "ERROR")) and "response op" not in line \
                    and "event session" not in line and "read " not in line:
                print(line.rstrip(), flush=True)
            if line.startswith("ERROR"):
                errors.append(line.strip())
            if line.startswith("gate session: 0 errors"):
                finished = True
        process.wait()
    if not finished:
        errors.append("testbench did not finish with 0 errors")
    if not (work / "tx_frames.txt").exists():
        return errors + ["no transmit record"]
    return errors + check_session(work, setup)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", choices=["yl_mac_tx", "yl_toe", "session"])
    parser.add_argument("netlist", type=Path, help="netlist, or 'rtl' for the session test on the RTL")
    parser.add_argument("--work", type=Path, default=Path("/tmp/yl_gate"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sessions", type=int, default=2, help="sessions of the RTL in the session test")
    args = parser.parse_args()

    if not os.environ.get("FLOW_HOME"):
        print("gate: FLOW_HOME must point to the OpenROAD flow folder")
        return 1
    rtl = args.unit == "session" and str(args.netlist) == "rtl"
    if not rtl and not args.netlist.exists():
        print(f"gate {args.unit}: FAILED, no netlist {args.netlist}")
        return 1

    work = args.work / (args.unit + ("_rtl" if rtl else ""))
    work.mkdir(parents=True, exist_ok=True)
    if args.unit == "session":
        errors = run_session(None if rtl else args.netlist.resolve(), work, args.seed,
                             args.sessions)
    elif args.unit == "yl_mac_tx":
        errors = run_mac_tx(args.netlist.resolve(), work, args.seed)
    else:
        errors = run_toe(args.netlist.resolve(), work)
    for error in errors[:20]:
        print(f"gate {args.unit}: {error}")
    print(f"gate {args.unit}: {f'FAILED, {len(errors)} errors' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
