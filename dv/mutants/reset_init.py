#!/usr/bin/env python3
# =============================================================================
# reset_init.py : reset values as initial flop values
# =============================================================================
"""Give every flop of a flattened RTLIL module an initial value.

A flop with an asynchronous reset starts at its reset value, every other
flop at zero. Each Q is moved to a new wire that carries the init
attribute, and the old net is driven from it. A latch, a set-reset flop,
a reset value that is not a constant or a module that is not alone in the
file stops the script.
"""
import re
import sys

PLAIN = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$ff"}
RESET_PARAM = {"$adff", "$adffe"}
RESET_PORT = {"$aldff", "$aldffe"}
REFUSED = {"$dffsr", "$dffsre", "$sr", "$dlatch", "$adlatch", "$dlatchsr",
           "$anyinit", "$mem", "$mem_v2"}
Q_PORT = "\\Q"
CONSTANT = re.compile(r"^(\d+)'([01xz]+)$")


def fail(message):
    sys.exit(f"reset_init.py: {message}")


def constant(text, width):
    match = CONSTANT.match(text.strip())
    if not match or int(match.group(1)) != width:
        return None
    bits = match.group(2)
    return None if "x" in bits or "z" in bits else bits


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: reset_init.py INPUT.il OUTPUT.il")
    lines = open(sys.argv[1]).read().split("\n")
    if sum(1 for line in lines if line.startswith("module ")) != 1:
        fail("expected exactly one module, flatten first")

    # Flop cells and their initial values
    cells = []
    cell = None
    for number, line in enumerate(lines):
        words = line.split()
        if line.startswith("  cell "):
            cell = {"type": words[1], "params": {}, "ports": {}, "q_line": None}
        elif cell is not None and line.startswith("    parameter "):
            cell["params"][words[1]] = " ".join(words[2:])
        elif cell is not None and line.startswith("    connect "):
            cell["ports"][words[1]] = " ".join(words[2:])
            if words[1] == Q_PORT:
                cell["q_line"] = number
        elif cell is not None and line == "  end":
            if cell["type"] in REFUSED or cell["type"].startswith("$_"):
                fail(f"unsupported cell {cell['type']}")
            if cell["type"] in PLAIN | RESET_PARAM | RESET_PORT:
                cells.append(cell)
            cell = None

    # New Q wires
    wires = []
    drives = []
    resets = 0
    for index, cell in enumerate(cells):
        width = int(cell["params"]["\\WIDTH"])
        if cell["type"] in RESET_PARAM:
            value = constant(cell["params"]["\\ARST_VALUE"], width)
            resets += 1
        elif cell["type"] in RESET_PORT:
            value = constant(cell["ports"]["\\AD"], width)
            resets += 1
        else:
            value = "0" * width
        if value is None:
            fail(f"reset value of a {cell['type']} is not a constant")
        name = f"\\reset_init_q{index}"
        wires.append(f"  attribute \\init {width}'{value}")
        wires.append(f"  wire width {width} {name}")
        drives.append(f"  connect {cell['ports'][Q_PORT]} {name}")
        lines[cell["q_line"]] = f"    connect \\Q {name}"
    if resets == 0:
        fail("no flop with an asynchronous reset")

    # Wires after the module line, drivers before its end
    start = next(n for n, line in enumerate(lines) if line.startswith("module "))
    finish = max(n for n, line in enumerate(lines) if line == "end")
    lines = lines[:start + 1] + wires + lines[start + 1:finish] + drives + lines[finish:]
    with open(sys.argv[2], "w") as out:
        out.write("\n".join(lines))
    print(f"reset_init.py: {len(cells)} flops, {resets} with a reset value")


if __name__ == "__main__":
    main()
