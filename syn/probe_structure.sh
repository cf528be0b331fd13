#!/usr/bin/env bash
# Run the elaboration checks on small hand-made designs, one clean and the
# others each with one fault, and check that only the clean one passes
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/probe_structure
rm -rf "$work"
mkdir -p "$work"
failed=0

# Write the clean design. Every gate takes clk_i, and each port path passes a
# flop or a register file macro.
cat >"$work/clean.sv" <<'EOF'
module yd_probe (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        test_en_i,
    input  logic        en_i,
    input  logic [ 4:0] addr_i,
    input  logic [45:0] data_i,
    output logic [45:0] data_o,
    output logic [45:0] word_o
);
  logic gated_clk;
  logic other_clk;
  logic [45:0] data_q;
  logic [45:0] last_q;
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= en_i;
    end
  end

  yd_clock_gate u_data_gate (
      .clk_i    (clk_i),
      .en_i     (enable_q),
      .test_en_i(test_en_i),
      .clk_o    (gated_clk)
  );

  yd_clock_gate u_last_gate (
      .clk_i    (clk_i),
      .en_i     (!enable_q),
      .test_en_i(test_en_i),
      .clk_o    (other_clk)
  );

  always_ff @(posedge gated_clk) begin
    data_q <= data_i;
  end

  always_ff @(posedge other_clk) begin
    last_q <= data_q;
  end

  yd_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (en_i),
      .rd_addr_i(addr_i),
      .rd_data_o(word_o),
      .wr_en_i  (en_i),
      .wr_addr_i(addr_i),
      .wr_data_i(data_i)
  );

  assign data_o = data_q ^ last_q;
endmodule
EOF

# Derive the faulty designs
perl -0pe 's/(u_last_gate \(\n\s+\.clk_i\s+\()clk_i/${1}gated_clk/' \
  "$work/clean.sv" >"$work/nested_gate.sv"
perl -0pe 's/assign data_o = data_q \^ last_q;/assign data_o = data_q ^ last_q ^ {46{en_i}};/' \
  "$work/clean.sv" >"$work/port_path.sv"
perl -0pe 's/\.rd_data_o\(word_o\)/.rd_data_o()/; s/assign data_o/assign word_o = data_i;\n  assign data_o/' \
  "$work/clean.sv" >"$work/port_wire.sv"
perl -0pe 's/(u_data_gate \(\n\s+\.clk_i\s+\()clk_i/${1}!clk_i/' \
  "$work/clean.sv" >"$work/inverted_clock.sv"

# Elaborate a design with the passes of syn/elab.ys
elaborate() {
  local name=$1
  sed -e "s#read_slang .*#read_slang -DSYNTHESIS +incdir+rtl/pkg rtl/lib/yd_clock_gate.sv rtl/lib/yd_ram_1r1w.sv $work/$name.sv --top yd_probe#" \
    -e 's#-top yd_pf#-top yd_probe#' \
    -e "s#write_json .*#write_json $work/$name.json#" \
    "$root/syn/elab.ys" >"$work/$name.ys"
  (cd "$root" && yosys -q -l "$work/$name.yosys.log" -s "$work/$name.ys")
}

# Run the checks and compare with the expected result
for name in clean nested_gate port_path port_wire inverted_clock; do
  expected=fail
  [[ $name == clean ]] && expected=pass
  if [[ $name != clean ]] && cmp -s "$work/clean.sv" "$work/$name.sv"; then
    echo "probe_structure: the fault of $name was not applied"
    failed=1
    continue
  fi
  if ! elaborate "$name"; then
    echo "probe_structure: yosys failed on $name (see $work/$name.yosys.log)"
    failed=1
    continue
  fi
  result=pass
  python3 "$root/syn/check_structure.py" --top yd_probe "$work/$name.json" >"$work/$name.log" 2>&1 ||
    result=fail
  echo "probe_structure: $name gave $result, expected $expected"
  grep -E "clock gates|port pairs|FAIL" "$work/$name.log" | sed 's/^check_structure:/  /'
  [[ $result == "$expected" ]] || failed=1
done

[[ $failed -eq 0 ]] || { echo "probe_structure: FAIL"; exit 1; }
echo "probe_structure: the clean design passed and every fault was caught"
