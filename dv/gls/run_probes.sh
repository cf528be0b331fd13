#!/usr/bin/env bash
# Plant faults in copies of the gate-level test and the register file models, and
# check that each run fails
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
work=$root/build/gls/probes
mkdir -p "$work"
failed=0
# YD_GLS_PROBES=test or model runs one group
groups=${YD_GLS_PROBES:-test model}
for group in $groups; do
  [[ $group == test || $group == model ]] || { echo "probes: unknown group $group" >&2; exit 1; }
done
[[ -n ${groups// /} ]] || { echo "probes: no group selected" >&2; exit 1; }

# Build a copy of the test on the RTL and expect a FAIL line
probe_test() {
  local name=$1 pattern=$2
  local dir=$work/$name
  mkdir -p "$dir"
  sed -E "$pattern" dv/gls/tb_gls.sv >"$dir/tb_gls.sv"
  if cmp -s dv/gls/tb_gls.sv "$dir/tb_gls.sv"; then
    echo "probes: $name changed nothing"; failed=1; return
  fi
  verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
    -Irtl/pkg --timescale 1ns/10ps rtl/lint.vlt -f rtl/yd_pf.f "$dir/tb_gls.sv" \
    --top-module tb_gls -Mdir "$dir/obj" --build-jobs 2 >"$dir/build.log" 2>&1 ||
    { echo "probes: $name does not build"; failed=1; return; }
  "$dir/obj/Vtb_gls" +verilator+rand+reset+2 >"$dir/run.log" 2>&1 || true
  if grep -q '^FAIL' "$dir/run.log"; then
    echo "probes: $name caught: $(grep -m1 '^FAIL' "$dir/run.log")"
  else
    echo "probes: $name NOT caught"; failed=1
  fi
}

# Run the model comparison on a faulty copy of the models and expect a FAIL line
probe_model() {
  local name=$1 pattern=$2
  local dir=$work/$name
  mkdir -p "$dir"
  sed -E "$pattern" dv/gls/yd_regfile_models.v >"$dir/yd_regfile_models.v"
  if cmp -s dv/gls/yd_regfile_models.v "$dir/yd_regfile_models.v"; then
    echo "probes: $name changed nothing"; failed=1; return
  fi
  verilator --binary --timing --assert -Wno-fatal -Irtl/pkg --timescale 1ns/10ps rtl/lint.vlt \
    rtl/lib/yd_ram_1r1w.sv "$dir/yd_regfile_models.v" dv/gls/tb_regfile_models.sv \
    --top-module tb_regfile_models -Mdir "$dir/obj" >"$dir/build.log" 2>&1 ||
    { echo "probes: $name does not build"; failed=1; return; }
  "$dir/obj/Vtb_regfile_models" >"$dir/run.log" 2>&1 || true
  if grep -q '^FAIL' "$dir/run.log"; then
    echo "probes: $name caught: $(grep -m1 '^FAIL' "$dir/run.log")"
  else
    echo "probes: $name NOT caught"; failed=1
  fi
}

# Expected cycles one late, one early, lines swapped, a line missing, counters off
if [[ " $groups " == *" test "* ]]; then
probe_test late 's/expect_cycle\[expect_count\] = n \+ 6 \+ slot;/expect_cycle[expect_count] = n + 7 + slot;/'
probe_test early 's/expect_cycle\[expect_count\] = n \+ 6 \+ slot;/expect_cycle[expect_count] = n + 5 + slot;/'
probe_test order 's/for \(int j = base \+ 1; j <= degree; j\+\+\)/for (int j = degree; j > base; j--)/'
probe_test unexpected_line 's/if \(state_blocked\) degree = 0;/if (state_blocked || k == 40) degree = 0;/'
probe_test missing_line 's/else if \(state_ia\) degree = clamp_degree\(ConsDegree \+ state_level \+ 1\);/else if (state_ia) degree = clamp_degree(ConsDegree + state_level + 2);/'
probe_test confirmed 's/confirm_cycle\[confirm_count\] = n \+ 3;/confirm_cycle[confirm_count] = n + 3; confirm_count++;/'
probe_test wait_states 's/localparam int CounterWaitStates = 2;/localparam int CounterWaitStates = 1;/'
fi

# A colliding read that returns the old or the written word, and read data that
# is not held without a read
if [[ " $groups " == *" model "* ]]; then
collision='s/ren_in === 1.b1 \&\& wen_in !== 1.b0 \&\& raddr_in === waddr_in/1 == 0/'
probe_model old_word "$collision"
probe_model write_first "$collision;"'s/rdata_out <= #\(OUT_DELAY\) mem\[raddr_in\];/rdata_out <= #(OUT_DELAY) (wen_in \&\& waddr_in == raddr_in) ? wdata_in : mem[raddr_in];/'
probe_model no_hold 's/end else if \(ren_in === 1.b1\) begin/end else begin/'
fi

[[ $failed -eq 0 ]] || { echo "probes: FAIL"; exit 1; }
echo "probes: every planted fault was caught"
