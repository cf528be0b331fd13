Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the design as it stands. Each line gives the reason. A failing
test named here is also listed in ``dv/known_failures.txt``, so it is reported
as ``KNOWN`` and does not fail ``make test``.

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
       most demands arrive before their prefetch is filtered. Confirmations
       come in about 1,300 cycles, so only about 1,000 cycles carry both
       reports. The scoreboard checked every snapshot count with no error,
       and every hazard class of the test (allocations, dead resets and
       closes landing on reported entries) was reached. The same lane stress
       passes in the ``sample_table`` unit test.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Target
     - Best figure
     - Reason
   * - At most 60,000 standard cells after synthesis
     - 85,052 flat, 92,410 in the hierarchical run (``make synth``)
     - Over by 25,052. Two attempts were made: the sample counters, the
       queued snapshot counts, the queue payload and the event counters went
       into register files, and each unit was then cut on its own (explicit
       decoders, payload registers without hold multiplexers, clock gates on
       the intake history and the merge FIFO slots). The units still over
       their shares are listed below, with the reason each page of the
       design specification gives. The next step would be clock gates on
       every group of flops that shares a write enable (tracker tags,
       allocation ways, sandbox sets, pattern row valid bits), because an
       ASAP7 flop has no enable and every held bit costs a hold multiplexer.
   * - 90% line and branch coverage
     - not measured
     - The coverage target is not built.
   * - Place and route at both corners
     - not run
     - ``make pnr`` is not built. At 85,052 cells the block is past the size
       that places and routes whole in the machine's memory.

.. list-table:: Standard cells per unit, hierarchical run of ``make synth``
   :header-rows: 1
   :widths: 30 18 14 14 24

   * - Unit
     - Standard cells
     - Macros
     - Share
     - Cause of the excess
   * - Allocation table
     - 17,967
     - 0
     - 12,000
     - 64 ways of tag, valid, LRU and four 5-bit states in flops, read by
       lookup, update and the tag port in one cycle
   * - Temporal engine
     - 14,014
     - 11
     - 5,500
     - Line tags, the tracker and the cache write data (the engine's Cost
       section)
   * - Spatial engine
     - 11,696
     - 5
     - 4,500
     - 512 row valid flops and 32 region tags in flops
   * - Sandbox
     - 10,152
     - 16
     - 7,000
     - Pin and used state per entry, compared in both banks every cycle
   * - Sample table
     - 8,826
     - 8
     - 6,000
     - Report lookups by PC hash, bank selection, forwarding and clears
   * - Stride engine
     - 6,442
     - 1
     - 3,500
     - Generation buffer and forwarding past its register file
   * - Stream engine
     - 6,144
     - 1
     - 4,500
     - 32 x 16-bit tag compares and the four-job generation buffer
   * - Prefetch queue
     - 4,766
     - 3
     - 5,000
     - within share
   * - Candidate merge
     - 3,411
     - 0
     - 3,000
     - FIFO slots fixed by the specified depth and content
   * - Registers, counters, throttle, flush
     - 4,817 (flush controller flattened into the top level)
     - 1
     - 4,000
     - 410 flops, 32 pre-counter adders and the pre-counter select
   * - Intake
     - 2,396
     - 0
     - 3,500
     - within share
   * - Epoch evaluator
     - 1,676
     - 0
     - 1,500
     - Two-stage compare of four engines

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Feature
     - State
   * - ``make pnr`` and ``make coverage``
     - Not built. The block is over the size that places and routes whole.
   * - Gate-level simulation
     - The platform's Verilog models of the register file macros do not match
       their Liberty pins, so the synthesized netlist has not been simulated.

Known weaknesses
----------------

- The stride engine's generation buffer covers one PC at one demand a cycle.
  Two or more PCs at full rate and high degree can drop training in steady
  state (266 drops in 93,222 demands in ``top_throughput``). A dropped
  training makes the next demand of that PC look like a stride change, which
  restarts its generated count and re-sends lines that the sandbox then
  filters.
- A demand whose confirmation compare falls in the issue-handshake cycle of
  its line sees the entry still pinned. It marks the entry used and counts
  nothing, so that prefetch is never counted as confirmed.
- A candidate compared in the cycle its line is invalidated by a queue drop is
  dropped as a duplicate, and the line is then gone from both the queue and
  the sandbox.
- A change of THRESH during an evaluation can give verdicts from either
  setting, engine by engine.
- The nine-epoch property is proved from the hand-over of each snapshot to the
  evaluator. The time a snapshot waits in the evaluation queue is not bounded
  by the proof, and the formal cover reaches only three evaluations.
- Mutant m24 survives and is proved equivalent to the original
  (``dv/mutants/equivalent.txt``). Mutants m33 and m37 survive and are
  waived (``dv/mutants/waived.txt``): m33 is equivalent on every reachable
  state but not provable with registers matched by name, and m37 needs a
  record that meets a pending metadata line in its write-back read phase,
  which the temporal unit testbench never reaches.
- The temporal engine's training is port-limited by design. In
  ``top_throughput`` (one record a cycle, every engine training) it drops
  42,120 of 93,222 demands, which the event counters report as its training
  drops.
- In the trace set the list kernel, an index-chasing loop over pages that no
  engine but the temporal one serves, makes 1.0% more table accesses with
  allocation than in bypass, and the gather kernel only 22.7% fewer (finding
  O4). The mixed-set target holds.
- The design specification does not say whether a temporal walk that the
  next trigger ends in the cycle it would read its first pair has read it.
  The temporal checker accepts both outcomes.
- The specification does not say whether a dead reset that loses to a
  same-cycle allocation of its entry counts in DEAD_RESET.
- The scoreboard does not predict the stride engine's table writes or any
  temporal table activity or training drop, and it keeps dead resets, epoch
  closes and postponed closes inside the model. ``top_sys_counters`` checks
  those counters against bounds only. PAGE_DROP stayed at zero in every top
  run.
- The clock gates themselves are not observed at the top. The tests show
  that an idle or disabled engine makes no table access, and the assertions
  in ``yd_pf`` check that a closed gate shows no candidate, activity or drop.
- The spatial unit testbench counts gated cycles but does not check that the
  outputs hold while the gate is closed. Three cover hits of the queue unit
  testbench are recorded inside directed tasks and cannot miss.
- ``top_tp_flush_random`` produces no temporal candidates, because its random
  streams never repeat a chain. Candidates across a flush are covered by
  ``top_tp_flush_inflight`` only. The reset test with accesses outstanding has
  4 of them, not 8.
- The flush controller's four quiet cycles assume that each engine's
  ``busy_o`` covers all its work from *n*\+2 on. This was not checked
  against each engine's design.
- The scan enables of the intake and merge storage gates default to 0 at the
  unit ports, so a unit testbench that leaves them open runs without scan.
- The two queue proofs run at 8 entries, not 32.
- ``.ci/run`` was timed on an 8-core machine only: 12 min 24 s of wall time
  and 3,760 s of processor time. On 2 cores it is estimated from the
  processor time at about 31 min or a little more, which is past the
  half-hour aim. It was not run on 2 cores.
- Two PCs alternating every cycle in a copy loop fall behind: their stride
  candidates trail the triggers, every prefetch meets its demand while still
  pinned, nothing is confirmed and both PCs end blocked after one epoch. With
  three idle cycles per iteration they reach IA 4.
- Lines that differ only above line bit 39 can share a sandbox tag (the fold
  of bits 49 to 40 into 39 to 6), so a copy between such buffers loses about
  half of its destination candidates as false duplicates.
- ``test_en_i`` also passes ``rst_ni`` straight through the reset
  synchronizer, for scan. The interface specification mentions only the
  clock gates.
