#!/usr/bin/env bash
# Run the formal proofs of Yardarm-PF

# Usage: dv/formal/run_formal.sh [<folder>:<task> ...]; FORMAL_JOBS sets the parallel runs (default
# JOBS, or 2), FORMAL_BUILD the work folder (default build/formal) and FORMAL_SKIP the runs
# to leave out of the default list because they are run by another call

set -u -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}
jobs=${FORMAL_JOBS:-${JOBS:-2}}

# The eight proofs and the covers that show each trigger can be reached, the
# longest first by their last times, so that the short ones fill the other jobs
runs=(
  ib_release:cover
  queue_token:prove
  alloc_route:prove
  issue_once:cover
  issue_once:prove
  ib_release:prove
  dead_reset:prove
  dead_reset:cover
  alloc_route:cover
  eval_verdict:verdict
  eval_verdict:ready
  eval_verdict:cover
  queue_token:cover
  queue_parity:prove
  queue_parity:cover
)
if [ $# -gt 0 ]; then
  runs=("$@")
elif [ -n "${FORMAL_SKIP:-}" ]; then
  # Refuse a skipped name that is not a run, so that a typo cannot leave a
  # run out unseen
  for skip in $FORMAL_SKIP; do
    if [[ " ${runs[*]} " != *" $skip "* ]]; then
      echo "FAIL formal: FORMAL_SKIP names $skip, which is not a run"
      exit 1
    fi
  done
  kept=()
  for run in "${runs[@]}"; do
    if [[ " $FORMAL_SKIP " == *" $run "* ]]; then
      echo "formal: $run left to another call (FORMAL_SKIP)"
    else
      kept+=("$run")
    fi
  done
  if [ ${#kept[@]} -eq 0 ]; then
    echo "FAIL formal: FORMAL_SKIP leaves no run"
    exit 1
  fi
  runs=("${kept[@]}")
fi

# Refuse a run named twice, because both copies would share one work folder
dups=$(printf '%s\n' "${runs[@]}" | sort | uniq -d)
if [ -n "$dups" ]; then
  echo "FAIL formal: run named twice: $dups"
  exit 1
fi

# Check the tools before spending time on any run
for tool in sby yosys yosys-smtbmc bitwuzla yices-smt2 timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL formal: $tool not found"
    exit 1
  fi
done

mkdir -p "$build" || exit 1
build=$(cd "$build" && pwd) || exit 1
cd "$root" || exit 1

# Run one proof or cover and print its verdict. Each .sby file sets its own
# time-out, and the outer one only catches a run that hangs past it.
run_one() {
  local dir=${1%%:*}
  local task=${1##*:}
  local work="$build/${dir}_${task}"
  local start=$SECONDS
  if [ ! -f "dv/formal/$dir/$dir.sby" ]; then
    echo "FAIL ${dir}:${task}: no dv/formal/$dir/$dir.sby"
    return
  fi
  echo "start ${dir}:${task}"
  # Clear the last run so that no old status file is read
  if ! rm -rf "$work" "$work.log"; then
    echo "FAIL ${dir}:${task}: cannot clear $work"
    return
  fi
  timeout --kill-after=60 4200 sby -f -d "$work" "dv/formal/$dir/$dir.sby" "$task" > "$work.log" 2>&1
  local rc=$?
  local took=$((SECONDS - start))
  local status=none
  for name in PASS FAIL UNKNOWN TIMEOUT ERROR; do
    if [ -f "$work/$name" ]; then
      status=$name
    fi
  done
  # Read the processor time that SymbiYosys reports for the run and its solvers
  local cpu
  cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$work/logfile.txt" 2> /dev/null | tail -1)
  if [ "$status" = PASS ] && [ $rc -eq 0 ]; then
    echo "PASS ${dir}:${task} (${took} s, ${cpu:-?} s of processor time)"
  elif [ "$status" = FAIL ]; then
    echo "FAIL ${dir}:${task}: failed after ${took} s, traces in $work/engine_0"
  else
    echo "FAIL ${dir}:${task}: status $status, exit $rc after ${took} s, see $work.log"
  fi
}
export -f run_one
export build

# Run in parallel and count the verdicts
summary="$build/run_formal.$$.summary"
rm -f "$summary"
printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} | tee "$summary"

# Pass only when every run named has its own PASS line and none failed
passed=0
for run in "${runs[@]}"; do
  if awk -v run="$run" '$1 == "PASS" && $2 == run { found = 1 } END { exit !found }' "$summary"; then
    passed=$((passed + 1))
  fi
done
failed=$(grep -c '^FAIL ' "$summary" 2> /dev/null)
missing=$((${#runs[@]} - passed))
echo "formal: $passed of ${#runs[@]} passed, ${failed:-?} failed"
if [ "$passed" = "${#runs[@]}" ] && [ "$failed" = 0 ]; then
  exit 0
fi
echo "FAIL formal: $missing run(s) without a pass"
exit 1
