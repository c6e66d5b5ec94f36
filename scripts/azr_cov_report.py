#!/usr/bin/env python3
# ============================================================================
# azr_cov_report.py : line and branch coverage of the RTL
# ============================================================================

import argparse
import collections
import fnmatch
import re
import sys

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(Exception):
    pass


# ============================================================================
# Parsing
# ============================================================================


def read_points(path):
    """Sum the counts of each source point over instances."""
    points = collections.defaultdict(int)
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().split("\n")
    if not lines or lines[0] != HEADER:
        raise CoverageError(f"{path}: missing header '{HEADER}'")
    for number, text in enumerate(lines[1:], start=2):
        if text == "" or text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, sep, value = item.partition("\x02")
            if not sep:
                raise CoverageError(f"{path}:{number}: unparsed field '{item}'")
            fields[key] = value
        for key in ("f", "l", "t", "o", "page"):
            if key not in fields:
                raise CoverageError(f"{path}:{number}: point without '{key}'")
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
               fields["o"], fields.get("S", ""), fields["page"].split("/")[0])
        points[key] += int(match.group(2))
    return points


def span_lines(span):
    result = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        result.update(range(int(first), int(last or first) + 1))
    return result


# ============================================================================
# Exclusions
# ============================================================================


def guarded_lines(lines, guard):
    """Lines from `ifndef GUARD to its `endif, nested conditionals followed."""
    result = set()
    depth = 0
    for number, text in enumerate(lines, start=1):
        word = text.strip()
        if depth == 0:
            if word.startswith("`ifndef " + guard) and word.split()[1] == guard:
                depth = 1
                result.add(number)
            continue
        result.add(number)
        if word.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif word.startswith("`endif"):
            depth -= 1
    if depth:
        raise CoverageError(f"`ifndef {guard} without `endif")
    return result


def function_lines(name, lines, sources):
    """Lines of a function that only initializes localparams."""
    first = None
    for number, text in enumerate(lines, start=1):
        if re.search(r"\bfunction\b.*\b" + name + r"\s*\(", text):
            first = number
            break
    if first is None:
        raise CoverageError(f"function {name} not found")
    last = next((number for number in range(first, len(lines) + 1)
                 if re.search(r"\bendfunction\b", lines[number - 1])), None)
    if last is None:
        raise CoverageError(f"function {name} without endfunction")
    for source, text in sources.items():
        for number, line in enumerate(text, start=1):
            if not re.search(r"\b" + name + r"\s*\(", line):
                continue
            if text is lines and first <= number <= last:
                continue
            if not re.match(r"\s*localparam\b", line):
                raise CoverageError(f"function {name} is called outside a localparam at {source}:{number}")
    return set(range(first, last + 1))


def read_exclusions(path, sources):
    """Rows of file pattern, excluded region and reason, tab separated."""
    excluded = collections.defaultdict(set)
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            cells = [cell.strip() for cell in text.split("\t") if cell.strip()]
            if len(cells) != 3 or len(cells[2]) < 20:
                raise CoverageError(f"{path}:{number}: expected file, region and reason")
            pattern, region, reason = cells
            names = [name for name in sources if fnmatch.fnmatch(name, pattern)]
            if not names:
                raise CoverageError(f"{path}:{number}: no source matches {pattern}")
            kind, _, argument = region.partition(" ")
            for name in names:
                try:
                    if kind == "ifndef":
                        found = guarded_lines(sources[name], argument)
                    elif kind == "function":
                        found = function_lines(argument, sources[name], sources)
                    else:
                        raise CoverageError(f"unknown region '{region}'")
                except CoverageError as error:
                    raise CoverageError(f"{path}:{number}: {name}: {error}") from None
                excluded[name] |= found
            rows.append((pattern, region, reason))
    return excluded, rows


# ============================================================================
# Figures
# ============================================================================


def figures(points, prefix, excluded):

    files = collections.defaultdict(lambda: {
        "lines": {},
        "branches": {},
        "excluded_lines": 0,
        "excluded_branches": 0
    })
    for key, count in points.items():
        name, line, column, kind, comment, span, _ = key
        if not name.startswith(prefix):
            continue
        entry = files[name]
        if kind == "line" or kind == "branch":
            for number in span_lines(span):
                if number in excluded[name]:
                    continue
                entry["lines"][number] = entry["lines"].get(number, False) or count > 0
        if kind == "branch":
            if line in excluded[name]:
                entry["excluded_branches"] += 1
            else:
                entry["branches"][(line, column, comment)] = count > 0
        elif kind not in ("line", "user", "toggle", "expr"):
            raise CoverageError(f"{name}:{line}: unknown point type '{kind}'")
    for name in files:
        lines_all = set()
        for key in points:
            if key[0] == name and key[3] in ("line", "branch"):
                lines_all |= span_lines(key[5])
        files[name]["excluded_lines"] = len(lines_all & excluded[name])
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, points, target, least):
    out = []
    rule = "=" * 26 + " " + "=" * 13 + " " + "=" * 7 + " " + "=" * 13 + " " + "=" * 7
    out.append(rule)
    out.append(f"{'File':26s} {'Lines':>13s} {'%':>7s} {'Branches':>13s} {'%':>7s}")
    out.append(rule)
    total = [0, 0, 0, 0]
    ranked = []
    for name in sorted(files):
        entry = files[name]
        line_total = len(entry["lines"])
        line_hit = sum(entry["lines"].values())
        branch_total = len(entry["branches"])
        branch_hit = sum(entry["branches"].values())
        total[0] += line_hit
        total[1] += line_total
        total[2] += branch_hit
        total[3] += branch_total
        out.append(f"{name:26s} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total):7.1f} "
                   f"{branch_hit:6d}/{branch_total:<6d} {percent(branch_hit, branch_total):7.1f}")
        missed = line_total - line_hit + branch_total - branch_hit
        ranked.append((min(percent(line_hit, line_total), percent(branch_hit, branch_total)), name, missed))
    out.append(rule)
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    out.append(f"{'Total':26s} {total[0]:6d}/{total[1]:<6d} {line_pct:7.1f} "
               f"{total[2]:6d}/{total[3]:<6d} {branch_pct:7.1f}")
    out.append(rule)
    out.append("")

    excluded_lines = sum(entry["excluded_lines"] for entry in files.values())
    excluded_branches = sum(entry["excluded_branches"] for entry in files.values())
    out.append(f"excluded: {excluded_lines} lines, {excluded_branches} branches")
    out.append("")

    out.append("least covered:")
    for pct, name, _ in sorted(ranked)[:least]:
        entry = files[name]
        lines_missed = sorted(number for number, hit in entry["lines"].items() if not hit)
        branches_missed = sorted(f"{line}:{comment}" for (line, _, comment), hit in entry["branches"].items()
                                 if not hit)
        out.append(f"  {name} ({pct:.1f} %)")
        out.append(f"    lines missed: {compress(lines_missed)}")
        out.append(f"    branches missed: {' '.join(branches_missed) or '-'}")
    out.append("")

    user = sorted((key, count) for key, count in points.items() if key[3] == "user")
    out.append("cover points:")
    user_missed = 0
    for key, count in user:
        out.append(f"  {key[0]}:{key[1]} {key[4]:40s} {count}")
        user_missed += count == 0
    out.append("")

    verdict = []
    if line_pct < target:
        verdict.append(f"lines {line_pct:.1f} % below {target:.0f} %")
    if branch_pct < target:
        verdict.append(f"branches {branch_pct:.1f} % below {target:.0f} %")
    if user_missed:
        verdict.append(f"{user_missed} cover points never hit")
    return out, verdict, user


def compress(numbers):
    parts = []
    for number in numbers:
        if parts and parts[-1][1] == number - 1:
            parts[-1][1] = number
        else:
            parts.append([number, number])
    return " ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in parts) or "-"


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL")
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--prefix", default="rtl/", help="source folder measured")
    parser.add_argument("--sources", required=True, help="file list of the measured sources")
    parser.add_argument("--exclusions", required=True, help="excluded line ranges with reasons")
    parser.add_argument("--target", type=float, required=True, help="required percentage")
    parser.add_argument("--least", type=int, default=6, help="least covered files listed")
    parser.add_argument("--report", required=True, help="report written here")
    args = parser.parse_args()

    try:
        points = read_points(args.data)
        with open(args.sources, encoding="utf-8") as handle:
            names = sorted({word for word in handle.read().split() if word.startswith(args.prefix)})
        sources = {}
        for name in names:
            with open(name, encoding="utf-8") as handle:
                sources[name] = handle.read().split("\n")
        excluded, rows = read_exclusions(args.exclusions, sources)
        files = figures(points, args.prefix, excluded)
        kinds = {key[3] for key in points if key[0].startswith(args.prefix)}
        for kind in ("line", "branch"):
            if kind not in kinds:
                raise CoverageError(f"no {kind} points under {args.prefix}")
        if not any(key[3] == "user" for key in points):
            raise CoverageError("no cover points (user coverage missing)")
        out, verdict, _ = report(files, points, args.target, args.least)
        out.append("exclusions:")
        for pattern, region, reason in rows:
            out.append(f"  {pattern} {region}: {reason}")
        out.append("")
        silent = sorted(set(sources) - set(files))
        if silent:
            out.append("sources without coverage points: " + " ".join(silent))
            out.append("")
    except (CoverageError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"coverage: FAIL: {error}", file=sys.stderr)
        return 1

    out.append("coverage: " + ("FAIL: " + ", ".join(verdict) if verdict else f"PASS, target {args.target:.0f} %"))
    text = "\n".join(out) + "\n"
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if verdict else 0


if __name__ == "__main__":
    sys.exit(main())
