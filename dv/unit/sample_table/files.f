rtl/pkg/yd_pkg.sv
rtl/lib/yd_ram_1r1w.sv
rtl/core/yd_sample_table.sv
dv/unit/sample_table/tb_sample_table.sv
