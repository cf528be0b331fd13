# A failing queue payload word never reaches pf_o (yd_pf_queue, 4 entries)

[tasks]
prove
cover

[options]
timeout 600
vcd_sim on
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --single-unit -I . yd_formal_defs.svh yd_pkg.sv yd_ram_1r1w.sv yd_clock_gate.sv yd_pf_queue.sv fv_queue_parity.sv --top fv_queue_parity
prep -top fv_queue_parity
simplemap t:$logic_and
formalff -declockgate

[files]
dv/formal/yd_formal_defs.svh
rtl/pkg/yd_pkg.sv
rtl/pkg/yd_assert.svh
rtl/lib/yd_ram_1r1w.sv
rtl/lib/yd_clock_gate.sv
rtl/core/yd_pf_queue.sv
dv/formal/queue_parity/fv_queue_parity.sv
