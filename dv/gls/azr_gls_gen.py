#!/usr/bin/env python3
# ============================================================================
# azr_gls_gen.py : reset testbench and top-level wrapper of a netlist
# ============================================================================

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
SPEC = re.compile(r"^(\w+)(?:\[(\d+):(\d+)\])?$")
CONTROL = re.compile(r"(valid|ready)$|^(pready|pslverr|irq)$")
INSTANCE = re.compile(r"^\s*(\w+)\s+(\S+)\s*\($")

# Cells and their complements, with the same pins
COMPLEMENT = {
    "INVxp33": "BUFx2",
    "INVx1": "BUFx2",
    "BUFx2": "INVx1",
    "NAND2xp33": "AND2x2",
    "AND2x2": "NAND2xp33",
    "NOR2xp33": "OR2x2",
    "OR2x2": "NOR2xp33",
    "XOR2xp5": "XNOR2xp5",
    "XNOR2xp5": "XOR2xp5",
    "AOI21xp33": "AO21x1",
    "AO21x1": "AOI21xp33",
    "OAI21xp33": "OA21x2",
    "OA21x2": "OAI21xp33",
    "AOI22xp33": "AO22x1",
    "AO22x1": "AOI22xp33",
    "OAI22xp33": "OA22x2",
    "OA22x2": "OAI22xp33",
}
PARAMETER = re.compile(r"^\s*parameter\s+(type\s+|int\s+|integer\s+|bit\s+|logic\s+(?:\[[^]]*\]\s*)?)?(\w+)\s*=\s*(.+?)\s*,?\s*$")


def header_lines(path, top, end):
    # Lines after the module line of top, up to the first that matches end
    lines = []
    inside = False
    with open(path) as handle:
        for line in handle:
            if re.match(rf"^\s*module\s+{top}\b", line):
                inside = True
                continue
            if not inside:
                continue
            if re.match(end, line):
                break
            lines.append(line)
    if not inside:
        sys.exit(f"azr_gls_gen.py: module {top} not found in {path}")
    return lines


def read_ports(netlist, top):
    ports = []
    for line in header_lines(netlist, top, r"^\s*(wire|endmodule)\b|^\s*\w+\s+\w+\s*\("):
        match = PORT.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            width = int(msb) - int(lsb) + 1 if msb is not None else 1
            ports.append((direction, name, width))
    return ports


def control_bits(ports, extra):
    widths = {name: width for direction, name, width in ports if direction == "output"}
    checked = []
    for name, width in widths.items():
        if CONTROL.search(name):
            checked.append((name, width - 1, 0))
    for spec in extra:
        match = SPEC.match(spec)
        if not match or match.group(1) not in widths:
            sys.exit(f"azr_gls_gen.py: no output {spec}")
        name, msb, lsb = match.groups()
        if any(entry[0] == name for entry in checked):
            continue
        if msb is None:
            msb, lsb = widths[name] - 1, 0
        checked.append((name, int(msb), int(lsb)))
    if not checked:
        sys.exit("azr_gls_gen.py: no control output to check")
    return checked


def input_value(name, width):
    # Ready inputs are held high and every other input low, so that no
    # transfer starts and no output waits on its sink.
    return f"{width}'b0" if not name.endswith("ready") else f"{{{width}{{1'b1}}}}"


def write_bench(ports, top, checked, cycles, no_reset, out):
    lines = ["// " + "=" * 76, f"// {out.split('/')[-1]} : reset of {top} from unknown state", "// " + "=" * 76, ""]
    lines += ["`timescale 1ns / 1ps", "", "module azr_gls_reset_tb;", ""]
    for direction, name, width in ports:
        kind = "logic" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines += ["", f"  {top} u_dut ("]
    lines += [f"      .{name}({name})," for _, name, _ in ports]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", ""]

    lines += ["  // Clock", "  initial begin", "    clk = 1'b0;", "    forever #1.389 clk = ~clk;", "  end", ""]

    lines += ["  int unknown_bits;", "  int other_bits;", "  int errors = 0;", ""]
    lines += ["  // Control outputs", "  task automatic check(input string phase);", "    unknown_bits = 0;"]
    for name, msb, lsb in checked:
        lines += [
            f"    for (int i = {lsb}; i <= {msb}; i++) begin",
            f"      if ($isunknown({name}[i])) begin",
            "        unknown_bits++;",
            f"        $display(\"unknown %s at %0t: {name}[%0d]\", phase, $time, i);",
            "      end",
            "    end",
        ]
    lines += ["    if (unknown_bits != 0) begin", "      errors++;",
              "      $error(\"%0d control output bits unknown %s\", unknown_bits, phase);", "    end",
              "  endtask", ""]

    checked_names = {name for name, _, _ in checked}
    others = [(name, width) for direction, name, width in ports if direction == "output" and name not in checked_names]
    lines += ["  // Other outputs, counted only", "  task automatic count_others();", "    other_bits = 0;"]
    for name, width in others:
        lines += [
            f"    if ($isunknown({name})) begin",
            f"      for (int i = 0; i < {width}; i++) other_bits += $isunknown({name}[i]) ? 1 : 0;",
            f"      $display(\"unknown other output: {name}\");",
            "    end",
        ]
    lines += ["  endtask", ""]

    control_count = sum(msb - lsb + 1 for _, msb, lsb in checked)
    lines += ["  // Reset from unknown state", "  initial begin"]
    for direction, name, width in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            lines.append(f"    {name} = {input_value(name, width)};")
    lines += [
        f"    rst_n = 1'b{1 if no_reset else 0};",
        "    repeat (4) @(negedge clk);",
        "    check(\"in reset\");",
        "    rst_n = 1'b1;",
        f"    repeat ({cycles}) begin",
        "      @(negedge clk);",
        "      check(\"after reset\");",
        "    end",
        "    count_others();",
        "    if (errors == 0) begin",
        f"      $display(\"PASS {top}: {control_count} control output bits known in reset and {cycles} cycles after, "
        f"%0d other output bits unknown\", other_bits);",
        "    end else begin",
        f"      $display(\"FAIL {top}: control outputs unknown in %0d checks\", errors);",
        "    end",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def read_header(rtl, top):
    # Package imports and parameters of the RTL module, one per line as
    # Verible writes them. Local parameters are not settable and are skipped.
    imports = []
    params = []
    for line in header_lines(rtl, top, r"^\s*\)\s*(\(|;)"):
        match = re.match(r"^\s*import\s+(\w+::\*)\s*;", line)
        if match:
            imports.append(match.group(1))
            continue
        if not re.match(r"^\s*parameter\b", line):
            continue
        match = PARAMETER.match(line)
        if not match:
            sys.exit(f"azr_gls_gen.py: parameter line of {rtl} not read: {line.strip()}")
        kind, name, default = match.groups()
        params.append(("type" if kind.strip() == "type" else kind.strip(), name, default.strip()))
    return imports, params


def write_wrapper(ports, top, gates, imports, params, delay, out):
    lines = ["// " + "=" * 76, f"// {out.split('/')[-1]} : netlist of {top} in place of its RTL", "// " + "=" * 76, ""]
    lines += ["`timescale 1ns / 1ps", "", f"module {top}"]
    lines += [f"  import {package};" for package in imports]
    if params:
        lines += ["#("]
        lines += [f"    parameter {kind} {name} = {default}," for kind, name, default in params]
        lines[-1] = lines[-1].rstrip(",")
        lines += [") ("]
    elif imports:
        lines += ["("]
    else:
        lines[-1] += " ("
    for direction, name, width in ports:
        lines.append(f"    {direction} wire [{width - 1}:0] {name},")
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]

    # The netlist was synthesized with the RTL's defaults, so an instance
    # that sets other values or types must stop the run.
    if params:
        lines += ["  // Parameters of the netlist", "  initial begin"]
        for kind, name, default in params:
            if kind == "type":
                lines += [f"    if ($bits({name}) != $bits({default})) begin",
                          f"      $fatal(1, \"{top}: type {name} differs from the netlist's {default}\");",
                          "    end"]
            else:
                lines += [f"    if ({name} != ({default})) begin",
                          f"      $fatal(1, \"{top}: {name} is %0d, the netlist's is %0d\", {name}, {default});",
                          "    end"]
        lines += ["  end", ""]

    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] gates_{name};")
    lines += [""]

    # The kit's cell models switch in zero time, so each output is delayed,
    # or a register of the RTL could take the value that a cell register sets
    # on the same clock edge. Models whose registers update by nonblocking
    # assignment need no delay (--delay 0).
    lines += ["  // Outputs behind the same edge" if delay != "0" else "  // Outputs"]
    for name, _ in outputs:
        lines.append(f"  assign #{delay} {name} = gates_{name};" if delay != "0" else f"  assign {name} = gates_{name};")
    lines += ["", f"  {gates} u_gates ("]
    for direction, name, _ in ports:
        signal = name if direction == "input" else f"gates_{name}"
        lines.append(f"      .{name}({signal}),")
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", "", "endmodule"]
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_probe(netlist, net, out):
    # The cell whose output pin Y drives the net becomes its complement
    with open(netlist) as handle:
        lines = handle.readlines()
    start = None
    for index, line in enumerate(lines):
        match = INSTANCE.match(line)
        if match:
            start = index
        elif start is not None and line.strip().rstrip(",") == f".Y({net})":
            cell, instance = INSTANCE.match(lines[start]).groups()
            base, suffix = (cell.split("_", 1) + [""])[:2]
            if base not in COMPLEMENT:
                sys.exit(f"azr_gls_gen.py: {cell} {instance} drives {net} and has no complement to take")
            changed = f"{COMPLEMENT[base]}_{suffix}" if suffix else COMPLEMENT[base]
            lines[start] = lines[start].replace(cell, changed, 1)
            with open(out, "w") as handle:
                handle.writelines(lines)
            print(f"azr_gls_gen.py: {instance} driving {net} changed from {cell} to {changed}")
            return
    sys.exit(f"azr_gls_gen.py: no cell output Y drives {net} in {netlist}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=("reset", "wrapper", "probe"))
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", help="reset, wrapper: module name of the unit")
    parser.add_argument("--control", default="", help="reset: further outputs to check, NAME or NAME[MSB:LSB]")
    parser.add_argument("--cycles", type=int, default=16)
    parser.add_argument("--no-reset", action="store_true", help="reset: keep rst_n high, for a probe of the check")
    parser.add_argument("--gates", help="wrapper: module name of the netlist")
    parser.add_argument("--rtl", help="wrapper: RTL file of the module, for its imports and parameters")
    parser.add_argument("--delay", default="0.01", help="wrapper: output delay in ns")
    parser.add_argument("--net", help="probe: net whose driving cell is made its complement")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    if args.kind == "probe":
        if not args.net:
            sys.exit("azr_gls_gen.py: a probe needs --net")
        write_probe(args.netlist, args.net, args.out)
        return
    if not args.top:
        sys.exit("azr_gls_gen.py: a bench or wrapper needs --top")

    ports = read_ports(args.netlist, args.gates if args.kind == "wrapper" and args.gates else args.top)
    names = {name for _, name, _ in ports}
    if args.kind == "reset":
        if "clk" not in names or "rst_n" not in names:
            sys.exit(f"azr_gls_gen.py: {args.top} lacks clk or rst_n")
        checked = control_bits(ports, args.control.split())
        write_bench(ports, args.top, checked, args.cycles, args.no_reset, args.out)
    else:
        if not args.gates or not args.rtl:
            sys.exit("azr_gls_gen.py: a wrapper needs --gates and --rtl")
        imports, params = read_header(args.rtl, args.top)
        write_wrapper(ports, args.top, args.gates, imports, params, args.delay, args.out)


if __name__ == "__main__":
    main()
