Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the design as it stands. Each line gives the reason. A failing
test named here is also listed in ``dv/known_failures.txt``, so it is reported
as ``KNOWN`` and does not fail ``make test``.

Failing tests
-------------

No test fails today. ``dv/known_failures.txt`` is empty.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Target
     - Best figure
     - Reason
   * - At most 60,000 standard cells after synthesis
     - 108,738 (``make synth``)
     - Over by 48,738. The sample table's flop counters cost about half of
       the logic (54,253 of 119,716 cells in a hierarchical run), ahead of the
       allocation table (19,039), the prefetch queue (15,658) and the sandbox
       (10,304). The counters make three reads and three writes a cycle, so
       they cannot move into one 1R1W register file as they are. Moving them
       needs several macros with a record of the current copy, or a
       serialized update port, and has not been done.
   * - Table activity at least 35% below bypass
     - not measured
     - Needs the trace set and the event counters, neither built.
   * - Confirmed over issued of 0.55, 90% of bypass coverage
     - not measured
     - Needs the trace set, not built.
   * - 90% line and branch coverage
     - not measured
     - The coverage target is not built yet.
   * - Place and route at both corners
     - not run
     - ``make pnr`` is not built yet. At 108,738 cells the block is past the
       size that routes whole in the machine's memory.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Feature
     - State
   * - Stream, spatial and temporal engines
     - Their merge inputs are held idle. Design review findings B3, B4 and L5
       and the temporal page rule apply to them and are untested.
   * - Metadata port
     - ``md_req_valid_o`` is held low. Every response is accepted and sets
       STATUS.MD_TAG_ERROR, because no tag is outstanding.
   * - Feedback and throttle
     - Feedback events are ignored and the degree caps are held at 9.
   * - ASID flush controller
     - The intake raises the flush request and drops that record, but nothing
       clears the tables. The intake history and the allocation table have no
       flush-clear port yet. Finding L1 is untested.
   * - Event counters
     - The counter addresses return PSLVERR. The units produce their event
       strobes, which are collected at the top and not yet counted.
   * - Engine clock gating
     - ``yd_clock_gate`` exists but no engine sits behind it.
   * - Trace set
     - Spike is not served as a Debian package here, so the RISC-V kernels
       cannot be run. The observation driver reads a plain text trace format.
   * - Gate-level simulation
     - The platform's Verilog models of the register file macros do not match
       their Liberty pins, so the synthesized netlist has not been simulated.

Known weaknesses
----------------

- The stride engine's generation buffer covers one PC at one demand a cycle.
  Two or more PCs at full rate and high degree can drop training in steady
  state (440 drops in 93,842 demands in ``top_throughput``). A dropped
  training makes the next demand of that PC look like a stride change, which
  restarts its generated count and re-sends lines that the sandbox then
  filters.
- A demand whose confirmation compare falls in the issue-handshake cycle of
  its line sees the entry still pinned. It marks the entry used and counts
  nothing, so that prefetch is never counted as confirmed.
- A candidate compared in the cycle its line is invalidated by a queue drop is
  dropped as a duplicate, and the line is then gone from both the queue and
  the sandbox.
- The page-drop event is one bit. Two engines dropping in one cycle would
  count once. Only the stride engine drives the merge today.
- A change of THRESH during an evaluation can give verdicts from either
  setting, engine by engine.
- The nine-epoch property is proved from the hand-over of each snapshot to the
  evaluator. The time a snapshot waits in the evaluation queue is not bounded
  by the proof, and the formal cover reaches only three evaluations.
- Mutant m24 survives and is proved equivalent to the original
  (``dv/mutants/equivalent.txt``).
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
