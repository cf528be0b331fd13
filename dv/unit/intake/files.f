rtl/pkg/yd_pkg.sv
rtl/lib/yd_clock_gate.sv
rtl/core/yd_intake.sv
dv/unit/intake/tb_intake.sv
