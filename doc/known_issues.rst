Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of release 1.0. Each line gives the reason. A failing test named here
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
       With two stride PCs at one demand a cycle the candidate path falls
       behind, dropped stride trainings restart the generated count, and
       most demands arrive before their prefetch is filtered, so only about
       1,000 cycles carry both reports. The scoreboard finds no count error.
   * - ``top_sys_throttle``
     - The test's own throttle model counts a feedback event in the cycle it
       is sent. ``yd_pf`` registers the feedback ports on entry, so the
       throttle counts the event a cycle later, and a THROTTLE_STATE read can
       find one event fewer than the model expects.
       ``top_sample_lane_ahead`` reaches both reports in the same cycle on
       8,218 of 10,000 cycles with lines issued ahead, and passes.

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
     - Setup met after clock tree synthesis (+1.18 ps at WC, attempt 2);
       hold -259.7 ps at WC in global routing (attempt 1). Not routed.
     - Two attempts were made on the release netlist (57,476 standard cells
       and 46 macros after the floorplan step, ``make pnr``), and neither
       reached detailed routing within its time. Attempt 1 used
       ``syn/config.mk`` as committed. Clock tree synthesis balanced the
       gated branches with 210 delay buffers, which took the insertion delay
       to 1,004 ps at WC with 731 ps of setup skew. After clock tree
       synthesis the worst setup slack was -62.08 ps at WC (total -961.75
       ps), on the APB read data outputs (``u_regs.read_q`` to
       ``prdata_o``), and the worst hold slack -563.68 ps at WC, on the
       observation inputs into the intake's gated record register
       (``obs_i`` to ``u_intake.demand_o``). The hold repair of global
       routing had reached -259.7 ps after more than 100 minutes and was still running when the figures were taken. Attempt 2
       turned the latency balancing off (``CTS_ARGS`` with
       ``-no_insertion_delay``) and lowered ``CORE_UTILIZATION`` to 35,
       because at 40 detailed placement could not place 353 tie cells at
       the macro pins. Setup then met after clock tree synthesis (+1.18 ps
       at WC), but hold fell to -570.80 ps at WC on the metadata response
       data written straight into the temporal cache's register files
       (``md_rsp_i`` to ``u_temporal_engine.u_cache``), which the repair
       could not fix without breaking the 1 ps of setup on the same paths.
       Peak memory stayed under 3 GB in both. The fixes are in the RTL:
       register the metadata response data before the cache write, take the
       observation record into ungated flops before the intake's gated
       group, register the APB read data path, and avoid clock gates nested
       under the engine gates so the tree is shallower.
   * - ``.ci/run`` within half an hour on two cores
     - 1,866 s (31.1 min)
     - Measured on a clean clone with an empty HOME, restricted to two cores
       (``taskset -c 0,1``, ``JOBS=2``), while two layout runs used the
       other six cores. On all eight cores, with the same layouts running,
       it took 1,248 s. It is under CI's limit of two hours. The largest
       parts are the top-level testbench build with coverage (about 650 s),
       ``make mutants`` (56 rows) and ``ib_release:cover`` (492 s), which is
       the next place to save time.

Units over their guide shares
-----------------------------

The block meets its budget of 60,000 standard cells (55,839 flat in
``make synth``), and the shares of the architecture are a guide. These units
are still over their shares in the hierarchical run of ``make synth``, whose
total (60,011) is higher than the flat figure because it optimizes each unit
alone.

.. list-table::
   :header-rows: 1
   :widths: 24 14 12 50

   * - Unit
     - Standard cells
     - Share
     - What is left
   * - Sample table
     - 8,044
     - 6,000
     - The counter banks: three readers each pick between two banks, a
       forward register and a pending clear for a 64-bit word.
   * - Temporal engine
     - 7,821
     - 5,500
     - The two 512-bit metadata data paths and the walk's registers.
   * - Spatial engine
     - 7,601
     - 4,500
     - 32 region tags compared in gated flops, 128 shared row valid flops
       with their zero-fill writes, and the two-job generation buffer. A
       clear sweep of the pattern history would save about 1,100 cells, but
       would drop spatial training for 128 cycles after every reset and
       lengthen every flush, so it was not taken.
   * - Registers, counters, throttle, flush
     - 4,537
     - 4,000
     - The 32 pre-counters and the throttle's 8 x 8 product, which clock
       gates do not reduce.
   * - Candidate merge
     - 3,200
     - 3,000
     - The 16 FIFO slots and the one-hot pick over 16 slots and four
       arrivals.

Known weaknesses
----------------

Design
~~~~~~

- The stride engine's generation buffer covers one PC at one demand a cycle.
  Two or more PCs at full rate and high degree can drop training in steady
  state. A dropped training makes the next demand of that PC look like a
  stride change, which restarts its generated count and re-sends lines that
  the sandbox then filters. Two PCs alternating every cycle in a copy loop
  fall behind in the same way: every prefetch meets its demand while still
  pinned, nothing is confirmed, and both PCs end blocked after one epoch.
- A demand whose confirmation compare falls in the issue-handshake cycle of
  its line sees the entry still pinned. It marks the entry used and counts
  nothing, so that prefetch is never counted as confirmed. Changing the
  same-cycle order needs the sandbox and the reference model changed
  together, which was not done.
- A candidate compared in the cycle its line is invalidated by a queue drop is
  dropped as a duplicate and counted in FILTER_DUP, and the line is then gone
  from both the queue and the sandbox.
- Lines that differ only above line bit 39 can share a sandbox tag (the fold
  of bits 49 to 40 into 39 to 6), so a copy between such buffers loses about
  half of its destination candidates as false duplicates.
- The temporal engine's training is port-limited by design. In
  ``top_throughput`` (one record a cycle, every engine training) it drops
  about 43,000 of 93,000 demands, which the event counters report as its
  training drops.
- In the trace set the list kernel, an index-chasing loop over pages that no
  engine but the temporal one serves, makes about 1% more table accesses
  with allocation than in bypass, and the gather kernel only about 23% fewer
  (finding O4). The mixed-set target holds.
- The merge no longer checks that a candidate lies in its trigger's page. A
  clamp fault in an engine would form a wrong line, which only the
  simulation assertions (``cand_within_page`` in the merge, ``CAND_PAGE`` in
  the scoreboard) would see.
- The units rely on a same-cycle read and write of one register-file address
  returning the old word. The ASAP7 register files are abstract macros whose
  views state no such rule, so the rule rests on the behavioural model of
  ``yd_ram_1r1w`` and the gate-level test models.
- The sandbox's replacement trees and the temporal engine's line states and
  map sit in register files with no reset. The trees are written in full
  before a set's four ways are all valid, and the temporal clear after reset
  writes every line state and map row before any is read.
- The enables of the temporal record and walk trigger fields come from the
  record stage's completion. They are not as shallow as the clocking rule
  asks, and are covered only by the timing of the clock-gate enable pins.
- The gated flop groups of the merge and the evaluator have no hold
  assertion.
- With ``test_en_i`` high outside reset every gated group loads new data
  each cycle, and the spatial engine's one-hot order assertion fires. Scan
  mode is not a functional mode, and only the register block and the
  spatial engine testbenches drive ``test_en_i`` high.

Verification
~~~~~~~~~~~~

- An allocation never discards a dead reset at the top, because the dead
  entry was just made the youngest way of its set. The DEAD_RESET rule for
  that collision is in the reference model and the allocation table's unit
  test, but no top-level test reaches it.
- The temporal checker's rule that a walk cut in its first read cycle writes
  nothing shows only when that walk had resumed (3 of 639 cut walks in
  ``top_tp_flush_random`` seed 1).
- In ``top_eval_thresh_stage`` the temporal engine issues nothing, so its
  verdict never shows in the states, and the spatial engine's shows in 0 to
  2 snapshots per write cycle.
- ``top_sys_counters`` checks ACTIVITY3 and TRAIN_DROP3 against the temporal
  engine's own strobes, because the temporal model is untimed. Every other
  counter is checked exactly against the reference model or the ports.
- The nine-epoch property is proved from the hand-over of each snapshot to
  the evaluator. The time a snapshot waits in the evaluation queue is not
  bounded by the proof.
- The two queue proofs run at 8 entries. ``queue_token:prove32`` was stopped
  after 13 minutes in its induction step, and the argument that the result
  carries to 32 entries is in ``doc/formal.rst``.
- Verilator 5.052 does not count an ``if`` arm that ends in ``return``
  inside a function, so those arms are excluded from the branch figure and
  their coverage is not measured.
- ``make gls`` runs one directed stride test with zero-delay cells (100 ps on
  flop outputs) and no timing checks. No unit netlist is simulated at gate
  level.
- The ports are timed against a virtual clock whose source latency is an
  assumed figure, which must be replaced by the real insertion delay of the
  clock tree at integration.
