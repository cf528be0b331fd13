rtl/pkg/yd_pkg.sv
rtl/lib/yd_ram_1r1w.sv
rtl/lib/yd_clock_gate.sv
rtl/core/yd_alloc_table.sv
dv/top/yd_alloc_state_monitor.sv
rtl/core/yd_sample_lookup.sv
rtl/core/yd_sample_counts.sv
rtl/core/yd_sample_epoch.sv
rtl/core/yd_sample_queue.sv
rtl/core/yd_sample_table.sv
rtl/core/yd_epoch_eval.sv
dv/unit/record_path/tb_record_path.sv
