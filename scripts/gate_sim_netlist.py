#!/usr/bin/env python3
# ============================================================================
# gate_sim_netlist.py : inline combinational cells of a netlist for simulation
# ============================================================================

"""Write a mapped netlist with every combinational cell instance replaced by
one continuous assignment of the output function from the cell's liberty
group. Sequential cells and macros are left as instances.

Icarus holds a module instance in about twice the memory of an assignment,
and the reduced top has over a million combinational cells. Its compiler
also takes time that grows with the square of a net's load count, so each
clock net is fanned out to the flops through copies of 1,024 loads (by
default). The copies are zero-delay assignments, which every clock edge passes
before any flop's nonblocking update.
"""

import argparse
import gzip
import re
import sys

PIN_RE = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")
CELL_RE = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
KEYWORDS = ("module", "assign", "input", "output", "inout", "wire", "reg")
CLOCK_COPY = "nk_clock_copy_"


class NetlistError(Exception):
    pass


# ============================================================================
# Liberty functions
# ============================================================================

def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def read_liberty(path, cells, pins, clocks):
    """Add each cell of one liberty file to cells as name -> {output: function},
    or None for a cell with state, its pin names to pins and the clock pins of
    a flop to clocks"""
    cell = None
    pin = None
    depth = 0
    cell_depth = 0
    pin_depth = 0
    with open_text(path) as lib:
        for line in lib:
            text = line.strip()
            match = re.match(r"cell\s*\(\s*\"?([^\")]+)\"?\s*\)", text)
            if match and cell is None:
                cell = match.group(1)
                cells[cell] = {}
                cell_depth = depth
            elif cell is not None and re.match(r"(ff|latch|ff_bank|latch_bank|statetable)\s*\(", text):
                cells[cell] = None
            elif cell is not None and re.match(r"clocked_on\s*:", text):
                clocks.setdefault(cell, set()).update(
                    PIN_RE.findall(text.split(":", 1)[1]))
            elif cell is not None and pin is None:
                match = re.match(r"pin\s*\(\s*\"?([^\")]+)\"?\s*\)", text)
                if match:
                    pin = match.group(1)
                    pin_depth = depth
                    pins.setdefault(cell, set()).add(pin)
            if pin is not None and cells.get(cell) is not None:
                match = re.match(r"function\s*:\s*\"([^\"]*)\"", text)
                if match:
                    cells[cell][pin] = match.group(1)
            depth += line.count("{") - line.count("}")
            if pin is not None and depth <= pin_depth:
                pin = None
            if cell is not None and depth <= cell_depth:
                cell = None


def verilog_function(function, connections, cell, instance):
    """The liberty function as a Verilog expression of the connected nets"""
    def net(match):
        name = match.group(0)
        if name not in connections:
            raise NetlistError(f"{instance}: pin {name} of {cell} is not connected")
        return f"({connections[name]} )"

    expression = PIN_RE.sub(net, function)
    expression = expression.replace("!", "~").replace("*", "&").replace("+", "|")
    if expression.strip() == "0":
        return "1'b0"
    if expression.strip() == "1":
        return "1'b1"
    return expression


# ============================================================================
# Netlist
# ============================================================================

def split_connections(body, instance):
    """Pin name -> connected expression, from the text between the instance
    parentheses. Escaped identifiers run to the next white space."""
    connections = {}
    position = 0
    while True:
        start = body.find(".", position)
        if start < 0:
            break
        open_paren = body.index("(", start)
        pin = body[start + 1:open_paren].strip()
        index = open_paren + 1
        level = 1
        while level > 0:
            char = body[index]
            if char == "\\":
                while not body[index].isspace():
                    index += 1
                continue
            if char == "(":
                level += 1
            elif char == ")":
                level -= 1
            index += 1
        connections[pin] = body[open_paren + 1:index - 1].strip()
        position = index
    if not connections:
        raise NetlistError(f"{instance}: no named connections")
    return connections


def statements(netlist):
    """Each line outside a cell instance as (line, None), and each cell
    instance as (text, match)"""
    statement = []
    with open(netlist) as source:
        for line in source:
            if statement:
                statement.append(line)
                if line.rstrip().endswith(");"):
                    text = "".join(statement)
                    statement = []
                    yield text, CELL_RE.match(text)
                continue
            stripped = line.strip()
            if stripped.startswith("(*") and stripped.endswith("*)"):
                continue
            match = CELL_RE.match(line)
            if not match or match.group(1) in KEYWORDS:
                yield line, None
            elif line.rstrip().endswith(");"):
                yield line, match
            else:
                statement = [line]
    if statement:
        raise NetlistError("netlist ends inside a statement")


def count_clock_loads(netlist, cells, clocks):
    loads = {}
    for text, match in statements(netlist):
        if match is None:
            if CLOCK_COPY in text:
                raise NetlistError(f"netlist already holds a name starting {CLOCK_COPY}")
            continue
        cell = match.group(1)
        if cell not in clocks:
            continue
        body = text[match.end():text.rstrip().rindex(")")]
        connections = split_connections(body, match.group(2))
        for pin in clocks[cell]:
            net = connections.get(pin, "")
            loads[net] = loads.get(net, 0) + 1
    return loads


def convert(netlist, output, cells, pins, clocks, clock_group):
    loads = count_clock_loads(netlist, cells, clocks)
    copies = {}
    for net, count in sorted(loads.items()):
        if net and count > clock_group:
            first = sum(len(names) for names in copies.values())
            copies[net] = [f"{CLOCK_COPY}{first + index}"
                           for index in range((count + clock_group - 1) // clock_group)]
    placed = {net: 0 for net in copies}
    declared = False

    inlined = 0
    kept = {}
    with open(output, "w") as sink:
        for text, match in statements(netlist):
            if match is None:
                sink.write(text)
                continue

            # Clock copies, declared ahead of the first instance
            if not declared:
                for net, names in copies.items():
                    for name in names:
                        sink.write(f"  wire {name};\n  assign {name} = {net} ;\n")
                declared = True

            cell, instance = match.group(1), match.group(2)
            function = cells.get(cell)
            if function is None:
                kept[cell] = kept.get(cell, 0) + 1
                if cell not in clocks:
                    sink.write(text)
                    continue
                body = text[match.end():text.rstrip().rindex(")")]
                connections = split_connections(body, instance)
                for pin in clocks[cell]:
                    net = connections.get(pin, "")
                    if net in copies:
                        connections[pin] = copies[net][placed[net] // clock_group]
                        placed[net] += 1
                pin_list = ",\n".join(f"    .{pin}({net} )" for pin, net in connections.items())
                sink.write(f"  {cell} {instance} (\n{pin_list}\n  );\n")
                continue

            body = text[match.end():text.rstrip().rindex(")")]
            connections = split_connections(body, instance)
            unknown = set(connections) - pins[cell]
            if unknown:
                raise NetlistError(f"{instance}: {cell} has no pin {' '.join(sorted(unknown))}")
            for pin, expression in function.items():
                if pin in connections and connections[pin]:
                    sink.write(f"  assign {connections[pin]} = "
                               f"{verilog_function(expression, connections, cell, instance)};\n")
            inlined += 1
    return inlined, kept, {net: len(names) for net, names in copies.items()}


def main():
    parser = argparse.ArgumentParser(description="Inline the combinational cells of a netlist.")
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("liberty", nargs="+")
    parser.add_argument("--clock-group", type=int, default=1024,
                        help="flops on one copy of a clock net")
    args = parser.parse_args()

    cells = {}
    pins = {}
    clocks = {}
    for path in args.liberty:
        read_liberty(path, cells, pins, clocks)
    combinational = sum(1 for function in cells.values() if function)
    if combinational == 0:
        print("gate_sim_netlist: no combinational cells in the liberty files", file=sys.stderr)
        return 1
    try:
        inlined, kept, copies = convert(args.netlist, args.output, cells, pins, clocks,
                                        args.clock_group)
    except NetlistError as error:
        print(f"gate_sim_netlist: {error}", file=sys.stderr)
        return 1
    print(f"gate_sim_netlist: {inlined} combinational cells inlined")
    for cell, count in sorted(kept.items()):
        print(f"gate_sim_netlist: {count} {cell} kept")
    for net, count in sorted(copies.items()):
        print(f"gate_sim_netlist: clock {net} fanned out through {count} copies")
    return 0


if __name__ == "__main__":
    sys.exit(main())
