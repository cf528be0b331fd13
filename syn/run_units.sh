#!/usr/bin/env bash
# Sign off the layout of yd_pf unit by unit
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
# YD_PNR_PARALLEL sets the number of layouts at a time, YD_PNR_ROOT the folder
# of the unit layouts and YD_ASSEMBLE_WORK that of the assembled check.
# YD_PNR_REUSE=1 keeps a passed layout whose inputs have not changed.
# YD_PNR_UNITS limits the run to some units for development, which is never a
# sign-off.
parallel=${YD_PNR_PARALLEL:-4}
reuse=${YD_PNR_REUSE:-0}
syn_work=${YD_SYN_WORK:-$root/build/syn}
budget_dir=${YD_BUDGET_DIR:-$root/build/budget}
pnr_root=${YD_PNR_ROOT:-$root/build/pnr}
assemble_work=${YD_ASSEMBLE_WORK:-$root/build/assemble}
netlist=$syn_work/hier/results/asap7/yd_pf/base/1_2_yosys.v
export YD_SYN_WORK=$syn_work YD_BUDGET_DIR=$budget_dir YD_PNR_ROOT=$pnr_root
export YD_ASSEMBLE_WORK=$assemble_work

# Refuse the settings of a single build, which would change every unit's run
for name in YD_PNR_TARGET YD_PNR_WORK YD_PNR_REPORT_ONLY YD_PNR_CLEAN; do
  if [[ -n ${!name:-} ]]; then
    echo "pnr: FAIL $name applies to one build (YD_TOP) and not to the sign-off" >&2
    exit 1
  fi
done
if [[ -n ${YD_ASSEMBLE_UNITS:-} ]]; then
  echo "pnr: FAIL YD_ASSEMBLE_UNITS applies to make assemble alone, YD_PNR_UNITS picks units here" >&2
  exit 1
fi
[[ $parallel =~ ^[1-9][0-9]*$ ]] || { echo "pnr: FAIL YD_PNR_PARALLEL is $parallel" >&2; exit 1; }
[[ $reuse == 0 || $reuse == 1 ]] || { echo "pnr: FAIL YD_PNR_REUSE is $reuse" >&2; exit 1; }
unset YD_UNITS

# Pick the unit builds
mapfile -t builds < <(sed -e 's/#.*//' "$root/syn/unit_builds.txt" | awk 'NF {print $1}')
selected=("${builds[@]}")
partial=0
if [[ -n ${YD_PNR_UNITS:-} ]]; then
  partial=1
  read -r -a selected <<<"$YD_PNR_UNITS"
  [[ ${#selected[@]} -gt 0 ]] || { echo "pnr: FAIL YD_PNR_UNITS names no unit" >&2; exit 1; }
  for unit in "${selected[@]}"; do
    [[ " ${builds[*]} " == *" $unit "* ]] || { echo "pnr: FAIL $unit is not a unit build" >&2; exit 1; }
  done
  echo "pnr: development run on ${selected[*]} only, not a sign-off"
fi

# Stop at once without a netlist. No unit is laid out, and each gets its line.
if [[ ! -s $netlist ]]; then
  echo "pnr: FAIL make budget, no netlist $netlist (run make synth)"
  for unit in "${selected[@]}"; do
    echo "pnr: FAIL $unit not laid out, no netlist"
  done
  echo "pnr: FAIL make assemble not run"
  echo "pnr: FAIL, no netlist"
  exit 1
fi

# Budget every unit once from the block's netlist. A budget with a net that
# has no room still lays out every unit, and the run fails at the end.
echo "pnr: budgeting every unit from $netlist"
budget_status=0
bash "$root/syn/run_budget.sh" || budget_status=$?

# Order the units by their standard cells, largest first
ordered=$(python3 "$root/syn/unit_builds.py" --no-fail "$netlist" \
  | awk '$1 == "unit_builds:" && $2 ~ /^yd_/ {gsub(",", "", $4); print $4, $2}' \
  | sort -rn | awk '{print $2}')
units=()
for unit in $ordered; do
  [[ " ${selected[*]} " == *" $unit "* ]] && units+=("$unit")
done
for unit in "${selected[@]}"; do
  [[ " ${units[*]} " == *" $unit "* ]] || units+=("$unit")
done

# Print what a layout depends on: its budget, the netlist of the budget and
# the flow settings. The hierarchical netlist stands for the RTL as synthesis
# reads it, so code outside synthesis, such as assertions, keeps a layout.
inputs() {
  local budget_hash=none
  if [[ -s $budget_dir/$1.sdc ]]; then
    budget_hash=$(sha256sum "$budget_dir/$1.sdc" | awk '{print $1}')
  fi
  echo "unit $1"
  echo "budget $budget_hash"
  echo "netlist $(sha256sum "$netlist" | awk '{print $1}')"
  echo "sources $(cd "$root" && find syn/config.mk syn/constraint.sdc \
    syn/report_corners.tcl syn/macro_corners.py syn/run_pnr.sh -type f -print0 \
    | sort -z | xargs -0 sha256sum | sha256sum | awk '{print $1}')"
  echo "flow $FLOW_HOME"
}

# Keep a passed layout when asked and its inputs have not changed. Its
# sign-off report is read again, and only a pass keeps it.
reused=()
fresh=()
for unit in "${units[@]}"; do
  work=$pnr_root/$unit
  if [[ $reuse == 1 && -s $work/yd_signoff.txt && -s $budget_dir/$unit.sdc ]] \
      && cmp -s "$work/yd_signoff.txt" <(inputs "$unit"); then
    status=0
    {
      echo "pnr: reusing the passed layout in $work"
      YD_TOP=$unit YD_PNR_WORK=$work YD_PNR_REPORT_ONLY=1 bash "$root/syn/run_pnr.sh"
    } >"$work/pnr.log" 2>&1 || status=$?
    echo "$status" >"$work/pnr.status"
    if [[ $status == 0 ]]; then
      reused+=("$unit")
      continue
    fi
    echo "pnr: the layout of $unit no longer passes its report, laying it out again"
  fi
  fresh+=("$unit")
done
if [[ ${#reused[@]} -gt 0 ]]; then
  echo "pnr: reused the passed layouts of ${reused[*]}"
fi

# Lay out one unit from an empty folder and mark it for reuse when it passes
# on inputs that did not change during the run
lay_out() {
  local unit=$1 work=$pnr_root/$1 status=0 start=$SECONDS
  mkdir -p "$work"
  rm -f "$work/pnr.status" "$work/yd_signoff.txt"
  inputs "$unit" >"$work/yd_inputs.txt"
  YD_TOP=$unit YD_PNR_WORK=$work YD_PNR_CLEAN=1 NUM_CORES=2 \
    bash "$root/syn/run_pnr.sh" >"$work/pnr.log" 2>&1 || status=$?
  echo "$status" >"$work/pnr.status"
  if [[ $status == 0 ]] && grep -q '^report_pnr: PASS$' "$work/pnr.log" \
      && cmp -s "$work/yd_inputs.txt" <(inputs "$unit"); then
    cp "$work/yd_inputs.txt" "$work/yd_signoff.txt"
  fi
  echo "pnr: $unit finished with status $status in $((SECONDS - start)) s"
}

# Run the layouts, a few at a time
if [[ ${#fresh[@]} -gt 0 ]]; then
  echo "pnr: laying out ${fresh[*]}, $parallel at a time"
fi
for unit in "${fresh[@]}"; do
  while (($(jobs -rp | wc -l) >= parallel)); do
    wait -n || true
  done
  lay_out "$unit" &
done
wait

# Time the paths between the units
echo "pnr: running the assembled timing check"
if [[ $partial == 1 ]]; then
  export YD_ASSEMBLE_UNITS="${selected[*]}"
fi
mkdir -p "$assemble_work"
assemble_log=$assemble_work/assemble.log
assemble_status=0
bash "$root/syn/run_assemble.sh" 2>&1 | tee "$assemble_log" || assemble_status=$?

# Print the verdicts
failed=0
echo "pnr: verdicts"
if [[ $budget_status == 0 ]]; then
  echo "pnr: PASS make budget"
else
  echo "pnr: FAIL make budget, status $budget_status, see its FAIL lines above"
  failed=$((failed + 1))
fi
for unit in "${units[@]}"; do
  work=$pnr_root/$unit
  log=$work/pnr.log
  status=$(cat "$work/pnr.status" 2>/dev/null || echo none)
  note=
  [[ " ${reused[*]} " == *" $unit "* ]] && note=" (layout reused)"
  if [[ $status == 0 ]] && grep -q '^report_pnr: PASS$' "$log" \
      && [[ -s $work/reports/asap7/$unit/base/yd_reference.txt ]]; then
    echo "pnr: PASS $unit$note"
    continue
  fi
  reason=$(grep -s '^report_pnr: FAIL' "$log" | tail -1 | sed 's/^report_pnr: FAIL //' || true)
  if [[ -z $reason ]]; then
    case $status in
      none) reason="no exit status, the run did not end" ;;
      0) reason="no sign-off report" ;;
      *) reason="stopped with status $status before its sign-off report" ;;
    esac
  fi
  echo "pnr: FAIL $unit $reason, see $log"
  failed=$((failed + 1))
done
if [[ $assemble_status == 0 ]]; then
  echo "pnr: PASS make assemble"
else
  reason=$(grep -E '^(assemble|report_assemble): FAIL' "$assemble_log" | tail -1 \
    | sed -E 's/^(assemble|report_assemble): FAIL //' || true)
  echo "pnr: FAIL make assemble ${reason:-stopped with status $assemble_status}, see $assemble_log"
  failed=$((failed + 1))
fi

if ((failed > 0)); then
  echo "pnr: FAIL, $failed of $((${#units[@]} + 2)) verdicts fail"
  exit 1
fi
if [[ $partial == 1 ]]; then
  echo "pnr: PASS on ${units[*]} only, which is not a sign-off"
else
  echo "pnr: PASS, every unit and the assembled timing check"
fi
