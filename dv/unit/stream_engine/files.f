rtl/pkg/yd_pkg.sv
rtl/lib/yd_ram_1r1w.sv
rtl/lib/yd_clock_gate.sv
rtl/core/yd_stream_engine.sv
dv/unit/stream_engine/tb_stream_engine.sv
