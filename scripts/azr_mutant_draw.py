#!/usr/bin/env python3
# ============================================================================
# azr_mutant_draw.py : draw mutant lines and pick their faults
# ============================================================================

import argparse
import os
import re
import subprocess
import sys

# Generated tables and the package hold no logic to mutate
SKIP_FILES = {"azr_pkg.sv", "azr_ldpc_code_pkg.sv", "azr_gf_pkg.sv", "azr_det_pkg.sv",
              "azr_outer_pkg.sv", "azr_sched_pkg.sv"}

# Fault operators, tried in this order from a per-row starting point
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b\w*(state|valid|ready|busy|done|start|count|cnt|ptr|pend|stall|grant|"
    r"req|full|empty|first|last|cancel|free|enable|phase|step|iter|layer|"
    r"beat|seq|held|issue|alloc|retire|active|run)\w*\b",
    re.IGNORECASE,
)

UNIT_OF = [
    ("azr_det", "detector"),
    ("azr_detector", "detector"),
    ("azr_ldpc", "ldpc"),
    ("azr_fir", "intake"),
    ("azr_intake", "intake"),
    ("azr_buf", "buffer"),
    ("azr_sector_buffer", "buffer"),
    ("azr_ram", "buffer"),
    ("azr_sched", "sched"),
    ("azr_outer", "outer"),
    ("azr_gf_", "outer"),
    ("azr_lms", "intake"),
    ("azr_output", "output"),
    ("azr_regs", "regs"),
    ("azr_fifo", "output"),
    ("azr_top", "top"),
]


def unit_of(name):
    for prefix, unit in UNIT_OF:
        if name.startswith(prefix):
            return unit
    return "other"


def logic_lines(path):
    """Lines of statement logic before the assertion section."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            break
        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        code = stripped.split("//")[0]
        if re.match(r"(logic|wire|reg|input|output|localparam|parameter|typedef|import|"
                    r"module|endmodule|genvar|function|endfunction|assert|assume|cover)\b",
                    code):
            continue
        if code.startswith(".") or "$" in code or code.startswith("for ") or "rst_n" in code:
            continue
        if not ("=" in code or code.startswith("if") or code.startswith("else if")
                or "?" in code):
            continue
        yield number, text


def mutate(text, start):
    code, sep, comment = text.partition("//")
    for offset in range(len(OPERATORS)):
        old, new = OPERATORS[(start + offset) % len(OPERATORS)]
        index = code.find(old)
        if index < 0:
            continue
        if old == "!" and code[index:index + 2] == "!=":
            continue
        if old == " < " and "<=" in code[index:index + 3]:
            continue
        mutated = code[:index] + new + code[index + len(old):]
        return old, new, mutated + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="azumaya-rdc-mutants")
    parser.add_argument("--out", default="dv/mutants/mutants.tsv")
    parser.add_argument("--files", default="",
                        help="draw only from these files, NAME:REGEX keeps the lines matching REGEX")
    parser.add_argument("--append", action="store_true", help="add rows after the table's last")
    args = parser.parse_args()

    selected = {}
    for entry in args.files.split():
        name, _, pattern = entry.partition(":")
        selected[name] = re.compile(pattern, re.IGNORECASE) if pattern else None
    pools = {}
    for name in sorted(os.listdir(args.rtl)):
        if not name.endswith(".sv") or name in SKIP_FILES:
            continue
        if selected and name not in selected:
            continue
        unit = unit_of(name)
        for number, text in logic_lines(os.path.join(args.rtl, name)):
            if selected.get(name) and not selected[name].search(text.split("//")[0]):
                continue
            kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
            if mutate(text, 0) is not None:
                pools.setdefault((unit, kind), []).append(f"{name}:{number}")

    # Quotas: an even share per unit, half of all rows in control logic
    units = sorted({unit for unit, _ in pools})
    quota = {unit: args.count // len(units) for unit in units}
    for unit in units[:args.count - sum(quota.values())]:
        quota[unit] += 1
    seed_file = os.path.join("/tmp", "azr_mutant_seed")
    with open(seed_file, "wb") as handle:
        handle.write((args.seed * 4096).encode())

    rows = []
    control_left = args.count // 2
    for position, unit in enumerate(units):
        wanted_control = min(quota[unit] // 2 + (position % 2) * (quota[unit] % 2), control_left)
        control_left -= wanted_control
        for kind, wanted in (("control", wanted_control), ("data", quota[unit] - wanted_control)):
            pool = pools.get((unit, kind), [])
            source = "\n".join(pool) + "\n"
            drawn = subprocess.run(["shuf", "-n", str(wanted), "--random-source", seed_file],
                                   input=source, capture_output=True, text=True, check=True)
            for entry in drawn.stdout.split():
                name, number = entry.split(":")
                with open(os.path.join(args.rtl, name)) as handle:
                    text = handle.read().split("\n")[int(number) - 1]
                rows.append((kind, name, int(number), text))

    # Shortfall of small units, drawn from every unit's remaining lines
    taken = {f"{name}:{number}" for _, name, number, _ in rows}
    for kind in ("control", "data"):
        have = sum(1 for row in rows if row[0] == kind)
        wanted = (args.count // 2 if kind == "control" else args.count - args.count // 2) - have
        if wanted <= 0:
            continue
        pool = [entry for (unit, pool_kind), lines in sorted(pools.items()) if pool_kind == kind
                for entry in lines if entry not in taken]
        drawn = subprocess.run(["shuf", "-n", str(wanted), "--random-source", seed_file],
                               input="\n".join(pool) + "\n", capture_output=True, text=True,
                               check=True)
        for entry in drawn.stdout.split():
            name, number = entry.split(":")
            with open(os.path.join(args.rtl, name)) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            rows.append((kind, name, int(number), text))

    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    # Removed rows keep their numbers, so new rows follow the highest
    first = 1
    if args.append:
        with open(args.out) as handle:
            ids = [int(line.split("\t")[0][1:]) for line in handle
                   if re.match(r"M\d+\t", line)]
        first = max(ids, default=0) + 1
    with open(args.out, "a" if args.append else "w") as handle:
        if not args.append:
            handle.write("id\tunit\tkind\tfile\tline\toperator\told\tnew\ttest\n")
        for index, (kind, name, number, text) in enumerate(rows, start=first):
            old, new, mutated = mutate(text, index)
            unit = unit_of(name)
            handle.write(f"M{index:02d}\t{unit}\t{kind}\t{name}\t{number}\t{old.strip()}->"
                         f"{new.strip() or 'none'}\t{text.strip()}\t{mutated.strip()}\t-\n")
    control = sum(1 for row in rows if row[0] == "control")
    print(f"{len(rows)} rows, {control} in control logic, units {', '.join(units)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
