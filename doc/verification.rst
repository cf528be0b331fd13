Yardarm-PF verification plan
============================

Yardarm-PF is verified in simulation at two levels, by formal proof and by
mutation testing. Each unit has its own testbench, which drives the unit's
ports and compares its outputs cycle by cycle with a model written from the
design specification. The top-level testbench drives ``yd_pf`` through
bus-functional models of its neighbours, and a scoreboard compares the
observation points of the design specification with a reference model of the
whole block. Expected values come from these models and from values worked
out by hand, never from the design under test.

Simulation uses Verilator 5.052. Every testbench is built with
``--binary --timing --assert --x-assign unique --x-initial unique`` and run
with ``+verilator+rand+reset+2``. A testbench prints its progress, ends with
one line ``PASS <test>`` or ``FAIL <test>: <reason>``, and exits non-zero on
failure. Each has a cycle watchdog that fails the test when it runs past its
cycle budget. ``+SEED=<n>`` seeds the stimulus, and a testbench that takes
further plusargs names them at the top of its file.

Running the checks
------------------

.. list-table:: Make targets
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it runs
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` on the simulation build, then slang on
       the simulation build and on the synthesis build with the macro stubs.
       A Verilator warning or a slang error fails the target.
   * - ``make elab``
     - Yosys reads the synthesis build through slang, flattens it, and fails
       on any latch and on any problem that ``check -assert`` reports, such
       as a combinational loop, a net with two drivers or an undriven net.
   * - ``make test``
     - ``dv/scripts/run_tests.py``. It builds every folder of ``dv/unit``
       that has a ``files.f`` and the top-level testbench, runs each unit
       test with ``+SEED=1`` and each line of ``dv/top/tests.txt``, and
       prints one result per run and a summary.
   * - ``make formal``
     - ``dv/formal/run_formal.sh``, which runs every proof and cover task.
   * - ``make mutants``
     - ``dv/mutants/run.py``, which runs every row of the mutant table.
   * - ``make synth``
     - ``syn/run_synth.sh``. It synthesizes ``yd_pf`` for ASAP7 with the
       OpenROAD flow scripts (``FLOW_HOME`` must point at them), prints the
       standard-cell count beside the 60,000-cell budget, and times the
       netlist at the WC corner with OpenSTA.

``make`` alone runs lint, elab and test. Continuous integration runs lint,
elab, test and mutants. Formal proofs and synthesis run outside it.
``make synth`` fails when a report or figure is missing, but it does not
compare the cell count or the slack with their targets. You read both from its
output.

A surviving mutant listed in ``dv/mutants/equivalent.txt`` is passed only when
``dv/mutants/prove_equiv.sh`` proves the mutated unit equivalent to the
original with Yosys equivalence checking, registers matched by name.

``run_tests.py`` counts a run as failed when it prints ``FAIL``, when it
prints no result line, when it exits non-zero after passing lines, or when it
runs past the wall-clock limit (``SIM_TIMEOUT``, 1,200 s by default). A test
listed in ``dv/known_failures.txt`` with its reason is reported as ``KNOWN``
and does not fail the run, and a listed test that passes is flagged so that
the entry can be removed. Build and run logs go to ``build/test/``.

Unit testbenches
----------------

Each unit testbench sits in ``dv/unit/<name>/`` as ``tb_<name>.sv`` with its
``files.f``. A testbench with a design under test starts from random state
with reset asserted, runs directed cases for the unit's rules and corner
cases, and then random traffic.

.. list-table:: Unit testbenches
   :header-rows: 1
   :widths: 16 24 60

   * - Testbench
     - Under test
     - Model and checks
   * - ``intake``
     - ``yd_intake``
     - Model of the history, the ASID and the flush rules. Directed phases
       for the history depth, the full-line compare, back-to-back records,
       the first record after reset, ASID changes with and without
       ``CTRL.FLUSH_EN``, and ``flush_active_i``. Three random phases (dense,
       sparse, many repeats).
   * - ``alloc_table``
     - ``yd_alloc_table``
     - Model of lookup, ages, allocation, routing and the seven update steps.
       Directed phases for the transitions, the same-cycle order of
       allocation, dead reset and epoch result, and the routing clamps. Four
       random phases, and a sweep of the unit's transition function over
       every legal state of the four engines with every combination of
       verdicts.
   * - ``sample_table``
     - ``yd_sample_table``, with a stand-in for the allocation tags
     - Model of the counts, halving, epochs, the evaluation queue and the
       dead counter. Directed cases for halving, saturation, a lowered epoch
       length, postponed closes, a dead reset with a full queue and reports
       that find no entry. Random traffic over PCs that share sets, with
       resets and with a heavy-report profile.
   * - ``epoch_eval``
     - ``yd_epoch_eval``
     - Verdicts from an exact rational comparison. Every issued and confirmed
       pair at the reset thresholds and at both extremes (0 and 256), counts
       next to the boundaries,
       dead resets aimed at each pipeline position, and random snapshots with
       threshold changes and resets. It checks the four-cycle spacing of
       back-to-back snapshots, and it bounds the latency at 8 cycles, which is
       looser than the 6 cycles of the specification (the top-level
       scoreboard checks 6).
   * - ``record_path``
     - ``yd_alloc_table``, ``yd_sample_table``, ``yd_epoch_eval``
     - Model of the three units together, driven by traffic profiles per PC
       with exact report counts. Scenarios for the IA ladder with blocking
       and revival, temporal priority, release at the ninth close, the dead
       reset of a silent PC, a column walk, counter saturation, a lowered
       epoch length, and dead resets with a full queue and with the
       evaluation in flight.
   * - ``stride_engine``
     - ``yd_stride_engine``, ``yd_ram_1r1w``
     - Model of training, forwarding, generation, the generation buffer and
       the drop rule. Directed cases for first-candidate timing, steady
       state, page limits on 4 KB and 2 MB pages, negative and changing
       strides, a degree below the generated count, interleaved PCs of one
       index with gaps of 0 to 2 cycles, and a full buffer. Random and stress
       phases with flushes and resets.
   * - ``cand_merge``
     - ``yd_cand_merge``
     - Model of the page check with full-width arithmetic, the FIFOs and the
       arbitration. Directed cases for the same-cycle pick, page drops, FIFO
       drops per engine, level priority and round robin. Random traffic with
       resets.
   * - ``sandbox``
     - ``yd_sandbox``, ``yd_ram_1r1w``
     - Sandbox model of ``yd_sbq_model_pkg``. The testbench holds pinned
       entries as a queue would and releases them in orders a queue cannot
       produce, such as an unpin in the cycle after the insert. Random
       traffic with resets.
   * - ``pf_queue``
     - ``yd_pf_queue``
     - Queue model of ``yd_sbq_model_pkg``. Every pushed entry carries a
       serial number, and no entry may be lost or duplicated except by a
       counted drop. Full queue, age order and random traffic.
   * - ``sandbox_queue``
     - ``yd_sandbox``, ``yd_pf_queue``, ``yd_ram_1r1w``
     - The two units connected as in the top, against both models and the
       invariant that every pinned entry belongs to exactly one queued or
       issuing line. Directed cases for the corner cases of both units,
       long backpressure, reset, and random phases.
   * - ``regs``
     - ``yd_regs``
     - Own model of the register map. Walking ones and zeros, every strobe
       pattern on every writable register, clamps after the lane merge,
       error responses, the tag error against its W1C clear, transfers next
       to the end of reset, reset in mid-transfer, and random traffic.
   * - ``regs_header``
     - ``sw/yd_pf_regs.h``, ``yd_reg_pkg``
     - Through DPI, compares the names, offsets, reset values and bits of the
       C header with the register package, and the counter range.
   * - ``wrappers``
     - ``yd_ram_1r1w``, ``yd_ram_1p``, ``yd_reset_sync``, ``yd_clock_gate``
     - Read latency and hold of both RAMs and read-during-write of
       ``yd_ram_1r1w`` against a reference copy, the reset synchronizer in
       functional and scan mode, and the clock gate's enable timing.
   * - ``ref_model``
     - ``yd_model_pkg`` (no RTL)
     - The top-level reference model against values worked out by hand from
       the specification.

The unit models share no code with the RTL beyond the types of ``yd_pkg``,
with two exceptions. The stride engine testbench and the sandbox model call
the package hash functions ``pc_fold`` and ``sb_tag_fold``, which the
``ref_model`` test checks against the reference model's own hashes. The
``alloc_table`` sweep calls the unit's transition function directly and
compares it with the model.

Top-level testbench
-------------------

``dv/top/tb_top.sv`` instantiates ``yd_pf``, the bus-functional models below
and the scoreboard. ``+TEST=<name>`` selects a test from
``dv/top/tests/`` and ``+SEED=<n>`` seeds it.

.. list-table:: Bus-functional models
   :header-rows: 1
   :widths: 26 74

   * - Model
     - Behaviour
   * - ``yd_obs_driver``
     - Drives records from a trace file in ``dv/tests/cases/`` or from a
       seeded generator of access streams, with idle gaps. The payload of an
       idle cycle carries noise.
   * - ``yd_l2_model``
     - A 1 MB, 8-way L2 whose two upper ways hold metadata. It sets
       ``l2_hit`` and ``first_use`` of each record, fills issued prefetches
       after a random latency, and drives the feedback ports.
   * - ``yd_issue_sink``
     - Draws ``pf_ready_i`` each cycle with a set chance or from a token
       count, and checks that a presented prefetch holds until it is
       accepted.
   * - ``yd_md_responder``
     - Accepts metadata requests, answers them out of order after a random
       latency, and can send a response with a tag that no request holds.
   * - ``yd_congestion_driver``
     - Holds a fixed congestion level or changes it at random.
   * - ``yd_apb_master``
     - APB4 transfers with noise on the idle bus, and a limit on the cycles
       it waits for PREADY.

The scoreboard ``yd_scoreboard`` steps the reference model ``yd_model_pkg``
once a cycle in the order the specification gives to a cycle, and checks
every observation point. It counts checks and errors per kind (demands,
routing, allocation and state updates, snapshots and their counts, the
evaluator handshake, stride candidates, training drops, issue, fill,
duplicates, and the no-backpressure promise of a test). A check the model
cannot predict is counted as not predicted and reported, never as passed.
``+SB_INJECT=<kind>`` corrupts the next expectation of one kind to show that
the check can fire. The scoreboard reports whether the check caught it and
counts an uncaught injection as an error.

At the end of every test the testbench fails on any port-rule violation seen
by its monitor, any error of the issue sink or metadata responder, any APB
transfer that never saw PREADY, and any scoreboard error.

.. list-table:: Top-level tests (``dv/top/tests.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``top_smoke``
     - The ID register, a short trace and the prefetches it leads to.
   * - ``top_random`` (seeds 1 to 3)
     - Random traffic with backpressure, congestion changes and register
       writes, every observation point under the scoreboard.
   * - ``top_reset_midtraffic``
     - Reset with a prefetch presented and not accepted, metadata responses
       pending and an APB write in its access phase. Behaviour after each
       reset matches behaviour after power-on reset.
   * - ``top_first_cycle``
     - Work on every port in the first cycle after reset.
   * - ``top_regs``
     - Reset values, strobes and clamps, error responses, the first cycle
       after reset, and reset.
   * - ``top_md_unexpected_tag``
     - Responses with unexpected tags are accepted and dropped, and
       ``STATUS.MD_TAG_ERROR`` is sticky and cleared by W1C.
   * - ``top_throughput``
     - A record every cycle. Every record that is not a repeat becomes a
       demand, and the stride candidates match a replay of the training
       rules.
   * - ``top_latency``
     - The first prefetch by *n*\+6 for a PC that is IA on the stride engine,
       for an isolated trigger, a trigger that starts a burst, and a trigger
       every cycle.
   * - ``top_o1_stride_steady``
     - A steady-state stride trigger gives exactly one candidate, at degree x
       stride.
   * - ``top_o2_column_walk``
     - A 16-line stride on 4 KB pages holds IA for 20 epochs with no dead
       reset.
   * - ``top_o3_blocked_nine``
     - A blocked engine on a PC with no IA engine stays blocked for exactly
       nine epoch closes.
   * - ``top_o5_queue_overflow``
     - A line dropped by the queue is neither confirmed nor filtered
       afterwards.
   * - ``top_l3_pinning_backpressure``
     - Under long backpressure the drained queue holds no line twice, and no
       line issues twice while its sandbox entry lives.
   * - ``top_l4_min_epoch``
     - With an epoch length of 16 and 64 PCs, every close is evaluated and no
       PC starves.
   * - ``top_b5_dead_full_queue``
     - A dead reset while the evaluation queue is full discards the PC's
       queued snapshot.
   * - ``top_confirm_on_insert``
     - A demand that meets the insert of its own candidate marks it used and
       counts no confirmation.
   * - ``top_sample_evicted``
     - Reports of prefetches whose sample entry was evicted while they waited
       are not charged to the PC that took the entry.
   * - ``top_counter_saturation``
     - Counters halve in mid-epoch and the verdict is still exact.
   * - ``top_page_edge``
     - A stride of 8 on 4 KB pages at IA 4 issues seven lines in every page.
   * - ``top_dead_bursty``
     - Candidates on one demand in 32 keep an IA PC from a dead reset.
   * - ``top_late_confirm``
     - With one prefetch accepted per ten demands, pinned confirmations do
       not count.
   * - ``top_copy_loop``
     - In a copy loop no record is suppressed, and stride confidence builds
       on both PCs.

Formal proofs
-------------

The proofs, their depths, cover tasks and conditions, and any proof that
fails, are given in ``doc/formal.rst``.

Mutation testing
----------------

Mutation testing measures whether the unit tests catch real faults. It uses
30 one-line faults in the units of the record path and the candidate path,
drawn by ``dv/mutants/draw.py`` into ``dv/mutants/table.tsv``. For each unit
file the script sorts the mutable lines into control lines (conditions,
valid and ready, states, pointers, counters, pin, drop and similar) and data
lines, leaving out assertions and simulation-only checkers. It shuffles each
group with ``shuf`` using a random source made from a fixed seed, takes the
first lines of each, and applies the first operator of a fixed list that
fits (``==`` to ``!=``, ``&&`` to ``||``, ``+ 1`` to ``- 1``, a constant bit
inverted, and so on). Half of the 30 faults are in control lines.

.. list-table:: Mutant table
   :header-rows: 1
   :widths: 30 14 14 42

   * - File
     - Control
     - Data
     - Test
   * - ``yd_intake.sv``
     - 1
     - 1
     - ``intake``
   * - ``yd_alloc_table.sv``
     - 3
     - 2
     - ``alloc_table``
   * - ``yd_sample_table.sv``
     - 2
     - 2
     - ``sample_table``
   * - ``yd_epoch_eval.sv``
     - 1
     - 1
     - ``epoch_eval``
   * - ``yd_sandbox.sv``
     - 2
     - 3
     - ``sandbox_queue``
   * - ``yd_pf_queue.sv``
     - 2
     - 3
     - ``sandbox_queue``
   * - ``yd_stride_engine.sv``
     - 2
     - 2
     - ``stride_engine``
   * - ``yd_cand_merge.sv``
     - 2
     - 1
     - ``cand_merge``

``dv/mutants/run.py`` copies ``rtl/`` into ``build/mutants/<id>/``, changes
the one line there, builds the unit test named in the table with the build
options given above, and runs it with ``+SEED=1``. A mutant is killed when
the test prints ``FAIL`` (the cycle watchdog does so too) or exits non-zero
with a Verilator error, such as a failed assertion. A build failure, a line
that no longer matches the table and the 600 s wall-clock limit are reported
as such and never count as kills. Every mutant that is not killed fails the
run, except a survivor that ``dv/mutants/waived.txt`` lists with its reason,
for example a change that cannot alter behaviour. The faults are deliberate test
bugs. They exist only in these copies and never behind a switch in the
product. This plan records no mutation results.

Random state and reset
----------------------

Every flop that reset does not set starts from a random value, and every X
assignment takes a random value, through ``--x-initial unique``,
``--x-assign unique`` and ``+verilator+rand+reset+2``. Because ``make test``
passes no ``+verilator+seed``, the start values are the same in every run.
Add ``+verilator+seed+<n>`` to a run to draw others. Each testbench with a
design under test starts with reset asserted, so its result must not depend
on these values.

Reset in mid-traffic is exercised in every unit testbench except
``regs_header``, ``wrappers`` and ``ref_model``, and at the top by
``top_reset_midtraffic`` and ``top_first_cycle``. After such a reset the
models are cleared with the design and every check continues.

Cover points
------------

The table lists, per unit, the corner cases that the tests must reach and
the test that reaches each. In the last column, *counted* means that the
testbench counts the event and fails if it is never reached, *directed*
means that a directed case is written for it, and *random* means that it is
expected from random traffic and nothing counts it.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 14 46 26 14

   * - Unit
     - Corner case
     - Test
     - Reached
   * - Intake
     - A repeat 16 records back is suppressed, and 17 back is not.
     - ``intake``
     - counted
   * - Intake
     - Lines that differ only above bit 39 are distinct.
     - ``intake``, ``top_copy_loop``
     - directed
   * - Intake
     - ASID change with ``CTRL.FLUSH_EN`` set and with it clear.
     - ``intake``
     - counted
   * - Intake
     - A repeated line with a new ASID, counted only as a flush drop.
     - ``intake``
     - directed
   * - Intake
     - Records while ``flush_active_i`` is high.
     - ``intake``
     - counted
   * - Intake
     - The first record after reset while ``flush_active_i`` is high.
     - ``intake``
     - directed
   * - Allocation table
     - Back-to-back lookups of one PC, the second a hit.
     - ``alloc_table``
     - counted
   * - Allocation table
     - Allocation into an invalid way and eviction of the way of age 3.
     - ``alloc_table``
     - counted
   * - Allocation table
     - Allocation against an epoch result and against a dead reset of one
       entry, a dead reset against an epoch result, and three causes on
       three entries in one cycle.
     - ``alloc_table``
     - counted
   * - Allocation table
     - A dead reset that does not match, beside an epoch result of the same
       entry.
     - ``alloc_table``
     - directed
   * - Allocation table
     - Temporal priority: temporal held by another candidate or by an IA
       engine, and temporal promoted alone.
     - ``alloc_table``, ``record_path``
     - counted
   * - Allocation table
     - Revival of IB 0 engines when no engine stays IA, and no revival of an
       engine that reaches IB 0 in the same update.
     - ``alloc_table``, ``record_path``
     - counted
   * - Allocation table
     - IA 5 holding on HIGH, and IA 0 falling to UI and to IB 0.
     - ``alloc_table``
     - counted
   * - Allocation table
     - Routing in bypass with blocked engines, a disabled engine, and clamps
       by cap, by congestion, at 9 and at 1.
     - ``alloc_table``
     - counted
   * - Sample table
     - Halving with an issued and a confirmed increment in one cycle.
     - ``sample_table``, ``top_counter_saturation``
     - directed
   * - Sample table
     - Counters saturating in mid-epoch.
     - ``sample_table``, ``record_path``
     - directed
   * - Sample table
     - Epoch length lowered below the current count.
     - ``sample_table``, ``record_path``
     - directed
   * - Sample table
     - Postponed epoch close while the evaluation queue is full.
     - ``sample_table``, ``top_l4_min_epoch``
     - directed
   * - Sample table
     - Dead reset with a full evaluation queue that holds the entry's
       snapshot.
     - ``sample_table``, ``record_path``, ``top_b5_dead_full_queue``
     - directed
   * - Sample table
     - Reports for a PC hash that no entry holds, including an entry evicted
       while its prefetches wait.
     - ``sample_table``, ``top_sample_evicted``
     - directed
   * - Sample table
     - A filter report and a demand of one PC in one cycle, and an
       allocation with reports in the same cycle.
     - ``sample_table``
     - random
   * - Evaluator
     - Every issued and confirmed pair, and counts next to the thresholds.
     - ``epoch_eval``
     - directed
   * - Evaluator
     - Dead reset at each pipeline position, including the cycle the
       snapshot is taken, and with the evaluation in flight.
     - ``epoch_eval``, ``record_path``
     - directed
   * - Evaluator
     - Snapshots taken back to back, one every four cycles.
     - ``epoch_eval``
     - directed
   * - Record path
     - Blocked engine released at the ninth close.
     - ``record_path``, ``top_o3_blocked_nine``
     - directed
   * - Record path
     - Silent PC back to all UI within the dead threshold, and bursty
       candidates that keep an IA PC alive.
     - ``record_path``, ``top_dead_bursty``
     - directed
   * - Stride engine
     - First candidate in *n*\+3, and one new candidate per steady-state
       demand.
     - ``stride_engine``, ``top_o1_stride_steady``
     - directed
   * - Stride engine
     - Stride forwarding for back-to-back demands of one PC and of one index,
       with gaps of 0, 1 and 2 cycles.
     - ``stride_engine``
     - directed
   * - Stride engine
     - Page limit on 4 KB and 2 MB pages, upward and downward.
     - ``stride_engine``, ``top_page_edge``
     - directed
   * - Stride engine
     - Degree lowered below the generated count.
     - ``stride_engine``
     - directed
   * - Stride engine
     - Full generation buffer: a training dropped and its entry untouched,
       and a demand that generates nothing taken anyway.
     - ``stride_engine``
     - directed
   * - Stride engine
     - Flush while candidates are being generated.
     - ``stride_engine``
     - random
   * - Merge
     - Full candidate FIFO dropping an arrival, for every engine.
     - ``cand_merge``
     - counted
   * - Merge
     - Arrival into a full FIFO whose head is picked in the same cycle.
     - ``cand_merge``
     - random
   * - Merge
     - Same-cycle pick of an arriving candidate, page drops on both page
       sizes, level priority and round robin.
     - ``cand_merge``
     - directed
   * - Sandbox
     - Confirmation and insert of one line in one cycle, with an equal and
       with a different PC hash.
     - ``sandbox_queue``, ``top_confirm_on_insert``
     - counted (equal), directed (different)
   * - Sandbox
     - Insert that evicts the way a confirmation hits, in the same cycle and
       in the cycle before.
     - ``sandbox``, ``sandbox_queue``
     - counted
   * - Sandbox
     - Duplicates 1, 2 and 3 cycles apart, and a duplicate of an issued line.
     - ``sandbox``, ``sandbox_queue``
     - counted
   * - Sandbox
     - Fully pinned set.
     - ``sandbox``, ``sandbox_queue``
     - counted
   * - Sandbox
     - Confirmation in the issue handshake cycle of its line, and
       confirmation and duplicate in the cycle its line is invalidated.
     - ``sandbox``
     - counted
   * - Sandbox
     - Pinned hit that counts nothing, and a hit on an entry already used.
     - ``sandbox``, ``sandbox_queue``, ``top_late_confirm``
     - counted
   * - Queue
     - Queue overflow that drops and invalidates the oldest entry.
     - ``pf_queue``, ``sandbox_queue``, ``top_o5_queue_overflow``
     - counted
   * - Queue
     - Push into a full queue in an issue handshake cycle, with no drop.
     - ``pf_queue``, ``sandbox_queue``
     - counted
   * - Queue
     - A higher level overtaking older entries, and fills to the LLC and to
       the L2.
     - ``pf_queue``, ``sandbox_queue``
     - counted
   * - Queue
     - Long backpressure with pinned sets.
     - ``sandbox_queue``, ``top_l3_pinning_backpressure``
     - directed
   * - Registers
     - Every strobe pattern including PSTRB = 0, and clamps after the lane
       merge.
     - ``regs``, ``top_regs``
     - directed
   * - Registers
     - Tag error in the cycle of its W1C clear.
     - ``regs``
     - directed
   * - Registers
     - Access phase held through reset, and reset in mid-transfer.
     - ``regs``, ``top_reset_midtraffic``
     - directed
   * - Top
     - Work on every port in the first cycle after reset.
     - ``top_first_cycle``
     - directed

Coverage
--------

Line and branch coverage, which the project sets as its coverage target, is
not yet measured, and this plan claims no coverage figure. The cover points
above show which corner cases the tests are written to reach. Only the rows
marked *counted* are checked as reached in every run.
