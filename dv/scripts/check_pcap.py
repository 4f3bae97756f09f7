#!/usr/bin/env python3
"""Egress pcap check"""

import os
import shutil
import subprocess
import sys

FIELDS = ["eth.dst", "vlan.id", "vlan.priority", "rtag.seqno"]


def decode(tshark, mergecap, folder, names):
    # Merge the client files with one interface each, so that one tshark run decodes them all.
    # Every record ends in the FCS that the testbench appended.
    merged = os.path.join(folder, "merged.pcapng")
    paths = [os.path.join(folder, name) for name in names]
    result = subprocess.run([mergecap, "-a", "-I", "none", "-F", "pcapng", "-w", merged] + paths,
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("mergecap: " + result.stderr.strip())
    command = [tshark, "-r", merged, "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE",
               "-T", "fields", "-E", "separator=|", "-E", "occurrence=f", "-e", "frame.interface_id"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    os.remove(merged)
    if result.returncode != 0:
        raise RuntimeError(result.stderr.strip())
    rows = {name: [] for name in names}
    for line in result.stdout.splitlines():
        values = line.split("|")
        index = int(values[0])
        if index >= len(names):
            raise RuntimeError(f"record on interface {index} of {len(names)} files")
        values = [value.strip().lower() or "-" for value in values[1:]]
        values += ["-"] * (len(FIELDS) - len(values))
        rows[names[index]].append(values[:len(FIELDS)])
    return rows


def normalize(value):
    if value == "-":
        return value
    if value.startswith("0x"):
        return str(int(value, 16))
    return value


def main():
    if len(sys.argv) != 2:
        print("usage: check_pcap.py <test output directory>")
        print("FAIL check_pcap: bad arguments")
        return 1
    folder = sys.argv[1]
    tshark = shutil.which("tshark")
    mergecap = shutil.which("mergecap")
    if tshark is None or mergecap is None:
        print("FAIL check_pcap: tshark or mergecap not found")
        return 1

    # Read the expected list: client file, then destination, VID, PCP, sequence
    listing = os.path.join(folder, "expected.txt")
    if not os.path.isfile(listing):
        print(f"FAIL check_pcap: {listing} is missing")
        return 1
    expected = {}
    with open(listing) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            words = line.split()
            expected.setdefault(words[0], []).append([normalize(w.lower()) for w in words[1:5]])

    # Compare every client file
    failures = 0
    names = sorted(name for name in os.listdir(folder) if name.endswith(".pcap"))
    if not names:
        print(f"FAIL check_pcap: no pcap files in {folder}")
        return 1
    try:
        decoded = decode(tshark, mergecap, folder, names)
    except (RuntimeError, ValueError) as error:
        print(f"FAIL check_pcap: decoding failed: {error}")
        return 1
    for name in sorted(set(names) | set(expected)):
        if name not in decoded:
            print(f"  {name}: file absent")
            failures += 1
            continue
        rows = [[normalize(value) for value in row] for row in decoded[name]]
        wanted = expected.get(name, [])
        bad = 0
        for index in range(max(len(rows), len(wanted))):
            seen = rows[index] if index < len(rows) else None
            want = wanted[index] if index < len(wanted) else None
            if seen != want:
                if bad < 5:
                    print(f"  {name} record {index}: decoded {seen}, expected {want}")
                bad += 1
        print(f"  {name}: {len(rows)} records, {len(wanted)} expected, {bad} mismatches")
        failures += bad

    if failures:
        print(f"FAIL check_pcap: {failures} mismatches in {folder}")
        return 1
    print(f"PASS check_pcap: {folder}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
