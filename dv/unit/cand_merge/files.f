rtl/pkg/yd_pkg.sv
rtl/core/yd_cand_merge.sv
dv/unit/cand_merge/tb_cand_merge.sv
