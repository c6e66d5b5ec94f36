#!/usr/bin/env python3
# ============================================================================
# azr_gls_cells.py : two-state cell models from Liberty files
# ============================================================================

import argparse
import gzip
import re
import sys

GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r"^\s*(\w+)\s*:\s*\"?([^\";]*)\"?\s*;")
TOKEN = re.compile(r"\s*([A-Za-z_]\w*|[01]|[!*+()'&|^])")
OPERAND_END = re.compile(r"^([A-Za-z_]\w*|[01]|\)|')$")
OPERAND_START = re.compile(r"^([A-Za-z_]\w*|[01]|\(|!)$")


class Cell:
    def __init__(self, name):
        self.name = name
        self.pins = {}
        self.state = None
        self.unsupported = None


def expression(text, cell):
    # Liberty's operators are !, * and +, with ! binding tightest as ~ does
    # in Verilog. Juxtaposed operands, postfix ' and XOR are not taken.
    tokens = []
    position = 0
    text = text.strip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            sys.exit(f"azr_gls_cells.py: {cell}: function not read: {text}")
        tokens.append(match.group(1))
        position = match.end()
    out = []
    for index, token in enumerate(tokens):
        if index and OPERAND_END.match(tokens[index - 1]) and OPERAND_START.match(token):
            sys.exit(f"azr_gls_cells.py: {cell}: juxtaposed operands in {text}")
        if token in ("'", "^"):
            sys.exit(f"azr_gls_cells.py: {cell}: operator {token} in {text}")
        out.append({"!": "~", "*": "&", "+": "|", "0": "1'b0", "1": "1'b1"}.get(token, token))
    return " ".join(out).replace("~ ", "~").replace("( ", "(").replace(" )", ")")


def edge(text, cell):
    # Clock and asynchronous controls must be one pin, true or inverted
    match = re.match(r"^\s*(!?)\s*(\w+)\s*$", text)
    if not match:
        sys.exit(f"azr_gls_cells.py: {cell}: control {text} is not one pin")
    return ("negedge" if match.group(1) else "posedge"), match.group(2), bool(match.group(1))


def read_library(path, cells):
    # Groups nest as library, cell, then pin or ff. Attributes are read only
    # at the level of a cell's pin or ff group.
    opener = gzip.open if path.endswith(".gz") else open
    depth = 0
    cell = None
    current = None
    with opener(path, "rt") as handle:
        for line in handle:
            group = GROUP.match(line)
            if group:
                depth += 1
                kind, name = group.group(1), group.group(2).strip().strip('"')
                if kind == "cell" and depth == 2:
                    cell = Cell(name)
                    cells[name] = cell
                elif cell and depth == 3:
                    if kind == "pin":
                        current = cell.pins.setdefault(name, {})
                    elif kind == "ff":
                        cell.state = {"variables": [item.strip() for item in name.split(",")]}
                        current = cell.state
                    elif kind in ("latch", "statetable", "bus", "bundle", "test_cell"):
                        cell.unsupported = kind
            elif current is not None and depth == 3:
                attribute = ATTRIBUTE.match(line)
                if attribute:
                    current[attribute.group(1)] = attribute.group(2).strip()
            depth += line.count("{") - (1 if group else 0)
            for _ in range(line.count("}")):
                depth -= 1
                if depth < 3:
                    current = None
                if depth < 2:
                    cell = None


def ports(cell):
    inputs = [name for name, pin in cell.pins.items() if pin.get("direction") == "input"]
    outputs = [name for name, pin in cell.pins.items() if pin.get("direction") == "output"]
    return inputs, outputs


def modeled(cell):
    _, outputs = ports(cell)
    return not cell.unsupported and outputs and all("function" in cell.pins[name] for name in outputs)


def write_cell(cell, suffix):
    inputs, outputs = ports(cell)
    lines = [f"module {cell.name}{suffix} ("]
    lines += [f"    input  wire {name}," for name in inputs]
    lines += [f"    output wire {name}," for name in outputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]

    if cell.state:
        state = cell.state
        true_var, false_var = (state["variables"] + [""])[:2]
        kind, clock, _ = edge(state["clocked_on"], cell.name)
        events = [f"{kind} {clock}"]
        controls = []
        for control, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if control in state:
                control_edge, pin, inverted = edge(state[control], cell.name)
                events.append(f"{control_edge} {pin}")
                controls.append((f"{'!' if inverted else ''}{pin}", value))
        lines += [f"  reg {true_var};", ""]
        lines += [f"  always @({' or '.join(events)}) begin"]
        if len(controls) == 2:
            both = {"L": "1'b0", "H": "1'b1"}.get(state.get("clear_preset_var1"))
            if both is None:
                sys.exit(f"azr_gls_cells.py: {cell.name}: clear and preset together give no fixed value")
            lines += [f"    if ({controls[0][0]} && {controls[1][0]}) {true_var} <= {both};"]
            lines += [f"    else if ({controls[0][0]}) {true_var} <= {controls[0][1]};"]
            lines += [f"    else if ({controls[1][0]}) {true_var} <= {controls[1][1]};"]
        elif controls:
            lines += [f"    if ({controls[0][0]}) {true_var} <= {controls[0][1]};"]
        next_state = expression(state["next_state"], cell.name)
        lines += [f"    else {true_var} <= {next_state};" if controls else f"    {true_var} <= {next_state};"]
        lines += ["  end", ""]
        for name in outputs:
            function = cell.pins[name]["function"].strip()
            if function == false_var:
                lines.append(f"  assign {name} = ~{true_var};")
            else:
                lines.append(f"  assign {name} = {expression(function, cell.name)};")
    else:
        for name in outputs:
            lines.append(f"  assign {name} = {expression(cell.pins[name]['function'], cell.name)};")
    lines += ["", "endmodule", ""]
    return lines


def write_bench(cells, out):
    # Each model against the kit's cell, every input pattern of a gate and
    # random stimulus of a register, in four states
    lines = ["// " + "=" * 76, f"// {out.split('/')[-1]} : cell models against the kit's cells", "// " + "=" * 76, ""]
    lines += ["`timescale 1ns / 1ps", "", "module azr_gls_cells_tb;", "", "  int errors = 0;", ""]
    body = []
    for index, cell in enumerate(cells):
        inputs, outputs = ports(cell)
        width = max(len(inputs), 1)
        lines.append(f"  logic [{width - 1}:0] in_{index};")
        for name in outputs:
            lines.append(f"  wire kit_{index}_{name}, model_{index}_{name};")
        for kind in ("kit", "model"):
            suffix = "_model" if kind == "model" else ""
            connections = [f".{name}(in_{index}[{bit}])" for bit, name in enumerate(inputs)]
            connections += [f".{name}({kind}_{index}_{name})" for name in outputs]
            lines.append(f"  {cell.name}{suffix} u_{kind}_{index} ({', '.join(connections)});")
        lines.append("")
        compare = " || ".join(f"kit_{index}_{name} !== model_{index}_{name}" for name in outputs)
        report = f"$error(\"{cell.name}: inputs %b differ\", in_{index}); errors++;"
        if cell.state:
            # Asynchronous controls stay inactive but for one pattern in eight
            controls = [edge(cell.state[control], cell.name)[1] for control in ("clear", "preset") if control in cell.state]
            _, clock, falling = edge(cell.state["clocked_on"], cell.name)
            idle, active = ("1'b1", "1'b0") if falling else ("1'b0", "1'b1")
            body += [f"    in_{index} = '0;", f"    in_{index}[{inputs.index(clock)}] = {idle};"]
            body += [f"    in_{index}[{inputs.index(name)}] = 1'b1;" for name in controls]
            body += ["    #1;", "    repeat (64) begin", f"      in_{index} = {width}'($urandom);",
                     f"      in_{index}[{inputs.index(clock)}] = {idle};"]
            body += [f"      if ($urandom_range(7) != 0) in_{index}[{inputs.index(name)}] = 1'b1;" for name in controls]
            body += ["      #1;", f"      in_{index}[{inputs.index(clock)}] = {active};", "      #1;",
                     f"      if ({compare}) begin {report} end", "    end"]
        else:
            body += [f"    for (int value = 0; value < {2 ** len(inputs)}; value++) begin",
                     f"      in_{index} = {width}'(value);", "      #1;",
                     f"      if ({compare}) begin {report} end", "    end"]
    lines += ["  initial begin"] + body
    lines += ["    if (errors == 0) $display(\"PASS %0d cell models equal to the kit's cells\", " + str(len(cells)) + ");",
              "    else $display(\"FAIL %0d differences\", errors);", "    $finish;", "  end", "", "endmodule", ""]
    with open(out, "w") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", action="append", required=True, help="Liberty file, plain or gzip")
    parser.add_argument("--out", required=True)
    parser.add_argument("--bench", help="also write a bench of the models, named with _model, against the kit's cells")
    args = parser.parse_args()

    cells = {}
    for path in args.lib:
        read_library(path, cells)
    chosen = [cells[name] for name in sorted(cells) if modeled(cells[name])]
    if not chosen:
        sys.exit("azr_gls_cells.py: no cell read")
    suffix = "_model" if args.bench else ""
    lines = ["// " + "=" * 76, f"// {args.out.split('/')[-1]} : two-state cell models for Verilator", "// " + "=" * 76, ""]
    lines += ["`timescale 1ns / 1ps", ""]
    for cell in chosen:
        lines += write_cell(cell, suffix)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines))
    if args.bench:
        write_bench(chosen, args.bench)
    skipped = len(cells) - len(chosen)
    print(f"azr_gls_cells.py: {len(chosen)} cells written, {skipped} without a model (latches, clock gates)")


if __name__ == "__main__":
    main()
