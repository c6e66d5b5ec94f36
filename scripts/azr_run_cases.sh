#!/usr/bin/env bash
# ============================================================================
# azr_run_cases.sh : run top-level cases in parallel, report each verdict
# ============================================================================
# Usage: azr_run_cases.sh LABEL LOGDIR JOBS "KNOWN CASES" "COMMAND" CASE...
# COMMAND is run with +case=dv/tests/cases/CASE.txt appended, and {seed} in
# it is replaced by the seed of the case file.
set -uo pipefail

label=$1
logdir=$2
jobs=$3
known=" $4 "
command=$5
shift 5
mkdir -p "$logdir"

run_case() {
  local case=$1
  local file="dv/tests/cases/$case.txt"
  local log="$logdir/$case.log"
  local seed

  # A seed of 0 would let Verilator draw the initial state from the clock
  seed=$(awk '$1 == "seed" { value = $2 } END { print (value == "" ? 1 : value) }' "$file") \
    || { echo "$label $case: FAILED, no case file $file"; return 1; }
  if ! [[ "$seed" =~ ^[1-9][0-9]*$ ]]; then
    echo "$label $case: FAILED, seed '$seed' of $file is not a positive integer"
    return 1
  fi

  # Wall and CPU time (user and system) of the run and all its children
  local TIMEFORMAT='%R %U %S'
  local status=0
  { time ${command//\{seed\}/$seed} "+case=$file" > "$log" 2>&1; } 2> "$log.time" || status=$?
  local times
  times=$(awk '{ printf "%.0f s wall, %.0f s CPU", $1, $2 + $3 }' "$log.time")

  if [[ $status == 0 ]]; then
    echo "$label $case: $(grep -E '^(PASS|FAIL)' "$log" || echo 'no verdict'), $times"
    grep -qE '^PASS' "$log"
  elif [[ "$known" == *" $case "* ]]; then
    echo "$label $case: KNOWN ISSUE $(grep -m1 -E 'MISMATCH|FAIL|Error|ERROR' "$log"), $times"
  else
    echo "$label $case: FAILED, $times"
    tail -n 30 "$log"
    return 1
  fi
}
export -f run_case
export label logdir known command

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_case {}'
