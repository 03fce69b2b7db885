#!/usr/bin/env python3
# Netlist with cells as assignments

import re
import sys

CELL_SUFFIX = "_ASAP7_75t_R"
FLOP_PREFIX = "DFFHQN"
INSTANCE_RE = re.compile(r"^(\s*)([A-Za-z0-9_]+" + CELL_SUFFIX + r")\s+(\\\S+ |\S+)\s*\($")
CONNECTION_RE = re.compile(r"^\s*\.([A-Za-z0-9_]+)\((.*)\),?\s*$")
FUNCTION_RE = re.compile(r"^[A-Za-z0-9_ !*+^()]*$")
TOKEN_RE = re.compile(r"[A-Za-z_][A-Za-z0-9_]*|[01]|[!*+^()]")


def fail(message):
    sys.stderr.write("gls-cells: FAIL: %s\n" % message)
    sys.exit(1)


def read_functions(paths):
    """Return {cell: {output pin: function}} from the Liberty files."""
    functions = {}
    for path in paths:
        cell = None
        pin = None
        direction = None
        with open(path) as liberty:
            for line in liberty:
                match = re.match(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    pin = None
                    continue
                match = re.match(r"^\s*pin\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)", line)
                if match:
                    pin = match.group(1)
                    direction = None
                    continue
                match = re.match(r"^\s*direction\s*:\s*(\w+)", line)
                if match:
                    direction = match.group(1)
                    continue
                match = re.match(r"^\s*function\s*:\s*\"(.*)\"", line)
                if match and cell and pin and direction == "output":
                    functions.setdefault(cell, {})[pin] = match.group(1)
    return functions


def to_verilog(function, connections, cell):
    """Translate one Liberty function with the pins replaced by their nets."""
    if not FUNCTION_RE.match(function):
        fail("cannot translate the function %r of %s" % (function, cell))
    tokens = TOKEN_RE.findall(function)
    if "".join(tokens) != function.replace(" ", ""):
        fail("cannot translate the function %r of %s" % (function, cell))
    words = []
    previous = None
    for token in tokens:
        operand = token not in "!*+^()"
        # Adjacent operands would be an implicit AND, which ASAP7 does not use
        if operand and previous is not None and (previous not in "!*+^()" or previous == ")"):
            fail("implicit operator in the function %r of %s" % (function, cell))
        if token in ("0", "1"):
            words.append("1'b" + token)
        elif operand:
            if token not in connections:
                fail("pin %s of %s is not connected" % (token, cell))
            words.append("(" + connections[token] + ")")
        else:
            words.append({"!": "~", "*": "&", "+": "|"}.get(token, token))
        previous = token
    return " ".join(words)


def main():
    if len(sys.argv) < 4:
        fail("usage: gls_cell_assigns.py <netlist in> <netlist out> <liberty>...")
    functions = read_functions(sys.argv[3:])
    if not functions:
        fail("no cell functions in the Liberty files")

    converted = 0
    flops = 0
    with open(sys.argv[1]) as source, open(sys.argv[2], "w") as target:
        lines = iter(source)
        for line in lines:
            match = INSTANCE_RE.match(line.rstrip("\n"))
            if not match:
                target.write(line)
                continue

            # Collect the pin connections of one cell
            indent, cell, name = match.group(1), match.group(2), match.group(3).strip()
            connections = {}
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                pin = CONNECTION_RE.match(pin_line)
                if not pin:
                    fail("cannot read the connection %r of %s" % (pin_line.strip(), name))
                if pin.group(2).strip():
                    connections[pin.group(1)] = pin.group(2)
            else:
                fail("instance %s is not closed" % name)

            # Write the flop or the assignments
            if cell.startswith(FLOP_PREFIX):
                for pin in ("CLK", "D", "QN"):
                    if pin not in connections:
                        fail("flop %s has no %s" % (name, pin))
                register = "gls_flop_%d" % flops
                target.write("%sreg %s;\n" % (indent, register))
                target.write("%salways @(posedge %s) %s <= ~(%s);\n"
                             % (indent, connections["CLK"], register, connections["D"]))
                target.write("%sassign %s = %s;\n" % (indent, connections["QN"], register))
                flops += 1
            else:
                if cell not in functions:
                    fail("cell %s has no Liberty function" % cell)
                for pin, function in functions[cell].items():
                    if pin in connections:
                        target.write("%sassign %s = %s;\n"
                                     % (indent, connections[pin], to_verilog(function, connections, cell)))
            converted += 1

    print("gls-cells: %d cells written as statements, %d of them flops" % (converted, flops))


if __name__ == "__main__":
    main()
