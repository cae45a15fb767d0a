#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw, apply and run one-line RTL faults
# ============================================================================

import argparse
import hashlib
import json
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
HEADER = ("# Deliberate test bugs. Each row is a one-line fault in the RTL that the named\n"
          "# test must catch. A row is applied to a copy of the tree, never to the product.\n")

# Wall-clock limit of one row in seconds, build included
TIME_LIMIT = 3600

# ============================================================================
# Operators
# ============================================================================


def first_of(*pairs):
    def operator(code):
        old, new = next(((old, new) for old, new in pairs if old in code), (None, None))
        return code.replace(old, new, 1) if old else None
    return operator


def replace_first(pattern, replacement):
    def operator(code):
        new, count = re.subn(pattern, replacement, code, count=1)
        return new if count else None
    return operator


def invert_condition(code):
    start = code.find("if (")
    depth = 0
    for index in range(start + 3, len(code)) if start >= 0 else ():
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return code[:start] + "if (!(" + code[start + 4:index] + "))" + code[index + 1:]
    return None


def drop_term(code):
    terms = list(re.finditer(r"\s*(&&|\|\|)\s*!?[A-Za-z_][\w.]*(\[[^\]]*\])*(?=\s*[);?&|])", code))
    return code[:terms[-1].start()] + code[terms[-1].end():] if terms else None


LITERAL = re.compile(r"\d*'[sS]?[bdhoBDHO][0-9a-fA-FxXzZ_]+|'[01xXzZ]|\d+|[A-Z][A-Z0-9_]*")


def stuck_at(value):
    # A constant right-hand side is left to the constant flip, because another
    # constant there often gives an equivalent fault
    def operator(code):
        match = re.match(r"^(\s*(assign\s+)?[\w.\[\]:+]+\s*(<=|=)\s*)([^;]+);(.*)$", code)
        if not match or LITERAL.fullmatch(match.group(4).strip()):
            return None
        return match.group(1) + value + ";" + match.group(5)
    return operator


OPERATORS = [
    ("swap ==/!=",       first_of((" == ", " != "), (" != ", " == "))),
    ("invert condition", invert_condition),
    ("+1 to -1",         replace_first(r"([+-]) (1'b1|1)\b", lambda match: (
        "-" if match.group(1) == "+" else "+") + " " + match.group(2))),
    ("&& to ||",         first_of((" && ", " || "), (" & ", " | "))),
    ("|| to &&",         first_of((" || ", " && "), (" | ", " & "))),
    ("drop a term",      drop_term),
    ("flip constant",    replace_first(r"1'b[01]", lambda match: (
        "1'b0" if match.group(0) == "1'b1" else "1'b1"))),
    ("stuck-at 0",       stuck_at("'0")),
    ("stuck-at 1",       stuck_at("'1")),
]


def mutations(code):
    return [(name, new) for name, operator in OPERATORS
            for new in [operator(code)] if new is not None and new != code]


# ============================================================================
# Tables
# ============================================================================


def read_rows(path):
    return [dict(zip(COLUMNS + ["reason"], text.split("\t")))
            for text in (path.read_text().splitlines() if path.exists() else [])
            if text.strip() and not text.startswith(("#", "id\t"))]


def row_line(row, columns):
    return "\t".join(str(row[name]) for name in columns) + "\n"


def read_pairs(path):
    pairs = {}
    for text in path.read_text().splitlines() if path.exists() else []:
        if text.strip() and not text.startswith("#"):
            key, _, value = text.partition("\t")
            pairs[key] = value
    return pairs


def code_of(text):
    return text.split("//")[0].strip()


def locate(row, tree):
    """Line number of the row's text in the tree, or None, with a note."""
    path = tree / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = [code_of(text) for text in path.read_text().splitlines()]
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number, ""

    # A line that moved is still the row's line, but a changed or doubled one is gone
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    if len(matches) != 1:
        return None, "line changed since the draw"
    return matches[0], f"now at line {matches[0]}"


def mutated(path, number, old, new):
    lines = path.read_text().splitlines(keepends=True)
    lines[number - 1] = lines[number - 1].replace(old, new, 1)
    return "".join(lines)


def clean_environment():
    # Make runs started here stay outside the jobserver of any caller
    return {name: value for name, value in os.environ.items()
            if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKE")}


# ============================================================================
# Drawing
# ============================================================================

# Unit of each RTL file and the test drawn for it
UNITS = [
    (r"nk_(buffer|buf_\w+|secded_\w+)\.sv",   "nk_buffer",   "test-nk_buffer"),
    (r"nk_queue\.sv",                         "nk_queue",    "test-nk_queue"),
    (r"nk_(lookup\w*|be_hash)\.sv",           "nk_lookup",   "test-nk_lookup"),
    (r"nk_(ingress\w*|police|vl_stats)\.sv",  "nk_ingress",  "test-top-drops"),
    (r"nk_egress\w*\.sv",                     "nk_egress",   "test-nk_queue"),
    (r"nk_mac\w*\.sv",                        "nk_mac",      "test-top-full_load"),
    (r"nk_csr\w*\.sv",                        "nk_csr",      "test-nk_csr"),
    (r"nk_time\w*\.sv",                       "nk_time",     "test-top-slew_dispatch"),
    (r"nk_sched\w*\.sv",                      "nk_sched",    "test-top-sched_swap"),
    (r"nk_sync\w*\.sv",                       "nk_sync",     "test-nk_sync"),
    (r"nk_host\w*\.sv",                       "nk_hostport", "test-top-host_rings"),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|enable|\ben\b|_en\b")
SKIP = re.compile(r"^\s*(//|`|\binput\b|\boutput\b|\blogic\b|\blocalparam\b|\bparameter\b|"
                  r"\btypedef\b|\bimport\b|\bmodule\b|\bend\w*\b|\bfunction\b|\btask\b|"
                  r"\bbegin\b|\bdefault\b\s*:\s*begin|\bfor\b|\bgenvar\b|[)}\]];?\s*$)")


def unit_of(path):
    return next((entry[1:] for entry in UNITS if re.fullmatch(entry[0], path.name)), None)


def candidates(path):
    """Yield (line number, kind) for each line of logic that an operator changes."""
    in_always = False
    depth = 0
    skip_depth = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0].rstrip()

        # Assertion blocks
        if re.match(r"\s*`ifndef\s+SYNTHESIS", code) or skip_depth:
            if re.match(r"\s*`if", code):
                skip_depth += 1
            elif re.match(r"\s*`endif", code):
                skip_depth -= 1
            continue

        if re.match(r"\s*always_(ff|comb|latch)\b", code):
            in_always = True
            depth = 0
        ends = len(re.findall(r"\bend\b", code))
        if in_always:
            depth += len(re.findall(r"\bbegin\b", code)) - ends
        if code.strip() and not SKIP.match(code) and mutations(code):
            yield number, "control" if in_always and CONTROL.search(code) else "other"
        if in_always and depth <= 0 and (ends or code.endswith(";")):
            in_always = False


def shuffled(items, seed):
    # shuf reads its randomness from a stream expanded from the seed, so that
    # a draw can be repeated
    with tempfile.NamedTemporaryFile() as source:
        block = seed.encode()
        for _ in range(32768):
            block = hashlib.sha256(block).digest()
            source.write(block)
        source.flush()
        return subprocess.run(["shuf", f"--random-source={source.name}"], check=True, text=True,
                              input="\n".join(items) + "\n", capture_output=True).stdout.split()


def lint_error(relative, number, old, new):
    """First message of the lint of both shipped builds with the fault, or None."""
    with tempfile.TemporaryDirectory() as folder:
        copy = Path(folder) / Path(relative).name
        copy.write_text(mutated(ROOT / relative, number, old, new))
        file_list = Path(folder) / "rtl.f"
        file_list.write_text("".join(f"{copy}\n" if line.strip() == relative else line for line
                                     in (ROOT / "rtl/nk_rtl.f").read_text().splitlines(True)))
        result = subprocess.run(["make", "-s", f"BUILD={folder}/build", f"RTL_F={file_list}",
                                 "lint-verilator-default", "lint-verilator-min"], cwd=ROOT,
                                env=clean_environment(), capture_output=True, text=True)
    if result.returncode == 0:
        return None
    found = re.search(r"^%(Error|Warning).*", result.stdout + result.stderr, re.MULTILINE)
    return (found.group(0) if found else "lint failed").replace(str(copy), relative)[:160]


def draw(args):
    table = ROOT / args.table
    removed_table = table.with_name("removed.tsv")
    rows = read_rows(table)
    gone = [dict(row, reason=f"gone: {note}") for row in rows
            for number, note in [locate(row, ROOT)] if number is None]
    rows = [row for row in rows if row["id"] not in {row["id"] for row in gone}]

    # Half of the live rows in control logic
    wanted = max(args.live - len(rows), 0)
    control = sum(row["kind"] == "control" for row in rows)
    need = {"control": min(max(args.live // 2 - control, 0), wanted)}
    need["other"] = wanted - need["control"]

    files = sorted(path for path in (ROOT / "rtl").glob("nk_*.sv")
                   if not path.name.endswith("_pkg.sv") and path.name != "nk_top.sv"
                   and unit_of(path))
    ids = [row["id"] for row in rows + gone + read_rows(removed_table)]
    next_id = max((int(name[1:]) for name in ids if name[1:].isdigit()), default=0) + 1
    added = []
    refused = []
    for kind in ("control", "other"):
        taken = {(row["file"], int(row["line"])) for row in rows + added + refused}
        pool = []
        for path in files:
            relative = str(path.relative_to(ROOT))
            codes = [code_of(text) for text in path.read_text().splitlines()]
            pool += [f"{relative}:{number}" for number, line_kind in candidates(path)
                     if line_kind == kind and (relative, number) not in taken
                     and codes.count(codes[number - 1]) == 1]

        for item in shuffled(sorted(pool), f"{args.seed}-{kind}-{len(ids)}"):
            if need[kind] == 0:
                break
            relative, number = item.rsplit(":", 1)
            number = int(number)
            code = (ROOT / relative).read_text().splitlines()[number - 1].split("//")[0].rstrip()
            options = mutations(code)
            operator, new = options[number % len(options)]
            unit, target = unit_of(Path(relative))
            row = {"id": f"M{next_id:02d}", "file": relative, "line": number,
                   "old": code.strip(), "new": new.strip(), "unit": unit, "target": target,
                   "kind": kind, "operator": operator}
            next_id += 1
            error = lint_error(relative, number, row["old"], row["new"])
            if error:
                refused.append(dict(row, reason=f"no build: {error}"))
            else:
                added.append(row)
                need[kind] -= 1
        if need[kind]:
            sys.exit(f"only {len(added)} rows could be drawn")

    for row in gone + refused + added:
        print(f"{row['id']}: {row.get('reason', 'drawn')}: {row['file']}:{row['line']} "
              f"'{row['old']}' -> '{row['new']}'")
    if not removed_table.exists():
        removed_table.write_text("\t".join(COLUMNS + ["reason"]) + "\n")
    with open(removed_table, "a") as stream:
        stream.writelines(row_line(row, COLUMNS + ["reason"]) for row in gone + refused)
    table.write_text(HEADER + "\t".join(COLUMNS) + "\n" +
                     "".join(row_line(row, COLUMNS) for row in rows + added))
    print(f"{len(added)} rows drawn into {args.table}, {len(rows) + len(added)} live")


def apply_copy(args):
    """Write a row's file with the fault applied and its module renamed."""
    table = ROOT / args.table
    rows = read_rows(table) + read_rows(table.with_name("removed.tsv"))
    row = next((row for row in rows if row["id"] == args.id), None)
    number, note = locate(row, ROOT) if row else (None, "not in the tables")
    if number is None:
        sys.exit(f"{args.id}: {note}")
    source = ROOT / row["file"]
    text = re.sub(rf"\bmodule\s+{source.stem}\b", f"module {source.stem}_mutant",
                  mutated(source, number, row["old"], row["new"]), count=1)
    Path(args.out).mkdir(parents=True, exist_ok=True)
    (Path(args.out) / f"{source.stem}_mutant.sv").write_text(text)


# ============================================================================
# Running one row
# ============================================================================

# A row is killed when its test fails after its simulation has run. A failed
# check, an assertion or the cycle watchdog also fails the test's own count,
# so the test is stopped at the first such line. Build logs are never read.
CHECK_LINE = re.compile(r"^(\[[^\]]*\]\s*)?FAIL\b.*|^timeout$")
ASSERTION_LINE = re.compile(r"%(Error|Fatal):.*(Assertion failed|\.svh?:\d+:)")
WATCHDOG_TEXT = re.compile(r"time limit|timed out|\btimeout\b|did not finish|watchdog|not done",
                           re.IGNORECASE)
CRASH_LINE = re.compile(r"Segmentation|core dumped|\] Error (135|136|137|139)\b|"
                        r"std::bad_alloc|Killed$", re.IGNORECASE)
VERILATOR_ERROR = re.compile(r"^%Error(-[A-Z0-9_]+)?: (?!.*Exiting due to).*", re.MULTILINE)


def copy_tree(destination):
    shutil.rmtree(destination, ignore_errors=True)
    listed = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                            cwd=ROOT, capture_output=True, text=True, check=True).stdout
    for name in listed.splitlines():
        if (ROOT / name).is_file() and not name.startswith("build/"):
            (destination / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / name, destination / name)


def first_failure(tree, make_log, offsets):
    """The first failure in the logs of a copy since the last call, or None."""
    logs = [path for path in (tree / "build").rglob("*.log")
            if not path.name.endswith("build.log")] if (tree / "build").exists() else []
    for path in logs + [make_log]:
        try:
            with open(path, "rb") as stream:
                stream.seek(offsets.get(path, 0))
                text = stream.read()
        except OSError:
            continue

        # A partial last line waits for the next poll
        text = text[:text.rfind(b"\n") + 1]
        offsets[path] = offsets.get(path, 0) + len(text)
        for line in text.decode(errors="replace").splitlines():
            line = line.strip()
            where = f"{path.relative_to(tree)}: {line}"
            if CRASH_LINE.search(line):
                return "no verdict", where
            if CHECK_LINE.match(line):
                return "watchdog" if WATCHDOG_TEXT.search(line) else "check", where
            if path != make_log and ASSERTION_LINE.search(line):
                return "assertion", where
    return None


def session_cpu(session):
    """CPU seconds of the live processes of a session and of the children they reaped."""
    total = 0
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            total += sum(int(value) for value in fields[11:15])
    return total / os.sysconf("SC_CLK_TCK")


def run_test(tree, target, limit):
    """Run one make target in a copy until its first failure: (outcome, detail, CPU s)."""
    make_log = tree / "mutant.log"
    offsets = {}
    environment = clean_environment()
    environment["VERILATOR"] = f"{sys.executable} {Path(__file__).resolve()} verilate"

    # stdbuf makes the simulations write their logs line by line, so that the
    # first failure is seen while they run
    with open(make_log, "w") as log:
        process = subprocess.Popen(["stdbuf", "-oL", "make", "--no-print-directory", target],
                                   cwd=tree, stdout=log, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
    deadline = time.monotonic() + limit
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        found = first_failure(tree, make_log, offsets)
        if pid:
            break
        if found or time.monotonic() > deadline:
            # Processes stopped here are never reaped by their parents, so
            # their CPU time is read before they go
            cpu = session_cpu(process.pid)
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return found + (cpu,) if found else ("timeout", f"no result in {limit} s", cpu)
        time.sleep(2)

    cpu = usage.ru_utime + usage.ru_stime
    if found:
        return found + (cpu,)
    if os.waitstatus_to_exitcode(status) == 0:
        return "pass", "", cpu
    output = make_log.read_text(errors="replace")
    if not any(offset for path, offset in offsets.items() if path != make_log):
        error = VERILATOR_ERROR.search(output)
        if error:
            return "no build", error.group(0)[:160], cpu
        return "no verdict", "the build failed without a Verilator error", cpu

    # The test failed on its own count, with no line that names the check
    last = [line.strip() for line in output.splitlines() if line.strip()][-1:] or [""]
    return "test", f"mutant.log: {last[0][:120]}", cpu


def judge(row, tree, limit):
    copy_tree(tree)
    number, note = locate(row, tree)
    path = tree / row["file"]
    path.write_text(mutated(path, number, row["old"], row["new"]))
    outcome, detail, cpu = run_test(tree, row["target"], limit)
    builds = [line.split(": ", 1)[1] for log in sorted(tree.glob("build/**/*build.log"))
              for line in log.read_text(errors="replace").splitlines()
              if line.startswith("mutant build: ")]

    # The logs of a row that was not killed stay for a look
    for objects in list(tree.glob("build/**/obj")):
        shutil.rmtree(objects, ignore_errors=True)
    if outcome in ("check", "assertion", "watchdog", "test"):
        shutil.rmtree(tree / "build", ignore_errors=True)
        outcome, detail = "killed", f"by {outcome}: {detail[:150]}"
    return {"pass": "survived"}.get(outcome, outcome), \
        "; ".join(part for part in [note, detail] + builds if part), cpu


def run(args):
    row = next((row for row in read_rows(ROOT / args.table) if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"{args.id} is not in {args.table}")
    row["target"] = args.target or row["target"]
    known = read_pairs(ROOT / "dv/known_issues.tsv")
    status = {target: fields.split("\t")[0]
              for target, fields in read_pairs(Path(args.status or "/dev/null")).items()}

    # Only a test that passes on the unmodified tree can judge a row
    started = time.time()
    cpu = 0
    number, note = locate(row, ROOT)
    if number is None:
        outcome = "gone"
    elif row["target"] in known:
        outcome, note = "known issue", known[row["target"]]
    elif status.get(row["target"]) != "PASS":
        outcome = "not judged"
        note = row["target"] + (" fails on the unmodified tree" if row["target"] in status
                                else " has no result on the unmodified tree")
    else:
        outcome, note, cpu = judge(row, args.work / row["id"], args.time_limit)
    result = {"target": row["target"], "build": args.build, "outcome": outcome, "note": note,
              "start": started, "end": time.time(), "cpu": cpu}
    args.work.mkdir(parents=True, exist_ok=True)
    (args.work / f"{row['id']}.json").write_text(json.dumps(result) + "\n")
    print(f"{row['id']}: {outcome} ({result['end'] - started:.0f} s, CPU {cpu:.0f} s) {note}")


def report(args):
    table = ROOT / args.table
    rows = {row["id"]: row for row in read_rows(table)}
    waivers = read_pairs(table.with_name("waivers.tsv"))
    counts = dict.fromkeys(["killed", "survived", "waived", "known issue", "not judged",
                            "no build", "gone", "timeout", "no verdict"], 0)
    lines = [["id", "unit", "target", "build", "result", "CPU s", "note"]]
    results = []
    for name in args.ids:
        path = args.work / f"{name}.json"
        result = json.loads(path.read_text()) if path.exists() else {
            "target": rows[name]["target"], "build": "", "outcome": "no verdict",
            "note": "the row left no result", "cpu": 0}
        if result["outcome"] == "survived" and name in waivers:
            result.update(outcome="waived", note=waivers[name])
        counts[result["outcome"]] += 1
        results.append(result)
        row = rows[name]
        lines.append([name, row["unit"], result["target"], result["build"], result["outcome"],
                      f"{result['cpu']:.0f}", result["note"]])
        if result["outcome"] == "survived":
            lines.append([""] * 6 + [f"{row['file']}:{row['line']} '{row['old']}' -> "
                                     f"'{row['new']}'"])

    widths = [max(len(line[column]) for line in lines) for column in range(6)]
    print()
    for line in lines:
        print("  ".join(value.ljust(width) for value, width in zip(line, widths)) + "  " + line[6])
    timed = [result for result in results if "start" in result]
    wall = max(result["end"] for result in timed) - min(result["start"] for result in timed) \
        if timed else 0
    print(f"mutants: wall {wall / 60:.1f} min, "
          f"CPU {sum(result['cpu'] for result in results) / 60:.1f} min for the rows")
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in counts.items()))

    # A row that cannot be judged fails the target like a survivor
    if counts["killed"] + counts["survived"] + counts["waived"] == 0:
        print("no mutant could be judged")
        return 1
    unsettled = ("survived", "timeout", "no verdict", "no build", "not judged", "known issue")
    return 1 if any(counts[name] for name in unsettled) else 0


# ============================================================================
# Builds of the copies
# ============================================================================

# A copy is verilated alone and compiled against the class headers of the
# same build in the tree, so that every object whose C++ the fault left alone
# is taken from there

LAYOUT_LINE = re.compile(r"^(struct \{|union \{|\};|)$")
MEMBER_LINE = re.compile(r"^(?!(class|struct|union|friend|typedef|static|using|return)\b)"
                         r"(?P<type>[^();{}]*?\S)\s*\b(?P<name>[A-Za-z_]\w*)"
                         r"(?P<bounds>(\[\d+\])*)(?P<init>\{\})?;$")

# Changed C++ above this size is compiled unoptimized
UNOPTIMIZED_BYTES = 4_000_000


class FullBuild(Exception):
    pass


def class_body(lines, name):
    start = next((index for index, line in enumerate(lines)
                  if re.match(rf"^class\b.*\b{re.escape(name)} final\b.*\{{$", line)), None)
    end = next((index for index in range(start + 1, len(lines)) if lines[index] == "};"), None) \
        if start is not None else None
    return range(start + 1, end) if end else None


def merge_header(header, base_header):
    """The tree's header with the members that the fault added made static.

    A member that the fault removed stays as unused storage, and a static
    member is the same storage as a member because the testbench holds one
    model. A name that the tree's build gives another type is renamed.
    """
    base_lines = base_header.read_text().splitlines()
    lines = header.read_text().splitlines()
    base_text = {line.strip() for line in base_lines}
    base_body = class_body(base_lines, header.stem)
    body = class_body(lines, header.stem) or ()
    base_names = {match.group("name") for index in base_body or ()
                  for match in [MEMBER_LINE.match(base_lines[index].strip())] if match}
    added = []
    renamed = {}
    for index, line in enumerate(lines):
        if LAYOUT_LINE.match(line.strip()) or line.strip() in base_text:
            continue
        match = MEMBER_LINE.match(line.strip()) if base_body and index in body else None
        if not match or "VlClassRef" in match.group("type"):
            raise FullBuild(f"{header.name} differs from the tree's beyond class members")
        name = match.group("name")
        if name in base_names:
            renamed[name] = f"{name}__Vmutant"
            name = renamed[name]
        added.append((match.group("type"), name, match.group("bounds"), match.group("init") or ""))
    marker = next((index for index in base_body or ()
                   if base_lines[index].strip() == "// INTERNAL VARIABLES"), None)
    if added and marker is None:
        raise FullBuild(f"{base_header.name} has no internal variables section")
    statics = [f"    static {kind} {name}{bounds};" for kind, name, bounds, _ in added]
    merged = base_lines[:marker] + statics + base_lines[marker:] if added else base_lines
    return merged, added, renamed


def reuse_objects(objects, base, tree, prefix):
    """Take the tree's objects for every unchanged file: (objects to compile, note)."""
    classes = objects / f"{prefix}_classes.mk"
    for name in (f"{prefix}.mk", classes.name):
        if not (base / name).exists() or \
                (objects / name).read_text().replace(str(tree), str(ROOT)) != \
                (base / name).read_text():
            raise FullBuild(f"{name} differs from the tree's build")
    if "VM_PARALLEL_BUILDS = 1" not in classes.read_text():
        raise FullBuild("model compiled as one file")

    # Headers first, so that make finds the copied objects newer
    merges = []
    for header in sorted(objects.glob("*.h")):
        if not (base / header.name).exists():
            raise FullBuild(f"{header.name} is new")
        if header.read_bytes() != (base / header.name).read_bytes():
            merges.append((header, *merge_header(header, base / header.name)))
    extra = []
    renamed = {}
    for header, lines, added, names in merges:
        header.write_text("\n".join(lines) + "\n")
        renamed.update(names)
        if added:
            source = f"{header.stem}__Mutant__Slow"
            (objects / f"{source}.cpp").write_text(f'#include "{prefix}__pch.h"\n\n' + "".join(
                f"{kind} {header.stem}::{name}{bounds}{init};\n"
                for kind, name, bounds, init in added))
            with open(classes, "a") as stream:
                stream.write(f"VM_CLASSES_SLOW += {source}\n")
            extra.append(f"{source}.o")
    if renamed:
        pattern = re.compile(r"\b(" + "|".join(map(re.escape, renamed)) + r")\b")
        for path in objects.glob("*.cpp"):
            text = path.read_text()
            if pattern.search(text):
                path.write_text(pattern.sub(lambda match: renamed[match.group(1)], text))

    # A grouped file only includes others, which must all be unchanged
    def unchanged(name):
        source = objects / name
        return (base / name).exists() and source.read_bytes() == (base / name).read_bytes() \
            and all(unchanged(part) for part in
                    re.findall(r'^#include "(\S+\.cpp)"', source.read_text(), re.MULTILINE))

    blocks = re.findall(r"^VM_(?:CLASSES|SUPPORT)_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)",
                        classes.read_text(), re.MULTILINE)
    changed = []
    for name in (name for block in blocks for name in block.split() if name != "\\"):
        if (base / f"{name}.o").exists() and unchanged(f"{name}.cpp"):
            for suffix in (".o", ".d"):
                if (base / f"{name}{suffix}").exists():
                    shutil.copyfile(base / f"{name}{suffix}", objects / f"{name}{suffix}")
        else:
            changed.append(f"{name}.o")

    # Run-time library and user objects, whose sources lie outside the folder
    for base_object in base.glob("*.o"):
        if not (objects / base_object.name).exists() and \
                not (objects / base_object.with_suffix(".cpp").name).exists():
            shutil.copyfile(base_object, objects / base_object.name)
    count = sum(len(added) for _, _, added, _ in merges)
    return changed + extra, f"{len(changed)} files compiled" + \
        (f", {count} added members made static" if count else "")


def verilate(arguments):
    """Stand-in for verilator in a copy."""
    if "--binary" not in arguments and "--build" not in arguments:
        return subprocess.run(["verilator"] + arguments).returncode

    def value(*names, default=None):
        found = [arguments[index + 1] for index, argument in enumerate(arguments[:-1])
                 if argument in names]
        return found[-1] if found else default

    tree = Path.cwd()
    objects = tree / value("--Mdir", "-Mdir", default="obj_dir")
    base = ROOT / objects.relative_to(tree)
    prefix = value("--prefix", default="V" + (value("--top-module", "--top") or "top"))
    make = ["make", "-C", str(objects), "-f", f"{prefix}.mk",
            "-j", value("-j", "--build-jobs", default="1")]
    make += [flag for index, argument in enumerate(arguments[:-1]) if argument == "-MAKEFLAGS"
             for flag in shlex.split(arguments[index + 1])]

    # One verilating thread gives the same files as the tree's build
    command = [part for argument in arguments for part in
               {"--binary": ["--main", "--exe", "--timing"], "--build": []}.get(argument,
                                                                               [argument])]
    if subprocess.run(["verilator"] + command + ["--verilate-jobs", "1"]).returncode != 0:
        return 1
    try:
        if not (base / f"{prefix}.mk").exists():
            raise FullBuild("no build in the tree")
        changed, note = reuse_objects(objects, base, tree, prefix)
    except FullBuild as reason:
        changed, note = None, str(reason)

    # Large files of the chip model take minutes each at -O1 and a quarter of
    # that unoptimized, while the run to the first failure is short. A whole
    # model keeps its flags, because unoptimized it runs several times slower.
    size = sum((objects / name.replace(".o", ".cpp")).stat().st_size for name in changed or [])
    unoptimized = ["OPT_FAST=-O0", "OPT_SLOW=-O0"] if size > UNOPTIMIZED_BYTES else []
    print(f"mutant build: {note}, {size / 1e6:.1f} MB of C++"
          f"{' unoptimized' if unoptimized else ''}", flush=True)
    if changed is None:
        return subprocess.run(make).returncode
    if changed and subprocess.run(make + unoptimized + changed).returncode != 0:
        return 1

    # The precompiled headers were made for the changed files only, so they
    # must not make the tree's objects look out of date
    headers = [part for kind in ("fast", "slow") for part in ("-o", f"{prefix}__pch.h.{kind}.gch")]
    return subprocess.run(make + headers).returncode


# ============================================================================
# Commands
# ============================================================================


def main():
    if sys.argv[1:2] == ["verilate"]:
        return verilate(sys.argv[2:])
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", type=lambda text: Path(text).resolve(),
                        default=ROOT / "build/mutants")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--live", type=int, default=30)
    draw_parser.add_argument("--seed", default="nickeline")

    run_parser = commands.add_parser("run")
    run_parser.add_argument("id")
    run_parser.add_argument("--status", help="results of the tests on the unmodified tree")
    run_parser.add_argument("--build", default="unit")
    run_parser.add_argument("--target", help="a test to judge the row by instead")
    run_parser.add_argument("--time-limit", type=int, default=TIME_LIMIT)

    commands.add_parser("report").add_argument("ids", nargs="+")

    apply_parser = commands.add_parser("apply")
    apply_parser.add_argument("--out", required=True)
    apply_parser.add_argument("id")

    args = parser.parse_args()
    return {"draw": draw, "run": run, "report": report, "apply": apply_copy}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
