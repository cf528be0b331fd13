#!/usr/bin/env bash
# Time the paths between the routed unit builds of yd_pf
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
# YD_SYN_WORK names the make synth folder, YD_PNR_ROOT the folder of the unit
# layouts and YD_ASSEMBLE_WORK the output folder. YD_ASSEMBLE_UNITS limits the
# run to some units for development, which is never a sign-off.
syn_work=${YD_SYN_WORK:-$root/build/syn}
pnr_root=${YD_PNR_ROOT:-$root/build/pnr}
work=${YD_ASSEMBLE_WORK:-$root/build/assemble}
flow=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}
config=$root/syn/config.mk
netlist=$syn_work/hier/results/asap7/yd_pf/base/1_2_yosys.v
mkdir -p "$work"
export TMPDIR=/tmp

mapfile -t builds < <(sed -e 's/#.*//' -e '/^\s*$/d' "$root/syn/unit_builds.txt")
partial=0
if [[ -n ${YD_ASSEMBLE_UNITS:-} ]]; then
  partial=1
  echo "assemble: development run on $YD_ASSEMBLE_UNITS only, not a sign-off"
fi

# Check that every cell of the hierarchical netlist is in exactly one build.
# A failure stops the run after the routed results have been checked too.
echo "assemble: counting the cells of the unit builds in $netlist"
problems=()
if [[ $partial == 1 ]]; then
  python3 "$root/syn/unit_builds.py" "$netlist" --no-fail
elif ! python3 "$root/syn/unit_builds.py" "$netlist"; then
  problems+=("cells outside the unit builds")
fi

# Collect the routed results of every unit
manifest=$work/units.txt
: >"$manifest"
instances=()
missing=()
for build in "${builds[@]}"; do
  read -r unit instance <<<"$build"
  if [[ $partial == 1 && " $YD_ASSEMBLE_UNITS " != *" $unit "* ]]; then
    continue
  fi
  results=$pnr_root/$unit/results/asap7/$unit/base
  reference=$pnr_root/$unit/reports/asap7/$unit/base/yd_reference.txt
  absent=()
  for file in "$results/6_final.v" "$results/6_final.spef" "$reference"; do
    [[ -s $file ]] || absent+=("$(basename "$file")")
  done
  if [[ ${#absent[@]} -gt 0 ]]; then
    echo "assemble: $unit has no ${absent[*]} in $pnr_root/$unit"
    missing+=("$unit")
    continue
  fi
  echo "$unit $instance $results/6_final.v $results/6_final.spef $reference" >>"$manifest"
  instances+=("$instance")
done
for unit in ${YD_ASSEMBLE_UNITS:-}; do
  grep -q "^$unit " "$manifest" || [[ " ${missing[*]} " == *" $unit "* ]] ||
    { echo "assemble: $unit is not a unit build" >&2; exit 1; }
done
if [[ ${#missing[@]} -gt 0 ]]; then
  problems+=("${#missing[@]} units without routed results or a passed sign-off report: ${missing[*]}")
fi
if [[ ${#problems[@]} -gt 0 ]]; then
  joined=$(printf '; %s' "${problems[@]}")
  echo "assemble: FAIL ${joined#; }" >&2
  exit 1
fi

# Take the top module alone, with the unit instances of the run
python3 "$root/syn/unit_builds.py" "$netlist" --no-fail --write-top "$work/yd_pf_top.v" \
  --instances "${instances[@]}" >/dev/null

# Time the assembled block at both corners
for corner in WC BC; do
  libs=$(make -s -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$work/flow" YD_TOP=yd_pf \
    "print-${corner}_LIB_FILES" | sed "s/^${corner}_LIB_FILES: //")
  export "YD_LIBS_$corner=$libs"
done
report=$work/assemble.rpt
rm -f "$report"
echo "assemble: running OpenSTA on ${#instances[@]} units"
YD_ASSEMBLE_MANIFEST=$manifest YD_TOP_NETLIST=$work/yd_pf_top.v YD_ASSEMBLE_REPORT=$report \
  sta -no_init -exit "$root/syn/assemble.tcl" >"$work/sta.log" 2>&1 ||
  { tail -20 "$work/sta.log" >&2; echo "assemble: FAIL OpenSTA stopped, see $work/sta.log" >&2; exit 1; }
python3 "$root/syn/report_assemble.py" "$report" "$manifest" "$partial"
