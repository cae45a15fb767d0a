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
import signal
import subprocess
import sys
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

# Simulation output that decides a verdict. A line of a check or of the
# watchdog starts with FAIL, after an optional time stamp; the queue bench
# prints a bare "timeout". Build logs are never read for these.
CHECK_LINE = re.compile(r"^(\[[^\]]*\]\s*)?FAIL\b.*|^timeout$")
ASSERTION_LINE = re.compile(r"%(Error|Fatal):.*(Assertion failed|\.svh?:\d+:)")
WATCHDOG_TEXT = re.compile(r"time limit|timed out|\btimeout\b|did not finish|watchdog|not done",
                           re.IGNORECASE)
SIMULATOR_ERROR = re.compile(r"did not converge|Segmentation|core dumped", re.IGNORECASE)
BUILD_LOG = re.compile(r"(^|\.)build\.log$")
VERILATOR_ERROR = re.compile(r"^%Error(-[A-Z0-9_]+)?: (?!.*Exiting due to).*", re.MULTILINE)
POLL_SECONDS = 2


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
                if CHECK_LINE.match(line):
                    kind = "watchdog" if WATCHDOG_TEXT.search(line) else "check"
                    return kind, f"{path.relative_to(self.tree)}: {line}"
                if path != self.make_log and ASSERTION_LINE.search(line) \
                        and not SIMULATOR_ERROR.search(line):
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
    assertion, watchdog, timeout, no build or no verdict.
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
                return "timeout", f"no result in {timeout} s", stop(process)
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
    return "no verdict", "the test failed without a check, assertion or watchdog", cpu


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
    # The logs stay for a look at the rows that were not killed
    for objects in list((tree / "build").rglob("obj")):
        shutil.rmtree(objects, ignore_errors=True)
    if outcome == "pass":
        return "survived", note, seconds, cpu
    if outcome in ("check", "assertion", "watchdog"):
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
    environment = dict(os.environ)
    # Make runs for the copies start afresh, outside any make that started this script
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKE"):
        environment.pop(name, None)
    if shutil.which("ccache"):
        environment.setdefault("OBJCACHE", "ccache")
        environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        environment["CCACHE_BASEDIR"] = str(ROOT)
        environment["CCACHE_NOHASHDIR"] = "1"
        environment["CCACHE_SLOPPINESS"] = \
            "pch_defines,time_macros,include_file_mtime,include_file_ctime"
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
    started = time.monotonic()
    cache_before = cache_counts(environment)

    selected = [row for row in rows if not args.only or row["id"] in args.only]

    # Rows whose text is gone need no test, so they are settled first
    results = {}
    for row in selected:
        number, note = locate(row, ROOT)
        if number is None:
            results[row["id"]] = ("gone", note, 0, 0)
            print(f"{row['id']}: gone {note}", flush=True)
    selected_live = [row for row in selected if row["id"] not in results]

    # A row can be judged only against a test that passes on the unmodified
    # tree. Inside make ci the results of the same run are used; otherwise the
    # tests run first on a copy of their own, which also fills the compiler cache.
    status = {}
    seconds = {}

    def read_status(path):
        for text in path.read_text().splitlines():
            fields = text.split("\t")
            status[fields[0]] = "pass" if fields[1] == "PASS" else "fail"
            seconds[fields[0]] = int(fields[2]) if len(fields) > 2 else 0

    if os.environ.get("NK_TEST_STATUS") and Path(os.environ["NK_TEST_STATUS"]).exists():
        read_status(Path(os.environ["NK_TEST_STATUS"]))
    needed = sorted({row["target"] for row in selected_live
                     if row["target"] not in known and row["target"] not in status})
    baseline_cpu = 0
    if needed:
        base = work / "base"
        copy_tree(base)
        before = os.times()
        subprocess.run(["scripts/run_targets.sh", "build/results/base"] + needed, cwd=base,
                       env=dict(environment, NK_LAST="", NK_JOBS=str(args.jobs)),
                       stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        after = os.times()
        baseline_cpu = (after.children_user + after.children_system
                        - before.children_user - before.children_system)
        read_status(base / "build" / "results" / "base" / "status.tsv")
        for target in needed:
            status.setdefault(target, "fail")
            print(f"baseline {target}: {status[target]}")

    def blocker(row):
        if row["target"] in known:
            return "known issue", known[row["target"]]
        if status.get(row["target"]) != "pass":
            return "not judged", f"{row['target']} fails on the unmodified tree"
        return None

    active = [row for row in selected_live if blocker(row) is None]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(run_mutant, row, work,
                                          args.timeout + 4 * seconds.get(row["target"], 0),
                                          environment)
                   for row in active}
        names = {future: mutant for mutant, future in futures.items()}
        for future in concurrent.futures.as_completed(names):
            results[names[future]] = future.result()
            outcome, note, seconds, cpu = results[names[future]]
            print(f"{names[future]}: {outcome} ({seconds:.0f} s, CPU {cpu:.0f} s) {note}",
                  flush=True)

    report = [["id", "unit", "target", "result", "note"]]
    counts = dict.fromkeys(["killed", "survived", "waived", "known issue", "not judged",
                            "no build", "gone", "timeout", "no verdict"], 0)
    kept = []
    removed = []
    for row in rows:
        if row["id"] in results:
            outcome, note, _, _ = results[row["id"]]
        elif row in selected:
            outcome, note = blocker(row)
        else:
            kept.append(row)
            continue
        if outcome in ("gone", "no build"):
            removed.append(dict(row, reason=f"{outcome}: {note}"))
        else:
            kept.append(row)
        if outcome == "survived" and row["id"] in waivers:
            outcome, note = "waived", waivers[row["id"]]
        counts[outcome] += 1
        report.append([row["id"], row["unit"], row["target"], outcome, note])
        if outcome == "survived":
            report.append(["", "", "", "", f"{row['file']}:{row['line']} "
                           f"'{row['old']}' -> '{row['new']}'"])

    if removed:
        write_table(table, kept)
        removed_file = table.with_name("removed.tsv")
        previous = removed_file.read_text() if removed_file.exists() else \
            "\t".join(COLUMNS + ["reason"]) + "\n"
        removed_file.write_text(previous + "".join(
            "\t".join(str(row[column]) for column in COLUMNS + ["reason"]) + "\n"
            for row in removed))
        print(f"{len(removed)} rows left {args.table}, see removed.tsv")

    widths = [max(len(str(line[column])) for line in report) for column in range(4)]
    print()
    for line in report:
        print("  ".join(str(value).ljust(width) for value, width in zip(line, widths))
              + "  " + line[4])

    # The processes of a row stopped at its first failure are never reaped
    # here, so each row counts its own
    cpu = baseline_cpu + sum(result[3] for result in results.values())
    print(f"mutants: wall {(time.monotonic() - started) / 60:.1f} min, "
          f"CPU {cpu / 60:.1f} min, {args.jobs} rows at a time")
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
    return 1 if counts["survived"] or counts["timeout"] or counts["no verdict"] else 0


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
    run_parser.add_argument("--known", default="dv/known_issues.tsv")
    run_parser.add_argument("--work", default="build/mutants")
    run_parser.add_argument("--jobs", type=int,
                            default=int(os.environ.get("NK_JOBS", os.cpu_count() or 2)))
    run_parser.add_argument("--timeout", type=int, default=900,
                            help="seconds for the build, to which four times the test's own "
                                 "run time is added")
    run_parser.add_argument("--only", nargs="*", help="run these ids alone")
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
