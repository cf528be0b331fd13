#!/usr/bin/env bash
# Run the gate-level test on the RTL and on the synthesized netlist
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
# YD_GLS_NETLIST picks another netlist, YD_GLS_STAGES=rtl or gate runs one side
netlist=${YD_GLS_NETLIST:-$root/build/syn/results/asap7/yd_pf/base/1_2_yosys.v}
stages=${YD_GLS_STAGES:-rtl gate}
flow=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}
cells=$flow/platforms/asap7/verilog/stdcell
work=$root/build/gls
mkdir -p "$work"

# Check the test result line of one run
check_run() {
  local log=$1 name=$2
  if grep -q '^FAIL' "$log" || ! grep -q '^PASS gls_stride_aggressive' "$log"; then
    echo "gls: $name failed, see $log" >&2
    grep -m1 '^FAIL' "$log" >&2 || echo "gls: no result line in $log" >&2
    exit 1
  fi
  echo "gls: $name passed"
}

# Compare the register file test models with the RAM wrapper's model
echo "gls: checking the register file test models against yd_ram_1r1w"
verilator --binary --timing --assert -Wno-fatal -Irtl/pkg --timescale 1ns/10ps \
  -DYD_REGFILE_TB=tb_regfile_models rtl/lint.vlt rtl/lib/yd_ram_1r1w.sv dv/gls/yd_regfile_models.v \
  dv/gls/tb_regfile_models.sv --top-module tb_regfile_models -Mdir "$work/models" >"$work/models_build.log" 2>&1 ||
  { echo "gls: model check build failed, see $work/models_build.log" >&2; exit 1; }
"$work/models/Vtb_regfile_models" | tee "$work/models.log"
grep -q '^PASS regfile_models' "$work/models.log" || { echo "gls: model check failed" >&2; exit 1; }

# Check the models' handling of unknown inputs around reset release in Icarus, which holds X
echo "gls: checking unknown register file inputs around reset release"
iverilog -g2012 -DYD_REGFILE_TB=tb_regfile_unknown -o "$work/unknown.vvp" -s tb_regfile_unknown \
  dv/gls/yd_regfile_models.v dv/gls/tb_regfile_models.sv >"$work/unknown_build.log" 2>&1 ||
  { echo "gls: unknown-input check build failed, see $work/unknown_build.log" >&2; exit 1; }
vvp -n "$work/unknown.vvp" | tee "$work/unknown.log"
grep -q '^PASS regfile_unknown' "$work/unknown.log" || { echo "gls: unknown-input check failed" >&2; exit 1; }

# Run the test on the RTL
if [[ " $stages " == *" rtl "* ]]; then
  echo "gls: building the test on the RTL with Verilator"
  verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
    -Irtl/pkg --timescale 1ns/10ps rtl/lint.vlt -f rtl/yd_pf.f dv/gls/tb_gls.sv \
    --top-module tb_gls -Mdir "$work/rtl" --build-jobs 2 >"$work/rtl_build.log" 2>&1 ||
    { echo "gls: RTL build failed, see $work/rtl_build.log" >&2; exit 1; }
  echo "gls: running the test on the RTL"
  "$work/rtl/Vtb_gls" +verilator+rand+reset+2 | tee "$work/rtl.log"
  check_run "$work/rtl.log" "RTL run"
fi

# Run the test on the netlist
if [[ " $stages " == *" gate "* ]]; then
  [[ -s $netlist ]] || { echo "gls: no netlist at $netlist, run make synth first" >&2; exit 1; }
  for file in "$cells"/asap7sc7p5t_{AO,OA,SIMPLE,INVBUF}_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v; do
    [[ -s $file ]] || { echo "gls: missing cell model $file" >&2; exit 1; }
  done

  # Delay every flop output by 100 ps in a copy of the sequential cell models.
  # With zero-delay flops a flop behind a clock gate samples data launched at the
  # same edge, because the gated clock arrives a few delta cycles later.
  mkdir -p "$work/cells"
  sed -E 's/^(\s*)buf \((Q|QN), (int_fwire_IQN?)\);/\1buf #(0.1) (\2, \3);/' \
    "$cells/asap7sc7p5t_SEQ_RVT_TT_220101.v" >"$work/cells/asap7sc7p5t_SEQ_RVT_TT_220101.v"
  flops=$(grep -cE 'buf #\(0\.1\) \(QN?, ' "$work/cells/asap7sc7p5t_SEQ_RVT_TT_220101.v" || true)
  [[ $flops -gt 0 ]] || { echo "gls: no flop output found to delay in the cell models" >&2; exit 1; }
  echo "gls: delayed the outputs of $flops sequential cell models"

  echo "gls: compiling $netlist with Icarus Verilog"
  iverilog -g2012 -DYD_GATE -DYD_REGFILE_TB=tb_gls -o "$work/gate.vvp" -s tb_gls \
    dv/gls/tb_gls.sv dv/gls/yd_regfile_models.v "$netlist" \
    "$cells"/asap7sc7p5t_{AO,OA,SIMPLE,INVBUF}_RVT_TT_201020.v \
    "$work/cells/asap7sc7p5t_SEQ_RVT_TT_220101.v" >"$work/gate_build.log" 2>&1 ||
    { echo "gls: Icarus build failed, see $work/gate_build.log" >&2; tail -20 "$work/gate_build.log" >&2; exit 1; }
  echo "gls: running the test on the netlist"
  vvp -n "$work/gate.vvp" | tee "$work/gate.log"
  check_run "$work/gate.log" "netlist run"
fi
