#!/usr/bin/env python3
# ============================================================================
# azr_pnr_check.py : sign-off check of one laid-out unit
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?"

LAYOUT_KEYS = (
    ["cells", "macros", "cell_area_um2", "macro_area_um2", "core_area_um2",
     "die_area_um2", "utilization_pct", "unrouted_nets", "reset_ports",
     "async_registers"]
    + [f"{kind}_{corner}" for corner in CORNERS
       for kind in ("setup_wns", "setup_tns", "hold_wns", "hold_tns")])

SYNTH_KEYS = ("cells", "registers", "area", "worst slack",
              "total negative slack", "cpu", "peak memory")


class Check:
    def __init__(self):
        self.errors = []

    def fail(self, text):
        self.errors.append(text)

    def read(self, path):
        if not path.is_file():
            self.fail(f"missing report {path}")
            return None
        return path.read_text().splitlines()


def parse_pairs(check, path, keys, pattern):
    """Key and number a line; every line must parse and every key appear."""
    lines = check.read(path)
    values = {}
    if lines is None:
        return values
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(pattern, line.strip())
        if not match or match.group(1) not in keys:
            check.fail(f"{path.name}:{number}: unparsed line: {line.strip()}")
            continue
        values[match.group(1)] = float(match.group(2))
    for key in keys:
        if key not in values:
            check.fail(f"{path.name}: no value for {key}")
    return values


def count_drc(check, path):
    """Violations in the router's DRC report; unknown lines fail."""
    lines = check.read(path)
    if lines is None:
        return None
    count = 0
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if text.startswith("violation type:"):
            count += 1
        elif text and not re.match(r"(srcs:|bbox\s*=|comment:|cellEdge|layer)", text):
            check.fail(f"{path.name}:{number}: unparsed line: {text}")
    return count


def reset_checks(check, path):
    """Worst recovery and removal slack from rst_n, both required."""
    lines = check.read(path)
    found = {}
    if lines is None:
        return found
    blocks = "\n".join(lines).split("Startpoint:")[1:]
    for block in blocks:
        kind = re.search(r"\((recovery|removal) check", block)
        slack = re.search(rf"^\s*({NUMBER})\s+slack \((MET|VIOLATED)\)", block, re.M)
        if not slack:
            check.fail(f"{path.name}: path without a slack")
        elif kind:
            value = float(slack.group(1))
            found[kind.group(1)] = min(value, found.get(kind.group(1), value))
    for kind in ("recovery", "removal"):
        if kind not in found:
            check.fail(f"{path.name}: no {kind} check from rst_n")
    return found


def netlist_has_reset(check, path):
    """Whether the synthesis netlist declares the input rst_n."""
    if not path.is_file():
        check.fail(f"missing netlist {path}")
        return None
    declaration = re.compile(r"\s*input\s+(?:\[[^\]]*\]\s*)?([^;]*);")
    with path.open() as netlist:
        for line in netlist:
            match = declaration.match(line)
            if match and "rst_n" in re.split(r"[\s,]+", match.group(1)):
                return True
            if line.lstrip().startswith("endmodule"):
                break
    return False


def parse_layout(check, path, unit):
    """Layout figures of the report hook; every line must parse."""
    lines = check.read(path)
    values = {}
    if lines is None:
        return values
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(rf"(\w+) ({NUMBER})", text)
        if text == f"unit {unit}":
            values["unit"] = unit
        elif match and match.group(1) in LAYOUT_KEYS:
            values[match.group(1)] = float(match.group(2))
        else:
            check.fail(f"{path.name}:{number}: unparsed line: {text}")
    for key in ("unit",) + tuple(LAYOUT_KEYS):
        if key not in values:
            check.fail(f"{path.name}: no value for {key}")
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--synth", required=True, type=Path)
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--runtime", required=True, type=Path)
    args = parser.parse_args()
    check = Check()

    runtime = parse_pairs(check, args.runtime, ("runtime_s", "flow_exit"),
                          rf"(\S+) ({NUMBER})")
    synth = parse_pairs(check, args.synth / "results.rpt", SYNTH_KEYS,
                        rf"([a-z ]+?) ({NUMBER})(?: (?:s|MB))?")
    layout = parse_layout(check, args.reports / "azr_pnr.rpt", args.unit)
    drc = count_drc(check, args.reports / "5_route_drc.rpt")
    synth_reset = netlist_has_reset(check, args.synth / f"{args.unit}.v")

    # A unit without rst_n is accepted without recovery and removal checks
    # only when neither netlist has the port and no register has an
    # asynchronous set or reset pin.
    reset = {}
    reset_ports = layout.get("reset_ports")
    async_registers = layout.get("async_registers")
    if reset_ports is None or async_registers is None:
        reset_mode = "unknown"
    elif reset_ports > 0:
        reset_mode = "timed"
        reset = reset_checks(check, args.reports / "azr_reset.rpt")
        if synth_reset is False:
            check.fail("routed unit has rst_n but the synthesis netlist has not")
    else:
        reset_mode = "no_rst_n_port"
        if async_registers > 0:
            check.fail(f"{async_registers:g} asynchronously reset registers "
                       "in a unit without rst_n")
        if synth_reset:
            check.fail("synthesis netlist has rst_n but the routed unit has not")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            check.read(args.reports / f"azr_{kind}_{corner}.rpt")

    # Sign-off rules
    if runtime.get("flow_exit", 1) != 0:
        check.fail("layout flow did not finish")
    if drc:
        check.fail(f"{drc} router DRC violations")
    if layout.get("unrouted_nets", 1) != 0:
        check.fail(f"{layout.get('unrouted_nets')} unrouted nets")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = layout.get(f"{kind}_wns_{corner}")
            if slack is not None and slack < 0:
                check.fail(f"negative {kind} slack at {corner}: {slack:.1f} ps")
    for kind, slack in reset.items():
        if slack < 0:
            check.fail(f"negative {kind} slack from rst_n: {slack:.1f} ps")

    # Summary, one line, then the failures
    fields = [f"unit={args.unit}"]
    for key in ("cells", "area"):
        fields.append(f"synth_{key}={synth.get(key, 'none')}")
    for key in LAYOUT_KEYS:
        if key in layout:
            fields.append(f"{key}={layout[key]:g}")
    fields.append(f"drc={drc}")
    fields.append(f"reset={reset_mode}")
    for kind in ("recovery", "removal"):
        fields.append(f"{kind}={reset.get(kind, 'none')}")
    fields.append(f"runtime_s={runtime.get('runtime_s', 'none')}")
    print(" ".join(fields))
    for error in check.errors:
        print(f"FAIL {args.unit}: {error}")
    return 1 if check.errors else 0


if __name__ == "__main__":
    sys.exit(main())
