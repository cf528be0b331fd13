rtl/pkg/yd_pkg.sv
dv/top/model/yd_model_pkg.sv
dv/unit/ref_model/tb_ref_model.sv
