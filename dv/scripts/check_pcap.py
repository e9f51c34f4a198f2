#!/usr/bin/env python3
"""Independent frame checks on the captures written by the top-level testbench."""

import argparse
import pathlib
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
                 "_ws.malformed", "tcp.analysis.flags", "_ws.expert.message", "vlan.id", "vlan.trailer"]
STATUS_BAD = "0"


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


def run_tshark(path):
    tshark = shutil.which("tshark")
    if tshark is None:
        raise RuntimeError("tshark is missing")
    command = [tshark, "-n", "-r", str(path), *TSHARK_PREFS, "-T", "fields", "-E", "separator=|"]
    for field in TSHARK_FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed: {result.stderr.strip()}")
    rows = {}
    for line in result.stdout.splitlines():
        parts = line.split("|")
        if len(parts) != len(TSHARK_FIELDS):
            continue
        rows[int(parts[0])] = dict(zip(TSHARK_FIELDS, parts))
    return rows


def tshark_defects(row):
    defects = set()
    if STATUS_BAD in row["eth.fcs.status"].split(","):
        defects.add("fcs")
    if STATUS_BAD in row["ip.checksum.status"].split(","):
        defects.add("ip checksum")
    if STATUS_BAD in row["tcp.checksum.status"].split(","):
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
    flags = {}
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
        for message in row["_ws.expert.message"].split(","):
            if message and ("Retransmission" in message or "Dup" in message or "ZeroWindow" in message
                            or "unseen" in message or "previous segment" in message.lower()):
                flags[message] = flags.get(message, 0) + 1
    print(f"{label}: {len(frames)} frames ({len(aborted)} aborted), {failures} failures")
    for message, count in sorted(flags.items()):
        print(f"  tshark analysis: {count} x {message}")
    return failures


def merge(outdir, tx_path, rx_path):
    """Both directions in one capture, so tshark follows each conversation."""
    frames = read_pcap(tx_path) + read_pcap(rx_path)
    frames.sort(key=lambda item: (item[0], item[1]))
    merged = outdir / "both.pcap"
    write_pcap(merged, frames)
    rows = run_tshark(merged)
    flags = {}
    for row in rows.values():
        for message in row["_ws.expert.message"].split(","):
            if message and ("TCP" in message or "segment" in message or "ACK" in message
                            or "window" in message.lower()):
                flags[message] = flags.get(message, 0) + 1
    print(f"both directions: {len(frames)} frames")
    for message, count in sorted(flags.items(), key=lambda item: -item[1]):
        print(f"  tshark analysis: {count} x {message}")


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
    print(f"self-test: {failures} failures")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir", nargs="?", help="simulation output folder")
    parser.add_argument("--self-test", action="store_true")
    options = parser.parse_args()

    try:
        failures = self_test()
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
            merge(outdir, tx_path, rx_path)
    except (RuntimeError, ValueError) as error:
        print(f"check_pcap: {error}")
        return 1
    print(f"check_pcap: {'PASSED' if failures == 0 else 'FAILED'} ({failures} failures)")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
