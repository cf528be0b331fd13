Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the release candidate. Each line gives the reason. A failing test named here
is also listed in ``dv/known_failures.txt``, so it is reported as ``KNOWN``
and does not fail ``make test``. No entry is a data corruption, a candidate
lost outside a counted drop, or a hang, except ``top_md_rsp_same_cycle``,
whose metadata corruption needs an L2 that answers a request with a latency
of zero.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``top_sample_lane_stress``
     - The test wants issue and confirmation reports in the same cycle on at
       least 5,000 of its 10,000 cycles, to stress both sample-table lanes.
       With two stride PCs at one demand a cycle the candidate path (one
       candidate a cycle) falls behind, and most demands arrive before their
       prefetch is issued. Only 1,367 cycles carry both reports, and 1,683
       carry a confirmation. The stride entries now train on every demand,
       but the candidate path's rate is the same. The scoreboard finds no
       count error.
       ``top_sample_lane_ahead`` reaches both reports in the same cycle with
       lines issued ahead, and passes.
   * - ``top_engine_disable_gate``
     - The test follows the rule that a disabled engine's gate stays closed
       once its work and any flush have drained. On this tree the gate
       enable of a disabled stream, stride or spatial engine still goes high
       with every registered record, because the record term of the engine
       enable does not depend on ``CTRL.ENGINE_EN`` (see Design below). In
       seed 1 the enable was high in 2,002, 2,001 and 1,999 of the 3,023
       watched cycles of the three engines, with ``busy_o`` low, no routed
       training and no flush, while their table activity and ``ACTIVITY``
       counters stayed still. The temporal rounds, with and without reads
       in flight across an ASID flush, met the rule, and the scoreboard,
       the temporal checker and the metadata responder found no error.
   * - ``top_md_rsp_same_cycle``
     - The test follows the rule that a metadata response transferred in
       the same cycle as a request with its tag is an unexpected tag,
       because no access with that tag is outstanding at the start of the
       cycle. On this tree the block judges the tag in the next cycle, so it
       takes the response as the request's answer. In seed 1 the first such
       response (a read, tag 5, cycle 2606) gave no tag error, and
       ``MD_TAG_ERROR`` read 0 where 1 was expected. The block then made a
       new request with tag 5 while the responder still held the first one
       outstanding, the request's own response counted as the tag error,
       and the changed line taken as the read's data was later written back
       with successors never trained. The twelve responses gave 19 failures
       of the rule, and the temporal checker (85) and the responder (72)
       reported errors from the cycle after the first one on.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Target
     - Best figure
     - Reason
   * - Place and route of the whole block at 320 MHz, no negative setup or
       hold slack at WC and BC, every net routed, no DRC violation
     - With the reference-pin port model, in two runs: no setup violation
       and hold repaired to the 20 ps margin after clock tree synthesis
       (1,853 buffers in the second run) and global routing (1,502
       buffers, worst hold +17.0 ps, worst setup +304.8 ps at WC), no
       routing overflow. The second run's detailed routing left 23,769
       violations after its first iteration. Neither run finished.
     - See Whole-block layout below.
   * - Clock tree of the whole block at about 100 ps of skew at WC on
       placement parasitics
     - 207.07 ps at WC and 158.00 ps at BC (``-macro_clustering_size 2``);
       211.35 and 163.17 ps with the flow's default options
     - Eleven clock tree passes of the placed block with different options
       of the flow's clock tree synthesis all ended between 207 and 410 ps
       at WC (``doc/implementation.rst``). The skew sits inside the
       ungated tree as well (592 to 744 ps at WC across the 3,010 sinks
       outside any gate), so it is not only the gated branches. No gate was
       resized or split, and the flow's default options are kept.

Whole-block layout
~~~~~~~~~~~~~~~~~~

Two whole-block runs were made with the reference-pin port model, and
neither reached the sign-off report. Both went through clock tree synthesis
and global routing with no setup violation, with hold repair well within
the flow's buffer limit and no routing overflow. The first was stopped in
the pin access of detailed routing to free the machine. The second, on the
current RTL, spent 91 minutes in the first iteration of detailed routing,
which left 23,769 violations, mostly end-of-line keep-out, shorts and
spacing on M2 and M3. It was stopped at 10% of its second iteration,
because it could not finish within the working time
(``doc/implementation.rst``). Whether the router
clears those violations is not known. Its memory reached 22.9 GB with six
threads, so the run needs a swap area on a 24 GB machine.

A whole run takes about 27 minutes to placement, 8 for clock tree
synthesis, 37 for global routing and more than two hours for detailed
routing, so it does not fit one working session beside the other checks
on this machine. The unit-by-unit sign-off that the requirements allow
past 40,000 cells was not run with the port budgets either (see
Implementation under Known weaknesses), so the block has no layout
sign-off.

The two earlier attempts timed every port against a virtual clock whose
early and late latencies bracketed the tree at both corners. That asked
for about 400 ps of hold delay on each of some 1,400 port bits, and both
attempts stopped in clock tree synthesis at the flow's hold-buffer limit
(14,198 buffers, -245.8 ps left in attempt 2). The port model was replaced
for that reason.

Units over their guide shares
-----------------------------

The block meets its budget of 60,000 standard cells (57,746 flat in
``make synth``), and the shares of the architecture are a guide. These units
are over their shares in the hierarchical run of ``make synth``, whose total
(61,483) is higher than the flat figure because it optimizes each unit
build alone.

.. list-table::
   :header-rows: 1
   :widths: 24 14 12 50

   * - Unit
     - Standard cells
     - Share
     - What is left
   * - Temporal engine
     - 8,953
     - 5,500
     - The two 512-bit metadata data paths, now with a 516-bit response
       register and a 512-bit write data register in front of the port.
   * - Sample table
     - 7,280
     - 6,000
     - The counter banks: three readers each pick between two banks, a
       forward register and a pending clear for a 64-bit word.
   * - Spatial engine
     - 7,597
     - 4,500
     - 32 region tags compared in gated flops, 128 shared row valid flops
       with their zero-fill writes, the two-job generation buffer and the
       hold multiplexers of the conflict buffer.
   * - Registers, counters, throttle, flush, reset synchronizer
     - 4,787
     - 4,000
     - The 32 pre-counters, the throttle's 8 x 8 product and the registered
       APB inputs and response.
   * - Candidate merge
     - 3,480
     - 3,000
     - The 20 FIFO slots (a fifth slot per engine lets the free slot load
       on every arrival) and the one-hot pick.
   * - Stream engine
     - 4,537
     - 4,500
     - The one-hot next victim kept in flops for the tag gate enables.

Known weaknesses
----------------

Design
~~~~~~

- Two stride PCs at one demand a cycle load the candidate path (one
  candidate a cycle) to its full rate, so the backlog of every page start
  never drains. The stride entries keep training, and the lines of a dropped
  generation job are made up by the next demand of the PC, but many
  prefetches issue after their demand, and the epoch verdicts then take the
  PCs out of IA (``top_copy_loop`` at gap 0, ``top_stride_two_pc`` in
  allocation mode).
- Lines that differ only above line bit 39 can share a sandbox tag (the fold
  of bits 49 to 40 into 39 to 6), so a copy between such buffers loses about
  half of its destination candidates as false duplicates.
- A temporal trigger whose pair line is reserved for another index holds the
  record stage until that allocation completes, and every temporal demand
  meanwhile is dropped. While the L2 holds the responses of that allocation,
  the engine therefore takes no trigger and can stay below eight accesses
  outstanding. ``top_md_rsp_every_cycle`` met this when a held round's
  triggers shared a cache line with the last trigger of the round before.
- The temporal engine's training is port-limited by design. In
  ``top_throughput`` (one record a cycle, every engine training) it drops
  about 50,700 of 93,500 demands, which the event counters report as its
  training drops.
- In the trace set the list kernel, an index-chasing loop over pages that no
  engine but the temporal one serves, makes about 1% fewer table accesses
  with allocation than in bypass, and the gather kernel about 21% fewer
  (finding O4). The mixed-set target holds.
- The merge no longer checks that a candidate lies in its trigger's page. A
  clamp fault in an engine would form a wrong line, which only the
  simulation assertions (``cand_within_page`` in the merge, ``CAND_PAGE`` in
  the scoreboard) would see.
- The sandbox's replacement trees and the temporal engine's line states and
  map sit in register files with no reset. The trees are written in full
  before a set's four ways are all valid, and the temporal clear after reset
  writes every line state and map row before any is read.
- ``yd_ram_1r1w`` stores and checks parity, but only the event counters,
  the allocation states and the three sample table tables (tables 0 to 3
  and 18) enable it, so no register file error of tables 4 to 17 is detected
  in the block. Their report, take and inject entries are tied off in
  ``yd_pf`` (Register file parity, Reporting and injection), and a flip armed
  for one of them stays armed. Until each unit connects ``rd_error_o``,
  slang reports the 16 open error outputs in both lint reads, and the
  Verilator lint waives the missing port by name, which would also hide a
  forgotten connection on a table with parity.
- A table read by several readers in one cycle can find two failing words in
  that cycle: the two allocation state copies on different sets, or the two
  count lanes and the snapshot on different entries. Every failing word gets
  its outcome, but the unit has one report per table, so PARITY_ERROR.COUNT
  adds one and the record names the lookup copy's set or the first lane's
  entry (Register file parity, Reporting and injection).
- A queued snapshot whose row fails parity is dropped, and its entry's
  counts and epoch restart only while the entry holds the snapshot's PC. The
  queue follows that through the allocations of the entry that it sees on
  ``alloc_i``. A head lost after a flush invalidated its entry, and before a
  new allocation of it, restarts the invalid entry, which is harmless because
  the entry's next use follows an allocation that clears it again.
- A snapshot pushed into an emptied queue is offered from the push register
  for one cycle. If its row carries a flipped parity bit and the evaluator
  does not take it in that cycle, it is read from its row in the next cycle
  and dropped, so ``snap_valid_o`` falls without a take or a discard. The
  evaluator and the flush controller accept that, and the queue's stability
  assertion allows it.
- ``PARITY_ERROR.INDEX`` holds the word address only, so an error in one of
  several copies of a table (a sandbox way, a pattern bank, a metadata slot)
  does not say which copy failed.
- The APB input flops have no reset and load during reset, so that a setup
  phase in the last cycle of reset or an access held through reset is taken
  in the first cycle after it. A master that drops such a transfer at reset
  must leave the bus idle before the last cycle of reset.
- With ``test_en_i`` high outside reset every gated group loads new data
  each cycle, and the spatial engine's one-hot order assertion fires. Scan
  mode is not a functional mode. Of the unit testbenches only the register
  block and the spatial engine testbenches drive a unit's ``test_en_i``
  high, besides the wrapper test of the reset synchronizer and the clock
  gate, and no top-level test does.
- An enabled stream, stride or spatial engine keeps its engine gate open
  for every record, also when every PC blocks it, because its table is read
  in the routing cycle and the gate cannot wait for the lookup's train bit.
  Only its group gates close. A disabled engine's gate closes once its work
  drains.

Implementation
~~~~~~~~~~~~~~

- The block has not been synthesized since parity was enabled on tables 0
  to 3. Unit synthesis of ``yd_alloc_table`` and ``yd_sample_table`` puts the
  increase at 2,315 standard cells and seven 64 x 64 macros, which the last
  block figure of about 57,900 cells and the limit of 66,000 leave room for,
  but the block count itself is not measured.

- OpenSTA's ``write_sdc`` leaves out ``set_clock_gating_check``, so the
  margin of 50 ps for setup and 20 ps for hold on gates inferred on a clock
  net is in force only where ``syn/constraint.sdc`` is read itself (the
  flow's first step and ``make synth``). Every clock gate of the design is an
  ``ICGx1`` cell, whose own arcs time its enable in every step.
- The port budgets of finding D2 in ``doc/design_review.rst`` are written
  by ``make budget`` and taken by ``make pnr`` of a unit given
  ``YD_TREE_SKEW``, but the unit-by-unit sign-off has not been run with
  them. Only ``yd_epoch_eval`` was laid out with a budget, at an assumed
  skew of 200 ps, and it failed in clock tree synthesis, where hold repair
  on outputs with a minimum delay of -260 ps reached the flow's buffer
  limit. Without ``YD_TREE_SKEW`` a unit still gets 1,000 ps on every port,
  and a unit that passes that way is not signed off.
- The budget lowers the minimum delays on both sides of a net by the full
  skew, so both units are asked for the hold margin of the skew, and an
  output budget holds the clock uncertainty that the unit build applies
  again. Its minimum delays are WC figures, which are optimistic for the
  unit's hold checks at BC by the difference of the two corners on the
  neighbouring unit's path.
- The hierarchical run of ``make synth`` now keeps every unit build,
  ``yd_flush_ctrl`` and ``yd_sample_table`` included, but ``make budget``
  has not been rerun on that netlist.
- 197 cells of glue logic (the feedback and congestion input registers
  among them) still sit directly in ``yd_pf`` and belong to no unit build,
  so the coverage check of ``make synth`` and ``make assemble`` fails on
  this tree.
- ``make assemble`` has been run only on ``yd_throttle`` and
  ``yd_flush_ctrl``, the two unit builds laid out on this tree, in its
  development mode. In that run the glue flops of ``yd_pf``, which have no
  clock tree, failed hold at BC by up to 21.19 ps into ``yd_throttle``.
- No SPEF covers the top level, so OpenSTA annotates a net between units,
  ``clk_i`` included, only partly, and in the development run it gave the
  wire arcs of such nets no delay. The wire inside each unit from its pin
  to the first cell is lost with the top-level route, and the reference
  pins arrived up to 1.06 ps earlier than in the unit reports. W stands in
  for the lost delay on setup. On hold nothing does.

Verification
~~~~~~~~~~~~

- Of the clock gates, only the spatial engine's is tested with a reset
  that starts low and never falls (its unit test). The top-level testbench
  gives the reset a falling edge, so no top-level test opens a gate in
  that first reset (finding A3).
- The reference sink's fallback to a clock gate's ``CLK`` pin and the
  SDC's error when it finds no sink have not been met by any run, because
  no unit whose flops are all gated has been laid out alone (finding D1).
- An allocation never discards a dead reset at the top, because the dead
  entry was just made the youngest way of its set. The DEAD_RESET rule for
  that collision is in the reference model and the allocation table's unit
  test, but no top-level test reaches it.
- The temporal checker's rule that a walk cut in its first read cycle writes
  nothing shows only when that walk had resumed (3 of 639 cut walks in
  ``top_tp_flush_random`` seed 1).
- In ``top_eval_thresh_stage`` the spatial and temporal engines issue
  nothing, so their verdicts never show in the states. The stream and
  stride verdicts show in 2 or 3 of the 4 snapshots of each write cycle
  (seed 1 on this tree).
- ``top_sys_counters`` checks ACTIVITY3 and TRAIN_DROP3 against the temporal
  engine's own strobes, because the temporal model is untimed. Every other
  counter is checked exactly against the reference model or the ports.
- The nine-epoch property is proved from the hand-over of each snapshot to
  the evaluator. The time a snapshot waits in the evaluation queue is not
  bounded by the proof.
- The two queue proofs run at 8 entries. ``queue_token:prove32`` was stopped
  after 13 minutes in its induction step, and the argument that the result
  carries to 32 entries is in ``doc/formal.rst``.
- The ``sat`` strategy of the installed eqy finds no trace at all in a
  partition that holds a register, so it passes any change to that register.
  A small register whose next value was inverted passed with it, and so did
  the reset-value mutant m50. The small register fails with the ``sby``
  strategy, which ``prove_equiv.sh`` therefore uses. m50 has not been run
  with ``sby``.
- Verilator 5.052 does not count an ``if`` arm that ends in ``return``
  inside a function, so those arms are excluded from the branch figure and
  their coverage is not measured.
- ``make gls`` runs one directed stride test with zero-delay cells (100 ps on
  flop outputs) and no timing checks. No unit netlist is simulated at gate
  level. Its check that ``err_irq_o`` is known and low out of reset has not
  been run, because the block netlist was not rebuilt after the parity
  registers were added.
- The parity outcomes of tables 0 to 3 are checked in the ``alloc_table``
  and ``sample_table`` unit tests, which arm flips through the units'
  ``par_inject_i``. No top-level test writes PARITY_INJECT for these tables,
  so the path through ``yd_regs`` and ``yd_pf`` and the outcome at the ports
  are not simulated, and the top-level tests only check that no error is
  reported without injection. No test flips a stored data bit of these
  tables with ``+ram_upset_rate``.
- The counter parity tests reach a failing word only through the inject
  register. The flip of one counter word is observed at the register file's
  write port by ``tb_regs``, whose model then follows the restart. No test
  flips a stored bit with ``+ram_upset_rate``.
- At power-on the testbench holds ``rst_ni`` low from 1 ns and gives the
  first clock edge at 5 ns. Verilator starts the reset synchronizer's flops
  at random values, so when they start low no falling edge reaches the
  flops behind them, and ``pready_o`` and ``prdata_o`` show their random
  start values until the first edge applies the reset. The flops have
  asynchronous resets, which act at once on silicon and in the gate-level
  run, so this is a simulation effect, and the testbench's reset check
  skips that first edge.
- ``top_stride_two_pc`` runs in allocation bypass. At one record a cycle
  from two stride PCs, generation falls behind at every page start, many
  prefetches issue after their demand, and the epoch verdicts take the PCs
  out of IA, which the specification allows. The test checks the training
  of every demand, the order of each PC's lines and the counted generation
  drops, but not that both PCs stay aggressive.
- The metadata responder holds request ready low in the cycle in which it
  injects a response with an unexpected tag, so that no request taken in
  that cycle shares its tag. Only ``top_md_rsp_same_cycle`` drives a
  response in the transfer cycle of the request with its tag (a latency of
  zero, which the L2 must not use). The block judges a response's tag in
  the cycle after its transfer, so it takes such a response as the
  request's answer, and the test fails on this tree (see Failing tests).
  The interface specification does not yet give the outcome of such a
  response.
- The spatial engine's entry, recency and waiting-job gate enables pass
  through the drop decision after the pattern read, about a dozen gates
  after its flops. They come from flops, but are deeper than the few gates
  that the clocking rule aims at, and only the clock-gate timing checks
  cover them.
