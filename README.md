# Yardarm-PF

Yardarm-PF is a per-core L2 data prefetch subsystem in SystemVerilog. A
PC-indexed allocation table decides which prefetch engines train on each
demand and at what degree, following "Integrating Prefetcher Selection with
Dynamic Request Allocation Improves Prefetching Efficiency" (sections 3.1 to
3.5). A sandbox confirms useful prefetches and removes duplicates, and a
32-entry queue issues one prefetch a cycle into the L2. The block runs at
320 MHz in ASAP7 in one clock domain.

```
                                             routed demand, per-engine degree
 obs_i --> intake --> allocation table --+--> stream engine   --+
             |          ^     |   ^      +--> stride engine   --+
             |     verdicts   |   |      +--> spatial engine  --+ candidates
             |          |     v   |      +--> temporal engine --+ (in page)
             |      epoch eval <-- sample table     |  ^        v
             |                         ^    md_req_o  md_rsp_i  candidate merge
             |                         |                        |
             +------ confirmation ---> sandbox <---- filter ----+
                                          |
                                      survivors
                                          v
            pf_o <---------------- prefetch queue (32) <-- congestion_i
 fb_unused_i, fb_late_i --> throttle --> degree caps
 APB4 <--> registers, 32 event counters;  ASID flush controller;  clock gates
```

## Status

This tree is a release candidate for 1.0, and its layout sign-off is open.
Every unit of the design specification is built and runs inside `yd_pf`,
and no port or unit is tied off. The clock tree has one gate level, every
output of `yd_pf` comes from a flop, and no combinational path joins an
input port to an output port (`make elab` checks both). The block is 58,461
standard cells after synthesis, within its budget of 60,000. Neither
whole-block layout attempt closed, and the unit-by-unit layout that the
requirements allow past 40,000 cells has not passed for every unit, so the
block is not released. The misses are listed under Known issues below and
in full in `doc/known_issues.rst`.

## Features

- One record a cycle with no stall on the record path. PC hash folding,
  duplicate suppression against the full lines of the last 16 records, ASID
  tracking, and an ASID flush that drains metadata reads and engine
  pipelines before it clears every PC-keyed table.
- 64-entry, 4-way allocation table whose engine states sit in two register
  file copies read a cycle ahead, with LRU, bypass mode, engine enables,
  congestion and throttle degree clamps, and all seven state transition
  steps, including temporal priority and the revival of IB 0 engines.
- Sample table with halving counters in register files, epoch close,
  postponement, dead counter and an 8-deep evaluation queue, and a two-stage
  divider-free evaluator that takes its thresholds with each snapshot.
- Stream engine with 32 trackers over 4 KB or 2 MB regions and a frontier
  that moves with the degree.
- Stride engine with 128 entries in a register file, training on every
  routed demand at one record a cycle, generation of new lines only, and
  forwarding past the register file.
- One page clamp shared by the stream and stride engines, with the lines it
  cuts counted in PAGE_DROP.
- Spatial engine with a 32-entry accumulation table over 2 KB regions and a
  512-row pattern history in four register file banks, with one valid flop
  per row index shared by the banks and a conflict buffer for pattern
  updates.
- Temporal engine with a PC-indexed training table, a 64-line metadata cache
  whose pairs, line states and written-line map sit in register files and are
  cleared after reset, and a metadata port with 8 accesses outstanding,
  write-back of dirty lines and a reserved line for every response.
- Sandbox with 256 entries in two banks, same-cycle confirmation and filter,
  pinning of queued lines, and confirmation counted only for prefetches that
  have left on the issue port.
- Prefetch queue of 32 entries with its payload in register files, issuing
  the oldest of the highest level, dropping the oldest when full, with the
  fill level chosen from the congestion level.
- Feedback throttle with per-engine degree caps, and 32 event counters of 48
  bits read through APB4 with one wait state, two for a counter.
- One level of clock gates on the flop groups that share a write enable,
  with every enable taken from flops, each engine's enable ANDed into its
  groups' enables (`doc/units/clock_gating.rst`).
- Registered boundary: the APB, feedback and metadata response inputs are
  registered on entry, and every output comes from a flop.
- No unit uses the word of a register-file read whose address is written in
  the same cycle. The simulation models return X for such a read.

Tie `test_en_i` low in functional use. When it is high, every clock gate is
open and `rst_ni` bypasses the reset synchronizer.

## Using it

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build |
| `make elab` | Yosys reads the synthesis build and checks for latches, loops and bad nets, a combinational path from an input port to an output port, and a clock gate not clocked by `clk_i` |
| `make test` | every unit testbench and the top-level tests, from random initial state with assertions on, built with coverage counters |
| `make coverage` | merges the coverage that `make test` wrote for the files of `rtl/yd_pf.f`, prints line and branch totals with and without `dv/coverage/exclusions.txt` and every cover point, and fails below 90% or on a cover point never hit |
| `make formal` | the seven SymbiYosys proofs and six covers of `dv/formal` in one run |
| `make mutants` | every mutant of `dv/mutants/table.tsv` against its unit test |
| `make synth` | the OpenROAD flow's synthesis step for ASAP7, flat and hierarchical, the standard cells of every unit, the flop, clock-gate and buffer counts, and a timing report at the slow corner |
| `make pnr` | the OpenROAD flow for ASAP7 to the final report, then the sign-off report (`syn/report_pnr.py`); `YD_TOP=<unit>` builds one unit alone |
| `make gls` | the register file model check, then the gate-level stride test on the RTL (Verilator) and on the `make synth` netlist (Icarus Verilog 13) |
| `make traces` | rebuilds the RISC-V kernel traces (needs `gcc-riscv64-unknown-elf` and `qemu-user`) |

The test command is `make lint elab test coverage formal mutants`, which is
what `.ci/run` calls. `make synth`, `make pnr` and `make gls` run outside it.

The tools are Verilator 5.052, slang, Yosys with the slang front end,
SymbiYosys with Bitwuzla and Yices, Icarus Verilog 13 and the OpenROAD flow
scripts (`FLOW_HOME`) with the ASAP7 platform. When `ccache` is installed,
the Verilator builds of `make test` and `make mutants` share their object
files through it (in `build/ccache`), and `.ci/run` installs it.

The traces were meant to come from Spike with `--log-commits`. Spike is not
served as a Debian package here, so the kernels run under QEMU's user mode
(`qemu-riscv64` from `qemu-user`), whose execution log gives the PC and the
registers of every instruction. The committed traces are generated files, and
`make traces` rebuilds them.

Software sees the registers through `sw/yd_pf_regs.h`. The ports, registers
and timing are specified in `doc/interface.rst`, the units in
`doc/design.rst`, the layout flow in `doc/implementation.rst`, and the
verification in `doc/verification.rst` and `doc/formal.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| standard cells after synthesis | at most 60,000 | 55,839 flat, with 46 register file macros, 9,227 flops, 300 clock gates and 4,445 buffers (4,408 BUFx2) | `make synth` |
| worst setup slack at 320 MHz, WC corner, after synthesis | not negative | +506.0 ps input to register, +529.0 ps port to port, +1,338.6 ps register to register, before placement | `make synth` |
| place and route of the whole block | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | not closed after two attempts: setup met after clock tree synthesis (+1.18 ps at WC), hold -259.7 ps at WC at best, and neither attempt reached detailed routing (see the known issues) | `make pnr` |
| place and route of single units | as above | `yd_epoch_eval` and `yd_intake` pass the sign-off report (every net routed, no DRC violation, no negative slack at WC and BC) | `YD_TOP=<unit> make pnr` |
| layout memory of the whole block | within the machine's 24 GB | under 3 GB peak through global routing, 57,476 standard cells and 46 macros after the floorplan step | `make pnr` |
| gate-level simulation | control outputs known after reset, one top-level test passes | control outputs known from the first cycle after reset, `gls_stride_aggressive` passes on the netlist of `make synth` (59 prefetches in order at their cycles, ISSUED1 and CONFIRMED1 as expected) | `make gls` |
| table activity, allocated against bypass, mixed trace set | at least 35% lower | 55.1% lower (5,684.1 against 12,670.8 reads and writes per 1,000 records) | `make test` (`top_trace_activity`) |
| table activity per kernel | reported | copy 85.5%, column 82.3%, gather 21.2% lower, list 0.9% higher, mixed 55.5% lower | `make test` (`top_trace_activity`) |
| confirmed over issued, mixed trace set | at least 0.55 | 0.916 allocated (0.480 in bypass) | `make test` (`top_trace_quality`) |
| bypass-covered L2 demand misses also covered with allocation | at least 90% | 93.3% (12,554 of 13,461) | `make test` (`top_trace_quality`) |
| records accepted, one a cycle for 100,000 cycles, every engine present | none dropped by intake | 100,000 records in 100,000 cycles, none dropped by intake (6,978 repeats suppressed; training drops: stream 567, stride 81, spatial 1, temporal 39,518) | `make test` (`top_throughput`) |
| first stride prefetch of an aggressive PC | by cycle n+6 | n+6 for isolated, steady-state and back-to-back triggers, and with lower-level entries waiting in the queue | `make test` (`top_latency`, `top_queue_latency_waiting`) |
| line and branch coverage of the shipped RTL | at least 90% | lines 99.1% (2,524 of 2,548), branches 95.6% (723 of 756) without exclusions; 99.8% and 97.8% with the 20 lines and 17 arms of `dv/coverage/exclusions.txt`; 203 of 203 cover points hit | `make coverage` |
| formal properties | proved at small sizes | all seven proved and all six covers reached in one run, the queue at 8 entries (see `doc/formal.rst`) | `make formal` |
| mutants | 30 drawn, at most two waived | 56 rows: 54 killed, m50 and m58 waived (reset values that no logic reads) | `make mutants` |
| `.ci/run` time on a clean clone with an empty HOME | half an hour on two cores, two hours at most | 1,866 s (31.1 min) on two cores (`taskset -c 0,1`, `JOBS=2`); 1,248 s (20.8 min) on all eight cores with the same two layouts running | `.ci/run` |

Per-unit standard cells from the hierarchical run of `make synth` (the shares
are a guide; the flat total binds):

| unit | standard cells | share |
|---|---|---|
| sample table | 8,044 | 6,000 |
| temporal engine | 7,821 | 5,500 |
| spatial engine | 7,601 | 4,500 |
| allocation table | 6,579 | 12,000 |
| sandbox | 6,163 | 7,000 |
| prefetch queue | 4,486 | 5,000 |
| stream engine | 4,389 | 4,500 |
| registers, counters, throttle, flush | 4,537 | 4,000 |
| stride engine | 3,365 | 3,500 |
| candidate merge | 3,200 | 3,000 |
| intake | 2,375 | 3,500 |
| epoch evaluator | 1,329 | 1,500 |
| top-level glue | 122 | |
| hierarchical total | 60,011 | 60,000 |

The hierarchical run optimizes each unit alone and ends 11 cells above the
budget, while the flat netlist that is laid out is 55,839.

The figures of `make test` come from seed 1 of each test.

## Known issues

- Layout of the whole block at 320 MHz does not close: both attempts stop
  with hold violations on input paths (the best hold slack at WC is -259.7 ps). The fixes named in the
  known issues are RTL changes for the next release.
- `top_sample_lane_stress` fails its own traffic threshold; the scoreboard
  finds no count error.
- `.ci/run` takes 31 min on two cores, a minute past the half-hour aim.
- Five units are over their guide shares while the block is within its
  budget.
- Further weaknesses of the design and of the tests (a confirmation lost in
  the issue-handshake cycle, sandbox tag aliasing above line bit 39, stride
  training drops with several PCs at full rate, and the limits of the
  proofs and of the gate-level test).

Every failing test, missed target and known weakness is listed with its
reason in `doc/known_issues.rst`.
