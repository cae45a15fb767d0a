#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : one row per layout
# ============================================================================

import pathlib
import re
import sys

SUMMARY_KEYS = ("design", "cells", "macros", "signal_nets", "unrouted_nets",
                "setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC")


class ReportError(Exception):
    pass


# Build parameters and layout size of each layout, and the unit it belongs to
def unit_params(units_mk):
    params = {}
    units = {}
    for line in units_mk.read_text().splitlines():
        match = re.match(r"NK_(PARAMS|SIZE|LAYOUTS)_(\w+)\s*:=\s*(.*)$", line)
        if not match:
            continue
        kind, name, words = match.group(1), match.group(2), match.group(3).split()
        if kind == "LAYOUTS":
            units.update((layout, name) for layout in words)
        else:
            pairs = [f"{key}={value}" for key, value in zip(words[::2], words[1::2])]
            params[name] = " ".join(params.get(name, "").split() + pairs)
    return params, units


def read_summary(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    values = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+)\s+(\S+)", line.strip())
        if not match or match.group(1) not in SUMMARY_KEYS:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        values[match.group(1)] = match.group(2)
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return values


# Router violations are listed one entry per violation
def drc_count(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    return sum(1 for line in path.read_text().splitlines()
               if re.match(r"\s*violation type:", line))


def read_time(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.search(r"Exit status: (\d+)", text)
    if not (elapsed and memory and status):
        raise ReportError(f"unparsed time report {path}")
    seconds = 0.0
    for part in elapsed.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds / 60, int(memory.group(1)) / 1024 / 1024, int(status.group(1))


# The newest flow step log names the step a failed flow stopped in
def last_step(unit_dir, unit):
    logs = sorted((unit_dir / "logs" / "asap7" / unit / "base").glob("[0-9]*.log"),
                  key=lambda path: path.stat().st_mtime)
    if not logs:
        return "unknown"
    return logs[-1].name.split(".")[0]


def unit_row(pnr_dir, unit, params):
    unit_dir = pnr_dir / unit
    minutes, peak_gb, status = read_time(unit_dir / "time.txt")
    if status != 0:
        raise ReportError(f"flow exited with status {status} in step {last_step(unit_dir, unit)} "
                          f"after {minutes:.0f} minutes, peak {peak_gb:.1f} GB "
                          f"({unit_dir / 'flow.log'})")
    summary = read_summary(unit_dir / "pnr_summary.txt")
    drc = drc_count(unit_dir / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt")
    slacks = [float(summary[key]) for key in SUMMARY_KEYS[5:]]
    unrouted = int(summary["unrouted_nets"])
    met = unrouted == 0 and drc == 0 and min(slacks) >= 0.0
    cells = [params.get(unit, "default"), summary["cells"], summary["macros"],
             "yes" if unrouted == 0 else f"no ({unrouted} open)", str(drc)]
    cells += [f"{slack:.1f}" for slack in slacks]
    cells += [f"{minutes:.0f}", f"{peak_gb:.1f}", "met" if met else "MISSED"]
    return met, cells


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py <pnr folder> <layout>...")
    pnr_dir = pathlib.Path(sys.argv[1])
    params, units = unit_params(pathlib.Path(__file__).resolve().parent.parent / "syn" / "units.mk")
    header = ["layout", "unit", "parameters", "cells", "macros", "routed", "DRC", "setup WC",
              "hold WC", "setup BC", "hold BC", "minutes", "peak GB", "result"]
    print(" | ".join(header))
    failed = 0
    for unit in sys.argv[2:]:
        try:
            met, cells = unit_row(pnr_dir, unit, params)
        except ReportError as error:
            met, cells = False, [params.get(unit, "default"), f"FAILED: {error}"]
        failed += not met
        print(" | ".join([unit, units.get(unit, unit)] + cells))
    print(f"{len(sys.argv) - 2 - failed} of {len(sys.argv) - 2} layouts met every target")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
