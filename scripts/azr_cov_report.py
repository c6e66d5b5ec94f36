#!/usr/bin/env python3
# ============================================================================
# azr_cov_report.py : coverage summary of verilator_coverage against a target
# ============================================================================

import argparse
import re
import subprocess
import sys

SECTIONS = ("Coverage Summary:", "Hierarchy Coverage Summary:", "Design Unit Coverage Summary:")
NOTE = "Note: hierarchy report contains collapsed hierarchy paths"
UNIT = re.compile(r"^  (\S+)$")
FIGURE = re.compile(r"^ +(\w+) +: +([\d.]+)% \( *(\d+)/ *(\d+)\)$")


def read_summary(data):
    command = ["verilator_coverage", "--report", "summary,hier", "--levels", "1", data]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: FAIL: {' '.join(command)} exited with {result.returncode}\n{result.stderr}")

    sections = {}
    section = unit = None
    for number, text in enumerate(result.stdout.splitlines(), start=1):
        if text in SECTIONS:
            section = sections.setdefault(text, {})
            unit = None
        elif text.startswith(NOTE):
            continue
        elif section is not None and UNIT.match(text):
            unit = section.setdefault(UNIT.match(text).group(1), {})
        elif section is not None and FIGURE.match(text):
            kind, pct, hit, total = FIGURE.match(text).groups()
            figures = unit if unit is not None else section.setdefault(None, {})
            figures[kind] = (float(pct), int(hit), int(total))
        else:
            sys.exit(f"coverage: FAIL: unparsed line {number} of the tool's summary: '{text}'")
    for name in (SECTIONS[0], SECTIONS[2]):
        if name not in sections:
            sys.exit(f"coverage: FAIL: no '{name}' in the tool's summary")
    return sections[SECTIONS[0]].get(None, {}), sections[SECTIONS[2]]


def main():
    parser = argparse.ArgumentParser(description="Coverage figures of verilator_coverage")
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--target", type=float, required=True, help="required percentage")
    parser.add_argument("--report", required=True, help="report written here")
    parser.add_argument("--known", nargs="*", default=[],
                        help="UNIT=N, design units with N cover points listed as never hit")
    args = parser.parse_args()
    known = {}
    for entry in args.known:
        name, _, count = entry.partition("=")
        if not count.isdigit():
            sys.exit(f"coverage: FAIL: known cover points '{entry}' are not UNIT=N")
        known[name] = int(count)
    total, units = read_summary(args.data)

    # Design units with line or branch points, as the tool names them
    rule = "=" * 40 + " " + " ".join(["=" * 13, "=" * 7] * 2)
    out = [rule, f"{'Design unit':40s} {'Lines':13s} {'%':7s} {'Branches':13s} %", rule]
    for name in sorted(units):
        figures = units[name]
        if "line" not in figures and "branch" not in figures:
            continue
        cells = []
        for kind in ("line", "branch"):
            pct, hit, count = figures.get(kind, (100.0, 0, 0))
            cells += [f"{hit} / {count}", f"{pct:.1f}"]
        label = name[:-1] + "\\_" if name.endswith("_") else name
        out.append(f"{label:40s} {cells[0]:13s} {cells[1]:7s} {cells[2]:13s} {cells[3]}")
    out.append(rule)

    verdict = []
    for kind in ("line", "branch", "user"):
        if kind not in total or total[kind][2] == 0:
            verdict.append(f"no {kind} points in the tool's summary")
            continue
        pct, hit, count = total[kind]
        out.append(f"{kind:7s} {pct:5.1f} % ({hit} / {count})")
        if kind == "user" and hit < count - sum(known.values()):
            verdict.append(f"{count - hit} cover points never hit")
        elif kind != "user" and pct < args.target:
            verdict.append(f"{kind} {pct:.1f} % below {args.target:.0f} %")

    # Cover points listed as known issues must be exactly those never hit
    for name, count in sorted(known.items()):
        if name not in units or "user" not in units[name]:
            verdict.append(f"no cover points of {name} in the tool's summary")
            continue
        _, hit, total = units[name]["user"]
        out.append(f"known   {name} {total - hit} of {total} cover points never hit, {count} listed")
        if total - hit != count:
            verdict.append(f"{name} has {total - hit} cover points never hit, {count} listed")

    out.append("coverage: " + ("FAIL: " + ", ".join(verdict) if verdict else f"PASS, target {args.target:.0f} %"))
    text = "\n".join(out) + "\n"
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if verdict else 0


if __name__ == "__main__":
    sys.exit(main())
