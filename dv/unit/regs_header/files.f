rtl/pkg/yd_pkg.sv
rtl/pkg/yd_reg_pkg.sv
dv/unit/regs_header/regs_header_dpi.c
dv/unit/regs_header/tb_regs_header.sv
