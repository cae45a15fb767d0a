#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL mutants
# ============================================================================

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

COLUMNS = ["id", "file", "line", "old", "new", "unit", "target", "kind", "operator"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault in the RTL that the named",
    "# test must catch. A row is applied to a copy of the tree, never to the product.",
]

# Unit of each RTL file, and the test that should catch a fault in it
UNITS = [
    (r"nk_(buffer|buf_\w+|secded_\w+)\.sv", "nk_buffer"),
    (r"nk_queue\.sv", "nk_queue"),
    (r"nk_(lookup\w*|be_hash)\.sv", "nk_lookup"),
    (r"nk_(ingress\w*|police|vl_stats)\.sv", "nk_ingress"),
    (r"nk_egress\w*\.sv", "nk_egress"),
    (r"nk_mac\w*\.sv", "nk_mac"),
    (r"nk_csr\w*\.sv", "nk_csr"),
    (r"nk_time\w*\.sv", "nk_time"),
    (r"nk_sched\w*\.sv", "nk_sched"),
    (r"nk_sync\w*\.sv", "nk_sync"),
    (r"nk_host\w*\.sv", "nk_hostport"),
]
UNIT_TESTS = {"nk_buffer": "test-nk_buffer", "nk_queue": "test-nk_queue",
              "nk_lookup": "test-nk_lookup", "nk_sync": "test-nk_sync"}
TOP_TESTS = {"nk_csr": "test-top-regmap", "nk_ingress": "test-top-drops",
             "nk_time": "test-top-slew_dispatch", "nk_sched": "test-top-sched_swap",
             "nk_hostport": "test-top-host_rings"}
DEFAULT_TOP_TEST = "test-top-full_load"

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|enable|\ben\b|_en\b")
SKIP = re.compile(r"^\s*(//|`|\binput\b|\boutput\b|\blogic\b|\blocalparam\b|\bparameter\b|"
                  r"\btypedef\b|\bimport\b|\bmodule\b|\bend\w*\b|\bfunction\b|\btask\b|"
                  r"\bbegin\b|\bdefault\b\s*:\s*begin|\bfor\b|\bgenvar\b|[)}\]];?\s*$)")
LITERAL = re.compile(r"\d*'[sS]?[bdhoBDHO][0-9a-fA-FxXzZ_]+|'[01xXzZ]|\d+|[A-Z][A-Z0-9_]*")
COMPILE_ERROR = re.compile(r"%Error: Exiting due to")
SIMULATION_EVIDENCE = re.compile(r"\d+ passed, \d+ failed|Assertion failed|%Fatal|Verilog \$stop|"
                                 r"[Ww]atchdog|\bFAIL\b")

# ============================================================================
# Operators
# ============================================================================


def swap_equality(code):
    if " == " in code:
        return code.replace(" == ", " != ", 1)
    if " != " in code:
        return code.replace(" != ", " == ", 1)
    return None


def invert_condition(code):
    start = code.find("if (")
    if start < 0:
        return None
    depth = 0
    for index in range(start + 3, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            condition = code[start + 4:index]
            return code[:start] + "if (!(" + condition + "))" + code[index + 1:]
    return None


def plus_to_minus(code):
    match = re.search(r"([+-]) (1'b1|1)\b", code)
    if not match:
        return None
    sign = "-" if match.group(1) == "+" else "+"
    return code[:match.start()] + sign + " " + match.group(2) + code[match.end():]


def and_to_or(code):
    for old, new in ((" && ", " || "), (" & ", " | ")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def or_to_and(code):
    for old, new in ((" || ", " && "), (" | ", " & ")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def drop_term(code):
    terms = list(re.finditer(r"\s*(&&|\|\|)\s*!?[A-Za-z_][\w.]*(\[[^\]]*\])*(?=\s*[);?&|])",
                             code))
    if not terms:
        return None
    last = terms[-1]
    return code[:last.start()] + code[last.end():]


def flip_constant(code):
    match = re.search(r"1'b[01]", code)
    if not match:
        return None
    flipped = "1'b0" if match.group(0) == "1'b1" else "1'b1"
    return code[:match.start()] + flipped + code[match.end():]


def stuck_at(code, value):
    match = re.match(r"^(\s*(assign\s+)?[\w.\[\]:+]+\s*(<=|=)\s*)([^;]+);(.*)$", code)
    # A constant right-hand side is left to flip_constant, because tying it to
    # a constant would often give an equivalent mutant
    if not match or LITERAL.fullmatch(match.group(4).strip()):
        return None
    return match.group(1) + value + ";" + match.group(5)


OPERATORS = [
    ("swap ==/!=", swap_equality),
    ("invert condition", invert_condition),
    ("+1 to -1", plus_to_minus),
    ("&& to ||", and_to_or),
    ("|| to &&", or_to_and),
    ("drop a term", drop_term),
    ("flip constant", flip_constant),
    ("stuck-at 0", lambda code: stuck_at(code, "'0")),
    ("stuck-at 1", lambda code: stuck_at(code, "'1")),
]


def mutations(code):
    return [(name, new) for name, operator in OPERATORS
            for new in [operator(code)] if new is not None and new != code]


# ============================================================================
# Drawing
# ============================================================================


def unit_of(path):
    for pattern, unit in UNITS:
        if re.fullmatch(pattern, path.name):
            return unit
    return None


def candidates(path):
    """Yield (line number, kind) for each line that can carry a fault."""
    in_always = False
    depth = 0
    skip_depth = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0].rstrip()
        if re.match(r"\s*`ifndef\s+SYNTHESIS", code) or skip_depth:
            if re.match(r"\s*`if", code):
                skip_depth += 1
            elif re.match(r"\s*`endif", code):
                skip_depth -= 1
            continue
        if re.match(r"\s*always_(ff|comb|latch)\b", code):
            in_always = True
            depth = 0
        begins = len(re.findall(r"\bbegin\b", code))
        ends = len(re.findall(r"\bend\b", code))
        if in_always:
            depth += begins - ends
        mutable = code.strip() and not SKIP.match(code) and mutations(code)
        if mutable:
            kind = "control" if in_always and CONTROL.search(code) else "other"
            yield number, kind
        if in_always and depth <= 0 and (ends or code.endswith(";")):
            in_always = False


def shuffled(items, count, seed):
    # shuf takes its randomness from a fixed byte stream derived from the seed
    source = ROOT / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    block = seed.encode()
    with open(source, "wb") as stream:
        for _ in range(32768):
            block = hashlib.sha256(block).digest()
            stream.write(block)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def read_table(table):
    rows = []
    if table.exists():
        for text in table.read_text().splitlines():
            if text.startswith("#") or not text.strip() or text.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def write_table(table, rows):
    table.parent.mkdir(parents=True, exist_ok=True)
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    table.write_text("\n".join(lines) + "\n")


def draw(args):
    table = ROOT / args.table
    rows = read_table(table)
    if rows and not args.add:
        sys.exit(f"{args.table} already holds {len(rows)} rows; use --add to draw more")
    taken = {(row["file"], int(row["line"])) for row in rows}

    files = sorted(path for path in (ROOT / "rtl").glob("nk_*.sv")
                   if not path.name.endswith("_pkg.sv") and path.name != "nk_top.sv"
                   and unit_of(path) and (not args.units or unit_of(path) in args.units))
    pools = {"control": [], "other": []}
    for path in files:
        relative = str(path.relative_to(ROOT))
        for number, kind in candidates(path):
            if (relative, number) not in taken:
                pools[kind].append(f"{relative}:{number}")

    count = args.add or args.count
    picked = []
    for kind in ("control", "other"):
        share = count // 2 if kind == "control" else count - count // 2
        picked += [(kind, item) for item in shuffled(sorted(pools[kind]), share,
                                                     f"{args.seed}-{kind}-{len(rows)}")]

    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for kind, item in picked:
        relative, number = item.rsplit(":", 1)
        number = int(number)
        text = (ROOT / relative).read_text().splitlines()[number - 1]
        code = text.split("//")[0].rstrip()
        options = mutations(code)
        name, new = options[number % len(options)]
        unit = unit_of(Path(relative))
        rows.append({
            "id": f"M{next_id:02d}", "file": relative, "line": number,
            "old": code.strip(), "new": new.strip(), "unit": unit,
            "target": UNIT_TESTS.get(unit, TOP_TESTS.get(unit, DEFAULT_TOP_TEST)),
            "kind": kind, "operator": name,
        })
        next_id += 1
    write_table(table, rows)
    print(f"{len(picked)} rows drawn into {args.table}")


# ============================================================================
# Running
# ============================================================================


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    listed = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                            cwd=ROOT, capture_output=True, text=True, check=True).stdout
    for name in listed.splitlines():
        source = ROOT / name
        if source.is_file() and not name.startswith("build/"):
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def run_target(tree, target, timeout):
    log = tree / "mutant.log"
    try:
        result = subprocess.run(["make", "--no-print-directory", target], cwd=tree,
                                stdout=open(log, "w"), stderr=subprocess.STDOUT,
                                timeout=timeout)
        return ("pass" if result.returncode == 0 else "fail"), log.read_text(errors="replace")
    except subprocess.TimeoutExpired:
        return "timeout", log.read_text(errors="replace")


def builds(tree, unit):
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                             "--top-module", unit, "-f", "rtl/nk_rtl.f"], cwd=tree,
                            capture_output=True, text=True)
    return result.returncode == 0, result.stderr.strip().splitlines()[:1]


def run_mutant(row, work, timeout):
    tree = work / row["id"]
    copy_tree(tree)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    note = ""
    if number > len(lines) or lines[number - 1].split("//")[0].strip() != row["old"]:
        # A line that moved is the same line; only a changed or doubled text is gone
        matches = [index + 1 for index, text in enumerate(lines)
                   if text.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            return "gone", "line changed since the draw"
        number = matches[0]
        note = f"now at line {number}"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    built, message = builds(tree, row["unit"])
    if not built:
        return "no build", " ".join(message)
    outcome, log = run_target(tree, row["target"], timeout)
    if outcome == "timeout":
        return "timeout", f"no result in {timeout} s"
    if outcome == "pass":
        return "survived", note
    if COMPILE_ERROR.search(log) or not SIMULATION_EVIDENCE.search(log):
        first = re.search(r"^%(Error|Warning)[^\n]*", log, re.MULTILINE)
        return "no build", first.group(0).replace("\t", " ") if first else "test did not build"
    shutil.rmtree(tree / "build", ignore_errors=True)
    return "killed", note


def run(args):
    table = ROOT / args.table
    rows = read_table(table)
    if not rows:
        sys.exit(f"no mutants in {args.table}; draw them first")
    waivers = {}
    waiver_file = table.with_name("waivers.tsv")
    if waiver_file.exists():
        for text in waiver_file.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                mutant, reason = text.split("\t", 1)
                waivers[mutant] = reason
    work = ROOT / args.work
    work.mkdir(parents=True, exist_ok=True)

    # A unit joins once its own tests pass on the unmodified tree. Inside make ci
    # the test results of the same run are used instead of a second run.
    status = {}
    if os.environ.get("NK_TEST_STATUS") and Path(os.environ["NK_TEST_STATUS"]).exists():
        for text in Path(os.environ["NK_TEST_STATUS"]).read_text().splitlines():
            target, result = text.split("\t")
            status[target] = "pass" if result == "PASS" else "fail"
    # A unit with its own testbench is gated by it. A unit tested only at the
    # top level is gated, row by row, by the top-level test that must catch it.
    def gate(row):
        return UNIT_TESTS.get(row["unit"], row["target"])

    enabled = {}
    for target in sorted({gate(row) for row in rows
                          if (not args.only or row["id"] in args.only)
                          and (args.top or args.only or row["unit"] in UNIT_TESTS)}):
        if target in status:
            outcome = status[target]
        else:
            base = work / f"base-{target}"
            copy_tree(base)
            outcome, _ = run_target(base, target, args.timeout)
        enabled[target] = "yes" if outcome == "pass" else f"{target} does not pass"
        print(f"baseline {target}: {outcome}")

    # Rows of units tested only at the top level need a top-level build each,
    # so they run only when asked for
    for row in rows:
        if row["unit"] not in UNIT_TESTS and not args.top and not args.only:
            enabled[gate(row)] = "top-level row, run by make mutants-top"
    active = [row for row in rows if (not args.only or row["id"] in args.only)
              and enabled[gate(row)] == "yes"]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip([row["id"] for row in active],
                           pool.map(lambda row: run_mutant(row, work, args.timeout), active)))

    report = [["id", "unit", "target", "result", "note"]]
    killed = survived = waived = 0
    kept = []
    removed = []
    for row in rows:
        if row["id"] in results:
            outcome, note = results[row["id"]]
        else:
            outcome, note = "not run", enabled.get(gate(row), "top-level row, run by make mutants-top")
        if outcome in ("gone", "no build"):
            removed.append(dict(row, reason=f"{outcome}: {note}"))
            report.append([row["id"], row["unit"], row["target"], outcome, note])
            continue
        kept.append(row)
        if outcome in ("survived", "timeout") and row["id"] in waivers:
            outcome, note = "waived", waivers[row["id"]]
            waived += 1
        elif outcome == "killed":
            killed += 1
        elif outcome in ("survived", "timeout"):
            survived += 1
        report.append([row["id"], row["unit"], row["target"], outcome, note])

    if removed:
        write_table(table, kept)
        removed_file = table.with_name("removed.tsv")
        previous = removed_file.read_text() if removed_file.exists() else \
            "\t".join(COLUMNS + ["reason"]) + "\n"
        removed_file.write_text(previous + "".join(
            "\t".join(str(row[column]) for column in COLUMNS + ["reason"]) + "\n"
            for row in removed))
        print(f"{len(removed)} rows left {args.table}, see removed.tsv")

    widths = [max(len(str(line[column])) for line in report) for column in range(5)]
    for line in report:
        print("  ".join(str(value).ljust(width) for value, width in zip(line, widths)))
    ran = killed + survived + waived
    print(f"mutants: {killed} killed, {survived} survived, {waived} waived, "
          f"{len(rows) - len(removed) - ran} not run")
    if ran == 0:
        print("no mutant could run")
        return 1
    return 1 if survived else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--add", type=int, default=0)
    draw_parser.add_argument("--seed", default="nickeline")
    draw_parser.add_argument("--units", nargs="*", help="draw only from these units")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    run_parser.add_argument("--work", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--only", nargs="*", help="run these ids alone")
    run_parser.add_argument("--top", action="store_true",
                            help="also run the rows of units tested only at the top level")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
