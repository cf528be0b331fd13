rtl/pkg/yd_pkg.sv
rtl/core/yd_intake.sv
dv/unit/intake/tb_intake.sv
