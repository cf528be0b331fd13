rtl/pkg/yd_pkg.sv
rtl/lib/yd_ram_1r1w.sv
rtl/lib/yd_clock_gate.sv
rtl/core/yd_alloc_table.sv
dv/top/yd_alloc_state_monitor.sv
dv/unit/alloc_table/tb_alloc_table.sv
