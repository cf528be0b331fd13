-f rtl/yd_pf.f
dv/formal/yd_pf_props.sv
+incdir+dv/top/model
dv/top/model/yd_model_pkg.sv
dv/top/yd_alloc_state_monitor.sv
dv/top/yd_upset_pkg.sv
dv/top/yd_ram_upset.sv
dv/top/yd_scoreboard.sv
dv/top/yd_temporal_checker.sv
+incdir+dv/top/tests
dv/top/bfm/yd_tb_pkg.sv
dv/top/bfm/yd_obs_driver.sv
dv/top/bfm/yd_l2_model.sv
dv/top/bfm/yd_issue_sink.sv
dv/top/bfm/yd_md_responder.sv
dv/top/bfm/yd_congestion_driver.sv
dv/top/bfm/yd_apb_master.sv
dv/top/tb_top.sv
