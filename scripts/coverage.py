#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge coverage data and check the RTL figures
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from mutants import unit_of

ROOT = Path(__file__).resolve().parent.parent

# Cover points are named in the verification plan and written in this file
COVER_FILE = "dv/coverage/nk_cover.sv"
DAT_ITEM = re.compile(r"\x01([^\x02]+)\x02([^\x01']*)")
DAT_HEADER = b"# SystemC::Coverage"

# Decision outcomes among Verilator's line and branch points
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def unit_name(path):
    if path.startswith("rtl/common/"):
        return "common"
    unit = unit_of(Path(Path(path).name.replace("_pkg.sv", ".sv")))
    return unit[0] if unit else Path(path).stem


def read_exclusions(path):
    """Rows of file, line range or 'all', and the reason."""
    rules = []
    if path.exists():
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if not text.strip() or text.startswith("#") or text.startswith("file\t"):
                continue
            fields = text.split("\t")
            if len(fields) < 3 or not fields[2].strip():
                sys.exit(f"{path}:{number}: an exclusion needs a file, a line range and a reason")
            first, _, last = fields[1].partition("-")
            span = (0, 10 ** 9) if fields[1] == "all" else (int(first), int(last or first))
            rules.append((fields[0], span, fields[2]))
    return rules


def excluded(rules, path, line):
    return any(path == rule_path and rule_span[0] <= line <= rule_span[1]
               for rule_path, rule_span, _ in rules)


def relative(name):
    if Path(name).is_absolute():
        try:
            return str(Path(name).resolve().relative_to(ROOT))
        except ValueError:
            return name
    return name


def read_lines(path):
    """Per RTL file, the hit count of each line, from the lcov data."""
    lines = defaultdict(dict)
    current = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            name = relative(text[3:])
            current = name if name.startswith("rtl/") else None
        elif current and text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[current][int(line)] = max(lines[current].get(int(line), 0), int(count))
    return lines


def read_points(path):
    """Branch outcomes of the RTL and user cover points, summed over instances."""
    branches = defaultdict(lambda: defaultdict(int))
    points = defaultdict(int)
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, _, count = text.rpartition("' ")
        items = dict(DAT_ITEM.findall(body))
        name = relative(items.get("f", ""))
        line = int(items.get("l", 0))
        if items.get("page", "").startswith("v_user"):
            if name == COVER_FILE:
                points[(line, items.get("o", ""))] += int(count)
        elif name.startswith("rtl/") and items.get("o") in BRANCH_KINDS:
            branches[name][(line, items.get("n", ""), items["o"])] += int(count)
    return branches, points


def complete(path):
    """A data file that a run wrote to the end, which its last newline shows."""
    with open(path, "rb") as stream:
        if not stream.read(len(DAT_HEADER)).startswith(DAT_HEADER):
            return False
        stream.seek(-1, os.SEEK_END)
        return stream.read(1) == b"\n"


def stop(failures):
    for failure in failures:
        print(f"FAIL {failure}")
    return 1


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of .dat files")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--expect", nargs="*", default=[],
                        help="runs whose data must be present")
    args = parser.parse_args()

    data = ROOT / args.data
    out = ROOT / args.out
    out.mkdir(parents=True, exist_ok=True)
    files = sorted(data.glob("*.dat")) if data.exists() else []
    failures = []

    # Missing and partial data
    names = {path.stem for path in files}
    missing = [name for name in args.expect if name not in names]
    if missing:
        failures.append(f"coverage data missing from {len(missing)} of the expected runs, "
                        f"whose tests stopped early or did not run: {' '.join(missing)}")
    partial = [path for path in files if not complete(path)]
    if partial:
        failures.append(f"partial coverage data, left out of the merge: "
                        f"{' '.join(path.stem for path in partial)}")
        files = [path for path in files if path not in partial]
    if not files:
        failures.append("coverage could not be measured, no data")
        return stop(failures)

    # Merge
    merged = out / "merged.dat"
    info = out / "merged.info"
    commands = [["--write", str(merged)] + [str(path) for path in files],
                ["--write-info", str(info), str(merged)],
                ["--annotate", str(out / "annotated"), "--annotate-min", "1", str(merged)]]
    for command in commands:
        result = subprocess.run(["verilator_coverage"] + command, capture_output=True, text=True)
        if result.returncode != 0:
            lines = (result.stderr + result.stdout).strip().splitlines() or ["no message"]
            failures.append(f"verilator_coverage {command[0]} stopped: {lines[0]}")
            return stop(failures)

    rules = read_exclusions(ROOT / args.exclude)
    lines = read_lines(info)
    branches, points = read_points(merged)

    # Per unit table
    table = defaultdict(lambda: [0, 0, 0, 0, 0])
    misses = defaultdict(list)
    for path in sorted(set(lines) | set(branches)):
        row = table[unit_name(path)]
        for line, count in lines.get(path, {}).items():
            if excluded(rules, path, line):
                row[4] += 1
                continue
            row[0] += count > 0
            row[1] += 1
            if count == 0:
                misses[path].append(line)
        for (line, _, _), count in branches.get(path, {}).items():
            if excluded(rules, path, line):
                continue
            row[2] += count > 0
            row[3] += 1

    report = [f"{'unit':<12} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>9}"]
    total = [0, 0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        report.append(f"{unit:<12} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):>6.1f} "
                      f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):>6.1f} {row[4]:>9}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    report.append(f"{'RTL':<12} {total[0]:>6}/{total[1]:<6} {line_percent:>6.1f} "
                  f"{total[2]:>6}/{total[3]:<6} {branch_percent:>6.1f} {total[4]:>9}")

    # Largest unhit areas: runs of unhit lines, with at most 3 hit lines between
    areas = []
    for path, numbers in misses.items():
        numbers.sort()
        start = previous = numbers[0]
        count = 1
        for number in numbers[1:]:
            if number - previous > 4:
                areas.append((count, path, start, previous))
                start = number
                count = 0
            previous = number
            count += 1
        areas.append((count, path, start, previous))
    areas.sort(reverse=True)
    report.append("")
    report.append("largest unhit areas (unhit lines, file, lines):")
    for count, path, start, end in areas[:15]:
        report.append(f"  {count:>4}  {path}:{start}-{end}")

    # Cover points of the verification plan
    report.append("")
    report.append(f"cover points ({COVER_FILE}):")
    for (line, name), count in sorted(points.items()):
        report.append(f"  {count:>8}  {name or 'line ' + str(line)}")
        if count == 0:
            failures.append(f"cover point {name or line} never hit")
    if not points:
        failures.append("no cover point found in the data")

    if line_percent < args.minimum:
        failures.append(f"line coverage {line_percent:.1f}% is below {args.minimum:.0f}%")
    if branch_percent < args.minimum:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {args.minimum:.0f}%")

    report.append("")
    report.append(f"coverage: {len(files)} data files, annotated sources in "
                  f"{args.out}/annotated, lcov data in {args.out}/merged.info")
    (out / "summary.txt").write_text("\n".join(report + [f"FAIL {failure}" for failure in failures])
                                     + "\n")
    print("\n".join(report))
    return stop(failures) if failures else 0


if __name__ == "__main__":
    sys.exit(main())
