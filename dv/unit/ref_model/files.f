rtl/pkg/yd_pkg.sv
+incdir+dv/top/model
dv/top/model/yd_model_pkg.sv
dv/unit/ref_model/tb_ref_model.sv
