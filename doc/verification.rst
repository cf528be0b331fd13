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
with ``+verilator+rand+reset+2``. The C++ that evaluates the design in the
top-level testbench is compiled with ``-O1``, and its testbench threads and
construction code, the unit testbenches and the mutants without
optimization, because their builds dominate the run time. The unit builds
keep each design module out of line and compile each C++ class as one
group, or in parts of about 4 MB of C++ when it is larger. A mutant build
then recompiles only the groups that its mutation changes and takes the
rest from the object cache. ``doc/implementation.rst`` gives the build
options and their effect on the run time. A testbench prints its progress,
ends with one line ``PASS <test>`` or ``FAIL <test>: <reason>``, and exits non-zero on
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
       After mapping to single-bit cells (``syn/elab.ys``) it also fails when
       a clock gate cell takes anything but ``clk_i`` on its clock pin, and
       when an input port reaches an output port without passing a flop, a
       latch, a register file or a clock gate.
   * - ``make test``
     - ``dv/scripts/run_tests.py``. It builds every folder of ``dv/unit``
       that has a ``files.f`` and the top-level testbench, runs each unit
       test with ``+SEED=1`` and each line of every ``dv/top/tests*.txt``,
       and prints one result per run and a summary.
   * - ``make coverage``
     - ``dv/scripts/coverage.py``, which merges the coverage that the last
       ``make test`` wrote and checks it (see `Coverage`_).
   * - ``make formal``
     - ``dv/formal/run_formal.sh``, which runs every proof and cover task.
   * - ``make mutants``
     - ``dv/mutants/run.py``, which runs every row of the mutant table.
   * - ``make synth``
     - ``syn/run_synth.sh``. It synthesizes ``yd_pf`` for ASAP7 with the
       OpenROAD flow scripts (``FLOW_HOME`` must point at them), prints the
       standard-cell count beside the 60,000-cell budget, and times the
       netlist at the WC corner with OpenSTA. A hierarchical run beside the
       flat one gives the standard cells and macros of every unit build
       (``syn/unit_builds.py``) and fails on a cell that lies in no build
       or in two.
   * - ``make gls``
     - ``dv/gls/run_gls.sh``, the gate-level test of the ``make synth``
       netlist, described in ``doc/implementation.rst``.
   * - ``make traces``
     - ``dv/scripts/make_traces.py``, which rebuilds the kernel traces (see
       `Trace set and target measurements`_).

``make`` alone runs lint, elab and test. Continuous integration runs
``make lint elab test coverage formal mutants``. Synthesis, the gate-level
test and the trace generation run outside it.
``make synth`` fails when a report or figure is missing, but it does not
compare the cell count or the slack with their targets. You read both from its
output.

A surviving mutant listed in ``dv/mutants/equivalent.txt`` is passed only when
``dv/mutants/prove_equiv.sh`` proves the mutated unit equivalent to the
original with eqy. The script reads both units through ``rtl/yd_pf.f`` with
``SYNTHESIS`` and ``YD_ONE_CLOCK`` defined. eqy matches their nets by name and
splits the unit into partitions at the matched nets, with every bit of a net
in one partition. Each partition is proved by k-induction to depth 5 (the
``sby`` strategy), and the job is written to ``build/mutants/<id>/eqy``. The
RAM macros and the clock gates that ``YD_ONE_CLOCK`` leaves in place are
black boxes, so eqy compares the nets at their pins and does not model the
cells. Do not switch to the ``sat`` strategy, because with the installed eqy
it passes any change to a register (see ``doc/known_issues.rst``).

The script exits 0 only when eqy reports PASS for every partition. A
partition that fails or stays unknown, an eqy error, a missing tool and a run
past ``EQUIV_TIMEOUT`` (3,600 s by default) all make it fail with a short
reason. To prove a copy kept outside ``build/mutants``, you set ``MUTANTS`` to
the folder that holds it.

The top-level tests are listed in several files, one per area, and the runner
reads every file in ``dv/top`` whose name matches ``tests*.txt``. Each line
gives a test name and its plusargs, so a test that runs with several seeds
has one line per seed. To add a list, you only create the file.

``run_tests.py`` counts a run as failed when it prints ``FAIL``, when it
prints no result line, when it exits non-zero after passing lines, or when it
runs past the wall-clock limit (``SIM_TIMEOUT``, 1,200 s by default). Every
``PASS`` or ``FAIL`` line of a run is reported, so a testbench that prints a
result per phase reports each phase as well. A test listed in
``dv/known_failures.txt`` with its reason is reported as ``KNOWN`` and does
not fail the run, and a listed test that passes is flagged so that the entry
can be removed. Build and run logs go to ``build/test/``.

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
     - Model, checks and directed phases
   * - ``intake``
     - ``yd_intake``
     - Model of the history, the ASID and the flush rules. Directed phases
       for the history depth, the full-line compare, back-to-back records,
       the first record after reset, ASID changes with and without
       ``CTRL.FLUSH_EN``, ``flush_active_i``, and the flush clear, which
       empties the history whether or not a record arrives in its cycle.
       Three random phases (dense, sparse, many repeats).
   * - ``flush_ctrl``
     - ``yd_flush_ctrl``, and a second ``yd_flush_ctrl`` fed by
       ``yd_intake``
     - Model of the flush sequence, compared every cycle. ``flush_active_o``
       rises in the cycle after the request, and ``flush_clear_o`` comes in
       the cycle after four cycles of the flush with every busy input low,
       which ends the flush. Directed phases for a flush with every unit
       idle, each busy input alone holding the flush, one busy cycle
       restarting the wait, back-to-back flushes, and reset during a flush
       with a request in the first cycle after it. Through the intake pair,
       record outcomes and flush requests are checked for a second ASID
       change during a flush, a record in the clear cycle, reset during a
       flush, and ``CTRL.FLUSH_EN`` cleared during a flush. Random busy
       inputs and requests with resets for 200,000 cycles. The evaluator
       shows busy through a waiting snapshot or a low ready, in turn. Every
       cycle it also compares the four engine enables with their terms
       (all high in reset), with records, routed trains, ``CTRL.ENGINE_EN``
       and ``CTRL.CLOCK_FORCE`` random in the random phase, and the run
       fails unless records of disabled engines met a closed enable and
       records alone opened enabled ones more than 1,000 times each.
   * - ``alloc_table``
     - ``yd_alloc_table``
     - Model of lookup, ages, allocation, routing and the seven update steps.
       Directed phases for the LRU ages with back-to-back lookups, the
       transitions, the same-cycle order of allocation, dead reset and epoch
       result, state writes that meet the read-ahead of the same set in both
       state copies, a set held for many cycles without records while results
       change it, the routing clamps, and a flush, after which an epoch
       result for a flushed entry is discarded and a PC that allocates a
       flushed way starts with every state UI.
       Four random phases, and a sweep of the unit's transition function over
       every legal state of the four engines with every combination of
       verdicts. Parity flips are armed through ``par_inject_i`` in a
       directed phase (a failing hit, a result for a failing way, a failing
       way beside the result, a flipped word forwarded) and now and then in
       the random phases. The model marks the flipped way in both copies and
       checks the outcome, ``state_lost_o``, the report and the take every
       cycle.
   * - ``sample_table``
     - ``yd_sample_table``, with a stand-in for the allocation tags
     - Model of the counts, halving, epochs, the evaluation queue, the dead
       counter and the flush, which clears the demand and dead counters and
       leaves the counts and the queue. The lookup entry of each demand is
       driven a cycle ahead, as the allocation table does. Directed cases for
       halving, saturation, a lowered epoch length, postponed closes, a dead
       reset with a full queue, reports that find no entry, a demand in the
       first cycle after reset, and reset with a full queue. A stress phase
       sends issue and confirmation reports every cycle on a few entries
       while allocations, dead resets and epoch closes land on them. Random
       traffic over PCs that share sets, with flushes, resets and a
       heavy-report profile. Parity flips of the three tables are armed
       through ``par_inject_i`` in a directed case and now and then in the
       stress and random phases, and ``state_lost_i`` is raised rarely. The
       model follows each flipped word from the write that takes the flip to
       the read that finds it, by the forwarding rules of the unit's Parity
       section, and checks the outcome, the reports and the takes every
       cycle.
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
       evaluation in flight. The flush inputs of both tables are held low.
   * - ``stride_engine``
     - ``yd_stride_engine``, ``yd_ram_1r1w``
     - Model of training, forwarding, generation, the generation buffer, the
       drop rule and the page cut of every training. Directed cases for
       first-candidate timing, steady state, page limits and cuts on 4 KB
       and 2 MB pages, negative and changing strides, a degree below the
       generated count, interleaved PCs of one index with gaps of 0 to 2
       cycles, a full buffer, two and three PCs alternating every cycle at
       degree 9, and a flush. Random and stress phases with flushes and
       resets, with the engine enable forced and gated in turn. In the gated
       phases a record without a lookup train bit opens the enable in one
       3,000-cycle stretch and leaves it closed in the next, as for a
       disabled engine. Parity flips through ``par_inject_i`` are checked
       against the model's own record of flipped entries and waiting jobs,
       which takes the forwarding registers and the bypass register into
       account: every take, report, drop and candidate, in directed cases
       (a trained entry, a forwarded entry, a flush, a waiting job in a full
       buffer, a bypassed job) and in a stress phase with random flips. The
       run fails if no demand was dropped, the enable never went low, no
       record met a closed enable or either parity table never failed.
   * - ``stream_engine``
     - ``yd_stream_engine``, ``yd_ram_1r1w``, ``yd_clock_gate``
     - Model of the 32 trackers (region tag, LRU victim, run, direction and
       lookahead frontier) and of the generation buffer and its drop rule.
       Every cycle it checks the candidate in push order, the training drop,
       the page cut, the table activity, and that ``busy_o`` stays high while
       candidates remain. The engine runs behind a clock gate enabled as in the top,
       and an output that moves while the gate is closed is an error.
       Directed phases for first-candidate timing with training on
       the third access, steady streams up and down on 4 KB and 2 MB pages,
       the region edge, reversal, degree changes between demands, 33 streams
       thrashing the 32 trackers, the LRU victim, back-to-back demands of one
       tracker and of two, a full generation buffer, and flushes in the
       lookup and training cycles. Four random phases over 8, 33, 40 and 64
       streams, two of them with resets. Parity flips of the tracker words
       are checked against the model's own record of flipped trackers, in a
       directed case (a trained tracker, a forwarded one, a flush) and in a
       random phase over 8 streams with random flips. The run fails if no
       training was dropped, the gate never closed or no word failed.
   * - ``spatial_engine``
     - ``yd_spatial_engine``, ``yd_ram_1r1w``, ``yd_clock_gate``
     - Model of the accumulation table, the 512 pattern rows and their valid
       flags, the update buffer and bank arbitration, and the generation
       buffer. Every cycle it checks the candidate, the training drop, the
       update drop, the table activity and ``busy_o``, with the engine
       behind a clock gate enabled as in the top. Directed phases for the
       scan enable held through a reset, rows read right after reset over
       random RAM contents, a learned footprint replayed nearest first with
       +k before -k from *n*\+3, counter updates saturating at 0 and 3, a
       flush that makes every row read as zero, flushes in the lookup and
       training cycles, rows that share a row index with a written row and
       must still read as empty, back-to-back demands, bank conflicts that
       fill the update buffer, a 2 KB column walk on one bank and on four, a
       full generation buffer, a prediction read of a row in its write
       cycle, the engine enable closed while idle and opened by records of
       any engine, and reset in mid-traffic with a demand in the first cycle
       after it. Two random phases, one with resets, and a phase of
       patterned traffic that must produce candidates. Parity flips of the
       region words and the pattern rows are checked against the model's
       own record of flipped words and rows (a filling write flips all four
       rows of its index), in directed cases (a hit on a flipped word, a
       flipped victim, a flipped row that is predicted and then updated)
       and in a patterned phase with random flips. The run fails if either
       parity table never failed.
   * - ``temporal_engine``
     - ``yd_temporal_engine`` with its walk, cache and tracker,
       ``yd_ram_1r1w``, ``yd_clock_gate``
     - An untimed model of the training table and the metadata store gives
       the ordered successors of each trigger. An L2 model of the reserved
       ways, filled with random data before reset, answers out of order
       after a random latency. It checks every request (payload held until
       accepted, tag below 8 and not reused, no index accessed twice at once,
       at most eight outstanding, reads only of written lines and with zero
       write data, every valid slot of a write naming a trained successor)
       and every candidate (a trained line with offset 0, its trigger's PC
       hash and level, no line twice in one walk). Directed phases run
       linked-list chases at a fixed latency of 12 cycles without
       backpressure, where every walk must match the model, check the first
       candidate of a cached trigger in *n*\+4, repeat the chase at latencies
       of 1 to 40 cycles with request backpressure, and cut a walk in the
       cycle of its first read, where it must push nothing and write no walk
       word. Other directed phases hold a record that meets its pair line in
       the write-back read phase, hold eight reads outstanding, take eight
       read responses in consecutive cycles, reset with reads outstanding and
       send a response in the first cycle after the reset for exactly one tag
       error, send one unexpected tag for exactly one tag error, send two
       triggers of one training entry in consecutive cycles, and probe a line
       in the cycle the record stage allocates it. Another phase sends a
       response in the transfer cycle of the request with its tag, carrying
       random data, with reads held until eight are outstanding, in random
       traffic with write-backs, and in a chase checked against the model.
       The L2 model judges each such response against the accesses
       outstanding at the start of the cycle, so it expects one tag error and
       no use of the response, and then the use of the request's own
       response. Every response of every phase must be used in the next
       cycle exactly when the L2 model finds its tag outstanding. Further
       directed phases record a pair into the slot of the trigger's own key
       ahead of its first read, where the model expects no candidate, start
       a flush in a walk's read, where
       the candidates must be a prefix of the model's and the metadata must
       survive the flush, and flush and reset while the record stage maps a
       line, each followed by a chase checked against the model. A sweep
       then starts flushes and resets with the walk missing or reading, the
       record stage mapping, and a tracker slot waiting to request, filling
       an empty line or waiting for its write-back read. The sweep checks
       candidates and requests with the monitors only, because a flush may
       drop a pair the model would record. Two random phases of 30,000 steps,
       the second with the engine clock forced on, each with flushes and a
       reset in mid-traffic, must make a training drop and a write-back, and
       the engine clock enable must go low at least once. A walk that ends
       early because the record stage allocates the metadata line of a later
       lookup is counted and printed, not failed. Three parity phases
       check the written-line map and the rewrite of a pending line. In
       ``temporal_parity_pair_drop_unwritten`` a pair recorded into a line
       filled empty takes a flip, and a walk drops the line before its
       write-back. The index's next walk and record must not read it from
       the L2, its line must be filled empty, and its write-back must carry
       the new pair and seven empty slots. In
       ``temporal_parity_line_drop_unwritten`` the empty fill's line-state
       write takes the flip, and a walk drops the line on its state, with
       the same checks. In ``temporal_parity_pending_rewrite`` a walk's
       allocation of a written index takes a line-state flip while its read
       response is held. A second walk reads the pending line, which is
       reported once with its line, and the released response completes the
       allocation. Each phase prints its own result line.
   * - ``temporal_rate_dirty``
     - ``yd_temporal_engine``, in a phase of the ``temporal_engine``
       testbench
     - One PC sends a training demand every 4 cycles (L2 miss, degree 4),
       each on a line whose metadata index no other demand uses. Every
       record then misses, and once the 64 cache lines hold pairs every
       victim is dirty. The L2 model answers every access after a fixed
       latency *M* without backpressure. After 200 demands of warm-up the
       phase counts the taken and dropped demands of the next 500 and prints
       them for each latency. It fails when fewer than 0.9 x min(1/4, 8 /
       (2\ *M* + 7)) triggers a cycle are taken at *M* = 1, 4, 5 or 8, which
       is the rate of Sustained training rate in the temporal engine
       specification with 10% allowed for its "about". It also fails when
       the takes and drops do not add up to 500, when the write-backs fall
       more than eight short of the records, or when a walk pushes a
       candidate, because no index it looks up has been written.
   * - ``cand_merge``
     - ``yd_cand_merge``
     - Model of the line forming, the FIFOs and the arbitration. The merge
       has no page check, so the stimulus keeps every candidate inside its
       trigger's page. Directed cases for the same-cycle pick, lines formed
       at the edges of 4 KB and 2 MB pages and of the line space, the sum of
       the stream and stride page cuts on ``evt_page_drop_o`` (0 to 18),
       FIFO drops per engine, level priority and round robin. Three random
       phases, the last with resets, and the run fails if an engine never
       saw a FIFO drop.
   * - ``sandbox``
     - ``yd_sandbox``, ``yd_ram_1r1w``
     - Sandbox model of ``yd_sbq_model_pkg``. The testbench holds pinned
       entries as a queue would and unpins them in orders a queue cannot
       produce, such as an unpin in the cycle after the insert. It arms the
       drop of a held entry, which is invalidated only when a survivor
       arrives in that cycle, as a full queue does. Directed cases for
       demands before, beside and after an unpin right after the insert, a
       candidate of the line its own survival drops (back into the freed way,
       then filtered by the new copy), candidates of other lines beside an
       armed drop, one of them taking the lowest invalid way, and a demand in
       the cycle that a drop invalidates its line (nothing is confirmed, and
       the line then passes as new). Parity flips are armed on
       ``par_inject_i`` as the register block arms them, and the model
       follows each flipped way copy and tree, so the outcomes, reports and
       taken flips are checked in every cycle, each report in the cycle after
       the model's outcome. Directed cases for a failing
       way while pinned and after its unpin, a failing confirmation copy,
       and a failing tree of a set with two pinned ways. Random traffic with
       resets and a flip armed in about one cycle in 200 (``+CYCLES`` sets
       its length).
   * - ``pf_queue``
     - ``yd_pf_queue``, ``yd_ram_1r1w``
     - Queue model of ``yd_sbq_model_pkg``. Every pushed entry carries a
       serial number, and no entry may be lost or duplicated except by a
       counted drop. Directed phases for a full queue, age order, a push that
       outranks waiting lower-level entries (on the port two cycles after its
       push), an equal level that does not overtake, a push staged behind a
       waiting output register, one issue per ready cycle with a backlog, and
       the drop of an entry that is also the next pick. The armed drop and
       the oldest location are checked in every cycle. The model follows the
       payload flip of each push and the slot rule, so a failing pick, its
       report with the slot, its release in the next cycle and its drop
       count are checked against the model. A directed case shows a flipped
       push that is forwarded and issues, and one read back behind a stalled
       port that fails. Random traffic with resets and a flip armed in
       about one cycle in 100 (``+CYCLES`` sets its length).
   * - ``sandbox_queue``
     - ``yd_sandbox``, ``yd_pf_queue``, ``yd_ram_1r1w``
     - The two units connected as in the top, against both models and the
       invariant that every pinned entry belongs to exactly one queued or
       issuing line. Directed cases for the corner cases of both units, the
       same-cycle orders of the issue handshake and the queue drop, long
       backpressure, reset, and random phases. The random phases arm way,
       tree and payload flips, and the run fails unless each outcome was
       reached.
   * - ``throttle``
     - ``yd_throttle``
     - Model of the per-engine window, with the unused share compared as a
       real number with ``THROTTLE.UNUSED``/256, and of the entry registers,
       which delay the feedback and congestion ports by one cycle. Every
       cycle it compares each engine's cap, the issued, unused and late
       counts of the status output, the feedback events, the registered
       congestion level and its clamp. Directed phases for the cap falling
       to 1 and rising to 9, shares exactly at the threshold and at half of
       it (both hold the cap), feedback on both ports and of another engine
       counted in the window-end cycle, feedback counted in the cycle after
       it, a window of 0, and feedback on the ports in the first cycle after
       reset. Random traffic for 100,000 cycles with window, threshold and
       clamp changes, random congestion and resets.
   * - ``regs``
     - ``yd_regs``, ``yd_ram_1r1w``
     - Own model of the register map and of the 32 event counters. Walking
       ones and zeros, every strobe pattern on every writable register,
       clamps after the lane merge, error responses, the tag error against
       its W1C clear, transfers next to the end of reset, reset in
       mid-transfer, the wait states of every register group with transfers
       back to back, the scan enable with the bus idle, and random traffic
       with event strobes and resets (``+TRANSFERS`` sets its length). The
       counter model folds the raw strobes of the units and the tag error
       port into its own steps. Counter
       phases read every counter against its own count and against a count
       kept by the cycle number, clear while counting, carry past 2\ :sup:`32`
       and wrap at 2\ :sup:`48` from values placed in the counter RAM, race
       reads against the sweep's write of their word, and read counters in
       the first cycle after reset, also with an access phase held through
       reset.
   * - ``regs_header``
     - ``sw/yd_pf_regs.h``, ``yd_reg_pkg``
     - Through DPI, compares the C header with the register package: the
       name, offset, reset value, bits and access type of every register,
       the position and width of every field, the per-engine
       ``THROTTLE_STATE`` offsets, the counter window and its access, and
       the index and word offsets of every named counter.
   * - ``wrappers``
     - ``yd_ram_1r1w``, ``yd_ram_1p``, ``yd_reset_sync``, ``yd_clock_gate``
     - Read latency and hold of both RAMs and random traffic on
       ``yd_ram_1r1w`` against a reference copy, the reset synchronizer in
       functional and scan mode, and the clock gate's enable timing. A read
       that meets a write of its word has no defined result, so the test
       checks only that it never returns the old word as a defined value and
       that the write lands. Two parity instances (32 x 46 with two 23-bit
       entries, 8 x 130 with three groups) are checked against the test's
       own parity of every stored word: clean words read without a flag, the
       flag follows and holds with the read data, an injected write flags
       exactly its own entry once in a sweep of all words until a clean
       rewrite, every single stored bit flip is seen, and two flips are seen
       exactly when they fall in different groups, at every entry and group
       edge and at random. Random traffic with injection is compared with
       the reference.
   * - ``ref_model``
     - ``yd_model_pkg`` (no RTL)
     - The top-level reference model against values worked out by hand from
       the specification: hashes, intake, allocation, routing, verdicts,
       transitions, the sample table, the stride, stream and spatial engine
       models, the dead counter on a column walk, the merge, the sandbox,
       the queue, the same-cycle orders of the filter, the queue drop, the
       unpin and the confirmation, the register mirror, record timing, evaluator ready and
       the stride drop rule. The temporal model has no case here.

Counted cases, such as training drops or window ends that random traffic
must reach, are listed under `Cover points`_.

The unit models share no code with the RTL beyond the types of ``yd_pkg``,
with two exceptions. The stride, stream, spatial and temporal engine
testbenches and the sandbox model call the package hash functions
``pc_fold`` and ``sb_tag_fold``, which the ``ref_model`` test checks against
the reference model's own hashes. The ``alloc_table`` sweep calls the unit's
transition function directly and compares it with the model.

Top-level testbench
-------------------

``dv/top/tb_top.sv`` instantiates ``yd_pf``, the bus-functional models below,
the scoreboard and the temporal checker. ``yd_alloc_state_monitor``, bound
into ``yd_alloc_table``, mirrors the words written to the state copies and
rebuilds each allocation, epoch result and dead reset with its old and new
states for the scoreboard. It asserts that a state write names its result's
set and keeps the other ways, and that each change sets or clears the UI bit
as it should. ``+TEST=<name>`` selects a test from
``dv/top/tests/`` and ``+SEED=<n>`` seeds it, and each model draws its
random values from its own process seeded from ``+SEED``.
``+ENGINES=<hex>`` writes ``CTRL.ENGINE_EN`` after the first reset of the
test, for tests whose hand-worked values follow one engine. Each test sets
its own cycle budget for the watchdog.

.. list-table:: Bus-functional models
   :header-rows: 1
   :widths: 26 74

   * - Model
     - Behaviour
   * - ``yd_obs_driver``
     - Drives records from a trace file in ``dv/tests/cases/`` or from a
       seeded generator of access streams, with idle gaps. Streams can also
       replay fixed chains of lines, and a test can change the ASID of the
       generated records. The payload of an idle cycle carries noise.
   * - ``yd_l2_model``
     - A 1 MB, 8-way L2 whose two upper ways hold metadata. It sets
       ``l2_hit`` and ``first_use`` of each record, fills issued prefetches
       after a random latency, and drives the feedback ports.
   * - ``yd_issue_sink``
     - Draws ``pf_ready_i`` each cycle with a set chance or from a token
       count, and checks that a presented prefetch holds until it is
       accepted.
   * - ``yd_md_responder``
     - Holds the reserved ways, which it fills with random data once before
       the first access and never clears at a reset. It raises request ready
       at random (70% by default), answers every access after a random
       latency (2 to 30 cycles by default) and picks a random due response,
       so responses return out of order. A test can fix the latency, answer
       in order, hold every response or only the read responses, and inject
       a response with a tag that no request holds. In the cycle of an
       injected response it holds request ready low, so that no request
       taken in that cycle shares its tag. A test can also set an exact
       latency, from the transfer of a request to the transfer of its
       response, down to one cycle. A test can instead ask for
       same-cycle responses, which break the latency rule of the L2: a
       request that waits with ready low is taken in the next cycle together
       with a response of its own tag, only while another access is
       outstanding, and is answered again later as usual. Such a response to
       a read carries the stored line with every valid successor changed to
       a line never shown to the block. It checks every
       accepted request: no unknown tag, index or write bit, no tag reused while
       outstanding, no second access to an outstanding index, at most eight
       accesses outstanding, no read of a line not written since the last
       reset, and no withdrawn or changed request before acceptance. Every
       valid slot of a write must hold a trigger tag and a successor of
       records seen on the observation port, in the metadata format. It
       counts requests, responses, injected responses and accesses lost at
       a reset.
   * - ``yd_congestion_driver``
     - Holds a fixed congestion level or changes it at random.
   * - ``yd_apb_master``
     - APB4 transfers with noise on the idle bus, and a limit on the cycles
       it waits for PREADY. Every transfer must complete after exactly its
       wait states: two for a read of a ``COUNTER_LO`` or ``COUNTER_HI``
       word, one for any other read and for every write, errors included.
       An access phase held through reset counts its wait states from the
       first cycle after reset. In every cycle outside reset it checks that
       ``pready_o`` is high only in an access phase, ``pslverr_o`` only with
       ``pready_o``, and ``prdata_o`` is zero except in the PREADY cycle of a
       read without error. It records the first access cycle of each
       transfer, which the models use as the cycle of a register write.

The scoreboard ``yd_scoreboard`` steps the reference model ``yd_model_pkg``
once a cycle in the order the specification gives to a cycle, and checks
every observation point. An epoch result is checked against the verdicts
that the PB and DB of THRESH in the handover cycle of its snapshot give. It
counts checks and errors per kind (demands, routing, allocation and state
updates, snapshots and their counts, the evaluator handshake, candidates,
candidate placement, page cuts, training drops, table activity, degree caps,
merge drops, the merge pick, issue, fill, duplicates, and the
no-backpressure promise of a test). A check the model cannot predict is
counted as not predicted and reported, never as passed.
``+SB_INJECT=<kind>`` corrupts the next expectation of one kind to show that
the check can fire. The scoreboard reports whether the check caught it and
counts an uncaught injection as an error.

Candidates are checked where each engine pushes them into its merge FIFO.
The stream, stride and spatial candidates are compared in order and in their
cycle with the engine models (``yd_model_stream.svh``,
``yd_model_spatial.svh`` and the stride model), and so are the stream and
spatial training drops, the spatial pattern-update drops and, at the end of
the run, the stream and spatial table activity. A test can turn the checks of
one engine off. The pushes of all four engines feed the merge model, which
checks the FIFO drops of every engine and the pick in every cycle. The merge
has no page check, so every push of any engine must lie where the design
specification places it: a stream or stride candidate in its trigger's page,
a spatial candidate in its trigger's 2 KB region, and a temporal candidate on
its trigger (offset 0). A disagreement on the degree caps hands the routing
model the design's caps for the rest of the run, so that one divergence gives
one error.

Within the sandbox step the model follows the order of the design
specification. A candidate's filter compare comes first and sees the issue
handshake's unpin of the cycle not yet applied. When the queue holds 32
entries and the output register is not accepted, a survivor's push drops the
oldest entry. A candidate of that entry's line then finds its way invalid, so
it is new and takes the lowest invalid way, which is the dropped way unless a
lower one is free. Any other candidate sees the dropped way valid and pinned,
and its push invalidates that way after the insert. The confirmation compare
comes last and sees the invalidate, the insert and the unpin. The scoreboard
counts as events a candidate that meets the drop of its own line, a
confirmation in the cycle its line is inserted again that way, and a
confirmation in the handshake cycle of its line, so that a test can check
that it reached them.

The stream and stride models give the page cut of each training they take,
as the Generation rules of the two engines define it, and 0 for a training
that does not generate or is dropped. In every cycle the scoreboard compares
``u_cand_merge.evt_page_drop_o`` with the sum of the two cuts of the demand
routed in the cycle before, which is *n*\+3 of that demand. The check needs
both engine models, so it is counted as not predicted while the checks of
either engine are off.

The temporal candidates depend on metadata latency, so the temporal checker
``yd_temporal_checker`` judges them with the temporal model
``yd_model_temporal.svh`` instead of the scoreboard. A trigger's walk starts
two cycles after the trigger, and each candidate must be the next successor
that the recorded pairs give, with offset 0, the 4 KB page size, the
temporal engine ID, and the PC hash and level of its trigger. Every
candidate must also be a line the engine was trained on. A walk may stop
early, because a new trigger ends it, so the number of candidates is not
checked unless a test asks for complete walks. A walk that the next trigger
ends in the cycle after its own trigger, the cycle in which it would read its
first pair, has not read it and writes no walk word, so the next walk of its
PC must start from the entry as it stood before. A walk ended later with
nothing pushed may or may not have read its first pair, depending on waits
inside the engine, and the checker accepts the walk word either way. In that mode a walk that
stops short with more than 400 cycles to run is an error. The checker also
checks the following:

- A training drop comes only on a qualifying demand whose previous trigger
  records a pair.
- Every written line is in the metadata format and holds the pairs that the
  model recorded. A pair still on its way into the line, and a pair recorded
  within 400 cycles before a flush starts, may hold either the old or the
  new value. The written line settles it, or a walk that pushes the old
  successor, whose remaining candidates are then checked as trained lines
  of the walk's PC hash and level only.
- Requests carry tags below 8 that are not outstanding, never a second
  access to an outstanding index, at most eight accesses at a time, and
  reads only of lines written since reset with zero write data.
- ``md_tag_error_o`` is high exactly when a response is taken whose tag is
  not outstanding.
- No read enters the request register during a flush, and at the flush
  clear no access is outstanding and no request is valid.

At the end of every test the testbench fails on any port-rule violation seen
by its monitor, any error of the issue sink or metadata responder, any APB
transfer that never saw PREADY or saw it after the wrong number of wait
states, any scoreboard error and any temporal checker error.

The scoreboard and the counter models take a feedback event on
``fb_unused_i`` or ``fb_late_i`` in cycle *t* as an event of cycle *t*\+1,
because the block registers both ports on entry. The temporal checker
expects the tag error of a response taken in cycle *t* in cycle *t*\+1.

Parity checks
~~~~~~~~~~~~~

Outside the parity tests, a run fails if ``err_irq_o`` or any bit of
PARITY_STATUS is ever set. The parity tests instead step a model of the
parity registers once a cycle, following Parity errors in the interface
specification. The model takes the reports and takes at the parity ports
(``par_error_i`` and ``par_inject_taken_i`` of ``yd_regs``, and
``par_error_o`` and ``par_inject_taken_o`` of ``yd_event_counters`` for the
counters) and every APB write in its first access cycle. In every cycle it
checks ``err_irq_o`` against the status and enables it holds, and
``par_inject_o`` of ``yd_regs`` against the armed flip. A read of
PARITY_STATUS, PARITY_ERROR, PARITY_IRQ_EN or PARITY_INJECT must return the
state the model held in the read's first access cycle. A report of a table
that the test does not expect, a take without a request, and an unknown
report or take are port-rule violations. The expected status, first error
and count come from each test's own count of the errors it caused.

The reference model applies the outcome of each table as Register file
parity (Written words and outcomes) gives it, so the scoreboard keeps all its
checks on in the parity tests. A PARITY_INJECT write with PSTRB[3] arms the
model in its first access cycle, and the model's next write of the table
carries the flip. Each outcome adds one report of its table and word
address, and the tests compare these in order with the design's reports.
In the cycle in which a failing waiting stride job leaves the buffer, the
scoreboard expects one ``train_drop_o`` pulse for it and drops no training
of that cycle. A pulse in any other cycle without a routed stride training
is an error, and TRAIN_DROP1 counts both kinds of drop.

.. list-table:: Parity rules of the reference model
   :header-rows: 1
   :widths: 20 30 50

   * - Table
     - Write that carries the flip
     - Read and outcome (report index)
   * - Allocation states
     - An epoch result or dead reset that the state monitor reports. A word
       written all UI sets the UI bit, so its flip never acts.
     - The next lookup that hits the entry allocates it again in place,
       with UI states, and its sample entry is cleared (set).
   * - Sandbox ways
     - An insert, in both port copies
     - A filter compare of the set with a failing valid way drops the
       candidate as a duplicate. An unpinned failing way is invalidated and
       reported. A pinned one stays valid and unreported on this port, and a
       queue drop of its line invalidates it without a report. On the
       confirmation compare a failing fresh way is a miss, pinned or not. It
       is marked used in that compare and reported in the next cycle, and it
       stays valid and pinned, unless the filter invalidated a failing way
       in the same cycle, which leaves it for a later compare. A compare that takes the way from the insert
       register sees no error (bank x 32 + set).
   * - Replacement trees
     - Every insert
     - A victim choice in a set with four valid ways reads the failing tree
       as zero and takes the first unpinned way, and the insert rewrites the
       tree from zero with the normal update. A set with every way pinned
       drops the candidate and leaves the tree to act again (bank x 32 +
       set).
   * - Queue payload
     - A survivor push, into the lowest slot free after the load and drop
       of its cycle
     - The load into the output register. The failing entry is dropped and
       counted, its way is invalidated, and the output register stays empty
       in that cycle. An entry dropped by overflow is never read (slot).
   * - Stride training entries
     - A training that writes the entry
     - The next training of the entry takes it as invalid and claims it,
       with no candidate (entry).
   * - Waiting stride jobs
     - The push of a job that waits behind another, into a ring of eight
       slots that starts at 0 after reset and moves only on these writes. A
       job that finds no job waiting and the output empty or on its last
       candidate goes straight to the output and takes no flip.
     - A failing job read from the file is dropped with all its candidates
       when it comes to the head, the output stays empty for one cycle, and
       the drop pulses ``train_drop_o`` (slot). A job popped in the cycle
       after its push comes from the bypass register and is not checked.
   * - Stream tracker words
     - A taken allocation, or a taken hit that moves
     - A hit more than two cycles after the latest write of its tracker
       allocates the same tracker again, with no candidate and no page cut,
       and writes it (tracker). A hit within two cycles takes the word from
       the forward registers and ignores the flip.
   * - Spatial training words
     - An allocation, and a hit that adds a line to the footprint
     - A hit more than one cycle after the latest write of its entry
       allocates the entry again in place with a fresh word. A valid victim
       whose word fails sends no pattern update (entry).
   * - Pattern history rows
     - An update write. The first write of a row address also zeroes the
       three other banks at that address, and they take the flip with it.
     - A prediction read of a failing row at a written address reads zero
       and makes no job, with no report. A failing update read is taken as
       zero, and its write reports the row (*P*\[8:2]).
   * - Demand and dead counters
     - Every demand, at the end of its sample table step
     - A demand of the entry two or more cycles after that write, other
       than an allocation, reads both counters as zero, counts as the first
       demand of a new epoch, takes no close and restarts the counts as a
       close does (entry).
   * - Sample counts
     - A lane write, that is the first count of an entry in a cycle, in the
       order issue lane then confirmation lane
     - A report of the entry two or more cycles after that write fails on
       its lane. The counts restart from the increments of that cycle, and
       the next demand from the following cycle on counts from zero (entry).
       A demand three or more cycles after the write, other than an
       allocation, fails on its snapshot. It counts as the first demand of a
       new epoch, takes no close, and the counts restart as at a close
       (entry). An allocation, a close or a dead reset hides the word,
       unless the write is in the same cycle.
   * - Counts waiting for evaluation
     - An epoch close, into the lowest slot free at the start of its cycle
     - A failing snapshot at the head leaves the queue unoffered, unless it
       was pushed into an emptied queue in the cycle before and comes from
       the push register. Unless its entry was allocated since the push,
       the entry's counts and epoch restart after the demand of that cycle
       (slot).
   * - Temporal prev words and walk words (temporal checker)
     - The prev word of every taken trigger, one cycle after it. The walk
       word of a trigger that misses, one cycle after it, and the walk word
       of a walk that the next trigger ends, in that trigger's cycle.
     - A trigger that finds its entry valid with a failing word counts as a
       miss. It records no pair, its walk starts fresh and both words are
       rewritten (entry). A word written in the trigger's own cycle is
       forwarded and not checked.
   * - Metadata line states (temporal checker)
     - A recorded pair into a cached clean line. An allocation is followed
       by its fill, which rewrites the state, so its flip has no outcome.
       A test that holds an allocation tells the model when the fill or the
       pending allocation took the flip.
     - The next trigger whose walk or recorded pair reads the line drops
       it. The line's index keeps only the words last written to the L2,
       or none, and the line holds no index (line). A failing pending line
       is reported and keeps its reservation and its pairs (line).
   * - Metadata pairs (temporal checker)
     - Every recorded pair, in its own slot
     - A walk that reads the failing word of a cached line as its first
       pair gets no match and no candidate, and the line is dropped as
       above. A write-back of an index with a failing word must be an
       empty line, and the index then holds no pair (line). A failing
       word met later in a walk ends the walk's plan there.
   * - Written-line map (temporal checker)
     - The mark that sets the map bit of a dirty victim whose bit is clear,
       at the record stage's allocation that evicts it, or at its
       write-back at the port when a walk evicted it; and the rewrite as
       zeros of a failing row that the record stage or a walk read
     - The next trigger whose own key or recorded pair lies in the row, or
       the next mark in the row, reads it as zero. Every index of the row
       loses its map bit, and one that is not cached loses its pairs. A
       cached one keeps them until it is written back, and a marked victim
       keeps them (row).

The model does not follow the RTL's write timing, so it cannot tell which of
several writes close together carries the flip. Every parity test therefore
arms the flip while its table is idle and then causes exactly one write of
it, for example one insert, one push or one training, and checks that the
design and the model both took the flip. Where the specification leaves a
detail open, the model takes the choice named in the table above: the cycle
in which an outcome acts, the slot of a push that meets a load, that a
pinned failing way that leaves through a queue drop reports nothing, that
a demand in the cycle of a failing count lane read keeps its count, and
the forwarding distances of the stream, spatial, demand state and count
words given above. A failing tree met by a candidate that is a duplicate is not
modelled, and no test reaches it. The temporal checker keeps its own flip
and report model beside its pair model, armed by the same PARITY_INJECT
writes. It writes the walk word of a walk that ends on its own when the next
trigger comes, later than the design does, so a flip taken by such a write
is not modelled, and no test arms one. For the metadata cache the checker
follows the index that each cache line holds, from the recorded pairs and
the reads at the port, whether the line is clean, and the words of every
index as last written to the L2. A read at the port does not replace a
dirty index that is not yet written back, because the record stage
allocated that index after the read's allocation. A map bit is set by the
mark of a dirty victim, so a line filled empty and dropped before its
write-back leaves its index unmapped. Its rules for the three metadata tables
are in the table above, and the parts it does not follow are in the known
issues. The queue release locations have no
register file, so no write of the model takes their flip, which stays armed
as the interface specification (Parity errors) gives it.

The metadata tests that arm a flip of the line states or the pairs also
keep a flip ledger, which follows the register-file ports of the line-state
file and the eight pair files. A write that takes the flip leaves its word
flipped until the next write of that address. A line-state report must
name a line whose flipped state was read in a cycle that did not write the
line, and it must come in the cycle after a write of that line's state.
A pair report must name a line that held a flipped pair word not yet
reported at the end of the cycle before. The engine registers its reports,
so the ledger applies the ports of each cycle in the next one, after that
cycle's reports. A take without a write of its table fails the test. The ledger does not require a
report for every read of a flipped state (see the known issues), so the
directed tests check their reports by hand.

Register-file upsets
~~~~~~~~~~~~~~~~~~~~

The register-file model holds no switch that corrupts a word. Upsets come
from the top-level testbench instead. ``yd_ram_upset`` is bound into every
``yd_ram_1r1w`` and records, for each word, whether it was written since
reset, whether it was read since its last write, and the cycle of its last
access. ``yd_upset_pkg`` holds these records and every flip made. The test
file lists the 42 register files by instance path with their table of
``yd_par_table_e`` and their copy, way, bank or slot number, and a run
fails if a bound file is missing from the list or a listed path holds no
file. A flip inverts one random stored bit, data or parity, of one word in
``mem_q`` half a cycle before an edge. The testbench keeps the word as it
left it, and the flip is closed when the stored word differs from that copy,
which only a write can cause. The entry that a bit belongs to follows from
``ENTRY_WIDTH`` and the parity group layout.

A file chooses the word to flip at random among those that meet every rule
below, and declines the request when none does.

* The word was written since the last reset.
* No other flip of the same table and address is open, so a table never
  holds two failing words at one address and a single report names one
  flip.
* No file of the table read or wrote that address in the last eight cycles,
  and the file does not access it in the current cycle. The model follows
  the design's reads and writes to within a few cycles but not exactly, so
  a flip next to an access could land on either side of it.
* A queue payload or a waiting stride job was not read since its write,
  because those words are read ahead of their use and the read word is held.

After each flip the test tells the reference model which table and word it
hit. The model marks the word as failing with the same flag that a flipped
write of that word sets, so the rules of the table above apply at its next
use. The model follows these tables under random flips:

.. list-table:: Tables the model follows under random flips
   :header-rows: 1
   :widths: 24 76

   * - Table
     - How the model takes the flip
   * - Stride training entries
     - The entry is marked failing. The next training of a valid entry takes
       it as invalid, claims it, reports it and makes no candidate. A
       training of an invalid entry claims it and rewrites it without a
       report.
   * - Sandbox ways, filter copy
     - Marked failing while the way is valid, as a flipped insert of the
       filter copy. The filter rule of the table above applies, and the next
       insert of the way clears it.
   * - Sandbox ways, confirmation copy
     - Marked failing while the way is valid and fresh, as a flipped insert
       of the confirmation copy. The confirmation rule of the table above
       applies.
   * - Replacement trees
     - The tree is marked failing, and the rule of the table above applies
       at the next insert into the set.
   * - Queue payload
     - The waiting entry that holds the line and PC hash of the flipped word
       is marked failing and is dropped at its load as in the table above.
       The test counts a flip whose entry the model keeps in another slot
       than the flipped one, and fails at its end when any was counted. The
       lines that the model drops must be the lines of the reported payload
       flips, in order.

The event counters are outside the model and outside every scoreboard check,
so their flips are checked through the reports only. The rules of the other
tables in the model act only on the write that takes an armed flip, and the
test does not feed its flips of them to the model, so those tables are
flipped only in ``top_par_upsets_all``, with the scoreboard and the
temporal checker's model checks off (see the known issues). The allocation states are flipped in neither test. Every held way
holds an IA or IB state, and the system properties of ``yd_pf_props`` take
the stored states of the lookup copy as the PC's states, so a failing hit
that the design rightly routes as all UI fires ``blocked_lookup_trains``.

Both upset tests switch every design assertion off after their reset,
because several assertions compare a stored word with a registered copy of
it and fail on a flip that the design handles by its rule, and Verilator
switches assertions off only all at once (see the known issues). They check
the following while traffic runs:

* Every parity report names a table and address with an open flip made
  before the report's cycle, and no flip is reported twice.
* PARITY_ERROR and PARITY_STATUS, read every few thousand cycles and at
  the end, match the register model of Parity checks above, and
  PARITY_ERROR.COUNT equals the number of reports since the status was
  last cleared. Half of these reads are followed by a W1C of every bit.
* ``err_irq_o`` follows the status and enables in every cycle.
* After the traffic, a new stride PC must still give at least 16 prefetches
  from 64 records, and PARITY_STATUS must clear with ``err_irq_o`` low.

Top-level tests
---------------

The tests below are grouped by the list that runs them. A test runs with
``+SEED=1`` unless its seeds are given.

.. list-table:: Top-level tests (``dv/top/tests.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it drives and checks
   * - ``top_smoke``
     - The ID register and a short trace. Every distinct candidate line is
       issued exactly once, whichever engine pushed it first.
   * - ``top_random`` (seeds 1 to 3)
     - Random traffic with backpressure, congestion changes and register
       writes, every observation point under the scoreboard.
   * - ``top_reset_midtraffic``
     - Reset with a prefetch presented and not accepted, metadata responses
       pending and an APB write in its access phase. Every metadata response
       after the reset answers a request made after it, and behaviour after
       each reset matches behaviour after power-on reset.
   * - ``top_first_cycle``
     - Four resets, each with work on every port in the first cycle after
       it (cycle R). A record at the releasing edge is ignored, an APB
       transfer has its access phase from R with one wait state (a
       ``STATUS`` read, a W1C write of ``STATUS`` and an ``EPOCH`` write),
       or from R+1 in the fourth round (a ``DEAD`` write), a metadata
       response and an unexpected tag are taken, records are taken from R, a record with a
       new ASID is dropped with one flush request, the first prefetch comes
       in R+8, and after the flush the new ASID's next record is a demand.
   * - ``top_regs``
     - Reset values, also at the byte addresses inside each word, event
       counters at zero, writes with strobes read back, every strobe
       pattern, clamps at their edges, error responses for writes to
       read-only registers, counter words and unmapped words,
       ``COUNTER_CTRL`` reading zero, the first cycle after reset, and reset.
   * - ``top_md_unexpected_tag``
     - Responses with unexpected tags are accepted and dropped, and
       ``STATUS.MD_TAG_ERROR`` is sticky and cleared by W1C.
   * - ``top_throughput``
     - A record every cycle for 100,000 cycles. Every record that is not a
       repeat of the last 16 lines becomes a demand two cycles later, in
       order, and the stride candidates match a replay of the training
       rules. The training drops of each engine are printed.
   * - ``top_latency``
     - With the stride engine alone, the first prefetch by *n*\+6 for a PC
       that is IA on the stride engine, for an isolated trigger, a trigger
       that starts a burst, and a trigger every cycle.
   * - ``top_latency_idle``
     - With the stride engine alone, a PC at IA 1 (degree 5) triggers after
       the engine has idled for 200, 500, 1,000 and 2,000 cycles. Each
       first prefetch is line + 5 and valid by *n*\+6.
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
       counts no confirmation. A demand of another PC that meets an insert
       misses and leaves the entry unused.
   * - ``top_sample_evicted``
     - Reports of prefetches whose sample entry was evicted while they waited
       are not charged to the PC that took the entry.
   * - ``top_counter_saturation`` (``+ENGINES=2``)
     - With the stride engine alone, counters halve in mid-epoch and the
       verdict is still exact, including a confirmation timed into the cycle
       of a halving.
   * - ``top_page_edge``
     - A stride of 8 on 4 KB pages at IA 4 and degree 8 issues seven lines in
       every page, going up and down, and strides of 32 and -32 cross 2 MB
       page edges. In the 4 KB walks the demand at position *p* reaches
       (63 - *p*)/8 lines going up and *p*/8 going down, rounded down, and
       must cut 8 minus its reach, 36 lines a page and 720 for each walk of
       20 pages. For each walk the growth of ``PAGE_DROP``, read over APB,
       must equal the hand count where there is one, the model's cuts and
       the sum of the merge's count.
   * - ``top_page_cut``
     - Stream and stride together. Five walks in allocation bypass at degree
       9 end at a page edge: stride 1 up and -1 down on 4 KB pages, stride 4
       up and -3 down on 2 MB pages, and a stride 1 walk whose records move
       from a 2 MB to a 4 KB page near its end, so that the stride base lies
       above the new reach. The cut of every demand on the merge's count
       must equal a value worked out by hand, which reaches 18 when both
       engines cut 9, and ``PAGE_DROP`` must grow by the walk's total. Then
       24 rounds of eight interleaved walks of random PCs end within two
       strides of a 4 KB or 2 MB page edge, some crossing it, in bypass at a
       random degree or with allocation and every engine, every fourth round
       at one record a cycle. ``PAGE_DROP`` must grow by the model's cuts,
       with both engines cutting.
   * - ``top_dead_bursty``
     - Candidates on one demand in 32 keep an IA PC from a dead reset.
   * - ``top_late_confirm``
     - With one prefetch accepted per ten demands, pinned confirmations do
       not count, and neither do later demands of the lines they marked
       used.
   * - ``top_copy_loop``
     - In a copy loop no record is suppressed, and stride confidence builds
       on both PCs. At one record a cycle both PCs end up blocked, and with
       three idle cycles per iteration they keep training. The last loop
       copies between lines that differ only above bit 39.
   * - ``top_close_same_cycle``
     - An epoch closes in the cycle of an issued increment of its own entry
       (a waiting prefetch accepted in *n*\+2 of the closing demand), and
       again in the cycle of a confirmed increment. Each snapshot holds the
       counts from the start of the cycle, and the increments go to the next
       epoch.

.. list-table:: Stream and spatial engine tests (``dv/top/tests_engines.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it drives and checks
   * - ``top_stream_pages``
     - With the stream engine alone, four interleaved streams, up and down
       on 4 KB and on 2 MB pages. Each walk pushes lines *p*\+3 onward from
       its third access up to the page edge, compared with lines worked out
       by hand.
   * - ``top_stream_reversal``
     - With the stream engine alone, an up walk and then a walk down. The
       first move down trains nothing, and the stream then trains downward,
       compared with lines worked out by hand.
   * - ``top_stream_thrash``
     - With the stream engine alone, 32 regions fit the trackers and give
       four candidates each with no training drop. Then 33 new regions in a
       round robin evict each other on every access and push nothing.
   * - ``top_spatial_replay``
     - With the spatial engine alone, footprints learned on 34 regions of one
       PC give no candidate while learning, and are replayed on ten new
       regions at the same trigger offset, up to the routed degree.
   * - ``top_l5_pattern_unwritten``
     - 32 regions of eight PCs at four trigger offsets right after reset,
       before any eviction. No unwritten pattern row gives a candidate.
   * - ``top_b4_column_walk``
     - With the spatial engine alone, a 2 KB column walk in one column must
       drop pattern updates. In four columns on the four banks, at one
       record a cycle, every record becomes a demand two cycles later and
       every bank takes updates.
   * - ``top_engines_bypass`` (seeds 1 and 2)
     - Every engine in allocation bypass. Random traffic of 30,000 records,
       then six laps of a 64-line list that misses in the L2. Every demand is
       routed to every engine at level 0, and every engine pushes candidates.
   * - ``top_two_engines_qualify``
     - Stride and spatial engines. A second PC trains the pattern row that
       the test PC reads with the spatial engine alone, so that its stride
       cannot qualify and block its spatial engine. The test PC then walks a
       4-line stride from a page start with both engines. Both reach IA 0 in
       the first epoch.
   * - ``top_r4_spatial_bursts``
     - With the spatial engine alone, a PC that touches 20 of 32 lines per
       region reaches IA and holds it for at least 20 epochs, with no dead
       reset and no loss of its allocation entry.
   * - ``top_stride_two_pc``
     - With the stride engine alone in allocation bypass, the throttle off
       and ``DEGREE`` 9, two PCs alternate every cycle over a unit-stride
       copy in 4 KB pages, 5,000 lines each with no backpressure. Every page
       start asks for nine lines of both PCs, so the generation buffer must
       drop jobs. Bypass keeps the late prefetches of the backlog from
       moving the PCs out of IA. Every demand is routed at degree 9 and
       level 0. The stride candidates match the
       training rules replayed with the drops that the engine signals, and
       both PCs keep stride 1 and confidence 3. A job is dropped only when
       it would generate a line and at least nine candidates of earlier jobs
       are still owed. A line of the copy that is never generated belongs
       to a dropped job, no line is generated twice, each PC's lines issue
       in order, ``TRAIN_DROP1`` equals the drops signalled and
       ``FILTER_DUP`` stays 0.

The queue tests run with the stride engine alone (``+ENGINES=2``).

.. list-table:: Prefetch queue tests (``dv/top/tests_queue.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it drives and checks
   * - ``top_queue_latency_waiting``
     - Level-0 prefetches wait in the queue with the issue port ready. The
       first prefetch of an isolated steady-state trigger and of each of two
       IA PCs back to back comes by *n*\+6, and a burst trigger issues its
       prefetches in *n*\+6, *n*\+7 and onward, one a cycle.
   * - ``top_queue_ready_toggle`` (seeds 1 and 2)
     - A backlog of mixed levels built with the port closed, then ready
       toggled at random until the queue is empty. The port takes one
       prefetch in every ready cycle and never goes idle while entries wait.
   * - ``top_queue_confirm_at_issue``
     - A fresh stride PC takes three records, the third in cycle *m*, and
       its first prefetch, line *b*\+3, is accepted in cycle *h*. With
       backpressure the line waits in the output register and ready is high
       in *h* = *m*\+40 alone. Without backpressure *h* = *m*\+6, as the
       record pipeline gives, and the test checks that the line is accepted
       there. The PC's demand of the line is taken so that its confirmation
       compare falls in *h*\-2 to *h*\+2. The record and the handshake must
       be in their planned cycles, ``ISSUED1`` must grow by the handshakes
       seen, and ``CONFIRMED1`` by 0 for a compare before *h* and by 1 from
       *h* on, the handshake cycle included. The reference model must also
       place exactly the compare in *h* in the handshake cycle.
   * - ``top_queue_drop_meets_filter``
     - A unit-stride walk of 34 records with the port closed leaves one line
       in the output register and 32 in the queue, the oldest line *x*. A
       second PC's walk then ends so that its first candidate is *x*, which
       meets the queue drop of its own line. With room in *x*'s sandbox set,
       the candidate is inserted again, drops *x* from the head and leaves
       last. With a stride of 1 its two followers meet the drop of their own
       lines in turn. With *x*'s set holding four waiting lines (a stride of
       32), the drop frees *x*'s way, so the candidate takes it again, and its
       two followers do the same in their own full sets. All three leave
       last, and ``FILTER_PINNED`` stays at zero. A demand of *x* by the
       candidate's PC compared in that filter compare cycle must be a pinned
       hit on the new entry, so that a second demand after the drain counts
       no confirmation, while without the first demand the second counts
       one.
       ``FILTER_DUP``, ``FILTER_PINNED`` and ``QUEUE_DROP`` must equal hand
       counts and the model, and the drained lines a hand-worked order. Then
       a walk drops the oldest line every four cycles, and the trigger of
       the second PC, whose candidates are *y*, *y*\+2 and *y*\+4, is swept
       over 12 cycles. From the record pipeline, the first three trigger
       cycles give no meeting, the next three a meeting of *y*, and the
       next two groups of three a meeting of *y*\+2 and of *y*\+4, because
       *y*, once dropped, passes as a new line and its push makes the next
       line the oldest. The model must see exactly these meetings, the
       three counters must match the model in every run, and a line that
       met its drop must be issued.

.. list-table:: Sample table tests (``dv/top/tests_sample.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it drives and checks
   * - ``top_sample_lane_stress``
     - Issue and confirmation reports every cycle on stride PCs of one
       allocation set, with DB at zero and a low dead threshold so that epoch
       closes, dead resets and allocations land on the entries that take the
       reports, then eight stride PCs thrashing one set, 10,000 records in
       all. The scoreboard must check every snapshot's counts with none left
       unpredicted, at least 5,000 cycles (half the records) must carry both
       reports, and each kind of
       clear (allocation, dead reset, close) must meet a report 0, 1 and 2
       cycles before it.
   * - ``top_sample_lane_ahead``
     - The stride engine alone at degree 9 with the throttle off, six stride
       PCs in two allocation sets on 2 MB pages in round robin, about one
       record in ten preceded by an idle cycle. Each demand gives one new
       line, which issues long before its own demand. Over a window of
       10,000 cycles the test counts the cycles with an issue and a
       confirmation report at the sample table and requires at least 5,000.
       The scoreboard must check every snapshot's counts with none left
       unpredicted.
   * - ``top_eval_thresh_stage``
     - Every engine in allocation bypass, one PC with an epoch length of
       16, and THRESH switched between PB 0 and PB 256 (DB 0). Around each
       epoch close one write changes THRESH with its access phase in one of
       the eight cycles from the one before the snapshot's handover to the
       result, which covers both evaluation stages of every engine, four
       times for each cycle. The setting in force at the handover
       alternates from one snapshot to the next, so the engines move
       between UI and IA 0 and their verdicts show in the states. Every
       result must follow the PB and DB that THRESH held in the handover
       cycle, in all four engines, and for every write cycle at least one
       snapshot must be one whose states the other setting would have
       changed. The test prints, per write cycle and engine, how many
       snapshots would show that engine's verdict alone taken from the
       other setting.

.. list-table:: Counter, throttle and clock gate tests (``dv/top/tests_system.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it drives and checks
   * - ``top_sys_counters`` (seeds 1 and 2)
     - Random traffic, three ASID flushes, a dead reset fired in the cycle
       in which a new PC of its allocation set allocates, epoch closes
       postponed at a full evaluation queue, a pointer chase and unexpected
       metadata responses. Counters read during traffic never fall. At rest
       each counter must equal its count exactly, as the next table gives.
       No counter moves on quiet ports, and a clear empties every counter.
   * - ``top_sys_counter_timing``
     - A record every cycle. A read of ``RECORD`` returns the events up to
       the cycle before its first access cycle, a high read of another counter between a low and a
       high read takes the current bits, a clear keeps the events of its
       own cycle and later, and a ``COUNTER_CTRL`` write with ``PSTRB[0]``
       low clears nothing.
   * - ``top_sys_reset_first_cycle``
     - Three resets in mid-traffic, each followed by a record, a counter
       read, feedback on both ports and an unexpected metadata tag in the
       first cycle after it. The counter read has its access phase from that
       cycle and returns zero, the events of that cycle are counted, and
       ``THROTTLE_STATE`` matches the model.
   * - ``top_sys_throttle``
     - Stride traffic with every issue answered by unused feedback, then by
       late feedback only. The stride cap falls one step per window from 9
       to 1 and climbs back, each value read from ``THROTTLE_STATE``, and a
       probe PC's lookahead follows the cap. With a window of 0 every engine
       reads a cap of 9 and zero counts.
   * - ``top_sys_congestion``
     - Stride traffic at degree 9 under each congestion level and four LLC
       thresholds. The probe PC's lookahead equals the level's clamp, and
       every fill goes to the LLC or the L2 as the level and threshold
       require. Then fast random congestion changes under traffic.
   * - ``top_sys_clock_gate``
     - Random traffic, then idle intervals of 1,500 cycles in which no
       ``ACTIVITY`` counter moves. With each engine disabled in turn under
       traffic (the temporal engine with ``CTRL.CLOCK_FORCE`` set), its
       counter stays still and the other enabled engines except temporal
       show activity. The test reads the counters and does not observe the
       gated clocks.
   * - ``top_engine_disable_gate``
     - Random traffic of 16 streams, four of them replaying chains that
       miss in the L2, trains all four engines in allocation bypass, so
       that an engine trains again as soon as it is enabled. Each engine is
       then disabled in turn by a ``CTRL`` write under traffic, with
       ``CTRL.CLOCK_FORCE`` clear. Within 2,000 cycles of the write it must
       drain, which is the first cycle from the second after the write with
       its ``busy_o`` low, no flush active or clearing and, for temporal, no
       access outstanding. From that cycle to the access cycle of the write
       that enables it again, about 3,000 cycles with records, its
       ``clk_en_i`` may be high only while a flush is active or clearing,
       its ``busy_o``, per-cycle table activity and routed trainings stay
       zero, and its ``ACTIVITY`` counter does not move. Enabled again, it
       must get routed trainings, table activity and candidates (for
       temporal, taken triggers and metadata accesses). Then, with read
       responses held, temporal is disabled with at least one read
       outstanding. A walk or a record that waits on a held read stops the
       engine's requests, so random traffic seldom holds more than one. Its
       ``clk_en_i`` must stay high while reads are outstanding, and a new
       ASID starts a flush that waits for them. After their release the
       flush must complete within 2,000 cycles, and temporal must drain
       within 2,000 cycles and is then watched as above. In every cycle of
       the test an engine whose ``busy_o`` is high, or temporal with an
       access outstanding, must have ``clk_en_i`` high. The scoreboard and
       the temporal checker judge every training and candidate throughout.
       The test follows the rule that a disabled engine's gate closes once
       its work and any flush have drained, so that a record no longer
       opens it.

``top_sys_counters`` takes each expected count from the source below. A
source named as a model is the reference model stepped by the scoreboard,
whose own checks of the same events must also pass.

.. list-table:: Sources of the expected counts in ``top_sys_counters``
   :header-rows: 1
   :widths: 32 68

   * - Counters
     - Expected count
   * - RECORD, FB_LATE, FB_UNUSED, ISSUED0 to 3
     - Records, feedback events and issue handshakes seen on the ports
   * - DEMAND, SUPPRESSED, FLUSH_DROP
     - Intake model fed from ``obs_i`` (FLUSH_DROP must also be nine)
   * - ALLOC_MISS, CONFIRMED0 to 3
     - Allocation and sandbox models
   * - DEAD_RESET
     - Dead resets of the sample model that apply to their allocation
       entry. One that loses to an allocation of its entry in the same
       cycle is not counted.
   * - EPOCH_CLOSE, EPOCH_POSTPONED
     - Closes whose snapshot enters the model's evaluation queue, and closes
       that find it full
   * - ACTIVITY0, ACTIVITY2, TRAIN_DROP0 to 2
     - Stream and spatial models, and the stride drop rule. TRAIN_DROP2 adds
       the pattern-update drops, each checked against the spatial model.
   * - ACTIVITY1
     - Stride table reads of the model's routing plus the model's table
       writes (a miss, or a hit with a nonzero delta, of a training that
       was not dropped)
   * - FIFO_DROP, FILTER_DUP, FILTER_PINNED, QUEUE_DROP
     - Merge, sandbox and queue models
   * - PAGE_DROP
     - Page cuts of the stream and stride models, each also checked in its
       cycle against the merge's count. Both engines must cut at least one
       line in the run.
   * - MD_TAG_ERROR
     - Responses injected with a tag that is not outstanding
   * - ACTIVITY3, TRAIN_DROP3
     - Sum of the temporal engine's ``activity_o`` and count of its
       ``train_drop_o``. No model predicts them, because both depend on the
       metadata cache and the port latency, and these two rows check the
       counter path only. The temporal checker judges each drop on its
       own.

An allocation never discards a dead reset at the top. The dead reset fires in
*n*\+2 of a demand that hit its entry in *n*\+1, and that hit made the way
the youngest of its set, so the next demand cannot pick it as a victim. The
test therefore reaches the nearest case, a dead reset and an allocation of
another way of the same set in one cycle, and it prints the number of dead
resets lost to an allocation of their own entry. The ``alloc_table`` unit
test drives the collision directly and checks that the dead reset is
discarded, so no test checks DEAD_RESET in that case.

Every temporal test starts with the metadata responder at its defaults and
every check of the temporal checker on. Except where its row says otherwise,
a test enables the temporal engine alone, with ``CTRL.FLUSH_EN`` set. At its
end every request must have been answered or lost at a reset, and the
temporal engine's clock must never have stopped while the engine was busy or
had an access outstanding.
``+TP_TRACE=<from>:<to>`` prints the temporal ports and the flush signals
per cycle.

.. list-table:: Temporal engine and flush tests (``dv/top/tests_temporal.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it drives and checks
   * - ``top_tp_chase``
     - With every engine enabled, a 128-line chase for eight laps at a fixed
       latency of 6 cycles, with complete walks required. Temporal ends at IA,
       and at least 90% of the last lap's demands have a prefetch issued before
       them.
   * - ``top_tp_ooo`` (seeds 1 and 2)
     - Four PCs chase 80-line lists for six laps, with out-of-order responses
       after 1 to 60 cycles and request ready 40% of the time. Reads, writes
       and request backpressure must all occur.
   * - ``top_tp_full``
     - With the temporal engine alone in allocation bypass, ten triggers are
       primed and walked with read responses held as in
       ``top_tp_l1_disable``, which leaves exactly eight reads outstanding.
       Training goes on with 400 more demands, no request is made with eight
       outstanding, and training drops occur. Then a
       record every cycle at a fixed latency of 20 cycles: every qualifying
       demand is taken or counted as dropped, the temporal training drop
       counter agrees, and the rate of taken triggers is at least 75% of
       min(1/4, 8/(2\ *M*\+4)) for the measured latency *M*.
   * - ``top_tp_rate_dirty``
     - At metadata latencies *M* of 1, 4, 5 and 8 cycles, each started from
       reset, every access is answered exactly *M* cycles after its request
       and request ready stays high. One PC sends a record every 4 cycles,
       each a miss on a new line with a metadata index of its own. The
       cache lines repeat one order every 64 records, so every victim from
       the 65th pair on is dirty. TRAIN_DROP3 is read after 200 records and
       after 500 more, and must agree with the drops seen at the engine. The
       taken rate (500 - drops) / 2,000 must be at least 0.9 of
       min(1/4, 8/(2\ *M*\+7)). The 10% tolerance is there because the
       design specification gives this rate as approximate.
   * - ``top_tp_rate_dirty_sweep``
     - As ``top_tp_rate_dirty``, at latencies of 1, 2, 3, 4, 5, 6, 8, 10, 14
       and 20 cycles.
   * - ``top_tp_writeback``
     - Two laps that write dirty metadata lines back, then a third lap that
       reads them and finds successors again.
   * - ``top_tp_reset_outstanding``
     - Reset with all eight accesses outstanding and their responses held,
       then an unexpected tag 0 in the first cycle after reset, which is
       taken in that cycle and sets ``STATUS.MD_TAG_ERROR``. The engine then
       starts from empty metadata.
   * - ``top_tp_unexpected``
     - Unexpected tags (8 to 15, and free tags below 8) among real traffic at
       latencies of 4 to 40 cycles. Each one gives one tag error,
       ``STATUS.MD_TAG_ERROR`` and the tag error counter agree, and after a W1C
       clear the bit stays clear.
   * - ``top_tp_priority``
     - The temporal engine alone learns the pairs under one PC, with an epoch
       length of 64. A second PC then runs the same lines with stride and
       temporal enabled. In the epoch that promotes stride from UI to IA,
       temporal qualifies in the snapshot (confirmed x 256 at least 192 x
       issued) and goes from UI to IB 0.
   * - ``top_tp_flush_inflight``
     - An ASID switch with accesses outstanding at latencies of 60 to 120
       cycles, and records sent during the flush. The flush drops are the ASID
       record plus the records taken during the flush, and the flush drop
       counter agrees. After the flush, pairs from before it are found and
       dirty lines are written back. Ten primed indexes on distinct cache
       lines are then walked one record every 15 cycles with read responses
       held, and exactly eight reads must be outstanding with no further
       request.
   * - ``top_tp_flush_random`` (seeds 1 and 2)
     - With every engine enabled, random traffic in which four of the eight
       streams replay 32-line chains that miss in the L2, with issue
       backpressure, random congestion, metadata latencies of 40 to 80
       cycles, request backpressure and STATUS reads. The test changes the
       ASID eight times, each time in a cycle in which the temporal engine
       pushes a candidate and a metadata read made within the last eight
       cycles is outstanding. Every flush must start with a read outstanding
       and within 16 cycles of a temporal candidate.
   * - ``top_tp_flush_outcomes``
     - A second ASID change during a flush is dropped and flushes only with its
       next record after the flush. Reset during a flush ends it, and the first
       record after reset does not flush. A flush during which
       ``CTRL.FLUSH_EN`` is cleared completes, and later ASID changes pass
       without a flush.
   * - ``top_tp_r2_r5``
     - With the reserved ways filled with random data again, two laps of a
       chase, a reset after which the lines written before it must not be read,
       two more laps, and an ASID switch after which pairs recorded before it
       are found and dirty lines still go out.
   * - ``top_tp_l1_disable`` (seeds 1 to 3)
     - A learner PC records pairs for ten triggers on ten distinct metadata
       cache lines, and a second PC evicts them, so that each must be read
       back. With read responses held, a new PC walks the ten, which leaves
       exactly eight reads outstanding and makes no further request. Temporal
       is then disabled. Its engine enable in ``yd_pf`` (``engine_clk_en``)
       stays high until every response is taken and is low in every cycle
       once the engine is idle. The next ASID flush completes, and after
       re-enabling the engine makes metadata accesses again, and the same
       priming leaves exactly eight reads outstanding again.
   * - ``top_tp_clear_drops``
     - With every engine enabled as after reset, D0 in R+1 and D1 in R+3
       record a pair that waits for the clear after reset, and 19 demands follow
       every other cycle from R+5. Each of them is dropped in its *n*\+2, no
       other demand is, and the temporal training drop counter reads 19. A
       walk of D0's key after the clear pushes exactly D1 and then D21, the
       demand routed in R+92, so the pair waited for the clear and the drops
       left the training entry unchanged.
   * - ``top_tp_clear_first``
     - Before a reset, metadata cache line 63 holds the pair D0 to X. After
       it, with every engine enabled, D0's key is routed in R+60, before the
       clear reaches line 63, and its walk pushes nothing. A1 of the same PC
       is routed in R+64, the first cycle after the clear, and is taken, so
       the temporal training drop counter reads 0. A later walk of D0's key
       pushes exactly A1.
   * - ``top_tp_clear_reset``
     - With every engine enabled, reset again in R+30 of the clear, with a
       pair waiting and six demands dropped behind it. After the second reset
       the temporal engine's ``busy_o`` is high from R to R+63 and low in
       R+64, the temporal activity counter reads 0, because the clear is not
       counted, and the training drop counter reads 0. The waiting pair is lost, no metadata request is made, and a
       chase then finds successors on its second lap.
   * - ``top_tp_clear_flush``
     - With every engine enabled, D0 to D2 in R+1 to R+5, with D1's pair
       waiting for the clear, a new ASID in R+8 and nine records during the
       flush. The flush starts in R+10 and clears in R+69, five cycles after
       R+64, the last cycle in which the temporal engine is busy. RECORD reads
       15, FLUSH_DROP 10, DEMAND 5 and the temporal training drop counter 1.
       D1's pair meets the flush and is not recorded, so a walk of D0's key
       pushes nothing, while E0 and E1, taken after the flush, train normally.
   * - ``top_tp_flush_walk_wait``
     - Four triggers are primed as in ``top_tp_l1_disable``. With read
       responses held, the walk of the first waits on its read when an ASID
       flush starts. The flush lasts until the response is released and
       clears after it, no request is made during it, and the walk pushes
       exactly the successor it read before its next lookup ends it. After
       the flush the walk's line is found in the cache without a read, and a
       new walk from it pushes the three successors in order.
   * - ``top_tp_reset_record_map``
     - With every engine enabled, reset in each cycle from *n*\+3 to *n*\+6
       of a trigger whose pair line is mapped in *n*\+4, for a pair line
       filled empty and for one whose dirty victim is written back before a
       read. After each reset the temporal engine's ``busy_o`` is high from R
       to R+63 and low in R+64, the activity counter reads 0, no metadata
       request is made, and a walk of the pair's trigger key pushes nothing.
       A chase then finds successors on its second lap.
   * - ``top_md_rsp_every_cycle``
     - The temporal engine alone in allocation bypass, the responder at
       latency 1 and full request rate, and a 512-line list in which every
       64 lines in a row lie on distinct metadata cache lines. Twelve times,
       responses are held while one record a cycle goes on through the list
       where the round before stopped, until eight accesses are outstanding.
       They are then released, and the eight are taken in consecutive cycles
       while records keep coming. The temporal checker judges every response.
   * - ``top_md_eight_in_flight``
     - With the temporal engine alone in allocation bypass, a learner PC
       and an evicting PC prime twelve triggers as in ``top_tp_l1_disable``,
       and a new PC walks them one record every 16 cycles with read
       responses held and writes answered after one cycle. Eight reads must
       become outstanding and stay so in every cycle until the release, no
       request may be made meanwhile, and the last two triggers are dropped
       behind the tenth, whose pair waits for a slot. The eight responses
       are then released at a latency of one cycle and taken in eight
       consecutive cycles, after which the waiting pair's line is written
       back and read. After a reset the same is done with 60 primed
       triggers walked one record a cycle, where training drops must occur
       while the eight reads are held.
   * - ``top_md_reset_midtraffic``
     - Three resets with eight accesses outstanding. The eight are the held
       write-backs of primed indexes walked one record every 15 cycles, and
       records keep arriving into each reset. In cycle R an
       unexpected response is taken and an APB access begins: a ``STATUS``
       read, a ``COUNTER_LO31`` read or a W1C write of ``STATUS``. The
       access has its wait states and the reads return zero. No response to
       a request from before the reset arrives after it,
       ``STATUS.MD_TAG_ERROR`` is set afterwards (the W1C of R included) and
       ``MD_TAG_ERROR`` reads 1.
   * - ``top_md_rsp_same_cycle``
     - The temporal engine alone, four PCs chasing 80-line lists with
       responses after 24 to 60 cycles in random order and request ready
       half of the time. After two laps, twelve same-cycle responses are
       driven one at a time under traffic, eight on reads and four on
       writes, each with another access outstanding. No access with the tag
       is outstanding at the start of that cycle, so each is an unexpected
       tag: ``MD_TAG_ERROR`` must grow by one before the request's own
       response arrives and ``STATUS.MD_TAG_ERROR`` must be set. The bit is
       then cleared, and the request's own response must leave the counter
       and the bit unchanged. The temporal checker judges the tag error of
       every response and every candidate, so a walk that took the changed
       line as a read's answer would push a line never trained. At least
       four tags must be used, the counter must read twelve at the end, and
       every access must be answered. Then ten triggers are primed as in
       ``top_tp_l1_disable`` and exactly eight reads must become
       outstanding with no further request. The test follows the rule that
       a response taken in the transfer cycle of a request with its tag is
       unexpected.

The register port tests run their transfers back to back, each setup phase
in the cycle after the PREADY of the transfer before, and check the wait
states and the spacing of every transfer. A counter read whose first access
cycle is *a* must return the count of the events of cycle *a*\-1 and
earlier, taken from the counting process of the system tests, which
follows the ports cycle by cycle (``RECORD``, ``DEMAND``, ``SUPPRESSED``,
``FLUSH_DROP``, ``ISSUED``\ *e*, ``FB_LATE`` and ``FB_UNUSED``).

.. list-table:: Register port tests (``dv/top/tests_apb.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it drives and checks
   * - ``top_apb_back_to_back``
     - Reads of every plain register at idle, then 30 bursts of register
       and counter reads while a record comes every cycle and feedback is
       injected. Registers match their written image, ``THROTTLE_STATE``
       the throttle model at the start of the access cycle, and each
       counter low and high half its count.
   * - ``top_apb_write_read``
     - 120 writes over the read-write registers with every strobe pattern,
       each read in the next transfer. W1C writes of ``STATUS`` read back at
       once. Writes to read-only, counter and unmapped words answer
       PSLVERR and change nothing, and the next read of the word returns its
       value or, unmapped, PSLVERR with zero data. A counter read right after
       a clear keeps exactly the records from the clear's cycle on.
   * - ``top_apb_counter_live``
     - A record every cycle. 40 low and high reads of ``RECORD`` and
       ``DEMAND`` each equal the records up to the cycle before the access,
       and the count differs from that of one cycle earlier.

.. list-table:: Trace tests (``dv/top/tests_traces.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it drives and checks
   * - ``top_trace_activity``
     - The mixed trace set, table activity. See the measurements below.
   * - ``top_trace_quality``
     - The mixed trace set, prefetch accuracy and coverage. See the
       measurements below.

The parity tests run with the parity checks above and the scoreboard's
candidate, issue and duplicate checks. Each injecting test arms one flip at a
time through PARITY_INJECT, causes exactly one write of its table and expects the
report index that it works out from the stimulus, as well as the model's.
The two metadata chase tests are the exception. They arm the flip again
after every take under running traffic and check the reports against the
flip ledger instead. The tests that fail today are listed in the known
issues.

.. list-table:: Parity tests (``dv/top/tests_parity.txt``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it drives and checks
   * - ``top_par_counters``
     - A record in most cycles under the scoreboard. Up to 40 rounds each
       arm the counter flip, wait for its take and read ten counters from a
       rotating start. A read of the reported word between the take and the
       restart must answer PSLVERR with zero data, and every other read its
       count. A restarted counter must hold the events from within four
       cycles of the take. The restart comes at most 65 cycles after the
       take. Rounds clear the status or not, with the interrupt enabled or
       not, and one round clears the counters between the take and the
       restart, which must report nothing. The test needs four reads that
       meet a failing word. Then the interrupt enable and W1C with and
       without the byte strobe, a flip for table 25 that is never taken, and
       32 counter reads without PSLVERR.
   * - ``top_par_clean`` (seeds 1 to 3, each with ``+verilator+seed`` of
       the same value)
     - Three passes of random traffic with backpressure and counter reads,
       from the random register-file contents and then across two resets.
       No report, no PSLVERR, the parity registers at zero and ``err_irq_o``
       low throughout. The three runs start from three different sets of
       register-file contents, and each prints a signature of its power-on
       contents so that you can see that they differ.
   * - ``top_par_sandbox_ways`` (``+ENGINES=2``)
     - Degree 1. Behind a closed port one insert takes the flip. The demand
       of the line meets the failing confirmation copy while the way is
       pinned, and must report the set in the cycle after its compare
       (*n*\+3), with
       PARITY_STATUS, PARITY_ERROR (bank and set, count 1) and
       ``err_irq_o`` set. A candidate of the same line and one of another
       line of its set are then dropped as hits, with no further report.
       The line issues once. The next candidate of the set after the issue
       reports the filter copy and is dropped, which makes the count 2, and
       two later lines of the set are taken and issued.
   * - ``top_par_sandbox_tree`` (``+ENGINES=2``)
     - Four lines of one set are issued, and with the port closed a fifth
       line takes the tree's victim and writes the flipped tree. The sixth
       line reads it, reports the set and takes the first unpinned way
       (the model's tree choice differs). Candidates of lines 2 and 3,
       which are still resident, must then be dropped, and lines 1 and 0,
       which were replaced, must issue once each.
   * - ``top_par_queue_payload`` (``+ENGINES=2``)
     - A full queue behind a closed port. A push takes the flip and ages out
       through 34 overflow drops unread and unreported, and its line is
       taken and issued again. A second flipped push is read for issue: it
       is dropped, counted and reported with its slot, and its line is taken
       again.
   * - ``top_par_alloc_state`` (``+ENGINES=2``)
     - The epoch result that makes a PC IA takes the flip. The next demand
       is routed as a miss allocation with UI states, the set is reported,
       and the PC qualifies again to IA0, in the state the model holds.
   * - ``top_par_stride_table`` (``+ENGINES=2``)
     - A training write of a confident entry takes the flip. The next
       demand gives no candidate and reports the entry, and candidates come
       back as confidence builds. The candidates match the training replay.
   * - ``top_par_stride_wait`` (``+ENGINES=2``)
     - At degree 9, a job sent to the idle engine goes straight to the
       output, pushes its candidate and leaves the flip armed. A job pushed
       while the running job's eighth candidate is on the output takes the
       flip, starts from the bypass register and pushes its candidate
       unreported. After a new arm, a job that waits behind a running one
       takes the flip and is dropped at the head with slot 1 reported, one
       ``train_drop_o`` pulse in the cycle of the report and one count in
       TRAIN_DROP1. The next jobs push their candidates.
   * - ``top_par_queue_release`` (``+ENGINES=2``)
     - A flip of the release copy is armed through three rounds of pushes,
       issues under backpressure and overflow drops behind a closed port. It
       is never taken, PARITY_INJECT reads 0x8000_0011 after every round,
       nothing is reported and ``err_irq_o`` stays low. A write without
       ARMED cancels it and leaves TABLE. A counter flip armed next is
       taken and reported.
   * - ``top_par_stream_words``
     - Stream engine alone. Tracker 0 trains on lines 10 to 13 of a page,
       and the move to line 14 takes the flip. Line 15 reports tracker 0
       and gives no candidate. Line 16 gives none and line 17 pushes three
       lines.
   * - ``top_par_sandbox_backpressure`` (``+ENGINES=2``)
     - Behind a closed port, the fourth queued line of one set takes a tree
       flip, and a fifth line of the set is dropped as pinned with no
       report. A queued line of a second set takes a way flip, and a line of
       that set made by a demand outside it is dropped as a hit. No demand
       reads the second set. The port then drains at 30% ready. Every queued
       line issues once and the dropped ones never. The next line of the
       first set reports its tree and takes way 0, and the next line of the
       second set reports the way and is dropped. FILTER_DUP and
       FILTER_PINNED follow the model, the first error is the tree with a
       count of 2, and the interrupt follows both enables. Both sets then
       take and issue new lines.
   * - ``top_par_queue_drops`` (``+ENGINES=2``)
     - A full queue behind a closed port. A push takes the payload flip and
       ages to the head through overflow drops. One take then loads it while
       pushes go on dropping the oldest entries. It is reported with its
       slot, dropped and never issued, at least four overflow drops follow,
       and QUEUE_DROP counts the overflow drops and the failing payload. Its
       line is taken and issued again.
   * - ``top_par_demand_state`` (``+ENGINES=2``)
     - Epoch of 16. The sixth demand of a PC takes the flip and the seventh
       reports its entry (set x 4, way 0). The PC closes no epoch up to its
       21st demand, closes at the 22nd, and closes again 16 demands later.
   * - ``top_par_spatial_words``
     - Spatial engine alone. The allocation of a region takes the flip, and
       its next hit reports entry 0. A second flip is taken by the
       allocation of entry 1, and its eviction by 32 new regions reports
       entry 1 and sends no pattern update in the model. Eight more regions
       report nothing.
   * - ``top_par_spatial_pattern``
     - Spatial engine alone. 34 regions of one PC at trigger offset 4 train
       one row over two evictions, and the third eviction's update takes
       the flip. The next region gives no candidate from its prediction, and
       the eviction behind it reports the row address. After one more
       update the row predicts again, with as many lines as the degree
       allows of the four it holds.
   * - ``top_par_sample_counts`` (``+ENGINES=2``)
     - Epoch of 16, degree 1. Behind a closed port the confirmation of the
       seventh demand takes the flip. The issue of the queued candidate
       reads the word on its lane and reports the entry (set x 4, way 0),
       and the PC closes no epoch up to 15 demands later and closes at the
       16th. A second flip is taken the same way by the first demand of the
       next epoch, and the demand after it reads the word for its snapshot.
       It counts as the first demand of a new epoch, so the next close comes
       15 demands later, and the epoch after it is 16 demands long.
   * - ``top_par_sample_queue`` (``+ENGINES=2``)
     - Epoch of 16. Eight PCs close their epochs in eight cycles in a row,
       and the flip is armed while their snapshots wait for the evaluator.
       The close of a ninth PC takes it, two more demands of that PC follow,
       and its snapshot reaches the head, reports its slot and leaves
       without a handover. The slot depends on the evaluator's takes, so
       the test compares it with the model's. The restart undoes the two
       demands, so the PC closes next at its 34th demand, and that snapshot
       is handed over.
   * - ``top_par_tp_prev``, ``top_par_tp_walk``
     - Temporal engine alone. The first trigger of a PC writes the flipped
       prev word or walk word. The second trigger reports the entry and
       records no pair, and the next two triggers record theirs. A walk of
       the first line's key then pushes nothing, and a walk of the second
       line's key pushes the third and fourth lines.
   * - ``top_par_md_map``
     - Temporal engine alone. The pair (A, B) fills A's line empty, which
       leaves A's map bit clear, and a second PC's pair on A's cache line
       writes A back to the L2 holding B, whose mark sets A's map bit with
       the flip. A walk of A's key then reports A's map row, pushes
       nothing and makes no read of A. A new pair (A, G) is allocated
       without a read and walked to G.
   * - ``top_par_md_lines``, ``top_par_md_slots``
     - Temporal engine alone. A is written back holding B and read back
       into a clean line by a walk that pushes B. The pair (A, C) then
       writes the line state or A's pair word with the flip. A walk of A's
       key reports the cache line. With a failing state it reads A again
       from the L2 and pushes B, and with a failing pair word it pushes
       nothing and the next walk reads A and pushes B. Exactly one read of
       A follows the flip. A new pair (A, D) is walked to D, and when the
       line is evicted A is written back with D. No write to the L2 ever
       carries (A, C).
   * - ``top_par_md_unwritten``
     - Temporal engine alone. The pair (A, B) is recorded into a line
       allocated without a read and takes the flip of its pair word, so A
       is never written to the L2. A walk of A's key reports the cache line
       and pushes nothing. The next walk of A's key must push nothing and
       make no read of A.
   * - ``top_par_md_lines_unwritten``
     - Temporal engine alone. The pair (E, F) fills E's cache line empty,
       and the pair (A, B) on the same line makes E the victim while the
       response to E's write is held. The flip armed meanwhile rides on the
       empty fill of A's line, so A is never written to the L2 and its map
       bit stays clear. A walk of A's key reports the cache line, pushes
       nothing and must make no read of A before a write of A. A new pair
       (A, D) is walked to D, and when the line is evicted A is written back
       with D.
   * - ``top_par_md_lines_pending``
     - Temporal engine alone. A is written back holding B, and with read
       responses held a walk of A's key allocates A's line, whose state
       write takes the flip. A second walk of A's key reads the line while
       A's read is outstanding. The rewrite of the pending state and its
       report must come while the read is still held, and once it returns the
       second walk pushes B. Exactly one read of A follows the flip.
   * - ``top_par_md_writeback_empty``
     - Temporal engine alone. The pair (A, B) is recorded into a line
       allocated without a read and takes the flip of its pair word. The
       evictor's pair on A's cache line makes A the victim, the write-back
       read reports the cache line, and A is written as an empty line. A
       walk of A's key then reads A once and pushes nothing, and a new pair
       (A, D) is walked to D.
   * - ``top_par_md_chase_lines``, ``top_par_md_chase_slots``
     - Temporal engine alone (CTRL = 0x28). Five PCs chase 80 lines each
       that miss the L2, lap after lap for at least 12,000 cycles, with
       metadata responses after 2 to 40 cycles. The flip of the line states
       or of the pairs is armed again after every take, and the design's
       assertions stay on. The checker's model is detached from the flips,
       and its candidate and line-content checks are off. The flip ledger
       (see Parity checks) checks every report, and no index may be read
       before it is written since reset.
   * - ``top_par_upsets`` (seeds 1 and 2)
     - 60,000 random records with all engines under changing backpressure,
       with a flip about every 40 cycles in the stride entries, both sandbox
       way copies, the trees, the queue payload and the event counters (see
       Register-file upsets). The scoreboard and the temporal checker keep
       every check on, and the design's assertions are off. The design's
       reports of the stride entries, sandbox ways and trees must match the
       model's in order and index, the lines of the dropped payloads must
       be the model's drops, and every payload flip must land in the
       model's slot of its entry.
   * - ``top_par_upsets_all``
     - As ``top_par_upsets``, with a flip about every 25 cycles in every
       table except the allocation states, and with the scoreboard off and
       the temporal checker's candidate, drop, write and flush checks off.
       Only the reports, the parity registers, the interrupt and the
       recovery are checked.

Every test that injects also checks ``err_irq_o`` with the table's enable
on and off, and W1C of its status bit with and without its byte strobe.

Trace set and target measurements
---------------------------------

The table-activity and prefetch-quality targets are measured on a mixed set
of traces taken from five small RISC-V kernels in ``dv/tests/cases/kernels``.
Each kernel is a bare program with its own start code (``crt0.S``) that
leaves through the Linux exit system call.

.. list-table:: Kernels
   :header-rows: 1
   :widths: 14 86

   * - Kernel
     - Access pattern
   * - ``copy``
     - Unit-stride copy of a 256 KB array of 64-bit words, twice, after the
       source is filled. Both arrays lie on 2 MB pages.
   * - ``column``
     - Column walk of a 128 x 128 matrix of 64-bit words, so each step moves
       one 1 KB row (16 lines) down.
   * - ``gather``
     - 16,384 loads from a 1 MB table through a list of random indices.
   * - ``list``
     - Eight traversals of a linked list of 1,024 nodes, each node in a 4 KB
       page of its own, the pages in random order.
   * - ``mixed``
     - One loop whose every step makes one access of each of the four
       patterns above, on smaller arrays.

Spike is not packaged for the machines this project is built on, so the
kernels run under QEMU's user mode (``qemu-riscv64`` from the Debian package
``qemu-user``) instead. ``make traces`` runs ``dv/scripts/make_traces.py``,
which builds each kernel with ``riscv64-unknown-elf-gcc`` for RV64IM, runs
it with ``-one-insn-per-tb -d exec,cpu,nochain`` and reads the log, which
gives the PC and the registers before every instruction. A load or store
gets its address from its base register and offset. An L1D model in the
script (32 KB, 8 ways, 64-byte lines, LRU, write-allocate) passes its misses
on as L2 observation records. Dirty evictions from the L1D are not records.

.. list-table:: Trace generation
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Rule
   * - Page map
     - Fixed. A 4 KB virtual page *v* maps to physical page
       0x100000 + ((*v* x 2654435761) mod 2\ :sup:`24`). The section
       ``.huge`` (virtual 0x4000_0000 up, 16 MB) is mapped by 2 MB pages: frame
       *f* of it maps to physical frame 0x40000 + ((*f* x 40503) mod 1024),
       and its records have the huge-page bit set.
   * - Record fields
     - PC and physical line of the access, ``L`` for a load and ``S`` for a
       store, ASID 1. ``l2_hit`` and ``first_use`` come from the testbench's
       L2 model when the trace runs.
   * - Idle cycles
     - The instructions since the previous record divided by 8 (a core at
       about eight instructions per L2 clock), at most 63.

The traces in ``dv/tests/cases/traces`` are generated files and say so in
their first line. Together they hold 87,469 records in 1.9 MB.

The mixed set is the five traces played back to back in the order copy,
column, gather, list, mixed, under one ASID, with 500 idle cycles after each.
Each measurement test plays the set twice from reset with the same build,
once in allocation bypass (``CTRL.BYPASS`` set) and once with allocation,
with the issue port always ready and the scoreboard checking both passes.

.. list-table:: Measurements
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Figure and target
   * - ``top_trace_activity``
     - Engine table reads plus writes per 1,000 records, summed from the
       engines' activity counts (the values that the event counters add up)
       over every cycle of the pass. The allocated pass must be at least 35%
       below the bypass pass. The figure is also printed per kernel, each
       kernel taking the cycles from its first record to the first record of
       the next.
   * - ``top_trace_quality``
     - Confirmed over issued of the allocated pass, from the design's issue
       and confirmation events, at least 0.55. Coverage: a record is covered
       when the L2 model finds its line filled by a prefetch and not yet used
       (``first_use``) or meets a prefetch of its line still in flight. At
       least 90% of the records covered in the bypass pass must be covered
       in the allocated pass, record by record.

A missed target fails its test, which is then listed in the known issues with
its figure.

Formal proofs
-------------

The proofs, their depths, cover tasks and conditions, and any proof that
fails, are given in ``doc/formal.rst``.

Mutation testing
----------------

Mutation testing measures whether the unit tests catch real faults. The
one-line faults are drawn by ``dv/mutants/draw.py`` into
``dv/mutants/table.tsv``. For each unit file the script sorts the mutable
lines into control lines (conditions, valid and ready, states, pointers,
counters, pin, drop and similar) and data lines, leaving out assertions and
simulation-only checkers. It shuffles each group with ``shuf`` using a random
source made from a fixed seed, takes the first lines of each, and applies the
first operator of a fixed list that fits (``==`` to ``!=``, ``&&`` to ``||``,
``+ 1`` to ``- 1``, a constant bit inverted, and so on).

The first draw took 30 faults in the units of the record path and the
candidate path, half of them in control lines, and a second draw added a
share for each unit built after it. Rows are only ever added, and new rows
are numbered past the highest id. A row leaves the table only when it does
not build or its line is gone from the file. The first two to leave were m10
in the sample table and m22 in the queue, whose lines were gone after the
units were reworked. A row whose line moved keeps its text and points at the
new line, which may sit in another file after a unit is split (m11 now
points at ``yd_sample_queue.sv``). A row whose text no
longer appears leaves with its waiver or equivalence entry.

The area restructuring removed the lines of m04, m08, m09, m14, m24, m33,
m35 and m37. A third draw added m41 to m61 for the allocation table, the
four files of the sample table, the evaluator, the four files of the
temporal engine, the sandbox, the queue, the stride and stream engines and
the merge, and m62 to m66 for the split spatial engine and register block.

The registered register port, the single clock-gate level, the registered
metadata response and feedback, the register-file collision fixes and the
full-rate stride training removed the lines of m36, m51 and m65, which left
the table. Every other row kept its text at a new line number and was
pointed there. A fourth draw added m67 to m84, at least one row for each
changed unit.

Parity added or changed lines in 18 RTL files and the three packages. A
fifth draw, m85 to m104, took its rows from those lines alone. The
``--since`` option of ``draw.py`` limits a draw to the lines that ``git diff
-U0`` against the given commit shows as added or changed, and keeps the
seed, shuffle and operator list. The fifth draw named ``6a7202a``, the tree
before parity::

   python3 dv/mutants/draw.py --since 6a7202a --file <file> --count <rows> \
       --control <control rows> --test <unit test>

Every file with a changed line that an operator fits got one row. The
allocation table, the queue, the sandbox and the temporal engine, which
changed most, got one control and one data row each. Of the 20 rows, 11
are in control lines. ``yd_pf.sv``, ``yd_sample_table.sv`` and the packages
changed only in ports, connections, declarations, constants and an
assertion, which the draw leaves out or no operator fits, so they have no
row.

The written-line map's marks changed the temporal engine and its tracker.
A sixth draw took m105 to m110 from their changed lines, and m106 left
because its line was rewritten before the draw landed. The mark's step
request and the holds of an empty fill took m111 to m114 in a seventh draw,
named after the commit before the change, with ``--control 0`` where the
changed lines held no control line that an operator fits. The table holds
100 rows, 56 of them in control lines.

.. list-table:: Mutant table
   :header-rows: 1
   :widths: 30 14 14 42

   * - File
     - Control
     - Data
     - Test
   * - ``yd_intake.sv``
     - 2
     - 1
     - ``intake``
   * - ``yd_alloc_table.sv``
     - 5
     - 4
     - ``alloc_table``
   * - ``yd_sample_lookup.sv``
     - 1
     - 0
     - ``sample_table``
   * - ``yd_sample_counts.sv``
     - 3
     - 1
     - ``sample_table``
   * - ``yd_sample_epoch.sv``
     - 2
     - 0
     - ``sample_table``
   * - ``yd_sample_queue.sv``
     - 1
     - 3
     - ``sample_table``
   * - ``yd_epoch_eval.sv``
     - 2
     - 2
     - ``epoch_eval``
   * - ``yd_sandbox.sv``
     - 4
     - 5
     - ``sandbox_queue``
   * - ``yd_pf_queue.sv``
     - 5
     - 3
     - ``sandbox_queue``
   * - ``yd_stride_engine.sv``
     - 4
     - 4
     - ``stride_engine``
   * - ``yd_cand_merge.sv``
     - 3
     - 2
     - ``cand_merge``
   * - ``yd_stream_engine.sv``
     - 4
     - 1
     - ``stream_engine``
   * - ``yd_spatial_engine.sv``
     - 1
     - 3
     - ``spatial_engine``
   * - ``yd_spatial_pattern.sv``
     - 3
     - 1
     - ``spatial_engine``
   * - ``yd_temporal_engine.sv``
     - 4
     - 5
     - ``temporal_engine``
   * - ``yd_temporal_walk.sv``
     - 1
     - 1
     - ``temporal_engine``
   * - ``yd_temporal_cache.sv``
     - 1
     - 1
     - ``temporal_engine``
   * - ``yd_temporal_tracker.sv``
     - 4
     - 3
     - ``temporal_engine``
   * - ``yd_regs.sv``
     - 2
     - 1
     - ``regs``
   * - ``yd_event_counters.sv``
     - 3
     - 1
     - ``regs``
   * - ``yd_throttle.sv``
     - 0
     - 1
     - ``throttle``
   * - ``yd_flush_ctrl.sv``
     - 1
     - 0
     - ``flush_ctrl``
   * - ``yd_ram_1r1w.sv``
     - 0
     - 1
     - ``wrappers``

``dv/mutants/run.py`` copies ``rtl/`` into ``build/mutants/<id>/``, changes
the one line there, builds the unit test named in the table with the build
options given above, and runs it with ``+SEED=1``. A mutant is killed when
the test prints ``FAIL`` (the cycle watchdog does so too) or exits non-zero
with a Verilator error, such as a failed assertion. The simulation is
stopped at its first ``FAIL`` line, because the mutant is killed from then
on. The first row of each test runs before the test's other rows, so that
they find its classes in the object cache. A build failure and a line
that no longer matches the table are reported as such and never count as
kills. Every mutant that is not killed fails the run, except a survivor that
``dv/mutants/waived.txt`` lists with its reason (at most two) or that
``dv/mutants/prove_equiv.sh`` proves equivalent. The faults are deliberate
test bugs. They exist only in these copies and never behind a switch in the
product. To run a subset, you give ``run.py`` row ids or test names as
arguments (``python3 dv/mutants/run.py m12 sandbox_queue``). The line that
reports a row's outcome also gives its processor time, build and simulation
together, so that you can see what each row adds to ``make mutants``.

The last ``make mutants`` of all 71 rows ran in ``.ci/run`` on two cores
(``JOBS=2``, run 3 in ``doc/implementation.rst``) and killed 67. No row
failed to build and no line was gone. It took 1,385 s of wall time and
2,566 s of processor time, the two eqy proofs included. m70 and m74
survived and were proved equivalent with eqy, and m50 and m58 survived and
are waived.

The fifth draw was first run alone with ``python3 dv/mutants/run.py m85
... m104`` at ``JOBS=2``, from an empty object cache, on a machine shared
with other jobs. It killed all 20 rows in 457 s of wall time and 816 s of
processor time. ``JOBS=2 make mutants`` of all 91 rows then ran on the same
machine, again from an empty object cache and with no ``make test`` before
it, so the first row of each test compiled the whole model. It killed 87
rows, proved m70 and m74 equivalent with eqy and left m50 and m58 to their
waivers, in 1,315 s of wall time and 2,325 s of processor time, the two
proofs included. No row failed to build and no line was gone. The 20 new
rows took 426 s of that processor time, from 4 to 71 s a row, with m86,
m89 and m94 the longest at 57 to 71 s. That is what the fifth draw adds to
``make mutants``, about 3.5 minutes of wall time on two busy cores.
``.ci/run`` has not been run again with the new rows.

The testbench of ``alloc_table`` calls the unit's ``next_states`` function,
so a mutant of that function changes one file of the testbench class too. In
run 1 of ``.ci/run`` on two cores (``doc/implementation.rst``) each of the
four such rows (m05, m06, m07 and m41) recompiled the whole 17 MB class and
took 195 to 241 s from copy to model. With the class compiled in parts, m05,
m06 and m03 ran in 87 s at ``JOBS=2`` after a ``make test`` of the unit, and
in run 2 the four rows took 57 to 60 s each from copy to model.

* m50 and m58 change only the reset value of a register that is never read
  before it is loaded again, so they are waived. ``prove_equiv.sh`` cannot
  prove either of them, because eqy matches the register whose reset value
  differs by name, and that register's own partition differs while reset is
  asserted. A one-register unit with only its reset value changed fails in
  the same way with the ``sby`` strategy. The script has not been run on m50
  or m58 with ``sby``.
* m70 widens the victim scan of the allocation table by one step, which only
  writes past the end of ``below_valid``. m74 sets bit 0 of ``above`` in the
  spatial footprint expansion, and that bit is never read. Both are listed
  in ``dv/mutants/equivalent.txt``, and ``run.py m70 m74`` with ``JOBS=2`` on
  two cores reported both as proved equivalent. eqy proved the 188
  partitions of m70 in 276 s and the 508 partitions of m74 in 643 s. A
  copy of the allocation table whose oldest-way compare used
  ``YD_ALLOC_WAYS - 2`` failed in the ``set_victim`` partition, and the
  script exited 1.

Random state and reset
----------------------

Every flop that reset does not set starts from a random value, and every X
assignment takes a random value, through ``--x-initial unique``,
``--x-assign unique`` and ``+verilator+rand+reset+2``. Because ``make test``
passes no ``+verilator+seed``, the start values are the same in every run,
except where a list line gives one, as the three lines of ``top_par_clean``
do. Add ``+verilator+seed+<n>`` to a run to draw others. Each testbench with a
design under test starts with reset asserted, so its result must not depend
on these values.

Reset in mid-traffic is exercised in every unit testbench except
``regs_header``, ``wrappers`` and ``ref_model``, and at the top by
``top_reset_midtraffic``, ``top_first_cycle``,
``top_sys_reset_first_cycle``, ``top_tp_reset_outstanding``,
``top_tp_flush_outcomes``, ``top_tp_r2_r5``, ``top_tp_clear_reset``,
``top_tp_reset_record_map`` and ``top_md_reset_midtraffic``. After such a
reset the models are cleared with the design and every check continues.

Gate-level test
---------------

``make gls`` runs ``gls_stride_aggressive`` on the RTL and on the netlist of
``make synth`` (see Gate-level simulation in the implementation guide). In the
netlist run every flop starts at X, so the run shows logic that depends on
state that reset does not set. The register file test models start every
word and their read data at random data, because a macro holds arbitrary
words that the design has not written and masks. After the first reset
release they report an unknown enable or address (see Gate-level simulation
in the implementation guide for the rule). Note that the cell
models are pessimistic: a gate that receives one X on two paths gives X even
where its function does not depend on it. Synthesis merges a mask such as an
occupied bit into the logic behind it, so an X that the RTL masks can still
reach the outputs of the netlist. A check of a value read from the netlist
must therefore use ``!==``, because ``!=`` with an X operand is never true.

From the second falling clock edge after reset is released to the end of the run,
the test checks at every falling edge that ``err_irq_o`` is exactly 0 (with
``!==``, so X and Z fail as well as 1). It does not look at ``err_irq_o``
while reset is held, and its check of the outputs in reset covers
``pf_valid_o``, ``md_req_valid_o``, ``md_rsp_ready_o``, ``pready_o`` and
``pslverr_o`` only.

.. list-table:: Findings of the gate-level test
   :header-rows: 1
   :widths: 24 46 30

   * - Finding
     - Cause
     - Status
   * - The second prefetch (line 0x100004 of demand 3) left ``pf_o`` as X in
       cycle 73
     - The order positions of ``yd_pf_queue`` had no reset. In the cycle after
       the first push, the pick logic combined the level and slot fields of
       the 31 free positions, still X, with the occupied mask in reconvergent
       cells, so ``next_slot``, ``push_next`` and ``ram_rd_en`` went X and the
       register files read an unknown slot. The queue's RTL is unchanged
       since the last netlist run that passed, so only the synthesized logic
       changed.
     - Fixed. The order positions are reset with the occupied and slot masks
       (256 flops, 133 more standard cells in the flat run, 63 in the queue's
       unit build). Every prefetch now issues in order at its cycle.
   * - The compares of ISSUED1 and CONFIRMED1 used ``!=``, so an X count
       passed
     - Testbench
     - Fixed, the compares use ``!==``
   * - ISSUED1 reads back with bit 11 at X
     - Before the first reset the flops hold X, so the counter sweep writes
       unknown words into the counter register file, which the test models
       then held as X. After reset the zero flag masks such a word in the
       RTL, but in the netlist bit 11 of ``counter_sum`` comes from an AOI22
       and an AOI21 that both take that read data bit, so the masked X passed
       and was written back.
     - Fixed in the test models, which hold random data where a write
       before the first reset release is unknown. ISSUED1 and CONFIRMED1 read 59 and 53.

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
   * - Sample table
     - An allocation, a dead reset and an epoch close of an entry with a
       report on it 0, 1 and 2 cycles before.
     - ``sample_table``, ``top_sample_lane_stress``
     - counted
   * - Sample table
     - Back-to-back reports on one pair and on one entry, and both reports
       on one pair in one cycle.
     - ``sample_table``
     - counted
   * - Sample table
     - A flush under random traffic.
     - ``sample_table``
     - counted
   * - Sample table
     - Epoch close in the cycle of an issued and of a confirmed increment
       of its own entry.
     - ``top_close_same_cycle``
     - directed
   * - Sample table
     - Issue and confirmation reports in one cycle on at least half of
       10,000 cycles.
     - ``sample_table``, ``top_sample_lane_ahead``
     - counted
   * - Sample table
     - A dead reset and an allocation of another way of its set in one
       cycle.
     - ``top_sys_counters``
     - counted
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
   * - Evaluator
     - A THRESH write in each cycle from the one before a handover to the
       result, including both stages of every engine.
     - ``top_eval_thresh_stage``
     - counted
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
   * - Stride engine
     - A failing entry trained as a miss, and a failing waiting job dropped.
     - ``stride_engine``
     - counted
   * - Stride engine
     - A failing waiting job dropped in the cycle of a launch, and flipped
       words read back through the write registers and the bypass register
       without a check.
     - ``stride_engine``
     - directed
   * - Stream engine
     - Training on the third access of a region, with its first candidate
       in *n*\+3.
     - ``stream_engine``, ``top_stream_pages``
     - directed
   * - Stream engine
     - Frontier stopped at the region edge, upward and downward, on 4 KB
       and 2 MB pages.
     - ``stream_engine``, ``top_stream_pages``
     - directed
   * - Stream engine
     - Reversal, and degree raised and lowered between demands.
     - ``stream_engine``, ``top_stream_reversal``
     - directed
   * - Stream engine
     - 33 streams thrashing the 32 trackers, and the LRU victim.
     - ``stream_engine``, ``top_stream_thrash``
     - directed
   * - Stream engine
     - Training dropped on a full generation buffer.
     - ``stream_engine``
     - counted
   * - Stream engine
     - Engine clock stopped while the engine is idle.
     - ``stream_engine``
     - counted
   * - Stream engine
     - A failing tracker word allocated again in place.
     - ``stream_engine``
     - counted
   * - Stream engine
     - A flipped word read back through the write registers without a
       check.
     - ``stream_engine``
     - directed
   * - Spatial engine
     - Pattern rows read right after reset, before any update, over random
       RAM contents.
     - ``spatial_engine``, ``top_l5_pattern_unwritten``
     - directed
   * - Spatial engine
     - A pattern update meeting a prediction read of its bank, and an
       update dropped from a full buffer.
     - ``spatial_engine``, ``top_b4_column_walk``
     - counted
   * - Spatial engine
     - A younger update written past a blocked one.
     - ``spatial_engine``
     - counted
   * - Spatial engine
     - Training dropped on a full generation buffer.
     - ``spatial_engine``
     - counted
   * - Spatial engine
     - Counters saturating at 0 and 3, and a flush in the lookup and
       training cycles.
     - ``spatial_engine``
     - directed
   * - Spatial engine
     - A failing word on a hit and on a victim, a failing prediction read
       and a failing update read of a pattern row.
     - ``spatial_engine``
     - counted
   * - Temporal engine
     - Training dropped, and a dirty metadata line written back.
     - ``temporal_engine``, ``top_tp_full``, ``top_tp_writeback``
     - counted
   * - Temporal engine
     - Eight accesses outstanding while training goes on, and at a reset.
     - ``top_tp_full``, ``top_tp_flush_inflight``, ``top_tp_l1_disable``,
       ``top_tp_reset_outstanding``
     - directed
   * - Temporal engine
     - A flush that starts while a walk pushes candidates and a metadata
       read is outstanding.
     - ``top_tp_flush_random``
     - counted
   * - Temporal engine
     - Request backpressure and out-of-order responses on the metadata
       port.
     - ``top_tp_ooo``
     - counted (backpressure)
   * - Temporal engine
     - Unexpected response tags, also in the first cycle after reset.
     - ``temporal_engine``, ``top_tp_unexpected``,
       ``top_tp_reset_outstanding``, ``top_sys_reset_first_cycle``
     - directed
   * - Temporal engine
     - A response in the transfer cycle of the request with its tag, for
       reads and writes, with other accesses outstanding.
     - ``temporal_engine``
     - counted
   * - Temporal engine
     - Reserved ways holding random data that was never written by the
       block.
     - ``temporal_engine``, ``top_tp_r2_r5``
     - directed
   * - Temporal engine
     - Engine disabled with eight reads outstanding, then an ASID flush.
     - ``top_tp_l1_disable``
     - directed
   * - Temporal engine
     - The clear after reset: demands dropped behind a waiting pair, a walk
       and a demand at its edges, a second reset and an ASID flush during it.
     - ``top_tp_clear_drops``, ``top_tp_clear_first``,
       ``top_tp_clear_reset``, ``top_tp_clear_flush``
     - directed
   * - Temporal engine
     - A flush start while a walk waits on a metadata read, and a reset in
       each cycle around the record stage's map of a line.
     - ``top_tp_flush_walk_wait``, ``top_tp_reset_record_map``
     - directed
   * - Merge
     - Full candidate FIFO dropping an arrival, for every engine.
     - ``cand_merge``
     - counted
   * - Merge
     - Arrival into a full FIFO whose head is picked in the same cycle.
     - ``cand_merge``
     - random
   * - Merge
     - Same-cycle pick of an arriving candidate, lines formed at the edges of
       both page sizes, the sum of both engines' page cuts, level priority
       and round robin.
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
     - Confirmation in the issue handshake cycle of its line, one cycle
       before and one after, after 0, 3, 6 and 9 cycles of backpressure, and
       with another PC hash.
     - ``sandbox``, ``sandbox_queue``
     - counted
   * - Sandbox
     - Confirmation in the cycle its line is dropped from the queue.
     - ``sandbox``
     - counted
   * - Sandbox
     - Candidate of the line that its own survival drops from a full queue,
       into the dropped way and into a lower invalid way, beside a demand of
       the line, with the issue port ready instead, and beside a candidate
       of another line of a fully pinned set.
     - ``sandbox``, ``sandbox_queue``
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
   * - Queue
     - A push that outranks waiting lower-level entries, on the port two
       cycles after its push.
     - ``pf_queue``, ``top_queue_latency_waiting``
     - directed
   * - Queue
     - One issue in every ready cycle with a backlog and ready toggling.
     - ``pf_queue``, ``top_queue_ready_toggle``
     - directed
   * - Queue
     - Drop of the entry that is also the next pick.
     - ``pf_queue``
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
   * - Event counters
     - Every counter counting at least once.
     - ``regs``
     - counted
   * - Event counters
     - A read that meets the sweep's write of its word.
     - ``regs``
     - counted
   * - Event counters
     - Carry past 2\ :sup:`32` and wrap at 2\ :sup:`48`, with a high read
       after the low read of another counter. At the top no counter passes
       2\ :sup:`32`, so only the unit test reaches the carry.
     - ``regs`` (the high read after another counter's low read also in
       ``top_sys_counter_timing``)
     - directed
   * - Event counters
     - Clear while counting, and a clear write without ``PSTRB[0]``.
     - ``regs``, ``top_sys_counter_timing``
     - directed
   * - Event counters
     - Counter read in the first cycle after reset.
     - ``regs``, ``top_sys_reset_first_cycle``
     - directed
   * - Throttle
     - Window ends that lower, raise and hold the cap at 1 and at 9.
     - ``throttle``, ``top_sys_throttle``
     - counted
   * - Throttle
     - Both feedback ports on one engine in one cycle.
     - ``throttle``
     - counted
   * - Throttle
     - Unused shares exactly at the threshold and at half of it, and
       feedback in the window-end cycle.
     - ``throttle``
     - directed
   * - Throttle
     - A window of 0.
     - ``throttle``, ``top_sys_throttle``
     - directed
   * - Flush controller
     - A busy cycle restarting the quiet period, and reset during a flush.
     - ``flush_ctrl``, ``top_tp_flush_outcomes``
     - counted
   * - Flush controller
     - A second ASID change during a flush, a record in the clear cycle,
       and ``CTRL.FLUSH_EN`` cleared during a flush.
     - ``flush_ctrl``, ``top_tp_flush_outcomes``
     - directed
   * - Flush controller
     - ASID switch with metadata reads in flight.
     - ``top_tp_flush_inflight``
     - directed
   * - Clock gating
     - Each engine disabled under traffic, its gate closed once its work
       drains, and temporal disabled with reads in flight across an ASID
       flush.
     - ``top_engine_disable_gate``
     - directed
   * - Temporal engine
     - A response in the transfer cycle of a request with its tag, on reads
       and on writes, with other accesses outstanding.
     - ``top_md_rsp_same_cycle``
     - counted
   * - Top
     - Work on every port in the first cycle after reset.
     - ``top_first_cycle``
     - directed
   * - Event counters
     - A counter read that meets its failing word between the flip and the
       restart, four times.
     - ``top_par_counters``
     - counted
   * - Event counters
     - A counter clear between a flip and the restart of its word.
     - ``top_par_counters``
     - directed
   * - Sandbox
     - A failing pinned way under backpressure meets a demand of its line,
       then a candidate of its line and one of another line of its set.
     - ``top_par_sandbox_ways``
     - directed
   * - Sandbox
     - A failing tree in a full set with some ways pinned.
     - ``top_par_sandbox_tree``
     - directed
   * - Prefetch queue
     - A failing payload dropped by overflow, and one read for issue.
     - ``top_par_queue_payload``
     - directed
   * - Top
     - Two engines qualifying in one epoch: temporal with stride, and stride
       with spatial.
     - ``top_tp_priority``, ``top_two_engines_qualify``
     - directed
   * - Top
     - Every engine training on every demand in allocation bypass.
     - ``top_engines_bypass``
     - directed

Coverage
--------

Every build of ``make test`` counts line, branch and cover-point coverage, so
the suite runs once for both ``make test`` and ``make coverage``. The builds
add ``--coverage-line`` and ``--coverage-user`` to the flags above, and each
run writes its counts to ``build/test/coverage/<run>.dat``. In Verilator
5.052, ``--coverage-line`` counts every statement block as a line point and
every arm of an ``if``, ``else`` and conditional operator as a branch point
(page ``v_branch``). This is the branch coverage the version offers. The arms
of a ``case`` are counted as line points only. ``--coverage-user`` counts
every ``cover property`` and covergroup bin.

Run ``make test`` first, then ``make coverage``, which runs
``dv/scripts/coverage.py``. It merges the data of the last ``make test`` with
``verilator_coverage --write``, writes an lcov file and annotated sources to
``build/coverage/``, and counts the lines and branches of the files of
``rtl/yd_pf.f`` only. Testbench code, checkers and models are not counted.
The script prints each file's figures, the totals with and without the
exclusions, and every cover point by name with its hit count. Uncovered lines
and branches are listed in ``build/coverage/uncovered.txt``.

``make coverage`` fails when any of the following holds.

* Line or branch coverage after the exclusions is below 90%.
* A cover point was never hit. The misses are listed by name.
* An exclusion no longer reads as its recorded text or matches no point.
* A file of ``rtl/yd_pf.f`` outside ``rtl/pkg`` has no coverage data.
* A build failed, a run that passed wrote no data, or the last ``make test``
  ran a subset (``TESTS`` or ``UNIT_ONLY`` set). A run that failed and wrote
  no data is left out of the merge, and the script names it.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds every exclusion, one a line, with the
fields separated by tabs: the file, the first line, the number of lines, the
arm (``-`` for every point on the lines, or one branch arm such as ``if`` or
``else`` on the first line), the text of the first line, and the reason. The
script checks the text against the source, so an exclusion that an edit
moved fails the target until it is updated. Only points that no test can
reach are excluded, such as a ``default`` arm of a ``unique case`` whose
selector cannot take another value. Code that can never run is reported for
removal instead of being excluded.

Bound cover checkers
~~~~~~~~~~~~~~~~~~~~

The cover points come from two places. The units carry their own
``YD_COVER`` points. The checkers in ``dv/coverage/covers/`` add the points
of this plan, each in a module ``<unit>_cover`` with a ``bind`` into its
unit, so that a point counts in the unit test and in the top-level tests
alike. ``run_tests.py`` adds the checker of every unit that a build
contains. A point is reported as ``<module>.<name>`` with its hits summed
over every instance and run. Covergroups are read from the same data file,
because ``get_coverage()`` returns 0 in Verilator, but no checker holds one
at present, so every point is a ``cover property``.

.. list-table:: Cover checkers
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Points
   * - ``yd_intake_cover``
     - An ASID change with ``CTRL.FLUSH_EN`` set and clear, a repeated line
       with a new ASID dropped, records during a flush and in the clear
       cycle, and the first record after reset during a flush.
   * - ``yd_alloc_table_cover``
     - Every step of an epoch update (UI to IB -8 and held at MID, temporal
       held by another candidate, promotion of each engine,
       IA up, down, held at 5 and on NONE, IA 0 to UI and to IB 0, IB
       counting up and IB 0 held, UI to IB 0, revival, and no revival of an
       engine that reaches IB 0), three causes in one cycle, a dead reset
       that misses beside an epoch result, bypass routing of a blocked
       engine, and a partly disabled engine set.
   * - ``yd_sample_table_cover``
     - Confirmation, issue and filter reports with no entry, halving, an
       allocation with both reports, both reports found in one cycle, a dead
       reset with a full queue, a postponed close, a close with a filter
       report, a flush with reports, a demand whose counters are forwarded
       past the register file, and a queue head taken from the push
       register.
   * - ``yd_epoch_eval_cover``
     - A dead reset in the take cycle, at each engine and on the product,
       three different verdicts in one result, and temporal HIGH beside
       another HIGH.
   * - ``yd_spatial_engine_cover``
     - A flush in the lookup and training cycles.
   * - ``yd_spatial_pattern_cover``
     - Prediction reads of an unwritten and of a written pattern row.
   * - ``yd_cand_merge_cover``
     - A candidate of each engine at its push, all four in one cycle, a FIFO
       drop of each engine, an arrival into a full FIFO that pops, and a page
       cut of the stream engine and of the stride engine.
   * - ``yd_sandbox_cover``
     - Confirmation on the insert of its line with the same and another PC
       hash, an insert that evicts the confirmed way, a pinned hit that
       counts nothing, a hit on a used entry, confirmation in the issue and
       invalidate cycles of its line, a candidate of the dropped line into
       the dropped way and into a lower way, and duplicates of a queued and
       of an issued line.
   * - ``yd_pf_queue_cover``
     - Fills to the L2 and to the LLC.
   * - ``yd_throttle_cover``
     - Window ends that lower, raise and hold the cap at 1 and at 9, both
       ports on one engine, feedback in the window-end cycle, and a window
       of 0.
   * - ``yd_regs_cover``
     - A write with ``PSTRB`` = 0, an error response, reset in the access
       phase, and a transfer in the first cycle after reset.
   * - ``yd_flush_ctrl_cover``
     - Reset while idle, draining and clearing, a request right after the
       clear, and a busy cycle that restarts the quiet count.
   * - ``yd_temporal_engine_cover``
     - A record that meets a pending line held by a tracker slot, in the
       slot's write-back read phase and after it, and a flush start and a
       reset while the record stage maps a line.
   * - ``yd_temporal_walk_cover``
     - A flush start and a reset with the walk in its lookup, miss and read
       states.
   * - ``yd_temporal_tracker_cover``
     - A flush start and a reset with a slot in each phase, and all eight
       slots busy.
   * - ``yd_pf_cover``
     - An ASID switch with metadata accesses outstanding, the temporal
       engine disabled with eight outstanding, reset with accesses
       outstanding, a queue drop, a fully pinned set, a postponed close, a
       tag error and work on every port in the first cycle after reset,
       every engine training in bypass, backpressure on both request ports,
       an LLC fill under congestion, and a flush clear.

Results
~~~~~~~

The figures below come from the ``make test`` and ``make coverage`` of one
``.ci/run`` on a clean clone of this tree on two cores (run 3 in
``doc/implementation.rst``). Every run passed except the known failure
``top_sample_lane_stress``, which stops before Verilator writes its counts,
so its coverage is left out and the script says so.

.. list-table:: Coverage of the shipped RTL (``make coverage``)
   :header-rows: 1
   :widths: 28 36 36

   * - Measure
     - Without exclusions
     - With exclusions
   * - Lines
     - 2,672 of 2,697 (99.1%)
     - 2,672 of 2,677 (99.8%)
   * - Branches
     - 779 of 812 (95.9%)
     - 779 of 795 (98.0%)

The 20 lines and 17 branch arms excluded fall in three groups:

* the failure arms of simulation-only checks in the stream engine, the
  merge, the queue and the event counter sweep,
* the constant function that sizes the event counter pre-counters, which
  Verilator evaluates during elaboration,
* four ``if`` arms that end in ``return`` inside a function (the register
  clamp, the throttle count and the page checks of the stream and stride
  engines). Verilator 5.052 does not count such an arm, as a five-line
  function called with both outcomes shows, so these arms read as never
  taken whether or not they run.

The run counted 216 cover points (89 ``YD_COVER`` points in the RTL and
127 in the checkers) and hit all of them, the five added with the
same-cycle orders of the sandbox included (``cover_unpin_meets_confirm``,
``cover_reuse`` and ``cover_reuse_lower_way`` in ``yd_sandbox``,
``candidate_of_dropped_line`` and ``candidate_of_dropped_line_lower_way``
in ``yd_sandbox_cover``). The checker point
``confirm_in_invalidate_cycle`` had become unreachable with those orders,
because it read the used ways after the drop of the same cycle. It now
reads them before the drop, and the ``sandbox`` unit test places a demand in
the drop cycle of its line. Two bound
checkers
had named signals that the units no longer have, so Verilator had made
implicit nets of them and their points read random values. They now name the
sandbox's fresh bits and the engines' page cuts, and a test build fails on
an implicit net. The RTL point that
needed ``init_now`` in two cycles in a row could never be hit, because
``init_now`` follows a take only in a cycle without one, so it was replaced
by ``yd_temporal_engine.cover_take_back_to_back`` (takes in consecutive
cycles).

The checkers follow the split units. The walk points sit in
``yd_temporal_walk_cover``, so the former miss ``flush_in_walk_read`` of the
temporal checker is reported as ``yd_temporal_walk_cover.flush_in_walk_read``,
and the RTL point ``cover_own_slot_record`` as
``yd_temporal_walk.cover_own_slot_record``. A reset point counts a reset
asserted in the cycle after its state, because the asynchronous reset clears
the state before the next clock edge. The three misses of the run before the
restructuring, ``flush_in_walk_read``, ``reset_in_record_map`` and
``cover_own_slot_record``, and every other point of the temporal checkers
are now reached by directed phases of the temporal unit test.
