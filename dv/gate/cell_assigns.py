#!/usr/bin/env python3
"""Rewrite the combinational cells of a Yosys netlist as continuous assignments.

Usage: cell_assigns.py NETLIST OUT_NETLIST OUT_BENCH CELL_MODEL.v...

Each cell whose model is built only of and, or, not and buf primitives becomes one assign per output,
with the function taken from the platform's model file. Other cells (flops, macros) are kept as
instances. OUT_BENCH is an Icarus testbench that drives every input combination of every rewritten
cell type into both the platform model and the derived expression and prints CELLS PASSED only when
all of them agree.
"""
import re
import sys

PRIMITIVE = re.compile(r"^\s*(and|or|not|buf)\s*\((.*)\)\s*;")
OPERATORS = {"and": " & ", "or": " | "}


def parse_models(paths):
    """Return {cell: (inputs, {output: expression tree})} for every purely combinational model."""
    cells = {}
    for path in paths:
        with open(path) as text:
            lines = text.read().split("\n")
        index = 0
        while index < len(lines):
            head = re.match(r"^module\s+(\w+)\s*\(", lines[index])
            if not head:
                index += 1
                continue
            name = head.group(1)
            body = []
            index += 1
            while not lines[index].startswith("endmodule"):
                body.append(lines[index])
                index += 1
            model = parse_module(body)
            if model:
                cells[name] = model
    return cells


def parse_module(body):
    inputs = []
    outputs = []
    drivers = {}
    in_specify = False
    for line in body:
        stripped = line.strip()
        if stripped.startswith("specify"):
            in_specify = True
        if stripped.startswith("endspecify"):
            in_specify = False
            continue
        if in_specify or not stripped or stripped.startswith("//"):
            continue
        port = re.match(r"^(input|output)\s+(.*);", stripped)
        if port:
            names = [n.strip() for n in port.group(2).split(",")]
            (inputs if port.group(1) == "input" else outputs).extend(names)
            continue
        if stripped.startswith("wire "):
            continue
        gate = PRIMITIVE.match(line)
        if not gate:
            return None  # anything but the four primitives: keep the cell as an instance
        terms = [t.strip() for t in gate.group(2).split(",")]
        if terms[0] in drivers:
            return None
        drivers[terms[0]] = (gate.group(1), terms[1:])
    if not outputs or not drivers:
        return None

    def tree(net, depth=0):
        if depth > 64:
            raise ValueError("combinational loop in cell model")
        if net in inputs:
            return ("pin", net)
        if re.fullmatch(r"1'b[01]", net):
            return ("const", net)
        if net not in drivers:
            raise ValueError("undriven net %s" % net)
        kind, args = drivers[net]
        return (kind, [tree(a, depth + 1) for a in args])

    try:
        functions = {out: tree(out) for out in outputs}
    except ValueError:
        return None
    return inputs, functions


def render(node, pins):
    """Verilog text of an expression tree, with each pin replaced by its connection."""
    kind = node[0]
    if kind == "pin":
        return "(" + pins[node[1]] + " )"
    if kind == "const":
        return node[1]
    args = [render(a, pins) for a in node[1]]
    if kind == "not":
        return "~" + args[0]
    if kind == "buf":
        return args[0]
    return "(" + OPERATORS[kind].join(args) + ")"


def rewrite(netlist, out_path, cells):
    header = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")
    pin_line = re.compile(r"^    \.(\w+)\((.*)\),?$")
    used = {}
    with open(netlist) as source, open(out_path, "w") as out:
        lines = iter(source)
        for line in lines:
            match = header.match(line.rstrip("\n"))
            if not match or match.group(1) not in cells:
                out.write(line)
                continue
            cell = match.group(1)
            pins = {}
            for pin in lines:
                if pin.strip() == ");":
                    break
                found = pin_line.match(pin.rstrip("\n"))
                if not found:
                    sys.exit("cell_assigns: unparsed pin line of %s %s: %s" % (cell, match.group(2), pin))
                pins[found.group(1)] = found.group(2).strip()
            inputs, functions = cells[cell]
            for name in inputs:
                if not pins.get(name):
                    sys.exit("cell_assigns: input %s of %s %s is not connected" % (name, cell, match.group(2)))
            for output, function in functions.items():
                if pins.get(output):
                    out.write("  assign %s = %s;\n" % (pins[output], render(function, pins)))
            used[cell] = used.get(cell, 0) + 1
    return used


def write_bench(path, used, cells):
    with open(path, "w") as out:
        out.write("`timescale 1ns / 10ps\n\nmodule tb_bgm_cell_assigns;\n")
        out.write("  int errors = 0;\n  int checked = 0;\n\n")
        for number, cell in enumerate(sorted(used)):
            inputs, functions = cells[cell]
            width = len(inputs)
            out.write("  // %s\n" % cell)
            out.write("  logic [%d:0] in_%d;\n" % (max(width - 1, 0), number))
            pins = {name: "in_%d[%d]" % (number, bit) for bit, name in enumerate(inputs)}
            connections = ["." + name + "(" + pins[name] + ")" for name in inputs]
            for output, function in functions.items():
                out.write("  wire model_%d_%s;\n" % (number, output))
                out.write("  wire derived_%d_%s = %s;\n" % (number, output, render(function, pins)))
                connections.append(".%s(model_%d_%s)" % (output, number, output))
            out.write("  %s u_%d (%s);\n\n" % (cell, number, ", ".join(connections)))
        out.write("  initial begin\n")
        for number, cell in enumerate(sorted(used)):
            inputs, functions = cells[cell]
            width = len(inputs)
            out.write("    for (int value = 0; value < %d; value++) begin\n" % (1 << width))
            out.write("      in_%d = value;\n      #1;\n" % number)
            for output in functions:
                out.write("      checked++;\n")
                out.write("      if (model_%d_%s !== derived_%d_%s) begin\n" % (number, output, number, output))
                out.write("        $display(\"%s.%s differs at inputs %%b\", in_%d);\n" % (cell, output, number))
                out.write("        errors++;\n      end\n")
            out.write("    end\n")
        out.write("    if (errors == 0 && checked > 0) $display(\"CELLS PASSED: %%0d cell types, %%0d rows\", %d, checked);\n"
                  % len(used))
        out.write("    else $display(\"CELLS FAILED: %0d of %0d rows differ\", errors, checked);\n")
        out.write("    $finish;\n  end\nendmodule\n")


def main():
    if len(sys.argv) < 5:
        sys.exit(__doc__)
    netlist, out_netlist, out_bench = sys.argv[1:4]
    cells = parse_models(sys.argv[4:])
    used = rewrite(netlist, out_netlist, cells)
    if not used:
        sys.exit("cell_assigns: no cell of the netlist was rewritten")
    write_bench(out_bench, used, cells)
    print("cell_assigns: %d cells of %d types rewritten" % (sum(used.values()), len(used)))


if __name__ == "__main__":
    main()
