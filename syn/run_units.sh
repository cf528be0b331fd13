#!/usr/bin/env bash
# Lay out every unit build of yd_pf with its port budget
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
# YD_PNR_PARALLEL sets the number of layouts at a time
parallel=${YD_PNR_PARALLEL:-4}
netlist=${YD_SYN_WORK:-$root/build/syn}/hier/results/asap7/yd_pf/base/1_2_yosys.v

# Budget every unit once from the block's netlist. A budget with a net
# that has no room still lays out every unit, and the target fails at the end.
budget_status=0
bash "$root/syn/run_budget.sh" || budget_status=$?
budget_dir=${YD_BUDGET_DIR:-$root/build/budget}
[[ -s $budget_dir/netlist.txt ]] || { echo "units: make budget wrote no budgets" >&2; exit 1; }

# Order the units by their standard cells, largest first
units=$(python3 "$root/syn/unit_builds.py" --no-fail "$netlist" \
  | awk '$1 == "unit_builds:" && $2 ~ /^yd_/ {gsub(",", "", $4); print $4, $2}' \
  | sort -rn | awk '{print $2}')
[[ -n $units ]] || { echo "units: no unit builds found in $netlist" >&2; exit 1; }
echo "units: laying out" $units

# Run the layouts, a few at a time
lay_out() {
  local work=$root/build/pnr/$1
  mkdir -p "$work"
  YD_TOP=$1 YD_PNR_WORK=$work NUM_CORES=2 bash "$root/syn/run_pnr.sh" >"$work/pnr.log" 2>&1 || true
  echo "units: $1 finished"
}
for unit in $units; do
  while (($(jobs -rp | wc -l) >= parallel)); do
    wait -n || true
  done
  lay_out "$unit" &
done
wait

# Print the verdict of every sign-off report
failed=0
for unit in $units; do
  log=$root/build/pnr/$unit/pnr.log
  if grep -q '^report_pnr: PASS$' "$log"; then
    echo "units: PASS $unit"
  else
    reason=$(grep '^report_pnr: FAIL' "$log" | tail -1 | sed 's/^report_pnr: FAIL //')
    echo "units: FAIL $unit ${reason:-no sign-off report, see $log}"
    failed=$((failed + 1))
  fi
done
((budget_status == 0)) || { echo "units: FAIL make budget, see its FAIL lines" >&2; failed=$((failed + 1)); }
((failed == 0)) || { echo "units: $failed units fail" >&2; exit 1; }
echo "units: every unit passes"
