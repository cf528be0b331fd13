Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the release candidate. Each line gives the reason. A failing test named here
is also listed in ``dv/known_failures.txt``, so it is reported as ``KNOWN``
and does not fail ``make test``. No entry is a data corruption, a candidate
lost outside a counted drop, or a hang.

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
   * - ``top_par_upsets``
     - Both seeds run to the end. Every parity report names a word that the
       testbench flipped, and the stride reports match the model's (186 in
       seed 1, 200 in seed 2). The sandbox way reports differ from the
       model's (830 against 818 in seed 1, 895 against 877 in seed 2). The
       scoreboard finds DUP errors (a line issued again while its sandbox
       entry lives), four in seed 1 and three in seed 2, and in seed 1 a
       sample count one below the model's in cycle 78016. The model keeps
       the entry of 107 (seed 1) and 116 (seed 2) flipped payload slots in
       another slot than the design. The causes have not been traced. The
       way report cases may lie in the model's rule that a used way's
       confirmation copy is not held, or in the design.


Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Target
     - Best figure
     - Reason
   * - At most 66,000 standard cells after synthesis for the block with
       parity
     - 66,590 flat in ``make synth`` on the present tree. The best figure
       with the present chain cuts was 66,294, on the tree before the
       allocation table's lookup output was narrowed.
     - The temporal engine registers its parity reports, which takes the
       error count in ``yd_regs`` off the end of its paths from the
       metadata port. In its unit build the registers add 153 cells, but in
       the flat synthesis every variant with them gave 66,294 to 67,196
       cells (nine runs of the flow's synthesis step on functionally equal
       variants), and every variant without them 65,461 to 65,834 (five
       runs). Registering only the line and slot reports gave 66,532. The
       cause of the flat growth was not traced. Without the registers
       ``make budget`` leaves 26 port bits of ``yd_temporal_engine`` and
       ``yd_regs`` without room (worst -357.3 ps, the line report's valid
       bit), so they are kept and the cell budget is missed.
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
   * - Unit-by-unit sign-off: every unit build with its port budget passes
       its ``make pnr`` report, and ``make assemble`` passes
     - Third attempt, on the tree with parity (commit ``96bdedc``): 4 of
       the 14 builds laid out pass, and ``make budget`` finds 70 port bits
       without room in ``yd_pf_queue``, ``yd_sandbox``, ``yd_regs`` and
       ``yd_temporal_engine``. ``yd_temporal_engine``, laid out on
       commit ``2a11f93`` with the engine as it is now, passes its report
       (setup +30.01 ps at WC, hold +4.56 ps at BC), while the budget of
       that commit leaves 78 port bits of four units without room, 13 of
       them the engine's (figures in ``doc/implementation.rst``). Second attempt, before
       parity (commit ``6a7202a``): 12 of 15 builds pass.
       ``yd_alloc_table`` misses setup at WC by 81.66 ps and hold at BC by
       0.51 ps, and ``yd_stream_engine`` and ``yd_stride_engine`` miss hold
       at BC by 50.14 and 51.09 ps. Every build routed with no unrouted net
       and no router DRC violation. First attempt: 3 of 15 passed.
     - Two attempts made before parity, so the miss is listed. With
       parity the chain of the queue's release, the sandbox and the parity
       error count leaves no budget (see Implementation under Known
       weaknesses). Both engines miss on one
       path from ``lookup_train_i`` to ``activity_o[1]``, whose skew the
       budget charges twice, and the allocation table's paths from its
       demand input to its routing outputs took more than the reserve,
       which was all that the budget's halfway split gave them. With the
       nets between units loaded, ``make budget`` on a later netlist with
       parity finds nets without room at any reserve (see Implementation
       under Known weaknesses).
       ``make assemble`` needs every build to pass, so it has run only in
       development mode on the builds that pass.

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
on this machine. The whole-block layout is therefore not repeated, and the
block is to be signed off unit by unit, as the requirements allow past
40,000 cells.

The two earlier attempts timed every port against a virtual clock whose
early and late latencies bracketed the tree at both corners. That asked
for about 400 ps of hold delay on each of some 1,400 port bits, and both
attempts stopped in clock tree synthesis at the flow's hold-buffer limit
(14,198 buffers, -245.8 ps left in attempt 2). The port model was replaced
for that reason.

Units over their guide shares
-----------------------------

Without parity the block met its budget of 60,000 standard cells (57,746
flat in ``make synth``). With parity on every table it gives 66,590 flat in
``make synth`` on the present tree, over the 66,000 allowed for the block
with parity (see Missed targets). The
shares of the architecture are a guide. The table
below holds the figures of the hierarchical run without parity, whose total
(61,483) is higher than the flat figure because it optimizes each unit
build alone. The unit figures with parity are in Register file parity
(Block synthesis), with a total of 69,938.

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
  about 43,600 of 93,400 demands, which the event counters report as its
  training drops.
- In the trace set the list kernel, an index-chasing loop over pages that no
  engine but the temporal one serves, makes about 0.5% fewer table accesses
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
- ``YD_PAR_QUEUE_RELEASE`` names the engine and location of each queue slot,
  which are now held in flops with no register file. The table never
  reports, and a flip armed for it is never taken and stays armed until it
  is cancelled.
- A sandbox way whose filter copy fails while it is pinned is reported only
  when a filter compare of its set finds it unpinned. If the queue drops its
  entry, or releases it after a failed payload, before such a compare, the
  way is invalidated by the queue and the failure is never reported. While
  it is pinned, every candidate of its set, of any line, is dropped and
  counted in FILTER_DUP.
- The filter and confirmation copies of a way are separate words, so one
  armed way flip, which goes into both copies, can give two reports and add
  two to PARITY_ERROR.COUNT.
- A failing queue payload word costs one cycle of the issue port, and its
  line is not prefetched. The candidate of that line can pass again once
  its way is invalidated.
- A temporal line dropped for a parity error is not written back, even when
  it is dirty, so the pairs recorded into it since its fill are lost. Its
  index keeps its map bit as it was, so an index that was filled empty and
  never written back is filled empty again on its next miss.
- Every allocation with a dirty metadata victim leaves a mark that holds
  further allocations, and the map reads of the record stage and the walk,
  for at least two cycles. For the triggers of one PC with every victim
  dirty, ``top_tp_rate_dirty_sweep`` takes every trigger at one record
  every 4 cycles at each measured latency (1 to 20 cycles). What the marks
  cost a walk that allocates, or the triggers of several PCs, has not been
  measured.
- A temporal victim whose write-back read fails its parity check is written
  to the L2 as an empty line, not left out as the outcome "dropped without
  write-back" reads. The empty write keeps the metadata format's rule that
  an index is written before it is read, and no pair of the victim reaches
  the L2.
- The temporal engine holds one failing line and one failing map row for
  their rewrite at a time. A second failing line or row found meanwhile is
  used as dropped or as zero but not held. It is reported when it is read
  again after the first rewrite. If an allocation or a fill rewrites that
  line's state first, its error is never reported. With one flip armed at a
  time this needs two failing words in flight at once.
- A pattern row of the spatial engine that fails only on prediction reads
  is not reported, because the report leaves with the rewrite and only an
  update rewrites a row. Such a row reads as zero on every prediction until
  an eviction of its PC and offset updates it, and a row that is never
  updated again is never reported.
- A waiting stride job that fails its parity check is dropped in the cycle
  in which it would start, and the engine then pushes no candidate for one
  cycle before the next waiting job starts. Without a parity error the
  output has no such gap.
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

- Unit synthesis with parity gave 3,659 standard cells for
  ``yd_stride_engine`` (share 3,500), 4,677 for ``yd_stream_engine`` (share
  4,500) and 8,139 with 10 macros for ``yd_spatial_engine``, with worst
  register to register slacks of 1,721, 1,717 and 1,599 ps at the slow
  corner before placement.
- The paths into PARITY_ERROR.COUNT are the worst of ``make synth`` at WC
  before placement (+345.9 ps from ``md_req_ready_i``, +687.9 ps from a
  metadata line state macro, with the macros at their WC Liberty copies),
  against +489.0 ps and +938.2 ps in the first run with parity, which
  timed the macros at the typical corner. None of the parity
  paths has been through placement or a layout.
- The prefetch queue's shared release read is addressed by ``take``, so
  ``pf_ready_i`` now reaches ``invalidate_loc_o`` and the per-engine
  ``evt_queue_drop_o``. In unit synthesis of ``yd_pf_queue`` the worst port
  to port path (``pf_ready_i`` to ``evt_queue_drop_o``) went from +693.4 ps
  to +507.4 ps. In the block this path goes on through the sandbox's
  compares, the queue's drop and the sandbox's invalidate into
  PARITY_ERROR.COUNT (see the chain below).
- In the same unit synthesis of ``yd_stride_engine`` the path from
  ``routed_i`` to ``par_inject_taken_o[1]`` (a push into the waiting-job
  file that carries a flip) misses the default port budgets of 1,000 ps on
  each side by 39.4 ps. ``train_drop_o``, which ends in the same launch
  decision, meets them by 91.2 ps. In the block the take ends a few gates
  later at the inject arm flop of ``yd_regs``. With its own budget from
  ``make budget`` the third layout attempt of ``yd_stride_engine`` met
  setup at WC by 2.88 ps.
- The WC and BC timing of the register file macros comes from copies of the
  typical Liberty files scaled by factors taken from the platform's
  standard cells (Timing constraints in ``doc/implementation.rst``), because
  the platform has no corner files for them. The macro figures of any
  corner are therefore estimates.
- The layout figures of the first two unit-by-unit attempts and of the
  whole-block runs were measured without the port drives and loads and
  with the macros at the typical corner at WC and BC. Only the third unit
  attempt has the present constraints.
- With parity the hierarchical netlist has a chain that crosses four unit
  boundaries in one cycle: from ``pf_ready_i`` through the queue's release
  to ``invalidate_loc_o``, the sandbox's compares to ``survivor_valid_o``,
  the queue's drop to ``invalidate_valid_o``, and the sandbox's invalidate
  to ``par_error_o`` and PARITY_ERROR.COUNT in ``yd_regs``. It misses by
  190 ps at WC in the hierarchical netlist before any crossing is charged
  (the flat netlist meets 320 MHz with +280.2 ps), and by 1,120.4 ps with
  S + W + RHO on each crossing, so ``make budget`` gives 70 port bits of
  ``yd_pf_queue``, ``yd_sandbox``, ``yd_regs`` and ``yd_temporal_engine``
  (its ``par_error_o`` bits into the same count) no room. The budget of
  those units cannot be met. A flop on the chain, for example on the error
  bits into ``yd_regs`` and between the queue's release and its drop, is
  the fix, and it changes the cycle of the parity reports and of the
  queue's drop, so it has not been made.
- The budgets of the three unit attempts were taken with the nets between
  units unloaded, while every unit build loads its outputs with 18 fF. A
  driving allowance therefore held no time for the output buffer that the
  load needs, 35.3 ps on the worst path of ``yd_flush_ctrl``. The third
  attempt's setup misses of ``yd_flush_ctrl``, ``yd_cand_merge`` and
  ``yd_throttle`` all end at outputs, and only the first was traced.
  ``make budget`` now loads every net between units with the same 18 fF.
  The synthesized netlist drives those nets from small gates without the
  buffer, so on the queue and sandbox loop the load costs about 100 ps per
  crossing. On the netlist of the budget figures in
  ``doc/implementation.rst``, which had room at RHO = 10 ps without the
  load, 60 port bits on the nets of 20 drivers have no room at any reserve.
  The worst is -485.0 ps on the loop between the queue's ``drop_armed_o``
  and the sandbox's ``survivor_valid_o``, and ``make budget`` fails. No
  unit has been laid out with the loaded budget.
- OpenSTA's ``write_sdc`` leaves out ``set_clock_gating_check``, so the
  margin of 50 ps for setup and 20 ps for hold on gates inferred on a clock
  net is in force only where ``syn/constraint.sdc`` is read itself (the
  flow's first step and ``make synth``). Every clock gate of the design is an
  ``ICGx1`` cell, whose own arcs time its enable in every step.
- The unit-by-unit sign-off has had two attempts on this tree (Unit-by-unit
  sign-off in ``doc/implementation.rst``). In the second every build routed
  with no unrouted net and no router DRC violation, and every build but
  ``yd_alloc_table``, ``yd_stream_engine`` and ``yd_stride_engine`` passed
  its report.
- ``yd_alloc_table`` misses setup at WC by 81.66 ps on the paths from its
  demand input through the lookup to ``lookup_route_o``, which pass through
  the unit without a flop. The budget of that attempt placed every boundary
  time halfway between A and R, which gives such a segment only its
  synthesized delay plus RHO (80 ps), and the layout adds more. The budget
  now gives every segment a share of the slack by the crossings before and
  after it (Port budgets of a unit build in ``doc/implementation.rst``). On
  the netlist of the budget figures the worst path from ``demand_i[112]``
  to ``lookup_route_o[7]`` gets 420.0 ps over its own delay, against
  343.9 ps from the halfway split without the load at RHO = 10 ps. The net
  of ``demand_i[112]`` has no room in that budget, and neither has
  ``lookup_route_o[23]``. The unit has not been laid out with the new
  budget.
- The hold budget charges S twice on a path that enters a unit through a
  port whose driver is itself reached first through a port. The driver
  promises its block arrival less S, because the skew was taken off where
  the path entered it, and the receiver takes S off that promise again,
  because the driver's own flop paths need it. When the receiver passes the
  data on to an output that its own flops reach first, and so promise the
  full block arrival, its through path must be 2 S slower than in the
  block. ``yd_stream_engine`` and ``yd_stride_engine`` miss hold at BC by
  50.14 and 51.09 ps on such a path (``lookup_train_i`` to
  ``activity_o[1]``), where the setup slack leaves the flow no room to add
  the delay. A receiver rule of the block arrival less S, with a check that
  the driver's flop paths still arrive no earlier than their own block
  arrival, removes the double charge, but the flow cannot repair that check
  unless the constraints carry it. Reported under that rule, ``yd_intake``'s
  flop paths to ``demand_o[112]`` arrive 30.79 ps early. The rule was
  therefore not kept. With the slack now shared by crossing counts, the
  segment from ``lookup_train_i`` to ``activity_o[1]`` gets 173.2 ps over
  its own delay at WC in ``yd_stream_engine`` and 174.4 ps in
  ``yd_stride_engine`` on the netlist of the budget figures, against 12.9
  and 14.0 ps from the halfway split without the load at RHO = 10 ps. No
  layout has tried whether the flow then adds the hold delay.
- Before parity the reserve RHO of 80 ps left the tightest nets, between the
  queue and the sandbox, 90.4 ps of slack, and the tightest setup slack
  after layout among the builds that passed was 5.52 ps at WC in
  ``yd_sandbox``. With parity those nets have no room (see the chain
  above).
- Without a top-level SPEF the ``clk_i`` net into each unit is only partly
  annotated, and the assembled check loses the wire from the unit's clock
  pin to its first cell. In the development run of ``make assemble`` on the
  twelve builds of the second attempt that pass, the reference flops arrived
  up to 20.33 ps earlier at WC (``u_sandbox``) and 17.83 ps at BC than in
  their unit reports. That run took each latency from the unit report and
  failed its own alignment check, although no path between the units
  failed. The check now takes each latency from the arrival in the
  assembled run, so every reference flop sits on the target, and it prints
  the lost wire of every unit. In the next run, on ``yd_reset_sync`` and
  ``yd_epoch_eval`` alone (commit ``903d1c8``), the lost wire was at most
  1.27 ps at WC and 1.21 ps at BC (``u_reset_sync``). The latency makes up
  the lost wire exactly only on the branch of the reference flop, and the
  lost wire of the large units has not been measured with the new check.
- ``make assemble`` has not been run on a complete set of routed unit
  builds, because not every unit passed. Its development runs on the builds
  that pass are described in ``doc/implementation.rst`` and are not a
  sign-off.
- No SPEF covers the top level, so OpenSTA annotates a net between units,
  ``clk_i`` included, only partly, and in the development run it gave the
  wire arcs of such nets no delay. The wire inside each unit from its pin
  to the first cell is lost with the top-level route. On the clock the
  latencies make it up (see above). On a data net W stands in for the lost
  delay on setup, and on hold nothing does.
- A unit layout needs up to about 3.8 GB. Fifteen unit layouts side by side
  with two threads each, beside simulations, ran the 24 GB machine out of
  memory once (the sample table's detailed routing was killed and
  restarted) and then needed a swap area.

Verification
~~~~~~~~~~~~

- The scoreboard of ``tb_sandbox_queue`` closes a sandbox entry only on a
  survivor or an invalidate, not when the filter scrubs an unpinned failing
  way. A copy of the testbench with a way flip armed in almost every cycle
  (not in the suite) fails its check that no line issues twice while its
  entry lives on all three seeds it was run with, around cycles 3,200 to
  4,200, although the Sandbox parity rule lets such a line pass again. The
  suite's own sandbox tests flip far less often and pass.
- The time of ``.ci/run`` on two cores has not been measured on the tree
  with parity. The run got through lint, elab, test, coverage and formal in
  1,496 s and stopped in ``make mutants`` when the disk of the machine
  filled with the build folders of other runs. Parity added tests and 20
  mutant rows, and the eight-core run took 1,001 s with a layout beside it,
  against 811 s on an idle machine before parity, so the two-core time may
  now be above the 60 minutes that the requirements set (3,115 s on the
  tree before parity).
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
- A stress of the ASID flush kept outside the tree (eight tracker slots
  filled with dirty-victim misses, latencies of 1 to 80 cycles, held and
  released responses) makes the temporal checker report 500 to 800 CAND
  and WRITE errors a seed, on this tree and on the tree before the mark's
  holds alike. The first CAND error traced is a gap of the checker: for a
  walk that ends before it pushes anything, it keeps no alternative word
  for a resume start, so it expects a fresh walk where the design resumes
  as the specification says. The WRITE errors were not traced.
- The latest cycles of the ASID flush's clear in the interface
  specification were derived from the RTL and compared with a stress run
  outside the tree (9,231 flushes, at most *n*\+18 and *t*\+14 against
  *n*\+20 and *t*\+17). No test in the tree checks them, and no bound is
  given for a parity error found during a flush.
- ``top_tp_reset_outstanding`` and ``top_md_rsp_every_cycle`` reach eight held
  accesses through back-to-back records, so they depend on which triggers the
  engine drops.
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
- ``top_par_stream_words``, ``top_par_spatial_words`` and
  ``top_par_spatial_pattern`` arm the stream and spatial tables with
  directed stimulus, with every read far enough from the last write that no
  word is forwarded, so the model's forwarding distances for these words
  are not met at the top level. No top-level test flips a pattern row at
  its first write, whose zeroed banks take the flip too.
- ``make gls`` runs one directed stride test with zero-delay cells (100 ps on
  flop outputs) and no timing checks. No unit netlist is simulated at gate
  level.
- In the netlist run of ``make gls`` the register file test models hold
  random data, not X, in every word that the design has not written (at
  power-on and wherever a write before the first reset is unknown). With X
  words the cell models pass an X that the RTL masks, because synthesis
  merges the counter block's zero-flag mask into the adder behind it. The
  netlist run therefore does not show a use of an unwritten register file
  word as X. It shows it only as a wrong value, as the RTL tests with random
  register file contents do.
- The top-level parity tests of the allocation states, sandbox ways and
  trees, queue payload, stride entries and stride jobs now run against the
  connected design, and every one of them passes. The later tests of the
  release copy, the stream and spatial words, the pattern rows, the demand
  state and the sandbox and queue words under backpressure and drops, and
  the tests of the sample counts, the queued counts, the temporal prev
  and walk words and the metadata map, line states and pair words, pass
  on seed 1 and run on that seed only. The model rules
  behind them (Parity checks in the verification plan) rest on choices the
  specification leaves open: the cycle in which an outcome acts, the slot
  of a push that meets a load, that a demand in the cycle of a failing
  count lane read keeps its count, and no report for a pinned failing way
  that leaves through a queue drop.
- A flip taken by a waiting stride job that is popped in the cycle after
  its push is never checked, because the job starts from the bypass
  register, as the design specification gives (Stride engine, Stride
  parity). The take is the only trace of it. ``top_par_stride_wait`` runs
  this case once and checks that the job pushes its candidate unreported.
- The temporal checker's rules for the metadata line states, pairs and map
  are untimed. It takes a failing line state or map row as read by the
  next trigger whose walk or recorded pair names it, and a failing pair
  word only as the first pair of a walk or in a write-back. It follows a
  failing pending line, or a flip taken by a fill, only where a test holds
  the allocation and tells it which write took the flip. It does not
  follow a failing word read later in a walk, a
  lookup that allocates a line and then ends without a push, a clean line
  that leaves the cache without a write-back while its index has lost its
  map bit, or a read cancelled by a flush.
- The flip ledger of the metadata tests accepts a line-state report only
  for a line that failed a read, but does not require a report for every
  read of a flipped line state. In ``top_par_md_chase_lines`` (seed 1,
  assertions off) the flipped state of line 43 was read in cycle 6462, a
  pair was written into the line in the next cycle, and the line was
  never reported. The temporal engine specification checks every read in
  the cycle after it, but also says that a word is checked beside its
  first use, and a read whose reader is ended in that cycle may have none.
  Which reading holds has not been decided, and the read has not been
  traced.
- The temporal engine specification holds one failing line at a time but
  does not say whether a line whose check falls in the cycle in which the
  waiting line is rewritten is held. The design holds it (for example line
  60 in cycle 1176 of ``top_par_md_chase_lines``, seed 1), and the flip
  ledger does not judge which line waits.
- ``top_par_md_unwritten`` requires that index A is never read. The
  metadata format also allows the engine to write A first and then read
  it, so a mend that does so fails that test although it meets the rule.
  The newer tests check only that no index is read before it is written.
- The queue release locations have no
  register file, and ``top_par_queue_release`` checks only that their flip
  is never taken and stays armed until it is cancelled.
- The temporal checker writes the walk word of a walk that ends on its own
  when the next trigger comes, not in the cycle the walk ends, so it cannot
  follow a flip taken by such a write. ``top_par_tp_walk`` arms the flip for
  the zero word of a missing entry instead.
- Random flips in the register-file models (``top_par_upsets``) are
  fed to the reference model for the stride entries, both sandbox way
  copies, the trees and the queue payload only. The model's rules for the
  sample counts, the demand and dead counters, the counts waiting for
  evaluation, the waiting stride jobs, the stream and spatial words, the
  pattern rows and the temporal prev and walk words act only on the write
  that takes an armed flip, and the testbench does not feed its flips of
  those tables to them. These tables and the metadata tables are therefore
  flipped only in ``top_par_upsets_all``, with the scoreboard and the
  temporal checker's model checks off. There only the reports, the parity
  registers, the interrupt and the recovery are checked, not the outcome
  of the rule.
- The allocation states take no random flips. Every held way holds an IA
  or IB state, and the system properties of ``yd_pf_props`` take the stored
  states of the lookup copy as the PC's states. A parity-bit flip of a held
  way in the lookup copy, which the design routes as all UI as the rule
  asks, fired ``blocked_lookup_trains`` (``top_par_upsets`` seed 1, flip in
  cycle 3790, failure in cycle 3844). A data-bit flip of either copy fires
  the allocation table's ``state_copies_agree``. The properties have to
  learn the parity rule before this table can take random flips.
- Both upset tests run with every design assertion off (``$assertoff``),
  because Verilator cannot switch off single assertions, and these fired on
  flips that the design is expected to handle: ``state_copies_agree`` of
  ``yd_alloc_table``, ``pick_payload_ready`` of ``yd_pf_queue`` (a payload
  flip in cycle 1577 of seed 1), ``filter_word_forwarded`` of
  ``yd_sandbox`` (a filter-copy flip in cycle 59 of seed 2) and
  ``ahead_in_range`` of ``yd_stream_engine`` (a stream word flipped in
  cycle 1456 of ``top_par_upsets_all``, failure in cycle 1466). The first
  three compare a stored word with a registered copy of it. The last checks
  a field of the read word on a hit, so it may show a failing word taken as
  a hit, and it has not been traced.
- A flip is made only where no file of its table touched the address in the
  last eight cycles, and a queue payload or a waiting stride job only before
  its first read, because the model follows the design's reads and writes
  to within a few cycles but not exactly. Flips next to an access, and
  flips of words read and held ahead of their use, are therefore not
  tested.
- The reference model gives a survivor push the lowest slot free after
  the load and drop, and the design uses another slot in places (151 of
  240 payload flips in ``top_par_upsets`` seed 1). The model therefore
  finds a flipped payload by its line and PC hash, and the test fails at
  its end when any flip landed in a slot other than the model's.
  ``top_par_queue_payload`` and ``top_par_queue_drops`` take their expected
  report index from the model's slot and pass because the two agree in
  their scenarios.
- In ``top_par_upsets_all`` none of 67 flips of the waiting stride jobs
  was reported, and 1 of 76 flips of the stream words. Whether these
  words are rewritten before their next read or read unchecked has not
  been traced.
- The model cannot tell which of several close writes of a table carries a
  flip, so every parity test causes exactly one write after arming. No test
  arms a flip under random traffic for a table other than the event
  counters.
- ``top_par_counters`` finds the failing counter word by reading ten
  counters after each take, so a round meets it only by chance. Seed 1
  needed 30 rounds for the four hits the test asks for.
- ``top_par_clean`` starts from three sets of random register-file
  contents, one for each of its list lines (``+verilator+seed`` 1 to 3), so
  the rule that a word never written since reset never reports is shown for
  those three sets only.
- The temporal parity outcomes are tested in the engine's unit testbench
  with one directed flip of each table through ``par_inject_i``: a prev
  word, a walk word, line state 1 and map row 1 as the sweep writes them,
  the pairs of a line filled by a read response and read by a walk, and a
  recorded pair found in a write-back read. At the top level only
  ``top_par_tp_prev``, ``top_par_tp_walk``, ``top_par_md_map``,
  ``top_par_md_lines`` and ``top_par_md_slots`` arm a temporal table through
  ``PARITY_INJECT``, each with one directed flip on seed 1. The temporal tables take random flips only in
  ``top_par_upsets_all``, where the outcome is not checked. No top-level test
  reaches a failing pending line, a failing write-back read (the empty
  line) or a failing pair word after the first pair of a walk. The failing
  map row of ``top_par_md_map`` has one bit set, whose index is no longer
  cached.
- The parity outcomes of tables 0 to 3 are checked in the ``alloc_table``
  and ``sample_table`` unit tests, which arm flips through the units'
  ``par_inject_i``. At the top level ``top_par_alloc_state``,
  ``top_par_sample_counts``, ``top_par_demand_state`` and
  ``top_par_sample_queue`` write PARITY_INJECT for tables 0 to 3. Tables
  1 to 3 take random flips only in ``top_par_upsets_all``, where the
  outcome is not checked, and table 0 takes none.
- The counter parity tests reach a failing word only through the inject
  register. The flip of one counter word is observed at the register file's
  write port by ``tb_regs``, whose model then follows the restart. The
  random flips of ``top_par_upsets`` reach the counters, but that test
  checks only their reports, not the restarted counts or PSLVERR.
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
- A metadata response in the transfer cycle of the request with its tag (a
  latency of zero, which the L2 must not use) is judged against the
  accesses outstanding at the start of that cycle and dropped as an
  unexpected tag (interface specification, Metadata port). The
  ``temporal_engine`` unit test and ``top_md_rsp_same_cycle`` drive it. The
  metadata responder of the other top-level tests holds request ready low in
  the cycle of an injected response, so they never meet the case.
- The spatial engine's entry, recency and waiting-job gate enables pass
  through the drop decision after the pattern read, about a dozen gates
  after its flops. They come from flops, but are deeper than the few gates
  that the clocking rule aims at, and only the clock-gate timing checks
  cover them.
