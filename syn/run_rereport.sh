#!/usr/bin/env bash
# Report routed unit builds again under the budgets of a later make budget
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
# YD_PNR_ROOT holds the layouts, which are copied to YD_REREPORT_ROOT and
# reported there, so that the reports of the layout itself stay as they were
pnr_root=${YD_PNR_ROOT:-$root/build/pnr}
out_root=${YD_REREPORT_ROOT:-$root/build/rereport}
budget_dir=${YD_BUDGET_DIR:-$root/build/budget}
flow=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}
export TMPDIR=/tmp

for unit in "$@"; do
  source_dir=$pnr_root/$unit
  work=$out_root/$unit
  [[ -s $source_dir/results/asap7/$unit/base/6_final.spef ]] ||
    { echo "rereport: $unit has no routed results in $source_dir" >&2; exit 1; }
  [[ -s $budget_dir/$unit.sdc ]] || { echo "rereport: no budget for $unit" >&2; exit 1; }
  rm -rf "$work"
  mkdir -p "$work"
  cp -a "$source_dir/results" "$source_dir/reports" "$source_dir/logs" "$source_dir/objects" "$work/"
  cp "$budget_dir/$unit.sdc" "$work/port_budget.sdc"
  echo "rereport: $unit under $budget_dir/$unit.sdc"
  YD_PORT_BUDGET=$work/port_budget.sdc make -s -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work" YD_TOP="$unit" RUN_SCRIPT="$root/syn/report_budget.tcl" \
    RUN_LOG_NAME_STEM=yd_rereport run >"$work/rereport.log" 2>&1 ||
    { echo "rereport: OpenROAD failed for $unit, see $work/rereport.log" >&2; exit 1; }
  python3 "$root/syn/report_pnr.py" "$work/reports/asap7/$unit/base" "$work/logs/asap7/$unit/base" \
    >"$work/pnr.log" 2>&1 || true
  grep '^report_pnr: \(PASS\|FAIL\)' "$work/pnr.log" | sed "s/^/rereport: $unit /"
done
