#!/usr/bin/env python3
"""Check the marked stream frames of one test's egress captures with tshark.

The testbench writes tsn_expect.txt, one line per marked frame it expects
to leave good, in order per port: `<port> <rtag> <marker>`, where rtag is
the R-TAG sequence number or `-` for a frame that must leave without one.
Marked frames carry the test EtherType 0x88B5, then 0xC81B and the 16-bit
marker. Each port's good frames in tx_port<N>.txt are decoded by tshark, and
those whose payload starts with 0xC81B must match the expected list exactly:
same markers in the same order, the expected R-TAG number or none, a good
FCS and at least 64 bytes.

When the testbench also writes frer_model.txt, one line per recovery stream
with the reference model's pass order (`<stream> <da> <bitmap> <rm_ports>
<gen> <n> ...`, hex fields for the address and the port masks), the numbers
that tshark decodes on each of the stream's line ports must be that order:
the R-TAG sequence number on a port that keeps the R-TAG, and the marker on a
port that removes it, where the frame must carry no R-TAG. The recovery
tests mark each frame with its sequence number.
"""

import argparse
import re
import shutil
import struct
import subprocess
import sys
from pathlib import Path

MARK = "c81b"
LINKTYPE_ETHERNET = 1
FIELDS = ("frame.len", "rtag.seqno", "eth.fcs.status", "data.data", "eth.dst")
TX_LINE = re.compile(r"^(\d+)\s+(ok|stomp|err)\s+([0-9a-fA-F]*)$")


def write_pcap(path, frames):
    with path.open("wb") as out:
        out.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, LINKTYPE_ETHERNET))
        for index, data in enumerate(frames):
            out.write(struct.pack("<IIII", index, 0, len(data), len(data)))
            out.write(data)


def decode(tshark, pcap):
    command = [tshark, "-r", str(pcap), "-n", "-T", "fields", "-E", "separator=\t", "-E", "occurrence=f",
               "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed on {pcap.name}: {result.stderr.strip()[:200]}")
    rows = []
    for line in result.stdout.splitlines():
        cells = line.split("\t") + [""] * len(FIELDS)
        rows.append(dict(zip(FIELDS, cells)))
    return rows


def read_model(path):
    streams = []
    for line in path.read_text().split("\n"):
        words = line.split()
        if len(words) < 5:
            continue
        streams.append({"stream": int(words[0]), "da": int(words[1], 16), "bitmap": int(words[2], 16),
                        "rm_ports": int(words[3], 16), "gen": words[4] == "1", "order": [int(w) for w in words[5:]]})
    return streams


def check_model(streams, decoded, errors):
    """Compare the tshark-decoded numbers of each recovery stream with the model's pass order."""
    compared = 0
    for entry in streams:
        da = ":".join(f"{(entry['da'] >> (40 - 8 * i)) & 0xFF:02x}" for i in range(6))
        for port in range(8):
            if not entry["bitmap"] >> port & 1:
                continue
            removed = bool(entry["rm_ports"] >> port & 1)
            if port not in decoded:
                errors.append(f"stream {entry['stream']} port {port}: no capture")
                continue
            numbers = []
            for index, row in decoded[port]:
                if row["eth.dst"].lower() != da or not row["data.data"].startswith(MARK):
                    continue
                if removed:
                    if row["rtag.seqno"]:
                        errors.append(f"stream {entry['stream']} port {port} frame {index}: R-TAG not removed")
                    numbers.append(int(row["data.data"][4:8], 16))
                elif entry["gen"]:
                    continue
                else:
                    numbers.append(int(row["rtag.seqno"]) if row["rtag.seqno"] else None)
            if removed or not entry["gen"]:
                compared += len(numbers)
                if numbers != entry["order"]:
                    first = next((i for i, (a, b) in enumerate(zip(numbers, entry["order"])) if a != b),
                                 min(len(numbers), len(entry["order"])))
                    errors.append(f"stream {entry['stream']} port {port}: {len(numbers)} numbers decoded, model "
                                  f"passed {len(entry['order'])}, first difference at {first}")
    return compared


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path)
    parser.add_argument("--tshark", default="tshark")
    args = parser.parse_args()
    tshark = shutil.which(args.tshark)
    expect_path = args.folder / "tsn_expect.txt"
    if tshark is None or not expect_path.exists():
        print(f"check_tsn: FAIL {args.folder}: {'tshark not found' if tshark is None else 'no tsn_expect.txt'}")
        return 2

    expected = {}
    for line in expect_path.read_text().split("\n"):
        if line.strip():
            port, rtag, mark = line.split()
            expected.setdefault(int(port), []).append((None if rtag == "-" else int(rtag), int(mark)))

    model_path = args.folder / "frer_model.txt"
    streams = read_model(model_path) if model_path.exists() else []
    ports = set(expected)
    for entry in streams:
        ports.update(p for p in range(8) if entry["bitmap"] >> p & 1)

    errors = []
    checked = 0
    decoded = {}
    for port in sorted(ports):
        path = args.folder / f"tx_port{port}.txt"
        if not path.exists():
            continue
        frames = []
        for line in path.read_text().split("\n"):
            match = TX_LINE.match(line.strip())
            if match and match.group(2) == "ok":
                frames.append(bytes.fromhex(match.group(3)))
        pcap = args.folder / f"tsn_port{port}.pcap"
        write_pcap(pcap, frames)
        decoded[port] = list(enumerate(decode(tshark, pcap)))

    for port, wanted in sorted(expected.items()):
        if port not in decoded:
            errors.append(f"port {port}: no capture")
            continue
        seen = []
        rows = [row for _, row in decoded[port]]
        for index, row in enumerate(rows):
            if not row["data.data"].startswith(MARK) or len(row["data.data"]) < 8:
                continue
            mark = int(row["data.data"][4:8], 16)
            rtag = int(row["rtag.seqno"]) if row["rtag.seqno"] else None
            if row["eth.fcs.status"] != "1":
                errors.append(f"port {port} frame {index}: FCS status {row['eth.fcs.status'] or 'none'}")
            if int(row["frame.len"]) < 64:
                errors.append(f"port {port} frame {index}: {row['frame.len']} bytes")
            seen.append((rtag, mark))
        checked += len(seen)
        if len(seen) != len(wanted):
            errors.append(f"port {port}: {len(seen)} marked frames decoded, {len(wanted)} expected")
        for index, (got, want) in enumerate(zip(seen, wanted)):
            if got != want:
                errors.append(f"port {port} marked frame {index}: R-TAG {got[0]} marker {got[1]}, expected R-TAG "
                              f"{want[0]} marker {want[1]}")
                break

    compared = check_model(streams, decoded, errors)

    for error in errors[:30]:
        print(f"check_tsn: {error}")
    verdict = "FAIL" if errors else "PASS"
    model_note = f", {compared} numbers of {len(streams)} recovery streams against the model" if streams else ""
    print(f"check_tsn: {verdict} {args.folder}: {checked} marked frames on {len(expected)} ports{model_note}, "
          f"{len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
