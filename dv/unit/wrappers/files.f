rtl/pkg/yd_pkg.sv
rtl/lib/yd_ram_1r1w.sv
rtl/lib/yd_ram_1p.sv
rtl/lib/yd_clock_gate.sv
rtl/lib/yd_reset_sync.sv
dv/unit/wrappers/tb_wrappers.sv
