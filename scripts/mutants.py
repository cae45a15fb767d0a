#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL mutants
# ============================================================================

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import time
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
              "nk_lookup": "test-nk_lookup", "nk_sync": "test-nk_sync", "nk_csr": "test-nk_csr",
              "nk_egress": "test-nk_queue"}
TOP_TESTS = {"nk_ingress": "test-top-drops", "nk_time": "test-top-slew_dispatch",
             "nk_sched": "test-top-sched_swap", "nk_hostport": "test-top-host_rings"}
DEFAULT_TOP_TEST = "test-top-full_load"
MIN_FEATURES = ["EN_LEARNING", "EN_HOSTPORT", "EN_RC_POLICING", "EN_RESIDENCE", "EN_STATISTICS"]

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


def lint_error(relative, number, new_code):
    """First lint error of the tree with one line replaced, or None.

    A fault that does not build leaves the table, so it is found at the draw,
    with the lint of both shipped builds, whose -Wall warnings also stop the
    unit builds.
    """
    with tempfile.TemporaryDirectory() as folder:
        copy = Path(folder) / Path(relative).name
        lines = (ROOT / relative).read_text().splitlines(keepends=True)
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + new_code + "\n"
        copy.write_text("".join(lines))
        sources = [str(copy) if line.strip() == relative else line.strip()
                   for line in (ROOT / "rtl" / "nk_rtl.f").read_text().splitlines()
                   if line.strip() and not line.startswith("//")]
        for params in ([], [f"-G{name}=0" for name in MIN_FEATURES]):
            result = subprocess.run(["verilator", "--lint-only", "-Wall", "--top-module", "nk_top",
                                     "lint/verilator_waivers.vlt"] + params + sources,
                                    cwd=ROOT, capture_output=True, text=True)
            if result.returncode != 0:
                found = VERILATOR_ERROR.search(result.stdout + result.stderr) or \
                    re.search(r"^%Warning.*", result.stdout + result.stderr, re.MULTILINE)
                text = found.group(0) if found else "lint failed"
                return text.replace(str(copy), relative).replace("\t", " ")[:160]
    return None


def unique_line(path, number):
    lines = [text.split("//")[0].strip() for text in path.read_text().splitlines()]
    return lines.count(lines[number - 1]) == 1


def move_to_removed(table, rows, reason_of):
    removed_file = table.with_name("removed.tsv")
    previous = removed_file.read_text() if removed_file.exists() else \
        "\t".join(COLUMNS + ["reason"]) + "\n"
    removed_file.write_text(previous + "".join(
        "\t".join(str(row[column]) for column in COLUMNS) + "\t" + reason_of(row) + "\n"
        for row in rows))


def draw(args):
    """Add rows until the table holds the wanted number of live rows.

    Rows whose text is gone leave the table first. The draw is repeatable: its
    random source is the seed and the number of rows drawn before.
    """
    table = ROOT / args.table
    rows = read_table(table)
    removed_file = table.with_name("removed.tsv")
    removed_ids = [text.split("\t")[0] for text in removed_file.read_text().splitlines()[1:]] \
        if removed_file.exists() else []

    gone = []
    for row in rows:
        number, note = locate(row, ROOT)
        if number is None:
            gone.append(dict(row, reason=f"gone: {note}"))
    if gone:
        rows = [row for row in rows if row["id"] not in {row["id"] for row in gone}]
        move_to_removed(table, gone, lambda row: row["reason"])
        for row in gone:
            print(f"{row['id']}: {row['reason']}, moved to removed.tsv")

    live = {"control": sum(row["kind"] == "control" for row in rows)}
    live["other"] = len(rows) - live["control"]
    wanted = max(args.live - len(rows), 0)
    # Half of the live rows in control logic
    need = {"control": min(max(args.live // 2 - live["control"], 0), wanted)}
    need["other"] = wanted - need["control"]

    files = sorted(path for path in (ROOT / "rtl").glob("nk_*.sv")
                   if not path.name.endswith("_pkg.sv") and path.name != "nk_top.sv"
                   and unit_of(path) and (not args.units or unit_of(path) in args.units))
    all_ids = [row["id"] for row in rows] + removed_ids
    next_id = max([int(mutant[1:]) for mutant in all_ids if mutant[1:].isdigit()], default=0) + 1
    drawn = len(all_ids)
    added = []
    refused = []
    for kind in ("control", "other"):
        taken = {(row["file"], int(row["line"])) for row in rows + added + refused}
        pool = []
        for path in files:
            relative = str(path.relative_to(ROOT))
            for number, line_kind in candidates(path):
                if line_kind == kind and (relative, number) not in taken \
                        and unique_line(path, number):
                    pool.append(f"{relative}:{number}")
        order = shuffled(sorted(pool), len(pool), f"{args.seed}-{kind}-{drawn}")
        for item in order:
            if need[kind] == 0:
                break
            relative, number = item.rsplit(":", 1)
            number = int(number)
            text = (ROOT / relative).read_text().splitlines()[number - 1]
            code = text.split("//")[0].rstrip()
            options = mutations(code)
            name, new = options[number % len(options)]
            unit = unit_of(Path(relative))
            row = {
                "id": f"M{next_id:02d}", "file": relative, "line": number,
                "old": code.strip(), "new": new.strip(), "unit": unit,
                "target": UNIT_TESTS.get(unit, TOP_TESTS.get(unit, DEFAULT_TOP_TEST)),
                "kind": kind, "operator": name,
            }
            next_id += 1
            error = lint_error(relative, number, new.strip())
            if error:
                refused.append(dict(row, reason=f"no build: {error}"))
                print(f"{row['id']}: does not build, moved to removed.tsv ({error})")
                continue
            added.append(row)
            need[kind] -= 1
            print(f"{row['id']}: {relative}:{number} {kind} '{row['old']}' -> '{row['new']}'")
        if need[kind]:
            sys.exit(f"only {len(added)} rows could be drawn")
    if refused:
        move_to_removed(table, refused, lambda row: row["reason"])
    write_table(table, rows + added)
    print(f"{len(added)} rows drawn into {args.table}, {len(rows) + len(added)} live")


# ============================================================================
# Running
# ============================================================================

# A row is killed when its test fails after its simulation has run, and a
# line of a failed check, an assertion or the cycle watchdog names the cause.
# Such a line makes the test's own count fail, so the row is stopped there. A
# simulation ended by a signal and a wall-clock time-out decide nothing. Build
# logs are never read for these.
CHECK_LINE = re.compile(r"^(\[[^\]]*\]\s*)?FAIL\b.*|^timeout$")
ASSERTION_LINE = re.compile(r"%(Error|Fatal):.*(Assertion failed|\.svh?:\d+:)")
WATCHDOG_TEXT = re.compile(r"time limit|timed out|\btimeout\b|did not finish|watchdog|not done",
                           re.IGNORECASE)
SIMULATOR_ERROR = re.compile(r"Segmentation|core dumped|\] Error (135|136|137|139)\b|"
                             r"std::bad_alloc|Killed$", re.IGNORECASE)
BUILD_LOG = re.compile(r"(^|\.)build\.log$")
VERILATOR_ERROR = re.compile(r"^%Error(-[A-Z0-9_]+)?: (?!.*Exiting due to).*", re.MULTILINE)
POLL_SECONDS = 2

# Wall-clock limit of one row in seconds, from the copy to the verdict, with
# room for a whole build of the chip testbench on a loaded machine. A row that
# reaches it has no verdict and fails the mutant target.
TIME_LIMIT = 3600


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


def read_known(path):
    known = {}
    if path.exists():
        for text in path.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                target, _, reason = text.partition("\t")
                known[target] = reason
    return known


class Watcher:
    """Reads the simulation logs of one copy as they grow, for the first failure."""

    def __init__(self, tree, make_log):
        self.tree = tree
        self.make_log = make_log
        self.offsets = {}
        self.simulated = False

    def logs(self):
        found = [path for path in (self.tree / "build").rglob("*.log")
                 if not BUILD_LOG.search(path.name)] if (self.tree / "build").exists() else []
        return found + [self.make_log]

    def scan(self):
        for path in self.logs():
            try:
                with open(path, errors="replace") as stream:
                    stream.seek(self.offsets.get(path, 0))
                    text = stream.read()
            except OSError:
                continue
            # Only whole lines are read, the rest waits for the next poll
            whole = text[:text.rfind("\n") + 1]
            self.offsets[path] = self.offsets.get(path, 0) + len(whole.encode(errors="replace"))
            if path != self.make_log and whole:
                self.simulated = True
            for line in whole.splitlines():
                line = line.strip()
                if SIMULATOR_ERROR.search(line):
                    return "no verdict", f"{path.relative_to(self.tree)}: {line}"
                if CHECK_LINE.match(line):
                    kind = "watchdog" if WATCHDOG_TEXT.search(line) else "check"
                    return kind, f"{path.relative_to(self.tree)}: {line}"
                if path != self.make_log and ASSERTION_LINE.search(line):
                    return "assertion", f"{path.relative_to(self.tree)}: {line}"
        return None


TICKS = os.sysconf("SC_CLK_TCK")


def session_cpu(session):
    """CPU seconds of the live processes of a session and of the children they reaped."""
    total = 0
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        # Fields from the state on: session, then user, system and reaped children's times
        if int(fields[3]) == session:
            total += sum(int(value) for value in fields[11:15])
    return total / TICKS


def stop(process):
    """End the row's processes and return the CPU seconds they had used."""
    cpu = session_cpu(process.pid)
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    process.wait()
    return cpu


def wait_polled(process):
    """Reap the row's make if it has ended, and return its CPU seconds, else None."""
    pid, status, usage = os.wait4(process.pid, os.WNOHANG)
    if pid == 0:
        return None
    process.returncode = os.waitstatus_to_exitcode(status)
    return usage.ru_utime + usage.ru_stime


def run_target(tree, target, timeout, environment):
    """Run one make target in a copy until its first failure.

    Returns (outcome, detail, CPU seconds), where outcome is pass, check,
    assertion, watchdog, test, timeout, no build or no verdict.
    """
    make_log = tree / "mutant.log"
    watcher = Watcher(tree, make_log)
    with open(make_log, "w") as log:
        process = subprocess.Popen(["make", "--no-print-directory", target], cwd=tree,
                                   stdout=log, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        deadline = time.monotonic() + timeout
        cpu = wait_polled(process)
        while cpu is None:
            time.sleep(POLL_SECONDS)
            found = watcher.scan()
            if found:
                return found + (stop(process),)
            if time.monotonic() > deadline:
                return "timeout", f"no result within the fixed limit of {timeout} s", \
                    stop(process)
            cpu = wait_polled(process)
    found = watcher.scan()
    if found:
        return found + (cpu,)
    if process.returncode == 0:
        return "pass", "", cpu
    output = make_log.read_text(errors="replace")
    error = VERILATOR_ERROR.search(output)
    if not watcher.simulated:
        if error:
            return "no build", error.group(0).replace("\t", " ")[:160], cpu
        return "no verdict", "the build failed without a Verilator error", cpu
    # The test failed on its own count, with no line that names the check
    last = [line for line in output.splitlines() if line.strip()][-1:] or [""]
    return "test", f"{make_log.relative_to(tree)}: {last[0].strip()[:120]}", cpu


def locate(row, tree):
    """Line number of the row's text in the tree, or None, with a note."""
    path = tree / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].split("//")[0].strip() == row["old"]:
        return number, ""
    # A line that moved is the same line; only a changed or doubled text is gone
    matches = [index + 1 for index, text in enumerate(lines)
               if text.split("//")[0].strip() == row["old"]]
    if len(matches) != 1:
        return None, "line changed since the draw"
    return matches[0], f"now at line {matches[0]}"


def apply_row(row, tree):
    number, note = locate(row, tree)
    if number is None:
        return None, note
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return number, note


def run_mutant(row, work, timeout, environment):
    tree = work / row["id"]
    started = time.monotonic()
    copy_tree(tree)
    number, note = apply_row(row, tree)
    if number is None:
        shutil.rmtree(tree, ignore_errors=True)
        return "gone", note, 0, 0
    outcome, detail, cpu = run_target(tree, row["target"], timeout, environment)
    seconds = time.monotonic() - started
    built = [line[len("mutant build: "):].strip()
             for path in sorted((tree / "build").rglob("*build.log"))
             for line in path.read_text(errors="replace").splitlines()
             if line.startswith("mutant build: ")] if (tree / "build").exists() else []
    if built:
        print(f"{row['id']}: build {'; '.join(built)}", flush=True)
    # The logs stay for a look at the rows that were not killed
    for objects in list((tree / "build").rglob("obj")):
        shutil.rmtree(objects, ignore_errors=True)
    if outcome == "pass":
        return "survived", note, seconds, cpu
    if outcome in ("check", "assertion", "watchdog", "test"):
        # A killed row leaves nothing worth keeping
        shutil.rmtree(tree / "build", ignore_errors=True)
        return "killed", f"by {outcome}: {detail[:150]}", seconds, cpu
    return outcome, " ".join(part for part in (note, detail) if part), seconds, cpu


def cache_counts(environment):
    if not environment.get("OBJCACHE"):
        return None
    result = subprocess.run(["ccache", "--print-stats"], env=environment, capture_output=True,
                            text=True)
    counts = dict(line.split("\t", 1) for line in result.stdout.splitlines() if "\t" in line)
    hits = sum(int(counts.get(key, 0)) for key in ("direct_cache_hit", "preprocessed_cache_hit"))
    return hits, int(counts.get("cache_miss", 0))


def mutant_environment(work):
    # Make runs for the copies start afresh, outside any make that started this script
    environment = clean_make_environment()
    # Simulations write their logs line by line, so that the first failure is
    # seen while the test still runs
    for library in ("/usr/libexec/coreutils/libstdbuf.so", "/usr/lib/coreutils/libstdbuf.so"):
        if Path(library).exists():
            environment["LD_PRELOAD"] = library
            environment["_STDBUF_O"] = "L"
            break
    # Builds in a copy start from the objects of the prebuild in this tree
    environment["VERILATOR"] = f"{sys.executable} {Path(__file__).resolve()} verilate"
    environment["NK_MUTANT_BASE"] = str(ROOT)
    if shutil.which("ccache"):
        environment.setdefault("OBJCACHE", "ccache")
        environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        environment["CCACHE_BASEDIR"] = str(ROOT)
        environment["CCACHE_NOHASHDIR"] = "1"
        environment["CCACHE_SLOPPINESS"] = \
            "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return environment


def test_builds():
    """Build folder of each top-level target, as the make files name it."""
    result = subprocess.run(["make", "--no-print-directory", "-s", "mutant-builds"], cwd=ROOT,
                            capture_output=True, text=True, env=clean_make_environment())
    if result.returncode != 0:
        sys.exit(f"make mutant-builds failed: {result.stderr.strip()[:200]}")
    builds = {}
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) == 3:
            builds[fields[0]] = (fields[1], fields[2])
    return builds


def clean_make_environment():
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKE"):
        environment.pop(name, None)
    return environment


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
    known = read_known(ROOT / args.known)
    work = ROOT / args.work
    work.mkdir(parents=True, exist_ok=True)
    environment = mutant_environment(work)
    if args.build_jobs:
        environment["NK_MUTANT_BUILD_JOBS"] = str(args.build_jobs)
    started = time.monotonic()
    cache_before = cache_counts(environment)

    selected = [row for row in rows if not args.only or row["id"] in args.only]
    # A trial of another test for the selected rows, before the table names it
    if args.target:
        selected = [dict(row, target=args.target) for row in selected]
        rows = [next((trial for trial in selected if trial["id"] == row["id"]), row)
                for row in rows]

    # Rows whose text is gone need no test, so they are settled first
    results = {}
    for row in selected:
        number, note = locate(row, ROOT)
        if number is None:
            results[row["id"]] = ("gone", note, 0, 0)
            print(f"{row['id']}: gone {note}", flush=True)
    selected_live = [row for row in selected if row["id"] not in results]

    # Each row runs on the build of its test: a unit bench, or the chip build
    # that TOP_CONFIG_<target> names
    builds = test_builds()
    build_of = {row["id"]: builds.get(row["target"], ("unit", ""))[0] for row in rows}

    # A row can be judged only against a test that passes on the unmodified
    # tree. Inside make ci the results of the same run are used. Alone, the
    # needed tests run first in this tree, one at a time, which also builds
    # the objects that the copies start from.
    status = {}

    def read_status(path):
        for text in path.read_text().splitlines():
            fields = text.split("\t")
            status[fields[0]] = "pass" if fields[1] == "PASS" else "fail"

    # A results file that is given may still be growing, so it is read again
    # when the rows are judged
    given = Path(os.environ["NK_TEST_STATUS"]) if os.environ.get("NK_TEST_STATUS") else None
    if given and given.exists():
        read_status(given)
    needed = [] if given else sorted({row["target"] for row in selected_live
                                      if row["target"] not in known})
    baseline_cpu = 0
    if needed:
        results_folder = ROOT / "build" / "results" / "mutants-base"
        before = os.times()
        subprocess.run(["scripts/run_targets.sh", str(results_folder)] + needed, cwd=ROOT,
                       env=dict(os.environ, NK_LAST="", NK_JOBS="1", NK_PREBUILD="no"),
                       stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        after = os.times()
        baseline_cpu = (after.children_user + after.children_system
                        - before.children_user - before.children_system)
        read_status(results_folder / "status.tsv")
        for target in needed:
            status.setdefault(target, "fail")
            print(f"baseline {target}: {status[target]}")

    def blocker(row):
        if row["target"] in known:
            return "known issue", known[row["target"]]
        if row["target"] not in status:
            return "not judged", f"no result of {row['target']} on the unmodified tree"
        if status[row["target"]] != "pass":
            return "not judged", f"{row['target']} fails on the unmodified tree"
        return None

    active = [row for row in selected_live if row["target"] not in known
              and status.get(row["target"]) != "fail"]

    # Copies build on the objects of the chip build in this tree, so a missing
    # one is built here once rather than whole in every copy
    missing = sorted({builds[row["target"]][1] for row in active if row["target"] in builds
                      and not (ROOT / builds[row["target"]][1]).exists()})
    for binary in missing:
        before = os.times()
        built = subprocess.run(["make", "--no-print-directory", binary], cwd=ROOT,
                               env=clean_make_environment(), stdout=subprocess.DEVNULL,
                               stderr=subprocess.STDOUT)
        after = os.times()
        baseline_cpu += (after.children_user + after.children_system
                         - before.children_user - before.children_system)
        print(f"prebuild {binary}: {'built' if built.returncode == 0 else 'failed'}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(run_mutant, row, work, args.time_limit, environment)
                   for row in active}
        names = {future: mutant for mutant, future in futures.items()}
        for future in concurrent.futures.as_completed(names):
            results[names[future]] = future.result()
            outcome, note, seconds, cpu = results[names[future]]
            print(f"{names[future]}: {outcome} ({seconds:.0f} s, CPU {cpu:.0f} s) {note}",
                  flush=True)

    if given and given.exists():
        read_status(given)

    report = [["id", "unit", "target", "build", "result", "CPU s", "note"]]
    counts = dict.fromkeys(["killed", "survived", "waived", "known issue", "not judged",
                            "no build", "gone", "timeout", "no verdict"], 0)
    kept = []
    removed = []
    for row in rows:
        cpu = 0
        if row["id"] in results:
            outcome, note, _, cpu = results[row["id"]]
            if outcome != "gone" and blocker(row):
                outcome, note = blocker(row)
        elif row in selected:
            outcome, note = blocker(row)
        else:
            kept.append(row)
            continue
        # Only a row whose text is gone leaves the table here. A copy that
        # does not build fails the target, because the draw's lint admits
        # only faults that build.
        if outcome == "gone":
            removed.append(dict(row, reason=f"gone: {note}"))
        else:
            kept.append(row)
        if outcome == "survived" and row["id"] in waivers:
            outcome, note = "waived", waivers[row["id"]]
        counts[outcome] += 1
        report.append([row["id"], row["unit"], row["target"], build_of.get(row["id"], ""),
                       outcome, f"{cpu:.0f}", note])
        if outcome == "survived":
            report.append(["", "", "", "", "", "", f"{row['file']}:{row['line']} "
                           f"'{row['old']}' -> '{row['new']}'"])

    if removed and not args.target:
        write_table(table, kept)
        removed_file = table.with_name("removed.tsv")
        previous = removed_file.read_text() if removed_file.exists() else \
            "\t".join(COLUMNS + ["reason"]) + "\n"
        removed_file.write_text(previous + "".join(
            "\t".join(str(row[column]) for column in COLUMNS + ["reason"]) + "\n"
            for row in removed))
        print(f"{len(removed)} rows left {args.table}, see removed.tsv")

    widths = [max(len(str(line[column])) for line in report) for column in range(6)]
    print()
    for line in report:
        print("  ".join(str(value).ljust(width) for value, width in zip(line, widths))
              + "  " + line[6])

    # The processes of a row stopped at its first failure are never reaped
    # here, so each row counts its own
    cpu = sum(result[3] for result in results.values())
    print(f"mutants: wall {(time.monotonic() - started) / 60:.1f} min, "
          f"CPU {cpu / 60:.1f} min for the rows and {baseline_cpu / 60:.1f} min for the "
          f"unmodified tests, {args.jobs} rows at a time")
    cache_after = cache_counts(environment)
    if cache_before and cache_after:
        hits = cache_after[0] - cache_before[0]
        misses = cache_after[1] - cache_before[1]
        if hits + misses:
            print(f"mutants: compiler cache {hits} hits, {misses} misses "
                  f"({100 * hits / (hits + misses):.0f}%)")
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in counts.items()))

    judged = counts["killed"] + counts["survived"] + counts["waived"]
    if judged == 0:
        print("no mutant could be judged")
        return 1
    # A row that cannot be judged fails the target like a survivor
    unsettled = ("survived", "timeout", "no verdict", "no build", "not judged", "known issue")
    return 1 if any(counts[name] for name in unsettled) else 0


# ============================================================================
# Builds of the copies
# ============================================================================

# Lines of a Verilator header that only group members
LAYOUT_LINE = re.compile(r"^(struct \{|union \{|\};|)$")

# A member of a model class, with its type, name and array bounds
MEMBER_LINE = re.compile(r"^(?!(class|struct|union|friend|typedef|static|using|return)\b)"
                         r"(?P<type>[^();{}]*?\S)\s*\b(?P<name>[A-Za-z_]\w*)"
                         r"(?P<bounds>(\[\d+\])*)(?P<init>\{\})?;$")

# Changed C++ above this size is compiled unoptimized
UNOPTIMIZED_BYTES = 4_000_000


def class_body(lines, name):
    """Index range of the body of class name in a generated header, or None."""
    start = next((index for index, line in enumerate(lines)
                  if re.match(rf"^class\b.*\b{re.escape(name)} final\b.*\{{$", line)), None)
    if start is None:
        return None
    end = next((index for index in range(start + 1, len(lines)) if lines[index] == "};"), None)
    return None if end is None else range(start + 1, end)


def members(lines, body):
    found = {}
    for index in body:
        match = MEMBER_LINE.match(lines[index].strip())
        if match:
            found[match.group("name")] = lines[index].strip()
    return found


def merge_header(header, base_header, class_name):
    """The prebuild's header with the copy's new members added as static members.

    Returns the merged text, the static members as (type, name, bounds,
    initializer) and the renamed members, or None and the reason. The
    prebuild's objects keep fitting because the class layout stays that of the
    prebuild. A member that the fault removed stays as unused storage, and a
    member that it added (often a renumbered temporary) becomes a static
    member, which is the same storage for the one model in the process. A
    member whose name the prebuild gives another type is renamed, so that
    every file that uses it is compiled again.
    """
    base_lines = base_header.read_text().splitlines()
    lines = header.read_text().splitlines()
    base_set = set(line.strip() for line in base_lines)
    base_body = class_body(base_lines, class_name)
    body = class_body(lines, class_name)
    base_members = members(base_lines, base_body) if base_body else {}
    added = []
    renamed = {}
    for index, line in enumerate(lines):
        text = line.strip()
        if LAYOUT_LINE.match(text) or text in base_set:
            continue
        match = MEMBER_LINE.match(text) if body and index in body else None
        if not match or not base_body:
            return None, f"{header.name} differs from the prebuild beyond class members", {}
        name = match.group("name")
        if "VlClassRef" in match.group("type"):
            return None, f"{header.name}: new class handle {name}", {}
        if name in base_members:
            renamed[name] = f"{name}__Vmutant"
            name = renamed[name]
        added.append((match.group("type"), name, match.group("bounds"),
                      match.group("init") or ""))
    if not added:
        return "\n".join(base_lines) + "\n", [], {}
    marker = next((index for index in base_body
                   if base_lines[index].strip() == "// INTERNAL VARIABLES"), None)
    if marker is None:
        return None, f"{base_header.name} has no internal variables section", {}
    statics = [f"    static {kind} {name}{bounds}{init};" for kind, name, bounds, init in added]
    merged = base_lines[:marker] + ["    // MEMBERS ADDED BY THE FAULT"] + statics + [""] + \
        base_lines[marker:]
    return "\n".join(merged) + "\n", added, renamed


def write_statics(objects, prefix, class_name, added):
    """Define the static members of a merged header in a file of their own."""
    name = f"{class_name}__Mutant__Slow"
    definitions = [f'#include "{prefix}__pch.h"', ""]
    definitions += [f"{kind} {class_name}::{member}{bounds}{init};"
                    for kind, member, bounds, init in added]
    (objects / f"{name}.cpp").write_text("\n".join(definitions) + "\n")
    with open(objects / f"{prefix}_classes.mk", "a") as stream:
        stream.write(f"VM_CLASSES_SLOW += {name}\n")
    return f"{name}.o"


def rename_members(objects, renamed):
    """Rename members in every generated C++ file of the copy that uses them."""
    listing = objects / "renamed_members.txt"
    listing.write_text("\n".join(renamed) + "\n")
    # grep finds the few files among tens of megabytes far faster than Python
    found = subprocess.run(["grep", "-lwF", "-f", str(listing)] +
                           sorted(str(path) for path in objects.glob("*.cpp")),
                           capture_output=True, text=True)
    if found.returncode > 1:
        return False
    pattern = re.compile(r"\b(" + "|".join(re.escape(name) for name in renamed) + r")\b")
    for path in found.stdout.split():
        text = Path(path).read_text()
        Path(path).write_text(pattern.sub(lambda match: renamed[match.group(1)], text))
    return True


def reuse_objects(objects, base, tree, root, prefix):
    """Take the prebuild's objects for every generated file the fault left alone.

    Returns the objects that must be compiled, or None when nothing can be
    taken, with a note. Each header of the copy is replaced by the prebuild's,
    with any member the fault added made static (merge_header), so that every
    file compiles against the prebuild's class layout. A header that changed
    in any other way rebuilds the whole model.
    """
    if not (base / f"{prefix}.mk").exists():
        return None, "no prebuild objects"
    for name in (f"{prefix}.mk", f"{prefix}_classes.mk"):
        text = (objects / name).read_text().replace(str(tree), str(root))
        if not (base / name).exists() or text != (base / name).read_text():
            return None, f"{name} differs from the prebuild"
    # A small model is compiled as one file, which leaves nothing to take
    if "VM_PARALLEL_BUILDS = 1" not in (objects / f"{prefix}_classes.mk").read_text():
        return None, "model compiled as one file"
    merged = {}
    statics = []
    for header in sorted(objects.glob("*.h")):
        base_header = base / header.name
        if not base_header.exists():
            return None, f"{header.name} is new"
        if header.read_bytes() == base_header.read_bytes():
            continue
        text, added, renamed = merge_header(header, base_header, header.stem)
        if text is None:
            return None, added
        merged[header] = (base_header, text if added else None)
        if added:
            statics.append((header.stem, added))
        if renamed and not rename_members(objects, renamed):
            return None, "renamed members could not be searched"
    for header, (base_header, text) in merged.items():
        if text is None:
            shutil.copyfile(base_header, header)
        else:
            header.write_text(text)
    extra = [write_statics(objects, prefix, class_name, added) for class_name, added in statics]

    # Objects are copied after the headers, so that make finds them newer. A
    # grouped file only includes others, which must all be unchanged.
    blocks = re.findall(r"^VM_(?:CLASSES|SUPPORT)_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)",
                        (objects / f"{prefix}_classes.mk").read_text(), re.MULTILINE)
    listed = [name for block in blocks for name in block.split() if name != "\\"]

    def unchanged(name):
        source = objects / name
        if not (base / name).exists() or source.read_bytes() != (base / name).read_bytes():
            return False
        return all(unchanged(part) for part in
                   re.findall(r'^#include "(\S+\.cpp)"', source.read_text(), re.MULTILINE))

    changed = []
    for name in listed:
        target = objects / f"{name}.o"
        if (base / target.name).exists() and unchanged(f"{name}.cpp"):
            shutil.copyfile(base / target.name, target)
            if (base / f"{name}.d").exists():
                shutil.copyfile(base / f"{name}.d", objects / f"{name}.d")
        else:
            changed.append(target.name)
    # Run-time library and user objects, whose sources lie outside the folder
    for base_object in base.glob("*.o"):
        if not (objects / base_object.name).exists() \
                and not (objects / base_object.with_suffix(".cpp").name).exists():
            shutil.copyfile(base_object, objects / base_object.name)
    count = sum(len(added) for _, added in statics)
    note = f"{len(changed)} files compiled"
    if count:
        note += f", {count} added members made static"
    return changed + extra, note


def verilate(arguments):
    """Stand-in for verilator in a copy: build on the prebuild's objects."""
    if "--binary" not in arguments and "--build" not in arguments:
        return subprocess.run(["verilator"] + arguments).returncode
    root = Path(os.environ["NK_MUTANT_BASE"])
    tree = Path.cwd()

    def value(*names, default=None):
        found = [arguments[index + 1] for index, argument in enumerate(arguments[:-1])
                 if argument in names]
        return found[-1] if found else default

    objects = tree / value("--Mdir", "-Mdir", default="obj_dir")
    prefix = value("--prefix", default="V" + (value("--top-module", "--top") or "top"))
    jobs = os.environ.get("NK_MUTANT_BUILD_JOBS") or value("-j", "--build-jobs", default="1")
    make_flags = [flag for index, argument in enumerate(arguments[:-1])
                  if argument == "-MAKEFLAGS" for flag in shlex.split(arguments[index + 1])]

    # Verilate alone on one thread, which gives the same files as the prebuild
    command = []
    for argument in arguments:
        command += ["--main", "--exe", "--timing"] if argument == "--binary" else \
            [] if argument == "--build" else [argument]
    result = subprocess.run(["verilator"] + command + ["--verilate-jobs", "1"])
    if result.returncode != 0:
        return result.returncode

    make = ["make", "-C", str(objects), "-f", f"{prefix}.mk", "-j", jobs] + make_flags
    base = root / objects.relative_to(tree)
    changed, note = reuse_objects(objects, base, tree, root, prefix)
    # Large C++ files of the chip model take minutes each at -O1 and a quarter
    # of that unoptimized, while the run to the first failure is short. A whole
    # model keeps its flags, because unoptimized it runs several times slower.
    sources = [objects / name.replace(".o", ".cpp")
               for name in (changed or [path.with_suffix(".o").name
                                        for path in objects.glob("*.cpp")])]
    size = sum(path.stat().st_size for path in sources if path.exists())
    unoptimized = ["OPT_FAST=-O0", "OPT_SLOW=-O0"] \
        if changed is not None and size > UNOPTIMIZED_BYTES else []
    print(f"mutant build: {note}, {size / 1e6:.1f} MB of C++"
          f"{' unoptimized' if unoptimized else ''}", flush=True)
    if changed is None:
        return subprocess.run(make + unoptimized).returncode
    if changed:
        result = subprocess.run(make + unoptimized + changed)
        if result.returncode != 0:
            return result.returncode
    # The precompiled headers were made for the changed files only, so the
    # prebuild's objects must not be judged against them
    headers = [option for name in ("fast", "slow")
               for option in ("-o", f"{prefix}__pch.h.{name}.gch")]
    return subprocess.run(make + headers).returncode


# ============================================================================
# Copies for equivalence proofs
# ============================================================================


def apply_copy(args):
    """Write a row's file with the fault applied and its module renamed."""
    table = ROOT / args.table
    rows = read_table(table)
    removed = table.with_name("removed.tsv")
    if removed.exists():
        rows += [dict(zip(COLUMNS, text.split("\t")))
                 for text in removed.read_text().splitlines()[1:] if text.strip()]
    row = next((row for row in rows if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"{args.id} is in neither {args.table} nor removed.tsv")
    source = ROOT / row["file"]
    number, note = locate(row, ROOT)
    if number is None:
        sys.exit(f"{args.id}: {note}")
    lines = source.read_text().splitlines(keepends=True)
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    text = re.sub(rf"\bmodule\s+{source.stem}\b", f"module {source.stem}_mutant", "".join(lines),
                  count=1)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / f"{source.stem}_mutant.sv").write_text(text)
    print(f"{args.id}: {row['file']}:{number} as {source.stem}_mutant")
    return 0


def main():
    if sys.argv[1:2] == ["verilate"]:
        return verilate(sys.argv[2:])
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    draw_parser.add_argument("--live", type=int, default=30,
                             help="live rows that the table must hold after the draw")
    draw_parser.add_argument("--seed", default="nickeline")
    draw_parser.add_argument("--units", nargs="*", help="draw only from these units")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    run_parser.add_argument("--known", default="dv/known_issues.tsv")
    run_parser.add_argument("--work", default="build/mutants")
    run_parser.add_argument("--jobs", type=int,
                            default=int(os.environ.get("NK_JOBS", os.cpu_count() or 2)))
    run_parser.add_argument("--build-jobs", type=int,
                            help="compile jobs of each copy, in place of the build's own")
    run_parser.add_argument("--time-limit", type=int, default=TIME_LIMIT,
                            help="wall-clock seconds for one row, build included")
    run_parser.add_argument("--only", nargs="*", help="run these ids alone")
    run_parser.add_argument("--target", help="run the selected rows against this test instead")
    apply_parser = commands.add_parser("apply")
    apply_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    apply_parser.add_argument("--out", required=True)
    apply_parser.add_argument("id")
    args = parser.parse_args()
    if args.command == "apply":
        return apply_copy(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
