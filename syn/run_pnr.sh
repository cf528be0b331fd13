#!/usr/bin/env bash
# Place and route for ASAP7
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)

# Without YD_TOP the run is the sign-off, unit by unit
if [[ -z ${YD_TOP:-} ]]; then
  exec bash "$root/syn/run_units.sh"
fi

# YD_TOP builds one unit alone, or yd_pf whole, YD_PNR_TARGET stops at another
# flow target and YD_PNR_WORK moves the work folder
top=$YD_TOP
work=${YD_PNR_WORK:-$root/build/pnr/$top}
target=${YD_PNR_TARGET:-finish}
flow=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}
work=$(mkdir -p "$work" && cd "$work" && pwd)
export TMPDIR=/tmp
# Two threads unless NUM_CORES says otherwise, as the machine is shared
export NUM_CORES=${NUM_CORES:-2}

reports=$work/reports/asap7/$top/base
logs=$work/logs/asap7/$top/base

# Report an existing layout without calling the flow, which would otherwise
# rerun any step whose inputs have changed since the layout was made
if [[ ${YD_PNR_REPORT_ONLY:-0} == 1 ]]; then
  echo "pnr: reporting the layout in $work"
  exec python3 "$root/syn/report_pnr.py" "$reports" "$logs"
fi

# Hold the work folder for this run alone
exec 9>"$work/.yd_pnr.lock"
if ! flock -n 9; then
  echo "pnr: another run is using $work; set YD_PNR_WORK to a new folder" >&2
  exit 1
fi

# Drop the sign-off's record of this folder, which the run below may change.
# YD_PNR_CLEAN=1 starts the flow from an empty folder. The flow reruns a step
# only when a file that it knows of has changed, and the port budget is not
# one of them.
rm -f "$work/yd_signoff.txt"
if [[ ${YD_PNR_CLEAN:-0} == 1 ]]; then
  echo "pnr: clearing the flow's folders in $work"
  rm -rf "$work/results" "$work/logs" "$work/reports" "$work/objects"
fi

# Take the port budget of a unit from make budget and keep a copy beside
# the run, so that a later make budget cannot change it under the flow.
# syn/constraint.sdc reads it through YD_PORT_BUDGET.
budget=
if [[ $top != yd_pf ]]; then
  budget_dir=${YD_BUDGET_DIR:-$root/build/budget}
  netlist=${YD_SYN_WORK:-$root/build/syn}/hier/results/asap7/yd_pf/base/1_2_yosys.v
  source_sdc=$budget_dir/$top.sdc
  [[ -s $source_sdc ]] || { echo "pnr: no port budget $source_sdc, run make budget" >&2; exit 1; }
  [[ -s $netlist ]] || { echo "pnr: missing $netlist, run make synth" >&2; exit 1; }
  if [[ ! $source_sdc -nt $netlist ]] \
      || [[ $(cat "$budget_dir/netlist.txt" 2>/dev/null) != "$netlist" ]]; then
    echo "pnr: $source_sdc is older than $netlist or from another netlist, run make budget" >&2
    exit 1
  fi
  budget=$work/port_budget.sdc
  cp "$source_sdc" "$budget"
  echo "pnr: port budget of $top from $source_sdc"
fi
export YD_PORT_BUDGET=$budget

# Keep the settings of the run beside its results
{
  echo "top $top"
  echo "target $target"
  echo "num_cores $NUM_CORES"
  echo "commit $(git -C "$root" rev-parse --short HEAD 2>/dev/null || echo unknown)"
  if [[ -n $budget ]]; then
    echo "port_budget $budget"
  else
    echo "port_budget none"
  fi
} >"$work/yd_run.txt"

if [[ $top == yd_pf ]]; then
  echo "pnr: whole block, which is not the sign-off (make pnr without YD_TOP)"
fi
echo "pnr: running the flow's $target target on $top in $work"
start=$(date +%s)
make -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" YD_TOP="$top" "$target"
echo "pnr: flow finished in $(($(date +%s) - start)) s"

# Report only a finished layout
if [[ $target == finish ]]; then
  python3 "$root/syn/report_pnr.py" "$reports" "$logs"
fi
