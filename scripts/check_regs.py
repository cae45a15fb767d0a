#!/usr/bin/env python3
# ============================================================================
# check_regs.py : compare the C register header with the packages
# ============================================================================

import ast
import operator
import re
import shutil
import subprocess
import sys

ADDRESS_PREFIXES = ("REG_", "BLK_", "TBL_")
FIELD_PREFIXES = ("PREG_", "IRQ_")
CHECKED_NAMES = ("PORT_STRIDE", "PORT_STATS_OFFSET", "NUM_CNT", "NUM_IRQ",
                 "NUM_PORTS", "NUM_NET_PORTS", "HOST_PORT")
CHECKED_ENUMS = ("nk_cnt_e", "nk_fault_e", "nk_class_e")
FAULT_FIELD_PREFIXES = ("NK_FAULT_STATUS_", "NK_FAULT_INFO_", "NK_FAULT_LOG_")
BYTE_COUNTERS = ("RX_BYTES_LO", "RX_BYTES_HI", "TX_BYTES_LO", "TX_BYTES_HI")

results = []


def check(ok, what):
    results.append(ok)
    if not ok:
        print("FAIL " + what)


def evaluate(text, names):
    binary = {ast.Add: operator.add, ast.Sub: operator.sub, ast.Mult: operator.mul,
              ast.FloorDiv: operator.floordiv, ast.LShift: operator.lshift,
              ast.RShift: operator.rshift, ast.BitOr: operator.or_, ast.BitAnd: operator.and_}
    unary = {ast.USub: operator.neg, ast.Invert: operator.invert}

    def walk(node):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in names:
            return names[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in binary:
            return binary[type(node.op)](walk(node.left), walk(node.right))
        if isinstance(node, ast.UnaryOp) and type(node.op) in unary:
            return unary[type(node.op)](walk(node.operand))
        raise ValueError(text)

    return walk(ast.parse(text.strip(), mode="eval").body)


# ============================================================================
# SystemVerilog packages
# ============================================================================

def sv_expression(text):
    def literal(match):
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2).lower()]
        return str(int(match.group(3).replace("_", ""), base))

    text = re.sub(r"(\d*)'([hHdDbBoO])([0-9a-fA-F_]+)", literal, text)
    return re.sub(r"\b(\d[\d_]*)\b", lambda m: m.group(1).replace("_", ""), text).replace("/", "//")


def checked(name, kinds):
    if name.startswith(ADDRESS_PREFIXES):
        return "CSR_ADDR_W" in kinds.get(name, "") or name.endswith(("_SIZE", "_STRIDE"))
    return name.startswith(FIELD_PREFIXES) or name in CHECKED_NAMES


def read_package(path, params, kinds, enums, structs):
    text = re.sub(r"//.*", "", open(path).read())
    unparsed = []

    for match in re.finditer(r"localparam\s+(int|bit|logic(?:\s*\[[^\]]*\])?)\s+(\w+)\s*=\s*([^;]+);",
                             text):
        kinds[match.group(2)] = match.group(1)
        try:
            params[match.group(2)] = evaluate(sv_expression(match.group(3)), params)
        except (ValueError, SyntaxError):
            unparsed.append(match.group(2))

    for match in re.finditer(r"typedef\s+enum\s+logic\s*\[(\d+):0\]\s*\{([^}]*)\}\s*(\w+)\s*;", text):
        members, following = {}, 0
        for item in match.group(2).split(","):
            name, _, value = item.partition("=")
            following = evaluate(sv_expression(value), params) if value.strip() else following
            members[name.strip()] = following
            following += 1
        enums[match.group(3)] = (int(match.group(1)) + 1, members)

    for match in re.finditer(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", text):
        structs[match.group(2)] = [line.strip() for line in match.group(1).split(";") if line.strip()]

    return unparsed


def struct_fields(lines, params, enums):
    fields = []
    for line in lines:
        match = re.fullmatch(r"(logic|\w+)\s*(?:\[([^:\]]+):0\])?\s*(\w+)", line)
        if not match:
            raise ValueError(line)
        kind, high, name = match.groups()
        if kind == "logic":
            width = evaluate(sv_expression(high), params) + 1 if high else 1
        else:
            width = enums[kind][0]
        fields.append((name, width))

    position, placed = 0, []
    for name, width in reversed(fields):
        placed.append((name, position, width))
        position += width
    return placed


# ============================================================================
# C header
# ============================================================================

def read_header(path):
    text = re.sub(r"/\*.*?\*/", "", open(path).read(), flags=re.S)
    text = text.replace("\\\n", " ")
    macros, functions, unparsed = {}, set(), []

    for line in text.splitlines():
        line = line.strip()
        if not line or re.fullmatch(r"#(ifndef|endif)\b.*", line):
            continue
        match = re.fullmatch(r"#define\s+(\w+)\(([^)]*)\)\s+(.+)", line)
        if match:
            functions.add(match.group(1))
            continue
        match = re.fullmatch(r"#define\s+(\w+)(?:\s+(.+))?", line)
        if not match:
            unparsed.append(line)
            continue
        if match.group(2) is None:
            continue
        value = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]?[lL]*\b", r"\1", match.group(2))
        try:
            macros[match.group(1)] = evaluate(value, macros)
        except (ValueError, SyntaxError):
            unparsed.append(line)
    return macros, functions, unparsed


# ============================================================================
# Comparison
# ============================================================================

def main():
    if len(sys.argv) < 3:
        print("usage: check_regs.py HEADER PACKAGE...")
        print("0 passed, 1 failed")
        return 1

    params, kinds, enums, structs = {}, {}, {}, {}
    for path in sys.argv[2:]:
        unparsed = read_package(path, params, kinds, enums, structs)
        for name in unparsed:
            check(not checked(name, kinds), "%s: cannot evaluate %s" % (path, name))
    macros, functions, unparsed = read_header(sys.argv[1])
    for line in unparsed:
        check(False, "%s: cannot parse '%s'" % (sys.argv[1], line))

    def same(name, expected):
        check(macros.get(name) == expected,
              "%s is %s, package has %s" % (name, hex(macros[name]) if name in macros else "missing",
                                             hex(expected)))

    # Addresses, offsets and sizes
    for name, value in params.items():
        if checked(name, kinds):
            same("NK_" + name, value)

    # Counters, fault codes and classes, both ways
    for enum in CHECKED_ENUMS:
        check(enum in enums, "enum %s not found" % enum)
        for name, value in enums.get(enum, (0, {}))[1].items():
            same("NK_" + name, value)
    known = {"NK_" + name for enum in CHECKED_ENUMS for name in enums.get(enum, (0, {}))[1]}
    for name in macros:
        if (name.startswith(("NK_CNT_", "NK_FAULT_", "NK_CLASS_"))
                and not name.startswith(FAULT_FIELD_PREFIXES)):
            check(name in known, "%s has no counterpart in the package" % name)

    # VL table entry layout
    try:
        placed = struct_fields(structs["nk_vl_entry_t"], params, enums)
    except (KeyError, ValueError) as error:
        check(False, "nk_vl_entry_t: cannot parse %s" % error)
        placed = []
    for name, position, width in placed:
        if name.startswith("reserved"):
            continue
        field = {"cls": "CLASS"}.get(name, name.upper())
        if position < 32:
            same("NK_VL_W0_%s_SHIFT" % field, position)
            same("NK_VL_W0_%s_MASK" % field, ((1 << width) - 1) << position)
        else:
            check(width == 32 and position % 32 == 0, "nk_vl_entry_t.%s is not a whole word" % name)
            same("NK_VL_WORD_%s" % field, position // 32)

    # Byte counters of the per-port block
    for name in BYTE_COUNTERS:
        if "STAT_" + name in params:
            same("NK_PREG_" + name, params["PORT_STATS_OFFSET"] + 4 * params["STAT_" + name])
        else:
            check(False, "STAT_%s not found in the packages" % name)

    # The header must compile as C
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        check(False, "no C compiler to check the header")
    else:
        run = subprocess.run([compiler, "-fsyntax-only", "-std=c99", "-Wall", "-Wextra", "-Werror",
                              "-x", "c", sys.argv[1]], capture_output=True, text=True)
        check(run.returncode == 0, "header does not compile: " + run.stderr.strip())

    failed = results.count(False)
    print("%d passed, %d failed" % (len(results) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, KeyError, ValueError, SyntaxError) as error:
        print("FAIL cannot check: %r" % error)
        print("%d passed, %d failed" % (results.count(True), results.count(False) + 1))
        sys.exit(1)
