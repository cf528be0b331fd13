rtl/pkg/yd_pkg.sv
rtl/lib/yd_clock_gate.sv
rtl/core/yd_cand_merge.sv
dv/unit/cand_merge/tb_cand_merge.sv
