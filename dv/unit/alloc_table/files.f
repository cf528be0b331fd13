rtl/pkg/yd_pkg.sv
rtl/core/yd_alloc_table.sv
dv/unit/alloc_table/tb_alloc_table.sv
