#!/usr/bin/env python3
"""Independent frame checks on the captures written by the top-level testbench."""

import argparse
import pathlib
import re
import shutil
import struct
import subprocess
import sys
import tempfile
import zlib

try:
    from scapy.layers.inet import IP, TCP
    from scapy.layers.l2 import Ether
    from scapy.packet import Raw
except ImportError as error:
    print(f"check_pcap: scapy is missing ({error})")
    sys.exit(1)

PCAP_MAGIC_NS = 0xA1B23C4D
PCAP_MAGIC_US = 0xA1B2C3D4
TSHARK_PREFS = [
    "-o", "eth.fcs:TRUE",
    "-o", "eth.check_fcs:TRUE",
    "-o", "ip.check_checksum:TRUE",
    "-o", "tcp.check_checksum:TRUE",
    # Zero padding of a tagged minimum frame otherwise reads as a broken PRP trailer
    "--disable-heuristic", "prp_eth",
]
TSHARK_FIELDS = ["frame.number", "eth.fcs.status", "ip.checksum.status", "tcp.checksum.status",
                 "_ws.malformed", "vlan.id", "vlan.trailer"]
STATUS_BAD = "0"
ALLOWED_FLAGS = pathlib.Path(__file__).resolve().parent.parent / "top" / "tcp_analysis_allowed.txt"
TESTS_LIST = pathlib.Path(__file__).resolve().parent.parent / "top" / "tests.list"

# TCP analysis flags of tshark 4.4, by field name and expert message
ANALYSIS_FLAGS = {
    "retransmission": "This frame is a (suspected) retransmission",
    "fast_retransmission": "This frame is a (suspected) fast retransmission",
    "spurious_retransmission": "This frame is a (suspected) spurious retransmission",
    "out_of_order": "This frame is a (suspected) out-of-order segment",
    "reused_ports": "A new tcp session is started with the same ports as an earlier session in this trace",
    "lost_segment": "Previous segment(s) not captured (common at capture start)",
    "ack_lost_segment": "ACKed segment that wasn't captured (common at capture start)",
    "window_update": "TCP window update",
    "window_full": "TCP window specified by the receiver is now completely full",
    "keep_alive": "TCP keep-alive segment",
    "keep_alive_ack": "ACK to a TCP keep-alive segment",
    "zero_window_probe": "TCP Zero Window Probe",
    "zero_window": "TCP Zero Window segment",
    "zero_window_probe_ack": "ACK to a TCP Zero Window Probe",
    "duplicate_ack": re.compile(r"Duplicate ACK \(#\d+\)"),
    "partial_ack": "Partial Acknowledgement of a segment",
}

# Other TCP expert findings, named so that a test can list them
TCP_FINDINGS = {
    "ack_nonzero": "The acknowledgment number field is nonzero while the ACK flag is not set",
}
FINDINGS = {**ANALYSIS_FLAGS, **TCP_FINDINGS}

# Messages that only name the connection flags of a frame, and the SACK option that the engine never offers
IGNORED_MESSAGES = re.compile(
    r"Connection establish request \(SYN\): server port \d+"
    r"|Connection establish acknowledge \(SYN\+ACK\): server port \d+"
    r"|Connection finish \(FIN\)"
    r"|Connection reset \(RST\)"
    r"|This frame initiates the connection closing"
    r"|This frame undergoes the connection closing"
    r"|The SYN packet does not contain a SACK PERM option")

# The FCS of a tagged frame, read as a trailer (see check_capture)
TAGGED_TRAILER = "Didn't find padding of zeros, and an undecoded trailer exists. There may be padding of non-zeros."

ANALYSIS_FIELDS = ["frame.number", "vlan.id", "ip.src", "tcp.srcport", "ip.dst", "tcp.dstport", "tcp.flags.syn",
                   "tcp.flags.ack", "tcp.flags.fin", "tcp.flags.reset", "tcp.analysis.flags",
                   *[f"tcp.analysis.{flag}" for flag in ANALYSIS_FLAGS],
                   "_ws.expert.message", "_ws.expert.severity", "_ws.expert.group"]


def read_pcap(path):
    data = path.read_bytes()
    magic = struct.unpack("<I", data[:4])[0]
    if magic not in (PCAP_MAGIC_NS, PCAP_MAGIC_US):
        raise ValueError(f"{path}: not a little-endian pcap file")
    linktype = struct.unpack("<I", data[20:24])[0]
    if linktype != 1:
        raise ValueError(f"{path}: link type {linktype}, expected 1")
    frames = []
    at = 24
    while at < len(data):
        seconds, fraction, captured, length = struct.unpack("<IIII", data[at:at + 16])
        at += 16
        frames.append((seconds, fraction, data[at:at + captured]))
        at += captured
    return frames


def write_pcap(path, frames):
    with open(path, "wb") as handle:
        handle.write(struct.pack("<IHHiIII", PCAP_MAGIC_NS, 2, 4, 0, 0, 65535, 1))
        for seconds, fraction, frame in frames:
            handle.write(struct.pack("<IIII", seconds, fraction, len(frame), len(frame)))
            handle.write(frame)


def fcs_of(body):
    return struct.pack("<I", zlib.crc32(body) & 0xFFFFFFFF)


def abort_ending_ok(frame):
    """An aborted frame ends with the complement of the FCS of the bytes before it."""
    if len(frame) < 4:
        return False
    expected = (~zlib.crc32(frame[:-4])) & 0xFFFFFFFF
    return frame[-4:] == struct.pack("<I", expected)


def check_frame(frame):
    """Return a set of defects found by zlib and scapy."""
    defects = set()
    if len(frame) < 64:
        defects.add("runt")
    if len(frame) > 1522:
        defects.add("too long")
    body = frame[:-4]
    if fcs_of(body) != frame[-4:]:
        defects.add("fcs")
    packet = Ether(body)
    if IP not in packet:
        defects.add("not ipv4")
        return defects
    ip_layer = packet[IP]
    if ip_layer.proto != 6 or TCP not in packet:
        defects.add("not tcp")
        return defects

    # Rebuild both checksums with scapy and compare the fields exactly
    rebuilt = ip_layer.copy()
    del rebuilt.chksum
    del rebuilt[TCP].chksum
    rebuilt = IP(bytes(rebuilt))
    if rebuilt.chksum != ip_layer.chksum:
        defects.add("ip checksum")
    if rebuilt[TCP].chksum != ip_layer[TCP].chksum:
        defects.add("tcp checksum")
    return defects


def run_tshark(path, fields=TSHARK_FIELDS, prefs=("-o", "tcp.analyze_sequence_numbers:FALSE")):
    tshark = shutil.which("tshark")
    if tshark is None:
        raise RuntimeError("tshark is missing")
    command = [tshark, "-n", "-r", str(path), *TSHARK_PREFS, *prefs, "-T", "fields",
               "-E", "separator=/t", "-E", "aggregator=|"]
    for field in fields:
        command += ["-e", field]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed: {result.stderr.strip()}")
    rows = {}
    for line in result.stdout.splitlines():
        parts = line.split("\t")
        if len(parts) != len(fields):
            continue
        rows[int(parts[0])] = dict(zip(fields, parts))
    return rows


def tshark_defects(row):
    defects = set()
    if STATUS_BAD in row["eth.fcs.status"].split("|"):
        defects.add("fcs")
    if STATUS_BAD in row["ip.checksum.status"].split("|"):
        defects.add("ip checksum")
    if STATUS_BAD in row["tcp.checksum.status"].split("|"):
        defects.add("tcp checksum")
    if row["_ws.malformed"]:
        defects.add("malformed")
    return defects


FAULT_DEFECTS = {
    "RX_GOOD": set(),
    "RX_BAD_FCS": {"fcs"},
    "RX_RUNT": {"runt"},
    "RX_IP_CSUM": {"ip checksum"},
    "RX_TCP_CSUM": {"tcp checksum"},
    "RX_NOT_TCP": {"not tcp"},
    "RX_NOT_IPV4": {"not ipv4"},
    # These faults live outside the frame bytes
    "RX_ERROR_CHAR": set(),
    "RX_NO_MATCH": set(),
    "RX_WRONG_MAC": set(),
}


def check_capture(path, faults, label, aborted=frozenset()):
    """Check one capture, return the number of failures."""
    failures = 0
    frames = read_pcap(path)
    rows = run_tshark(path)
    for number, (_, _, frame) in enumerate(frames, start=1):
        # A frame cut with /E/ carries the complement of its FCS and nothing else is checked
        if number - 1 in aborted:
            if not abort_ending_ok(frame):
                print(f"  {label} frame {number}: aborted, but its last four bytes are not the complement "
                      f"of the FCS")
                failures += 1
            continue
        fault = faults.get(number - 1, "RX_GOOD")
        expected = FAULT_DEFECTS.get(fault)
        if expected is None:
            print(f"  {label} frame {number}: unknown fault {fault}")
            failures += 1
            continue
        found = check_frame(frame)
        if found != expected:
            print(f"  {label} frame {number} ({fault}): scapy/zlib found {sorted(found) or 'nothing'}, "
                  f"expected {sorted(expected) or 'nothing'}")
            failures += 1
        row = rows.get(number)
        if row is None:
            print(f"  {label} frame {number}: missing from the tshark output")
            failures += 1
            continue
        seen = tshark_defects(row)
        wanted = expected & {"fcs", "ip checksum", "tcp checksum"}

        # tshark never checks the FCS of an 802.1Q frame. It shows it as the VLAN trailer, or as
        # payload after an EtherType it does not know, so only zlib checks the FCS there.
        if row["vlan.id"]:
            # The field drops leading zero bytes, so compare it as a number
            trailer = row["vlan.trailer"].replace(":", "").lower()
            if trailer and int(trailer, 16) & 0xFFFFFFFF != int.from_bytes(frame[-4:], "big"):
                print(f"  {label} frame {number} ({fault}): tshark trailer '{trailer}' does not end with "
                      f"the FCS {frame[-4:].hex()}")
                failures += 1
            wanted -= {"fcs"}
            if expected == {"fcs"}:
                expected = set()
        if not expected and seen or expected and wanted and not wanted <= seen:
            print(f"  {label} frame {number} ({fault}): tshark flags {sorted(seen) or 'nothing'}")
            failures += 1
    print(f"{label}: {len(frames)} frames ({len(aborted)} aborted), {failures} failures")
    return failures


def read_allowed(path, tests):
    """Flags each listed test may show, as {test: {flag: reason}}."""
    allowed = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        where = f"{path.name} line {number}"
        if len(parts) != 3:
            raise ValueError(f"{where}: expected '<test> <flag> <reason>'")
        test, flag, reason = parts
        if test not in tests:
            raise ValueError(f"{where}: unknown test {test}")
        if flag not in FINDINGS:
            raise ValueError(f"{where}: unknown flag {flag}")
        if flag in allowed.get(test, {}):
            raise ValueError(f"{where}: {test} {flag} is listed twice")
        allowed.setdefault(test, {})[flag] = reason
    return allowed


def read_tests(path):
    names = set()
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            names.add(line.split()[0])
    return names


def merge(outdir, tx_frames, rx_frames):
    """Both directions in one capture, so tshark follows each conversation."""
    frames = sorted(tx_frames + rx_frames, key=lambda item: (item[0], item[1]))
    merged = outdir / "both.pcap"
    write_pcap(merged, frames)
    return merged


def frame_flags(row):
    """Analysis flags of one frame, or an error text when tshark's report cannot be read."""
    messages = row["_ws.expert.message"].split("|") if row["_ws.expert.message"] else []
    severities = row["_ws.expert.severity"].split("|") if row["_ws.expert.severity"] else []
    groups = row["_ws.expert.group"].split("|") if row["_ws.expert.group"] else []
    if not len(messages) == len(severities) == len(groups):
        return None, f"{len(messages)} expert messages with {len(severities)} severities"
    by_message = set()
    for message in messages:
        if IGNORED_MESSAGES.fullmatch(message) or row["vlan.id"] and message == TAGGED_TRAILER:
            continue
        names = [flag for flag, text in FINDINGS.items()
                 if (text.fullmatch(message) if isinstance(text, re.Pattern) else text == message)]
        if len(names) != 1:
            return None, f"expert message '{message}' is no TCP finding this check knows"
        by_message.add(names[0])
    by_field = {flag for flag in ANALYSIS_FLAGS if row[f"tcp.analysis.{flag}"]}
    if by_field != by_message & ANALYSIS_FLAGS.keys():
        return None, (f"flag fields {sorted(by_field) or 'none'} differ from expert messages "
                      f"{sorted(by_message) or 'none'}")
    if row["tcp.analysis.flags"] and not by_field:
        return None, "tcp.analysis.flags is set with no flag this check knows"
    return by_message, None


def check_analysis(path, test, allowed, label="both directions"):
    """Fail on every TCP analysis flag that the test has not listed, return the number of failures."""
    rows = run_tshark(path, ANALYSIS_FIELDS, ())
    frames = len(read_pcap(path))
    failures = 0
    counts = {}
    closed = {}
    reopened = 0
    for number in range(1, frames + 1):
        row = rows.get(number)
        if row is None:
            print(f"  {label} frame {number}: missing from the tshark output")
            failures += 1
            continue
        flags, error = frame_flags(row)
        where = (f"{label} frame {number} ({row['ip.src']}:{row['tcp.srcport']} > "
                 f"{row['ip.dst']}:{row['tcp.dstport']})")
        if error:
            print(f"  {where}: {error}")
            failures += 1
            continue

        # A SYN after an RST or a FIN from each end opens a new connection on the same ports
        ends = tuple(sorted([(row["ip.src"], row["tcp.srcport"]), (row["ip.dst"], row["tcp.dstport"])]))
        state = closed.setdefault(ends, {"reset": False, "fin": set()})
        opening = row["tcp.flags.syn"] in ("1", "True") and row["tcp.flags.ack"] in ("0", "False")
        if opening:
            if "reused_ports" in flags and (state["reset"] or len(state["fin"]) == 2):
                flags = flags - {"reused_ports"}
                reopened += 1
            state["reset"] = False
            state["fin"] = set()
        if row["tcp.flags.reset"] in ("1", "True"):
            state["reset"] = True
        if row["tcp.flags.fin"] in ("1", "True"):
            state["fin"].add(row["ip.src"])

        for flag in sorted(flags):
            counts[flag] = counts.get(flag, 0) + 1
            if flag not in allowed:
                print(f"  {where}: TCP analysis flag {flag}, not allowed in {test or 'this capture'}")
                failures += 1
    print(f"{label}: {frames} frames, {reopened} connections reopened on the same ports, {failures} failures")
    for flag, count in sorted(counts.items()):
        verdict = "allowed" if flag in allowed else "not allowed"
        print(f"{label}: tshark analysis {count} x {flag} ({verdict})")
    return failures


def tcp_frame(payload, checksum=None):
    packet = (Ether(dst="02:e5:c0:00:10:03", src="02:1e:7c:00:00:01")
              / IP(src="10.0.0.1", dst="10.0.1.4", ttl=64, flags="DF", id=0)
              / TCP(sport=40021, dport=9001, seq=0x12345678, ack=0x9ABCDEF0, flags="PA",
                    window=65535) / Raw(payload))
    if checksum is not None:
        packet[TCP].chksum = checksum
    body = bytes(packet)
    body += bytes(max(0, 60 - len(body)))
    return body + fcs_of(body)


def zero_checksum_frame():
    """A segment whose TCP checksum computes to 0x0000."""
    base = tcp_frame(b"\x00\x00" + b"order")
    computed = Ether(base[:-4])[TCP].chksum
    # Adding the complement of the checksum as a payload word drives the folded sum to 0xFFFF
    word = computed
    frame = tcp_frame(struct.pack(">H", word) + b"order")
    assert Ether(frame[:-4])[TCP].chksum == 0, "could not build a zero checksum"
    return frame


def self_test():
    """Hand-made capture with known answers, checked with the same code paths."""
    failures = 0
    zero = zero_checksum_frame()
    body = bytearray(zero[:-4])
    tcp_at = 14 + 20
    body[tcp_at + 16:tcp_at + 18] = b"\xff\xff"
    ones = bytes(body) + fcs_of(bytes(body))
    good = tcp_frame(b"limit buy 100 @ 42")
    bad_fcs = good[:-1] + bytes([good[-1] ^ 0x5A])
    bad_tcp = tcp_frame(b"limit buy 100 @ 42", checksum=0x1234)
    cases = [("good", good, set()), ("zero checksum", zero, set()),
             ("0xFFFF for zero", ones, {"tcp checksum"}), ("bad FCS", bad_fcs, {"fcs"}),
             ("bad TCP checksum", bad_tcp, {"tcp checksum"})]
    with tempfile.TemporaryDirectory() as folder:
        path = pathlib.Path(folder) / "self.pcap"
        write_pcap(path, [(0, index, frame) for index, (_, frame, _) in enumerate(cases)])
        rows = run_tshark(path)
        for number, (name, frame, expected) in enumerate(cases, start=1):
            found = check_frame(frame)
            seen = tshark_defects(rows[number])
            status = "ok"
            if found != expected:
                status = f"scapy/zlib found {sorted(found)}"
                failures += 1
            elif name == "0xFFFF for zero":
                status = f"ok, tshark flags {sorted(seen) or 'nothing'}"
            elif seen != expected:
                status = f"tshark flags {sorted(seen) or 'nothing'}"
                failures += 1
            print(f"  self-test {name}: {status}")

    # Abort ending: the complement of the FCS passes, a plain bad FCS does not
    cut = good[:40]
    ending = struct.pack("<I", (~zlib.crc32(cut)) & 0xFFFFFFFF)
    for name, frame, expected in [("abort ending", cut + ending, True), ("abort with a bad FCS", bad_fcs, False)]:
        status = "ok" if abort_ending_ok(frame) == expected else "wrong verdict"
        if status != "ok":
            failures += 1
        print(f"  self-test {name}: {status}")
    failures += self_test_analysis()
    print(f"self-test: {failures} failures")
    return failures


def segment(outbound, seq, ack, flags, payload=b""):
    ends = [("02:e5:c0:00:10:03", "10.0.1.4", 9001), ("02:1e:7c:00:00:01", "10.0.0.1", 40021)]
    source, destination = ends if outbound else ends[::-1]
    packet = (Ether(src=source[0], dst=destination[0])
              / IP(src=source[1], dst=destination[1], ttl=64, flags="DF", id=0)
              / TCP(sport=source[2], dport=destination[2], seq=seq, ack=ack, flags=flags, window=65535)
              / Raw(payload))
    body = bytes(packet)
    body += bytes(max(0, 60 - len(body)))
    return body + fcs_of(body)


def self_test_analysis():
    """A short conversation with one resent segment and one duplicate ACK, and reports that must fail."""
    failures = 0
    data = b"limit buy 100 @ 42 !"
    conversation = [
        (segment(True, 1000, 0, "S"), set()),
        (segment(False, 5000, 1001, "SA"), set()),
        (segment(True, 1001, 5001, "A"), set()),
        (segment(True, 1001, 5001, "PA", data), set()),
        (segment(False, 5001, 1021, "A"), set()),
        (segment(True, 1021, 5001, "PA", data), set()),
        (segment(True, 1021, 5001, "PA", data), {"retransmission"}),
        (segment(False, 5001, 1041, "A"), set()),
        (segment(False, 5001, 1041, "A"), {"duplicate_ack"}),
    ]
    with tempfile.TemporaryDirectory() as folder:
        path = pathlib.Path(folder) / "conversation.pcap"
        write_pcap(path, [(0, 1000 * index, frame) for index, (frame, _) in enumerate(conversation)])
        rows = run_tshark(path, ANALYSIS_FIELDS, ())
        for number, (_, expected) in enumerate(conversation, start=1):
            row = rows.get(number)
            flags, error = frame_flags(row) if row else (None, "missing from the tshark output")
            if error or flags != expected:
                print(f"  self-test analysis frame {number}: {error or sorted(flags)}, "
                      f"expected {sorted(expected) or 'no flag'}")
                failures += 1
        if check_analysis(path, "the self-test", {"retransmission": ""}, "  self-test conversation") != 1:
            print("  self-test analysis: an unlisted duplicate ACK passed")
            failures += 1

        # Reports and list lines that the check cannot read must fail
        empty = {field: "" for field in ANALYSIS_FIELDS}
        unknown = dict(empty, **{"_ws.expert.message": "TCP ACKed future segment", "_ws.expert.severity": "1",
                                 "_ws.expert.group": "1"})
        bare = dict(empty, **{"tcp.analysis.flags": "1"})
        unmatched = dict(empty, **{"tcp.analysis.retransmission": "1"})
        for name, row in [("unknown message", unknown), ("flags with no flag", bare),
                          ("flag without message", unmatched)]:
            if frame_flags(row)[1] is None:
                print(f"  self-test analysis {name}: passed")
                failures += 1
        bad_lines = ["peer_lossy_a retransmission", "no_such_test retransmission reason",
                     "peer_lossy_a no_such_flag reason"]
        for line in bad_lines:
            listing = pathlib.Path(folder) / "allowed.txt"
            listing.write_text(line + "\n")
            try:
                read_allowed(listing, {"peer_lossy_a"})
                print(f"  self-test allowed list '{line}': accepted")
                failures += 1
            except ValueError:
                pass
    print(f"  self-test analysis: {failures} failures")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir", nargs="?", help="simulation output folder")
    parser.add_argument("--test", help="name of the test in tests.list, which picks its allowed analysis flags")
    parser.add_argument("--self-test", action="store_true")
    options = parser.parse_args()

    try:
        failures = self_test()
        tests = read_tests(TESTS_LIST)
        allowed = read_allowed(ALLOWED_FLAGS, tests)
        if options.test is not None and options.test not in tests:
            raise ValueError(f"unknown test {options.test}")
        if options.outdir:
            outdir = pathlib.Path(options.outdir)
            tx_path = outdir / "tx.pcap"
            rx_path = outdir / "rx.pcap"
            if not tx_path.exists() or not rx_path.exists():
                print(f"check_pcap: captures missing in {outdir}")
                return 1
            faults = {}
            notes = outdir / "rx_faults.txt"
            if notes.exists():
                for line in notes.read_text().splitlines():
                    index, _, fault = line.partition(" ")
                    faults[int(index)] = fault.strip()
            aborted = set()
            aborted_notes = outdir / "tx_aborted.txt"
            if aborted_notes.exists():
                aborted = {int(line) for line in aborted_notes.read_text().split()}
            failures += check_capture(tx_path, {}, "transmitted", aborted)
            failures += check_capture(rx_path, faults, "received")

            # Leave out the frames that never reached TCP at the far end, so tshark sees what each end took
            tx_frames = [item for index, item in enumerate(read_pcap(tx_path)) if index not in aborted]
            rx_frames = [item for index, item in enumerate(read_pcap(rx_path))
                         if faults.get(index, "RX_GOOD") == "RX_GOOD"]
            merged = merge(outdir, tx_frames, rx_frames)
            failures += check_analysis(merged, options.test, allowed.get(options.test, {}))
    except (RuntimeError, ValueError) as error:
        print(f"check_pcap: {error}")
        return 1
    print(f"check_pcap: {'PASSED' if failures == 0 else 'FAILED'} ({failures} failures)")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
