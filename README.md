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

This tree is a release candidate for 1.0 with parity on the register-file
tables added after it, and its layout sign-off is open. Every unit of the
design specification is built and runs inside `yd_pf`, which holds only the
unit instances, and no port or unit is tied off. The clock tree has one gate
level, every output of `yd_pf` comes from a flop, and no combinational path
joins an input port to an output port (`make elab` checks both). With parity
the block is 66,590 standard cells after synthesis, 590 over the 66,000
allowed for the block with parity (a listed miss). Without parity, on the
tree of the sign-off attempts, it is 58,026, within its budget of 60,000.

Two whole-block layouts passed clock tree synthesis and global routing but
need more than a working session and the machine's whole memory in detailed
routing, so the release is to be signed off unit by unit, as the
requirements allow past 40,000 cells. Each of the 15 unit builds of
`syn/unit_builds.txt` is laid out alone from one `syn/config.mk` and
`syn/constraint.sdc` with its port budget, and an assembled timing check
then times every path between them, all in one `make pnr`. That check models the
top-level route and clock tree only by S and W (a clock uncertainty and a
setup allowance on each net between units, `doc/implementation.rst`), and
leaves out the route and tree above the units beyond them.

The third attempt of the unit-by-unit sign-off ran on commit `96bdedc`,
the tree with parity, with drives and loads on every port and the register
file macros timed from corner copies of their Liberty files. Its
`make budget` fails: a chain from `pf_ready_i` through the queue, the
sandbox, the queue again and the sandbox into the parity error count in
`yd_regs` crosses four units in one cycle and leaves 70 port bits of four
units without room. 4 of the 14 builds laid out pass, every one routed with
no unrouted net and no router DRC violation. `yd_temporal_engine` was laid
out afterwards on commit `2a11f93`, with its written-line map and the
mark's holds as they are now, and passes its report (worst setup +30.01 ps
at WC, worst hold +4.56 ps at BC), but the `make budget` of that commit
still leaves 78 port bits of four units without room, 13 of them the
engine's own `par_error_o` bits on the chain into the parity error count. The second attempt, on the tree before parity (commit
`6a7202a`), passed 12 of 15 builds. `make assemble` needs every build to
pass, so it has run only in development mode, and the block is not
released. The misses are listed under Known issues below and in full in
`doc/known_issues.rst`.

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
  groups' enables (`doc/units/clock_gating.rst`). The gate of an engine
  disabled in `CTRL.ENGINE_EN` closes once its pending work and any flush
  have drained.
- A metadata response transferred in the cycle of a request with its tag is
  judged against the accesses outstanding at the start of that cycle, so it
  is an unexpected tag, counted and dropped.
- Registered boundary: the APB, feedback and metadata response inputs are
  registered on entry, and every output comes from a flop.
- No unit uses the word of a register-file read whose address is written in
  the same cycle. The simulation models return X for such a read.
- Even parity on every register-file table (allocation states, sample
  table, the four engines, sandbox, queue payload and event counters), with
  a status, first-error record, error count, inject register and
  `err_irq_o`. A failing word is dropped or rebuilt by its table's outcome,
  never corrected, and the queue's release locations, held in flops, carry
  no parity.

Tie `test_en_i` low in functional use. When it is high, every clock gate is
open and `rst_ni` bypasses the reset synchronizer.

## Using it

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build |
| `make elab` | Yosys reads the synthesis build and checks for latches, loops and bad nets, a combinational path from an input port to an output port, and a clock gate not clocked by `clk_i` |
| `make test` | every unit testbench and the top-level tests, from random initial state with assertions on, built with coverage counters |
| `make coverage` | merges the coverage that `make test` wrote for the files of `rtl/yd_pf.f`, prints line and branch totals with and without `dv/coverage/exclusions.txt` and every cover point, and fails below 90% or on a cover point never hit |
| `make formal` | the eight SymbiYosys proofs and seven covers of `dv/formal` in one run |
| `make mutants` | every mutant of `dv/mutants/table.tsv` against its unit test |
| `make synth` | the OpenROAD flow's synthesis step for ASAP7, flat and hierarchical, the flop, clock-gate and buffer counts, a timing report at the slow corner, and the standard cells and macros of every unit build; fails on a cell in no build or in two |
| `make pnr` | the layout sign-off, unit by unit, after `make synth`: `make budget`, then the OpenROAD flow for ASAP7 and the sign-off report (`syn/report_pnr.py`) of every unit build, largest first, `YD_PNR_PARALLEL` at a time (4 by default) with two threads each, in `build/pnr/<unit>` from empty flow folders, then `make assemble`; prints a PASS or FAIL line for the budget, every unit and the assembled check, and fails if any fails, a unit run crashed or the netlist is missing (`YD_PNR_REUSE=1` keeps units that passed on the same budget, netlist, RTL and flow files, and names them) |
| `YD_TOP=<unit> make pnr` | one unit alone with its port budget from the folder of `make budget` (`YD_BUDGET_DIR`, `build/budget` by default); stops if that budget is missing or older than the hierarchical netlist; not the sign-off |
| `YD_TOP=yd_pf make pnr` | the whole block through the same flow and report; not the sign-off |
| `make pnr-units` | another name for the sign-off of `make pnr` |
| `make assemble` | the last step of `make pnr` on its own: one OpenSTA run over the routed unit builds at WC and BC that lines up their reference flops and times every path between units; fails on negative slack, a reference flop off its target or a missing unit (`YD_ASSEMBLE_UNITS` picks units for development, which is not a sign-off) |
| `make budget` | the port budgets of every unit build from the block's own timing of the hierarchical `make synth` netlist at WC and BC, in one run (`YD_UNITS` to pick units) |
| `make gls` | the register file model check, then the gate-level stride test on the RTL (Verilator) and on the `make synth` netlist (Icarus Verilog 13) |
| `make traces` | rebuilds the RISC-V kernel traces (needs `gcc-riscv64-unknown-elf` and `qemu-user`) |

The test command is `make lint elab test coverage formal mutants`, which is
what `.ci/run` calls. `make synth`, `make budget`, `make pnr`, `make assemble` and `make gls` run outside it.
`.ci/run` starts `ib_release:cover` first and on its own, runs `make formal`
without it, and fails when the cover fails.

The time of `.ci/run` was measured on clean clones with an empty HOME, from
the root of the clone, on two cores with

```
env -i PATH="$PATH" FLOW_HOME="$FLOW_HOME" HOME= JOBS=2 taskset -c 0,1 .ci/run
```

and on eight cores with `env -i PATH="$PATH" FLOW_HOME="$FLOW_HOME" HOME= .ci/run`
(`JOBS` is then the number of cores). The figures per target are in
`doc/implementation.rst`.

The tools are Verilator 5.052, slang, Yosys with the slang front end,
SymbiYosys with Bitwuzla and Yices, eqy, Icarus Verilog 13 and the OpenROAD flow
scripts (`FLOW_HOME`) with the ASAP7 platform. When `ccache` is installed,
the Verilator builds of `make test` and `make mutants` share their object
files through it (in `build/ccache`), so a mutant build compiles only the
class of its mutated unit, and `.ci/run` installs it.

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
| standard cells after synthesis | at most 60,000, and at most 66,000 with parity | with parity: 66,590 flat, over the budget by 590, with 67 register file macros, 11,230 flops, 338 clock gates and 5,533 buffers; without parity (tree of the sign-off attempts): 58,026 flat, with 46 register file macros, 10,731 flops, 306 clock gates and 4,528 buffers | `make synth` |
| worst setup slack at 320 MHz, WC corner, after synthesis | not negative | with parity +635.5 ps (from `md_req_ready_i` to the temporal engine's `fix_line_q`), +855.7 ps register to register, with the macros at their WC copies; without parity +668.2 ps and +1,240.3 ps; before placement; no path from an input port to an output port | `make synth`, `make elab` |
| place and route of the whole block | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | open: with the reference-pin port model two runs passed clock tree synthesis and global routing with no setup violation and hold repaired (second run: 1,853 and 1,502 hold buffers, worst hold +17.0 ps and worst setup +304.8 ps at WC after global routing, no overflow); the second run left 23,769 violations after its first detailed routing iteration and was stopped before it finished, so the sign-off report was not run | `YD_TOP=yd_pf make pnr` |
| clock tree skew of the whole block | about 100 ps at WC | 207.07 ps at WC (158.00 ps at BC), best of eleven clock tree passes | `YD_TOP=yd_pf YD_PNR_TARGET=cts make pnr` with timing repair skipped |
| place and route of every unit build with its port budget | every net routed, no DRC violation, no negative setup or hold slack at WC and BC, every data port bit timed, every unit | third attempt (commit `96bdedc`, with parity and the present constraints): `make budget` leaves 70 port bits of `yd_pf_queue`, `yd_sandbox`, `yd_regs` and `yd_temporal_engine` without room; 4 of the 14 builds laid out pass (`yd_sample_table`, `yd_intake`, `yd_epoch_eval`, `yd_reset_sync`), every one routed with no unrouted net and no router DRC violation, worst misses -610.23 ps setup at WC (`yd_pf_queue`) and -61.02 ps hold at BC (`yd_stream_engine`); `yd_temporal_engine` laid out on commit `2a11f93` (the present engine) passes its report, 18,622 cells, +30.01 ps setup at WC, +4.56 ps hold at BC, no unrouted net or router DRC violation, while that commit's `make budget` leaves 78 port bits of four units, 13 of the engine's, without room. Second attempt (commit `6a7202a`, without parity): 12 of its 15 unit builds pass their report, `yd_alloc_table` misses setup at WC by 81.66 ps, and `yd_stream_engine` and `yd_stride_engine` miss hold at BC by 50.14 and 51.09 ps. Every build routed with no unrouted net and no router DRC violation. First attempt: 3 of 15 passed. `make assemble` ran only in development mode on the builds that pass (see `doc/implementation.rst`) | `make pnr` |
| layout memory of the whole block | within the machine's 24 GB | 2.4 GB through global routing; 22.9 GB in detailed routing with six threads, run with a swap area | `YD_TOP=yd_pf make pnr` |
| gate-level simulation | control outputs known after reset, one top-level test passes | on the `make synth` netlist with parity (65,535 cells), control outputs X before reset and known, with `err_irq_o` low, from the first cycle after it, no register file enable or address unknown after reset release, and `gls_stride_aggressive` passes (59 prefetches in order at their cycles, ISSUED1 59 and CONFIRMED1 53, APB wait states checked); before the first reset the register file test models hold random data where the design has not written | `make gls` |
| table activity, allocated against bypass, mixed trace set | at least 35% lower | 54.4% lower (5,749.2 against 12,618.5 reads and writes per 1,000 records) | `make test` (`top_trace_activity`) |
| table activity per kernel | reported | copy 85.6%, column 82.8%, gather 20.7%, list 0.5%, mixed 52.0% lower | `make test` (`top_trace_activity`) |
| confirmed over issued, mixed trace set | at least 0.55 | 0.917 allocated (0.481 in bypass) | `make test` (`top_trace_quality`) |
| bypass-covered L2 demand misses also covered with allocation | at least 90% | 93.3% (12,554 of the 13,461 misses that bypass covers) | `make test` (`top_trace_quality`) |
| records accepted, one a cycle for 100,000 cycles, every engine present | none dropped by intake | 100,000 records in 100,000 cycles, none dropped by intake (6,632 repeats suppressed; training drops: stream 344, stride 49 generation jobs, spatial 1, temporal 43,555) | `make test` (`top_throughput`) |
| first stride prefetch of an aggressive PC | by cycle n+6 | n+6 for isolated, steady-state and back-to-back triggers, with lower-level entries waiting in the queue, and after the stride engine idled for 200 to 2,000 cycles | `make test` (`top_latency`, `top_queue_latency_waiting`, `top_latency_idle`) |
| line and branch coverage of the shipped RTL | at least 90% | lines 99.2% (3,063 of 3,088), branches 96.3% (871 of 904) without exclusions; 99.8% and 98.2% with `dv/coverage/exclusions.txt`; 255 of 255 cover points hit, among them an error in each parity table | `make coverage` |
| formal properties | proved at small sizes | all eight proofs passed and all seven covers were reached in `.ci/run` on a clean clone, the queue at 8 entries and the queue parity proof at 4 (`queue_token:prove` in 209 s, `ib_release:cover` started first on its own) | `make formal` |
| mutants | 30 drawn, at most two waived | 100 rows, m85 to m104 drawn from the lines that parity changed and m105 to m114 from the lines of the temporal engine's map-bit marks and their holds of empty fills (m106 left out, its line was rewritten): in the last full run (`.ci/run` on this tree) 96 killed, m70 and m74 proved equivalent with eqy, m50 and m58 waived (reset values that no logic reads); 374 s of wall time and 1,974 s of processor time at `JOBS=8` | `make mutants` |
| `.ci/run` time on a clean clone with an empty HOME | half an hour on eight cores, 60 minutes on two, 120 minutes at most | this tree, eight cores with empty HOME on a clean clone: 876 s (14.6 min), passed; two cores (`taskset -c 0,1`, `JOBS=2`) on the tree before the map-bit marks: lint and elab 38 s, test 1,045 s, coverage 5 s and formal 408 s passed, and the run stopped in `make mutants` when the disk of the machine filled, so the two-core total was not measured on a tree with parity (3,115 s on the tree before parity) | `.ci/run` |

Cells per unit build from the hierarchical run of `make synth` on the tree
of the sign-off attempts, without parity, which keeps exactly the unit
builds (the shares are a guide; the flat total binds). With parity the
hierarchical run gives 69,938 in all, per build in `doc/units/parity.rst`:

| unit build | standard cells | macros | share |
|---|---|---|---|
| `yd_temporal_engine` | 9,087 | 12 | 5,500 |
| `yd_sample_table` | 7,442 | 8 | 6,000 |
| `yd_spatial_engine` | 7,414 | 5 | 4,500 |
| `yd_alloc_table` | 6,741 | 4 | 12,000 |
| `yd_sandbox` | 6,349 | 9 | 7,000 |
| `yd_pf_queue` | 4,674 | 3 | 5,000 |
| `yd_stream_engine` | 4,527 | 1 | 4,500 |
| `yd_cand_merge` | 3,603 | 0 | 3,000 |
| `yd_stride_engine` | 3,512 | 3 | 3,500 |
| `yd_regs`, `yd_throttle`, `yd_flush_ctrl`, `yd_reset_sync` | 3,333, 1,460, 37, 7 | 1 | 4,000 together |
| `yd_intake` | 2,329 | 0 | 3,500 |
| `yd_epoch_eval` | 1,252 | 0 | 1,500 |
| in no build (directly in `yd_pf`) | 0 | 0 | |
| hierarchical total | 61,767 | 46 | 60,000 |

The hierarchical run optimizes each unit build alone and ends 1,767 cells
above the budget, while the flat netlist is 58,026. Every cell of the
hierarchical netlist is in exactly one unit build.

The figures of `make test` come from seed 1 of each test.

## Known issues

- The whole-block layout is missed. Two runs with the reference-pin port
  model passed clock tree synthesis and global routing with no setup
  violation and hold repaired to its margin (second run: worst hold
  +17.0 ps and worst setup +304.8 ps at WC after global routing). The second
  left 23,769 violations after the first iteration of detailed routing
  (91 minutes, 22.9 GB) and was stopped in the next one.
- The clock tree's skew is 207 ps at WC in its best pass, against a target
  of about 100 ps.
- Before parity the unit-by-unit sign-off was missed after two attempts. 12 of 15 builds
  pass. `yd_alloc_table` misses setup at WC by 81.66 ps on paths that pass
  through it from its demand input to its routing outputs, which the layout
  makes slower than the budget's reserve allows. `yd_stream_engine` and
  `yd_stride_engine` miss hold at BC by 50.14 and 51.09 ps on the path from
  `lookup_train_i` to `activity_o[1]`, because the hold budget charges the
  skew twice where a unit receives data that entered its driver through a
  port. A later receiver rule passed the
  stream engine and missed the stride engine by 1.18 ps, but needs a check
  that the flow cannot repair, and was not kept. `make assemble` has run
  only in development mode.
- On the tree with parity (third attempt) `make budget` fails, because a
  chain from `pf_ready_i` through the queue's release, the sandbox's
  compares, the queue's drop and the sandbox's invalidate into the parity
  error count crosses four units in one cycle (-190 ps at WC in the
  hierarchical netlist before the crossings are charged, -1,120.4 ps with
  them). A flop on that chain is needed and has not been added. 4 of the 14
  builds laid out pass. The others miss on port paths: the double skew
  charge above in the three engines and the throttle, the budget's missing
  output load in the small units, the allocation table's through paths, and
  the chain in the queue, the sandbox and the register block.
  `yd_temporal_engine`, laid out on the present engine, passes its report
  on a budget in which 13 of its `par_error_o` bits have no room.
- `top_par_upsets` (two seeds) fails: under random upsets of the stored
  words the design's sandbox reports differ from the model's, the
  scoreboard finds issue errors late in one seed, and the queue puts pushes
  in other slots than the model. None of these is traced.
- `top_sample_lane_stress` fails its own traffic threshold, because two
  stride PCs at one demand a cycle fill the candidate path. The scoreboard
  finds no count error.
- Six units are over their guide shares while the block is within its
  budget.
- Further weaknesses of the design and of the tests (two stride PCs at full
  rate leave IA through their verdicts, sandbox tag aliasing above line
  bit 39, an enabled engine's gate that opens on every record while every
  PC blocks it, parity outcomes that no test reaches, and the limits of the
  proofs and of the gate-level test).

Every failing test, missed target and known weakness is listed with its
reason in `doc/known_issues.rst`.
