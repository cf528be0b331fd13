# Queue conservation by shadow count and tagged token (yd_pf_queue, 8 entries)

[tasks]
prove
prove32
cover

[options]
timeout 600
vcd_sim on
prove: mode prove
prove: depth 3
prove32: mode prove
prove32: depth 3
cover: mode cover
cover: depth 40

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
~prove32: read_slang --no-synthesis-define --single-unit -I . yd_formal_defs.svh yd_pkg.sv yd_ram_1r1w.sv yd_clock_gate.sv yd_pf_queue.sv fv_queue_token.sv --top fv_queue_token
prove32: read_slang --no-synthesis-define --single-unit -DFV_QUEUE_DEPTH=32 -I . yd_formal_defs.svh yd_pkg.sv yd_ram_1r1w.sv yd_clock_gate.sv yd_pf_queue.sv fv_queue_token.sv --top fv_queue_token
prep -top fv_queue_token
simplemap t:$logic_and
formalff -declockgate

[files]
dv/formal/yd_formal_defs.svh
rtl/pkg/yd_pkg.sv
rtl/pkg/yd_assert.svh
rtl/lib/yd_ram_1r1w.sv
rtl/lib/yd_clock_gate.sv
rtl/core/yd_pf_queue.sv
dv/formal/queue_token/fv_queue_token.sv
