rtl/pkg/yd_pkg.sv
rtl/pkg/yd_reg_pkg.sv
rtl/core/yd_throttle.sv
dv/unit/throttle/tb_throttle.sv
