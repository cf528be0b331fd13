#!/usr/bin/env bash
# Write the port budgets of the units of yd_pf
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
# YD_UNITS picks units (every unit build by default), YD_BUDGET_DIR moves the
# output and YD_SYN_WORK the synthesis folder
units=$(echo ${YD_UNITS:-$(sed -e 's/#.*//' "$root/syn/unit_builds.txt" | awk 'NF {print $1}')})
syn_work=${YD_SYN_WORK:-$root/build/syn}
out_dir=${YD_BUDGET_DIR:-$root/build/budget}
flow=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}
netlist=$syn_work/hier/results/asap7/yd_pf/base/1_2_yosys.v
export TMPDIR=/tmp

# The hierarchical netlist of make synth keeps the port pins of every unit
[[ -s $netlist ]] || { echo "budget: missing $netlist, run make synth first" >&2; exit 1; }
echo "budget: reading $netlist"
mkdir -p "$out_dir"
for unit in $units; do
  rm -f "$out_dir/$unit.sdc" "$out_dir/$unit.nets"
done
rm -f "$out_dir/netlist.txt"

# Time the block at both corners, the latest figures at WC and the earliest
# at BC
pids=()
for corner in WC BC; do
  libs=$(make -s -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$syn_work" \
    YD_TOP=yd_pf print-${corner}_LIB_FILES | sed "s/^${corner}_LIB_FILES: //")
  [[ -n $libs ]] || { echo "budget: the flow gave no $corner libraries" >&2; exit 1; }
  rm -f "$out_dir/ports_$corner.txt"
  YD_CORNER=$corner YD_LIBS="$libs" YD_NETLIST="$netlist" YD_SDC="$root/syn/constraint.sdc" \
    YD_BUDGET_RAW="$out_dir/ports_$corner.txt" \
    sta -no_init -exit "$root/syn/port_budget.tcl" >"$out_dir/sta_$corner.log" 2>&1 &
  pids+=($!)
done
status=0
for index in 0 1; do
  wait "${pids[$index]}" || status=1
done
for corner in WC BC; do
  grep '^budget:' "$out_dir/sta_$corner.log" || true
  if [[ ! -s $out_dir/ports_$corner.txt ]] || grep -q '^Error' "$out_dir/sta_$corner.log"; then
    status=1
  fi
done
[[ $status == 0 ]] || { echo "budget: OpenSTA failed, see $out_dir/sta_*.log" >&2; exit 1; }

# Place the boundary times and write the constraints. A net without room
# for its crossing still gets its files, and the step fails at the end.
budget_status=0
python3 "$root/syn/port_budget.py" "$out_dir/ports_WC.txt" "$out_dir/ports_BC.txt" \
  "$out_dir" $units || budget_status=$?

# Check that every unit asked for got its files
for unit in $units; do
  for file in "$out_dir/$unit.sdc" "$out_dir/$unit.nets"; do
    [[ -s $file ]] || { echo "budget: no budget written for $unit" >&2; exit 1; }
  done
done

# Name the netlist that the budgets come from, for make pnr
echo "$netlist" >"$out_dir/netlist.txt"
if [[ $budget_status != 0 ]]; then
  echo "budget: FAIL, the budgets are written but a unit marked FAIL cannot meet its own" >&2
  exit "$budget_status"
fi
