#!/usr/bin/env python3
# ============================================================================
# pcap_check.py : decode captured frames with tshark
# ============================================================================

import argparse
import re
import subprocess
import sys
from pathlib import Path

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")
FIELDS = ["frame.number", "frame.protocols", "eth.fcs.status", "_ws.malformed",
          "_ws.expert.severity"]
SEVERITY_ERROR = 8388608


def tshark_frames(path):
    command = ["tshark", "-r", str(path), "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE",
               "-T", "fields", "-E", "separator=/t", "-E", "occurrence=a"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("tshark failed on %s: %s" % (path, result.stderr.strip()))
    return [line.split("\t") for line in result.stdout.splitlines() if line.strip()]


def main():
    parser = argparse.ArgumentParser(description="Check the capture files of one test run.")
    parser.add_argument("folder", help="folder holding port*.pcap and counts.txt")
    parser.add_argument("--log", help="simulation log whose closing count is added in")
    args = parser.parse_args()

    passed = 0
    failed = 0

    def check(condition, message):
        nonlocal passed, failed
        if condition:
            passed += 1
        else:
            failed += 1
            print("FAIL %s" % message)

    # Closing count of the simulation, which must be present
    if args.log:
        lines = [line.strip() for line in Path(args.log).read_text(errors="replace").splitlines()]
        counts = [SUMMARY.match(line) for line in lines if SUMMARY.match(line)]
        check(bool(counts), "simulation log %s has no closing count" % args.log)
        if counts:
            passed += int(counts[-1].group(1))
            failed += int(counts[-1].group(2))

    folder = Path(args.folder)
    counts_file = folder / "counts.txt"
    check(counts_file.exists(), "%s is missing" % counts_file)
    expected = {}
    if counts_file.exists():
        for line in counts_file.read_text().splitlines():
            name, count = line.split()
            expected[name] = int(count)
    check(len(expected) > 0, "no capture files listed in %s" % counts_file)

    for name, count in sorted(expected.items()):
        path = folder / name
        if not path.exists():
            check(False, "%s is missing" % path)
            continue
        try:
            frames = tshark_frames(path)
        except RuntimeError as error:
            check(False, str(error))
            continue
        check(len(frames) == count, "%s holds %d frames, the scoreboard matched %d"
              % (name, len(frames), count))
        for fields in frames:
            fields += [""] * (len(FIELDS) - len(fields))
            number, protocols, fcs_status, malformed, severity = fields[:5]
            check(protocols.startswith("eth:ethertype"),
                  "%s frame %s not decoded as Ethernet (%s)" % (name, number, protocols))
            check(fcs_status == "1", "%s frame %s FCS status %s" % (name, number, fcs_status))
            levels = [int(level) for level in severity.split(",") if level]
            check(not malformed and all(level < SEVERITY_ERROR for level in levels),
                  "%s frame %s malformed (%s)" % (name, number, protocols))

    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
