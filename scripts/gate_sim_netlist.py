#!/usr/bin/env python3
# ============================================================================
# gate_sim_netlist.py : inline combinational cells of a netlist for simulation
# ============================================================================

"""Write a mapped netlist with every combinational cell instance replaced by
one continuous assignment of the output function from the cell's liberty
group. Sequential cells and macros are left as instances.

Icarus holds a module instance in about twice the memory of an assignment,
and the reduced top has over a million combinational cells.

usage: gate_sim_netlist.py NETLIST OUTPUT LIBERTY...
"""

import gzip
import re
import sys

PIN_RE = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")


class NetlistError(Exception):
    pass


# ============================================================================
# Liberty functions
# ============================================================================

def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def read_liberty(path, cells, pins):
    """Add each cell of one liberty file to cells as name -> {output: function},
    or None for a cell with state, and its pin names to pins"""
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


def convert(netlist, output, cells, pins):
    inlined = 0
    kept = {}
    statement = []
    cell_re = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
    with open(netlist) as source, open(output, "w") as sink:
        for line in source:
            if statement:
                statement.append(line)
                if not line.rstrip().endswith(");"):
                    continue
                text = "".join(statement)
                statement = []
            else:
                stripped = line.strip()
                if stripped.startswith("(*") and stripped.endswith("*)"):
                    continue
                match = cell_re.match(line)
                if not match or match.group(1) in ("module", "assign", "input", "output", "wire", "reg"):
                    sink.write(line)
                    continue
                if not line.rstrip().endswith(");"):
                    statement = [line]
                    continue
                text = line
            match = cell_re.match(text)
            cell, instance = match.group(1), match.group(2)
            function = cells.get(cell)
            if function is None:
                kept[cell] = kept.get(cell, 0) + 1
                sink.write(text)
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
    if statement:
        raise NetlistError("netlist ends inside a statement")
    return inlined, kept


def main(argv):
    if len(argv) < 4:
        print(__doc__.strip().splitlines()[-1], file=sys.stderr)
        return 2
    cells = {}
    pins = {}
    for path in argv[3:]:
        read_liberty(path, cells, pins)
    combinational = sum(1 for function in cells.values() if function)
    if combinational == 0:
        print("gate_sim_netlist: no combinational cells in the liberty files", file=sys.stderr)
        return 1
    try:
        inlined, kept = convert(argv[1], argv[2], cells, pins)
    except NetlistError as error:
        print(f"gate_sim_netlist: {error}", file=sys.stderr)
        return 1
    print(f"gate_sim_netlist: {inlined} combinational cells inlined")
    for cell, count in sorted(kept.items()):
        print(f"gate_sim_netlist: {count} {cell} kept")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
