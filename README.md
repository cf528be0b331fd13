# Yardarm-PF

Yardarm-PF is a per-core L2 data prefetch subsystem in SystemVerilog. A
PC-indexed allocation table decides which prefetch engines train on each
demand and at what degree, following "Integrating Prefetcher Selection with
Dynamic Request Allocation Improves Prefetching Efficiency" (sections 3.1 to
3.5). A sandbox confirms useful prefetches and removes duplicates, and a
32-entry queue issues one prefetch a cycle into the L2. The block runs at
320 MHz in ASAP7 in one clock domain.

```
 obs_i --> intake --> allocation table --routed demand--> stride engine --+
             |          ^    |   ^                                         |
             |     verdicts  |   | dead reset                   candidates |
             |          |    v   |                                         v
             |      epoch eval <-- sample table <--reports--+      candidate merge
             |                                               |             |
             +---------- confirmation ----------------> sandbox <-- filter-+
                                                             |
                                                        survivors
                                                             v
                                       pf_o <-- prefetch queue (32)
 APB4 --> registers --> configuration of every unit
```

## Status

The record path and the candidate path run end to end with no stand-ins:
intake, allocation table, sample table, epoch evaluator, stride engine,
candidate merge, sandbox, prefetch queue and the APB register block. The top
`yd_pf` has every port of the final interface.

| part | state |
|---|---|
| Intake, allocation table, sample table, evaluator | built |
| Stride engine, candidate merge, sandbox, prefetch queue | built |
| APB registers (configuration, status) | built |
| Stream, spatial and temporal engines | not built yet, merge inputs held idle |
| Metadata port | not built yet, request valid held low, every response flagged as an unexpected tag |
| Feedback and throttle | not built yet, feedback ignored, degree caps held at 9 |
| ASID flush controller | not built yet, the flush request is raised but not acted on |
| 32 event counters, engine clock gating | not built yet, counter addresses return PSLVERR |
| Trace set (RISC-V kernels through Spike) | not built yet, Spike is not served as a Debian package here |

The known issues and misses are listed in `doc/known_issues.rst`.

## Features working today

- One record a cycle with no stall on the record path.
- PC hash folding, duplicate suppression against the full lines of the last
  16 records, ASID tracking.
- 64-entry, 4-way allocation table with LRU, bypass mode, engine enables,
  congestion degree clamp, and all seven state transition steps, including
  temporal priority and the revival of IB 0 engines.
- Sample table with halving counters, epoch close, postponement, dead counter
  and an 8-deep evaluation queue, and a two-stage divider-free evaluator.
- Stride engine with 128 entries in a register file macro, page-limited
  generation of new lines only, and forwarding past the macro.
- Sandbox with 256 entries in two banks, same-cycle confirmation and filter,
  forwarding of inserts, pinning of queued lines, and confirmation counted
  only for prefetches that have left on the issue port.
- Prefetch queue of 32 entries issuing oldest of the highest level, dropping
  the oldest when full, with the fill level chosen from the congestion level.

## Using it

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build |
| `make elab` | Yosys reads the synthesis build and checks for latches, loops and bad nets |
| `make test` | every unit testbench and the top-level tests, from random initial state with assertions on |
| `make mutants` | the 30 mutants of `dv/mutants/table.tsv` against their unit tests |
| `make formal` | the SymbiYosys proofs of `dv/formal` (outside CI) |
| `make synth` | the OpenROAD flow's synthesis step for ASAP7 and a timing report at the slow corner |

The test command is `make lint elab test mutants`, which is what `.ci/run`
calls. The tools are Verilator 5.052, slang, Yosys with the slang front end,
SymbiYosys and the OpenROAD flow scripts (`FLOW_HOME`) with the ASAP7
platform.

Software sees the registers through `sw/yd_pf_regs.h`. The ports, registers
and timing are specified in `doc/interface.rst`, the units in
`doc/design.rst`, and the verification in `doc/verification.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| standard cells after synthesis | at most 60,000 | 108,738 (48,738 over, see the known issues) | `make synth` |
| worst setup slack at 320 MHz, WC corner, after synthesis | not negative | +683.5 ps port to port, +1,343.9 ps register to register, before placement | `make synth` |
| records accepted, one a cycle for 100,000 cycles | none dropped by intake | 100,000 records in 100,000 cycles, none dropped by intake (6,158 repeats suppressed, 440 stride trainings dropped) | `make test` (`top_throughput`) |
| first stride prefetch of an aggressive PC | by cycle n+6 | n+6 for isolated, steady-state and back-to-back triggers | `make test` (`top_latency`) |
| mutants killed | 30, at most two waived | 29 killed, 1 survivor proved equivalent | `make mutants` |
| formal properties | six proved | all seven proved by k-induction at full unit sizes, each cover reached at its stated depth (see `doc/formal.rst`) | `make formal` |
| table activity against bypass | at least 35% lower | not measured, needs the trace set | none yet |
| confirmed over issued, coverage against bypass | 0.55, 90% | not measured, needs the trace set | none yet |
| line and branch coverage | 90% | not measured | none yet |
| place and route | every net routed, no violation | not run | none yet |
