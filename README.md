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
             |          |     v   |      +--> temporal engine --+
             |      epoch eval <-- sample table     |  ^        v
             |                         ^    md_req_o  md_rsp_i  candidate merge
             |                         |                        | (page check)
             +------ confirmation ---> sandbox <---- filter ----+
                                          |
                                      survivors
                                          v
            pf_o <---------------- prefetch queue (32) <-- congestion_i
 fb_unused_i, fb_late_i --> throttle --> degree caps
 APB4 <--> registers, 32 event counters;  ASID flush controller;  engine clock gates
```

## Status

Every unit of the design specification is built and runs inside `yd_pf`:
intake, allocation table, sample table, epoch evaluator, the stream, stride,
spatial and temporal engines, candidate merge, sandbox, prefetch queue,
feedback throttle, ASID flush controller, the APB registers with 32 event
counters, and a clock gate per engine. No port or unit is tied off.

The block is over its cell budget, and one top-level test fails. Every miss, failing
test and known weakness is listed in `doc/known_issues.rst`.

## Features

- One record a cycle with no stall on the record path. PC hash folding,
  duplicate suppression against the full lines of the last 16 records, ASID
  tracking, and an ASID flush that drains metadata reads and engine
  pipelines before it clears every PC-keyed table.
- 64-entry, 4-way allocation table with LRU, bypass mode, engine enables,
  congestion and throttle degree clamps, and all seven state transition
  steps, including temporal priority and the revival of IB 0 engines.
- Sample table with halving counters in register files, epoch close,
  postponement, dead counter and an 8-deep evaluation queue, and a two-stage
  divider-free evaluator.
- Stream engine with 32 trackers over 4 KB or 2 MB regions and a frontier
  that moves with the degree.
- Stride engine with 128 entries in a register file, page-limited
  generation of new lines only, and forwarding past the register file.
- Spatial engine with a 32-entry accumulation table over 2 KB regions and a
  512-row pattern history in four register file banks, with row valid bits
  and a conflict buffer for pattern updates.
- Temporal engine with a PC-indexed training table, a 64-line metadata cache
  in eight register files, a map of written metadata lines, and a metadata
  port with 8 accesses outstanding, write-back of dirty lines and a reserved
  line for every response.
- Sandbox with 256 entries in two banks, same-cycle confirmation and filter,
  pinning of queued lines, and confirmation counted only for prefetches that
  have left on the issue port.
- Prefetch queue of 32 entries with its payload in register files, issuing
  the oldest of the highest level, dropping the oldest when full, with the
  fill level chosen from the congestion level.
- Feedback throttle with per-engine degree caps over a window of issued
  prefetches, 32 event counters of 48 bits, and an engine clock gate that
  stays open while work is pending.

## Using it

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build |
| `make elab` | Yosys reads the synthesis build and checks for latches, loops and bad nets |
| `make test` | every unit testbench and the top-level tests, from random initial state with assertions on |
| `make mutants` | every mutant of `dv/mutants/table.tsv` against its unit test |
| `make formal` | the SymbiYosys proofs of `dv/formal` (outside CI) |
| `make synth` | the OpenROAD flow's synthesis step for ASAP7, flat and hierarchical, the standard cells of every unit, and a timing report at the slow corner |
| `make traces` | rebuilds the RISC-V kernel traces (needs `gcc-riscv64-unknown-elf` and `qemu-user`) |

The test command is `make lint elab test mutants`, which is what `.ci/run`
calls.

The tools are Verilator 5.052, slang, Yosys with the slang front end,
SymbiYosys and the OpenROAD flow scripts (`FLOW_HOME`) with the ASAP7
platform. When `ccache` is installed, the Verilator builds of `make test`
and `make mutants` share their object files through it (in `build/ccache`),
and `.ci/run` installs it.

The traces were meant to come from Spike with `--log-commits`. Spike is not
served as a Debian package here, so the kernels run under QEMU's user mode
(`qemu-riscv64` from `qemu-user`), whose execution log gives the PC and the
registers of every instruction. The committed traces are generated files, and
`make traces` rebuilds them.

Software sees the registers through `sw/yd_pf_regs.h`. The ports, registers
and timing are specified in `doc/interface.rst`, the units in
`doc/design.rst`, and the verification in `doc/verification.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| standard cells after synthesis | at most 60,000 | 85,052 flat, 92,410 in the hierarchical run, with 46 register file macros (25,052 over, see the known issues) | `make synth` |
| worst setup slack at 320 MHz, WC corner, after synthesis | not negative | +436.9 ps port to port, +1,044.7 ps register to register, before placement | `make synth` |
| table activity, allocated against bypass, mixed trace set | at least 35% lower | 55.2% lower (5,340.8 against 11,926.8 reads and writes per 1,000 records) | `make test` (`top_trace_activity`) |
| table activity per kernel | reported | copy 84.3%, column 83.2%, gather 22.7% lower, list 1.0% higher, mixed 56.2% lower | `make test` (`top_trace_activity`) |
| confirmed over issued, mixed trace set | at least 0.55 | 0.916 allocated (0.480 in bypass) | `make test` (`top_trace_quality`) |
| bypass-covered L2 demand misses also covered with allocation | at least 90% | 93.3% (12,554 of 13,461) | `make test` (`top_trace_quality`) |
| records accepted, one a cycle for 100,000 cycles, every engine present | none dropped by intake | 100,000 records in 100,000 cycles, none dropped by intake (6,778 repeats suppressed; training drops: stream 364, stride 266, spatial 1, temporal 42,120) | `make test` (`top_throughput`) |
| first stride prefetch of an aggressive PC | by cycle n+6 | n+6 for isolated, steady-state and back-to-back triggers, and with lower-level entries waiting in the queue | `make test` (`top_latency`, `top_queue_latency_waiting`) |
| mutants killed | 30 drawn, at most two waived | 38 rows: 35 killed, m24 proved equivalent, m33 and m37 waived | `make mutants` |
| formal properties | proved at small sizes | all seven proved by k-induction and every cover reached, the queue at 8 entries (see `doc/formal.rst`) | `make formal` |
| line and branch coverage | 90% | not measured | none |
| place and route | every net routed, no violation | not run | none |

Per-unit standard cells from the hierarchical run of `make synth`:

| unit | standard cells | share |
|---|---|---|
| allocation table | 17,967 | 12,000 |
| temporal engine | 14,014 | 5,500 |
| spatial engine | 11,696 | 4,500 |
| sandbox | 10,152 | 7,000 |
| sample table | 8,826 | 6,000 |
| stride engine | 6,442 | 3,500 |
| stream engine | 6,144 | 4,500 |
| prefetch queue | 4,766 | 5,000 |
| registers, counters, throttle, flush | 4,817 | 4,000 |
| candidate merge | 3,411 | 3,000 |
| intake | 2,396 | 3,500 |
| epoch evaluator | 1,676 | 1,500 |

The figures of `make test` come from seed 1 of each test.
