rtl/pkg/yd_pkg.sv
rtl/lib/yd_clock_gate.sv
rtl/core/yd_intake.sv
rtl/core/yd_flush_ctrl.sv
dv/unit/flush_ctrl/tb_flush_ctrl.sv
