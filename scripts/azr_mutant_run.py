#!/usr/bin/env python3
# ============================================================================
# azr_mutant_run.py : apply each mutant to a copy and run its test
# ============================================================================

import argparse
import concurrent.futures
import os
import resource
import shutil
import subprocess
import sys

# Test of each row, by the table's test column
TESTS = {
    "det": ("-f dv/unit/det/azr_detector_tb.f --top azr_detector_tb +seed=1", ""),
    "ldpc": ("-f dv/unit/ldpc/azr_ldpc_tb.f --top azr_ldpc_tb +seed=2", ""),
    "output": ("-f dv/unit/output/azr_output_tb.f --top azr_output_tb +seed=1", ""),
    "outer_unit": ("-f dv/unit/outer/azr_outer_tb.f dv/unit/outer/azr_outer_dpi.cpp -I dv/model "
                   "--top azr_outer_tb +seed=1 +sectors=300", ""),
    "macros": ("+define+AZR_SYNTH_MACROS -f rtl/azr_large.f dv/ram/*.sv -f dv/tb/azr_tb.f "
               "-I dv/model --top azr_tb", "+case=dv/tests/cases/smoke.txt"),
    "smoke": ("-f rtl/azr_large.f -f dv/tb/azr_tb.f -I dv/model --top azr_tb",
              "+case=dv/tests/cases/smoke.txt"),
    "random": ("-f rtl/azr_large.f -f dv/tb/azr_tb.f -I dv/model --top azr_tb",
               "+case=dv/tests/cases/random.txt"),
    "truncation": ("-f rtl/azr_large.f -f dv/tb/azr_tb.f -I dv/model --top azr_tb",
                   "+case=dv/tests/cases/truncation.txt"),
    "reset_mid": ("-f rtl/azr_large.f -f dv/tb/azr_tb.f -I dv/model --top azr_tb",
                  "+case=dv/tests/cases/reset_mid.txt"),
    "reset_first": ("-f rtl/azr_large.f -f dv/tb/azr_tb.f -I dv/model --top azr_tb",
                    "+case=dv/tests/cases/reset_first.txt"),
    "regs": ("-f rtl/azr_large.f -f dv/tb/azr_tb.f -I dv/model --top azr_tb",
             "+case=dv/tests/cases/regs.txt"),
}


def test_of(name):
    """A named unit test, or a top-level case of the large build."""
    if name in TESTS:
        return TESTS[name]
    return ("-f rtl/azr_large.f -f dv/tb/azr_tb.f -I dv/model --top azr_tb",
            f"+case=dv/tests/cases/{name}.txt")


def read_table(path):
    with open(path) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        return [dict(zip(header, line.rstrip("\n").split("\t"))) for line in handle if line.strip()]


def run_row(row, args, model_sources):
    work = os.path.join(args.build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    os.symlink(os.path.abspath("dv"), os.path.join(work, "dv"))

    # Apply on the copy only
    target = os.path.join(work, "rtl", row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    # A line that other edits have moved is found by its text, nearest to
    # where it was drawn
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return row["id"], "line gone", ""
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    if row["test"] == "eqy":
        return prove_row(row, work, args.timeout)

    sources, plusargs = test_of(row["test"])
    elab = f"{args.elab} {sources}"
    built = subprocess.run(elab, shell=True, cwd=work, capture_output=True, text=True)
    if built.returncode != 0:
        return row["id"], "no build", built.stdout[-300:] + built.stderr[-300:]
    run = f"{args.sim} {sources} {model_sources} {plusargs}"
    try:
        result = subprocess.run(run, shell=True, cwd=work, capture_output=True, text=True,
                                timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "survived (wall-clock limit)", ""
    log = result.stdout + result.stderr
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(log)
    if result.returncode == 0:
        return row["id"], "survived", ""
    if "error: " in log and "PASS" not in log and "FAIL" not in log and "ERROR" not in log:
        return row["id"], "no build", log[-300:]
    return row["id"], "killed", ""


def eqy_job(mutant):
    return f"dv/mutants/azr_{mutant.lower()}.eqy"


def prove_row(row, work, timeout):
    """Equivalence of the copy with the unchanged RTL, which it reads as gold."""
    os.symlink(os.path.abspath("rtl"), os.path.join(work, "gold"))
    try:
        result = subprocess.run(f"eqy -f -d eqy {os.path.abspath(eqy_job(row['id']))}",
                                shell=True, cwd=work, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "survived (wall-clock limit)", ""
    log = result.stdout + result.stderr
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(log)
    # Every partition must be proved; an unknown or failed one, or a crash,
    # leaves the row a survivor
    if result.returncode == 0 and "DONE (PASS, rc=0)" in log:
        return row["id"], "proved equivalent", ""
    return row["id"], "survived (proof not completed)", log[-300:]


def summary(rows, args):
    """Verdicts and CPU times that the runs of each row left, with the table's waivers."""
    results = {}
    total = 0.0
    for row in rows:
        path = os.path.join(args.build, row["id"], "verdict")
        try:
            with open(path) as handle:
                results[row["id"]] = handle.read().strip()
        except OSError:
            results[row["id"]] = "no verdict"
        try:
            with open(os.path.join(args.build, row["id"], "cpu")) as handle:
                cpu = float(handle.read())
            total += cpu
            shown = f"{cpu:7.1f} s"
        except (OSError, ValueError):
            shown = "      - s"
        print(f"{row['id']}  {shown}  {row['test']:<12}  {results[row['id']]}")
    print(f"mutants: {total:.0f} s CPU in the runs of the rows")
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", required=True, help="units whose share runs")
    parser.add_argument("--sim", default="", help="command that compiles and runs")
    parser.add_argument("--elab", default="", help="command that only elaborates")
    parser.add_argument("--ids", default="", help="only these rows")
    parser.add_argument("--known", default="", help="survivors listed as known issues")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--summary", action="store_true", help="tally the verdicts of earlier runs")
    args = parser.parse_args()

    model_sources = " ".join(
        os.path.abspath(os.path.join("dv/model", name)) for name in sorted(os.listdir("dv/model"))
        if name.endswith(".cpp") and not name.endswith("_test.cpp"))
    units = set(args.units.split())
    rows = [row for row in read_table(args.table) if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split()]
    for row in rows:
        if row["test"].startswith("waived") and (args.summary or args.ids):
            print(f"{row['id']}  {row['test']}")
    rows = [row for row in rows if not row["test"].startswith("waived")]
    if not rows:
        print("no mutant rows for units", args.units)
        return 1
    missing = [row["id"] for row in rows if row["test"] not in TESTS
               and not os.path.exists(f"dv/tests/cases/{row['test']}.txt")
               and not (row["test"] == "eqy" and os.path.exists(eqy_job(row["id"])))]
    if missing:
        print("rows without a runnable test:", " ".join(missing))
        return 1

    if args.summary:
        results = summary(rows, args)
    else:
        if not args.sim or not args.elab:
            print("--sim and --elab are needed to run rows")
            return 1
        results = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for mutant, verdict, detail in pool.map(lambda row: run_row(row, args, model_sources),
                                                    rows):
                results[mutant] = verdict
                with open(os.path.join(args.build, mutant, "verdict"), "w") as handle:
                    handle.write(verdict + "\n")
                print(f"{mutant}  {verdict}  {detail.strip()}")
        # CPU time of the child processes, which is one row's own when
        # make runs each row in a process of its own
        if args.ids and len(rows) == 1:
            usage = resource.getrusage(resource.RUSAGE_CHILDREN)
            seconds = usage.ru_utime + usage.ru_stime
            with open(os.path.join(args.build, rows[0]["id"], "cpu"), "w") as handle:
                handle.write(f"{seconds:.1f}\n")
            print(f"{rows[0]['id']}  {seconds:.1f} s CPU")
        # Rows run one by one from make are judged by the later summary
        if args.ids:
            return 0

    known = set(args.known.split())
    survivors = [mutant for mutant, verdict in results.items()
                 if verdict.startswith("survived") and mutant not in known]
    listed = [mutant for mutant, verdict in results.items()
              if verdict.startswith("survived") and mutant in known]
    unknown = [mutant for mutant, verdict in results.items() if verdict == "no verdict"]
    if listed:
        print("survivors listed as known issues:", " ".join(listed))
    killed = sum(1 for verdict in results.values() if verdict == "killed")
    proved = sum(1 for verdict in results.values() if verdict == "proved equivalent")
    not_run = len(results) - killed - proved - len(survivors) - len(listed) - len(unknown)
    print(f"mutants: {killed} killed, {proved} proved equivalent, "
          f"{len(survivors) + len(listed)} survived "
          f"({len(listed)} listed), {len(unknown)} without a verdict, "
          f"{not_run} not run (line gone or no build)")
    # A row that no longer applies or builds is a fault of the table
    return 1 if survivors or unknown or not_run else 0


if __name__ == "__main__":
    sys.exit(main())
