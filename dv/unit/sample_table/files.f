rtl/pkg/yd_pkg.sv
rtl/core/yd_sample_table.sv
dv/unit/sample_table/tb_sample_table.sv
