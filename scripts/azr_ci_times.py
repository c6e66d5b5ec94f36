#!/usr/bin/env python3
# ============================================================================
# azr_ci_times.py : sum the printed run times of a make call
# ============================================================================
import argparse
import collections
import re
import sys

BUILD_LINE = re.compile(
    r"^verilator build \S*?(top|[a-z]+)-[a-z]+/vlt: "
    r"verilation (\d+) s wall, (\d+) s CPU, C\+\+ (\d+) s wall, (\d+) s CPU$")
RUN_LINE = re.compile(r"^(verilator|simulator) (.+?): .*?(\d+) s wall, (\d+) s CPU$")
ECHOED = re.compile(r"^(echo|\{|grep|scripts/|\s)")


def part_of(simulator, name):
    label = "Verilator" if simulator == "verilator" else "Simulator"
    if " seed " in name:
        return f"{label}, unit seeds"
    if name.startswith("macros"):
        return f"{label}, macro smoke case"
    return f"{label}, top-level cases"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--jobs", action="store_true", help="also list every job, longest CPU time first")
    args = parser.parse_args()

    wall = collections.Counter()
    cpu = collections.Counter()
    count = collections.Counter()
    jobs = []
    unparsed = 0

    with open(args.log, encoding="utf-8", errors="replace") as log:
        for line in log:
            line = line.rstrip("\n")
            if ECHOED.match(line) or not line.endswith(" s CPU"):
                continue
            build = BUILD_LINE.match(line)
            run = RUN_LINE.match(line)
            if build:
                kind = "top-level" if build.group(1) == "top" else "unit"
                part = f"Verilator builds, {kind}"
                seconds = int(build.group(2)) + int(build.group(4))
                used = int(build.group(3)) + int(build.group(5))
            elif run:
                part = part_of(run.group(1), run.group(2))
                seconds = int(run.group(3))
                used = int(run.group(4))
            else:
                print(f"unparsed: {line}", file=sys.stderr)
                unparsed += 1
                continue
            wall[part] += seconds
            cpu[part] += used
            count[part] += 1
            jobs.append((used, seconds, line))

    for part in sorted(cpu):
        print(f"{part:36s} {count[part]:4d} jobs {wall[part]:7d} s wall {cpu[part]:7d} s CPU")
    print(f"{'Total':36s} {sum(count.values()):4d} jobs {sum(wall.values()):7d} s wall "
          f"{sum(cpu.values()):7d} s CPU")

    if args.jobs:
        for used, seconds, line in sorted(jobs, reverse=True):
            print(f"{used:6d} {seconds:6d}  {line}")

    return 1 if unparsed else 0


if __name__ == "__main__":
    sys.exit(main())
