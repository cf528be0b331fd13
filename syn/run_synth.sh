#!/usr/bin/env bash
# Synthesize yd_pf for ASAP7 and report cells and the worst setup path
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
# YD_TOP synthesizes one unit alone, YD_SYN_WORK moves the work folder
top=${YD_TOP:-yd_pf}
work=${YD_SYN_WORK:-$root/build/syn}
flow=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}
config=$root/syn/config.mk
mkdir -p "$work"
export TMPDIR=/tmp

# Start a hierarchical run beside the flat one. syn/config.mk keeps the unit
# builds as modules in it and nothing else.
hier_pid=
if [[ $top == yd_pf ]]; then
  echo "synth: starting the hierarchical run in $work/hier"
  mkdir -p "$work/hier"
  make -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$work/hier" YD_TOP="$top" \
    SYNTH_HIERARCHICAL=1 synth >"$work/hier/synth.log" 2>&1 &
  hier_pid=$!
fi

echo "synth: running the flow's synthesis step on $top"
make -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$work" YD_TOP="$top" synth

results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
netlist=$results/1_2_yosys.v
stat=$reports/synth_stat.txt
for file in "$netlist" "$stat"; do
  [[ -s $file ]] || { echo "synth: missing $file" >&2; exit 1; }
done

echo "synth: reading the cell count"
macros=$(grep -cE '^\s*fakeregfile_[0-9x]+\s' "$netlist" || true)
cells=$(awk '/^ +[0-9]+ +[0-9.E+-]+ +cells$/ {print $1; exit} /Number of cells:/ {print $NF; exit}' "$stat")
[[ -n $cells ]] || { echo "synth: no cell count in $stat" >&2; exit 1; }
echo "synth: $cells cells in total, of which $macros are register file macros"

echo "synth: counting flops, clock gates and buffers"
read -r flops gates buffers bufx2 < <(awk '
  $3 ~ /^(DFF|SDF)/ {flops += $1}
  $3 ~ /^ICG/ {gates += $1}
  $3 ~ /^BUF/ {buffers += $1}
  $3 ~ /^BUFx2_/ {bufx2 += $1}
  /^=== / && seen {exit}
  /^=== / {seen = 1}
  END {print flops + 0, gates + 0, buffers + 0, bufx2 + 0}' "$stat")
[[ $flops -gt 0 ]] || { echo "synth: no flops counted in $stat" >&2; exit 1; }

echo "synth: timing the netlist at the WC corner"
libs=$(make -s -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$work" YD_TOP="$top" \
  print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')
YD_TOP="$top" YD_LIBS="$libs" YD_NETLIST="$netlist" YD_SDC="$root/syn/constraint.sdc" \
  sta -no_init -exit "$root/syn/report_synth.tcl" | tee "$work/timing.rpt"
grep -q '^wns' "$work/timing.rpt" || { echo "synth: no wns line in the timing report" >&2; exit 1; }
echo "synth: standard cells $((cells - macros)), budget 66000 with parity"
if ((cells - macros > 66000)); then
  echo "synth: the standard cells exceed the budget by $((cells - macros - 66000))"
fi
echo "synth: flops $flops, clock gates $gates, buffers $buffers ($bufx2 BUFx2)"

# Count the cells of every unit build in the hierarchical netlist, and fail
# on a cell that lies in no build or in two
if [[ -n $hier_pid ]]; then
  echo "synth: waiting for the hierarchical run"
  wait "$hier_pid" || { echo "synth: hierarchical run failed, see $work/hier/synth.log" >&2; exit 1; }
  python3 "$root/syn/unit_builds.py" "$work/hier/results/asap7/$top/base/1_2_yosys.v"
fi
