Yardarm-PF design specification
===============================

Yardarm-PF decides, per instruction, which of its four prefetch engines may
train on a demand and how far ahead each may run. A PC-indexed allocation
table holds a state for every engine and turns it into a routing identifier
for each demand. The engines' candidates are merged, filtered through a
sandbox that also confirms useful prefetches, queued and issued to the L2. A
sample table counts issued and confirmed prefetches per PC and engine, and at
the end of each PC's epoch an evaluator moves that PC's engine states. The
method follows "Integrating Prefetcher Selection with Dynamic Request
Allocation Improves Prefetching Efficiency", sections 3.1 to 3.5. Sizes,
engines, interfaces and the rules below are this design's own.

The ports, registers, reset and the outcomes where requests meet are given in
the interface specification. This document gives the units and their rules,
at the level you need to write a reference model and unit tests.

Block diagram
-------------

::

         obs_i
           |
           v
      +----------+           demand (n+1), confirmation read
      | u_intake |----------------------------------------------+
      +----------+                                              |
           | demand (n+1)                                       v
           v                                             +-------------+
      +---------------+  eval result  +--------------+   |             |
      | u_alloc_table |<--------------| u_epoch_eval |   |  u_sandbox  |
      |               |<--------+     +--------------+   |             |
      +---------------+   dead  |            ^           |             |
        |    |                  |            | snapshot  |             |
        |    | sample     +------------------------+     |             |
        |    | demand,    |     u_sample_table     |<----|             |
        |    +----------->|                        |     |             |
        |      tags       +------------------------+     +-------------+
        |                      ^             confirm,       ^       |
        | routed (n+2)         | issue       filter report  |       | survivor
        v                      | report                     |       v (n+4)
      +-------------------+    |                     filter |   +------------+
      | u_stride_engine   |    |     +--------------+ (n+3) |   | u_pf_queue |--> pf_o
      | u_stream_engine   |--------->| u_cand_merge |-------+   +------------+
      | u_spatial_engine  |  cand    +--------------+               |
      | u_temporal_engine |    |                                    |
      +-------------------+    +------------------------------------+
                            issue report (unpin, invalidate and drop_armed go to u_sandbox)

      congestion_i -> u_throttle (register) -> level to u_pf_queue, clamp to u_alloc_table
      fb_unused_i, fb_late_i -> u_throttle (register) -> caps, event counters
      APB -> u_regs (registers the bus) -> cfg to every unit
      u_temporal_engine <-> md_req_o, md_rsp_i (metadata port)
      u_reset_sync -> md_rsp_ready_o

The reset synchronizer at the top feeds the synchronized reset to every
unit. Every clock gate of the block is a single gate on the free-running
``clk_i``, and the flush controller gives each engine an enable formed from
flops rather than a clock of its own (see Clocking).

Every output of ``yd_pf`` comes straight from a flop. ``pf_valid_o`` and
``pf_o`` are driven by the queue's output register, ``md_req_valid_o`` and
``md_req_o`` by the temporal engine's request and write data registers,
``md_rsp_ready_o`` by the last flop of the reset synchronizer, and
``pready_o``, ``prdata_o`` and ``pslverr_o`` by the response flops of
``u_regs``. The APB inputs, ``congestion_i``, ``fb_unused_i``, ``fb_late_i``,
``md_rsp_valid_i`` and ``md_rsp_i`` are registered on entry, so a feedback
event or a metadata response transferred in cycle *t* is used in *t*\+1.
These entry registers load in every cycle without a gate. The congestion
and feedback registers sit in ``u_throttle``, the response register in
``u_temporal_engine`` and the APB registers in ``u_regs``. The congestion
register and the valid bits of the feedback and response registers are
reset, and the APB registers take no reset (see Event counters).

``obs_i``, ``pf_ready_i`` and ``md_req_ready_i`` are used in the cycle they
arrive. The intake registers the record while its set launches the
allocation table's read ahead. When ``md_req_ready_i`` transfers a read
request, the temporal engine can start its next metadata access in the same
cycle. ``pf_ready_i`` decides whether the queue moves an entry into its
output register in the cycle. Through ``drop_armed_o`` it also decides
whether a survivor of the sandbox's filter compare in that cycle drops the
oldest queue entry, which the compare orders first for a candidate of the
dropped line (see Sandbox).

Units
-----

``yd_pf`` holds the unit instances below, the wires between them and
assertions. It has no logic of its own, so every cell of the block belongs
to exactly one unit. The reset synchronizer ``u_reset_sync`` is the only
instance outside the table, and ``md_rsp_ready_o`` is its ready output.

.. list-table:: Units in ``yd_pf``
   :header-rows: 1
   :widths: 20 22 58

   * - Instance
     - Module
     - Job
   * - ``u_intake``
     - ``yd_intake``
     - Registers the record, hashes the PC, suppresses repeated lines,
       tracks the ASID.
   * - ``u_alloc_table``
     - ``yd_alloc_table``
     - 64-entry PC table with four engine states per entry. Lookup,
       allocation, routing identifier, state updates.
   * - ``u_sample_table``
     - ``yd_sample_table``
     - Issued and confirmed counters per entry and engine, demand and dead
       counters, evaluation queue. Its units are ``yd_sample_lookup`` (three
       instances, one per report), ``yd_sample_counts`` (counter banks),
       ``yd_sample_epoch`` (epoch close and dead reset) and
       ``yd_sample_queue`` (evaluation queue).
   * - ``u_epoch_eval``
     - ``yd_epoch_eval``
     - Turns an epoch snapshot into four verdicts.
   * - ``u_sandbox``
     - ``yd_sandbox``
     - 256-entry line table. Filters candidates, confirms demands, pins
       queued lines.
   * - ``u_stream_engine``
     - ``yd_stream_engine``
     - 32 stream trackers over 4 KB or 2 MB regions.
   * - ``u_stride_engine``
     - ``yd_stride_engine``
     - 128-entry PC stride prefetcher.
   * - ``u_spatial_engine``
     - ``yd_spatial_engine``
     - 32-entry region accumulation table and the 512-row pattern history.
       Its unit is ``yd_spatial_pattern`` (pattern history).
   * - ``u_temporal_engine``
     - ``yd_temporal_engine``
     - Successor pairs in the reserved L2 ways, a 64-line metadata cache and
       the metadata port. Its units are ``yd_temporal_walk`` (walk),
       ``yd_temporal_cache`` (cache lines, their states, the written-line
       map and the write data register) and
       ``yd_temporal_tracker`` (metadata accesses). Their types are in
       ``yd_temporal_pkg``.
   * - ``u_cand_merge``
     - ``yd_cand_merge``
     - Per-engine candidate FIFOs, arbitration into the filter, sum of the
       engines' page cuts.
   * - ``u_pf_queue``
     - ``yd_pf_queue``
     - 32-entry prefetch queue and the issue port's output register.
   * - ``u_regs``
     - ``yd_regs``
     - APB4 registers, configuration ``yd_cfg_t``, the collection of the
       event strobes and the 32 event counters.
       Its unit is ``yd_event_counters`` (counters).
   * - ``u_throttle``
     - ``yd_throttle``
     - Entry registers of congestion and feedback, the congestion clamp,
       per-engine degree caps from late and unused feedback.
   * - ``u_flush_ctrl``
     - ``yd_flush_ctrl``
     - ASID flush sequence, drain and clear, and the four engine enables.

The wrappers ``yd_ram_1r1w``, ``yd_clock_gate`` and ``yd_reset_sync`` hold
every register file, clock gate and synchronizer. The single-port wrapper
``yd_ram_1p`` is compiled with them, but no unit instances it. A read
(``en_i`` high, ``we_i`` low) returns the word on ``rdata_o`` from the next
edge and holds it until the next read, and a write leaves ``rdata_o``
unchanged. The types are
in ``yd_pkg``, ``yd_reg_pkg`` and ``yd_temporal_pkg``, and ``rtl/yd_pf.f``
lists every file in compile order.

.. list-table:: Storage of each unit
   :header-rows: 1
   :widths: 22 40 38

   * - Unit
     - Register files (``yd_ram_1r1w``)
     - Flops behind group gates
   * - ``yd_intake``
     - none
     - History lines
   * - ``yd_alloc_table``
     - Two copies of the engine states, one for the lookup and one for the
       epoch result, each read a cycle ahead
     - Tags, ages, valid bits, forward register, routed payload
   * - ``yd_sample_table``
     - Two counter banks, demand and dead counters, queued counts
     - Forward registers, queue slots and push register
   * - ``yd_epoch_eval``
     - none
     - Snapshot, stage, verdicts, result
   * - ``yd_sandbox``
     - Two copies of the way data, replacement trees (not reset)
     - none
   * - ``yd_stride_engine``
     - Stride entries, waiting jobs
     - Job fields, job progress, bypass register
   * - ``yd_stream_engine``
     - Tracker words
     - Tracker tags, waiting job slots, job fields
   * - ``yd_spatial_engine``
     - Pattern history, region words
     - Entry tags, recency, conflict buffer, jobs
   * - ``yd_temporal_engine``
     - Previous-line and walk tables per PC, metadata cache lines, cache
       line states, written-line map
     - Record trigger and prev key, walk fields, tracker slots, write data
   * - ``yd_cand_merge``
     - none
     - FIFO slots
   * - ``yd_pf_queue``
     - Payloads (two files)
     - Output register, release copy
   * - ``yd_regs``
     - Event counter words
     - Configuration words, high half latch

A ``yd_ram_1r1w`` read returns its word at the next edge. A read of the
address that is written in the same cycle returns no defined word (X in
simulation), and no unit uses the word of such a read. Each unit either
forwards the wanted word from its own write port or never makes the
colliding read, as its section gives in detail. The wrapper can also store
and check parity on its words (see Register file parity).

.. list-table:: Read collisions by unit
   :header-rows: 1
   :widths: 22 16 62

   * - Unit
     - Handling
     - Where
   * - ``yd_alloc_table``
     - Forwards
     - The forward register replaces the word of a state copy read in the
       cycle that wrote its set.
   * - ``yd_sample_table``
     - Forwards
     - The bank forward registers, the demand state forward register and the
       push register. A word with a pending clear reads as zero.
   * - ``yd_sandbox``
     - Forwards
     - The insert register replaces the filter, confirmation and replacement
       tree words of the way it wrote.
   * - ``yd_stream_engine``
     - Forwards
     - The write and retire registers replace the word of a lookup that met
       a word write.
   * - ``yd_stride_engine``
     - Avoids
     - A table read of the index in the write register is not made, and the
       entry comes from the retire register. A waiting job that becomes the
       head as it is written goes to the bypass register without a read.
   * - ``yd_spatial_engine``
     - Both
     - The word of a lookup is forwarded. A prediction read of a row written
       in the cycle is not made, and the zero writes of the pattern history
       meet only reads whose word is not used.
   * - ``yd_temporal_engine``
     - Both
     - Training table words and line states are forwarded. No map read is
       made with a map write, and a probe's pair read that meets a write is
       discarded as a miss.
   * - ``yd_pf_queue``
     - Avoids
     - The pick read and the release copy read never name the slot written.
   * - ``yd_event_counters``
     - Avoids
     - The sweep writes one word behind its read, and a counter read holds
       the sweep write of its word for one cycle.

The plusarg ``+ram_collisions`` prints every collision of the simulation
model. A forwarding unit still makes the colliding read and discards its
word, so reports from those units are expected, as is one of the queue's
release copy at the first edge in reset. The unit sections give the exact
arrays and widths, and Clocking gives every gate with its enable.

Record pipeline
---------------

The cycle of each step is given in the interface specification. This table
gives the unit signal that carries each step and when it is valid. A
combinational signal is valid in the cycle it is computed, and a registered
one in the cycle after. A report, an unpin, an invalidate and a state update
take effect at the end of the cycle in which they are valid. Where a compare
of the same cycle sees one of them first, the ordering table of the
interface specification says so.

.. list-table:: Signal timing for a record taken in cycle *n*
   :header-rows: 1
   :widths: 34 66

   * - Signal
     - Valid in
   * - ``u_alloc_table.next_valid_i``, ``next_pc_i``
     - *n*, from ``obs_i``. The table folds the PC into the record's set and
       launches the read of that set in the lookup copy of the engine
       states.
   * - ``u_intake.demand_o``, ``flush_req_o``, ``flush_asid_o``
     - *n*\+1, combinational
   * - ``u_alloc_table.lookup_train_o``
     - *n*\+1, combinational. The train bit of each engine from the lookup,
       which enables the table reads of the stream, stride and spatial
       engines. Degree and level reach the engines with the routed demand in
       *n*\+2.
   * - ``u_stride_engine.activity_o``
     - *n*\+1 for the table read, *n*\+3 for the table write
   * - ``u_alloc_table.routed_o``, ``sample_demand_o``, ``sample_alloc_o``,
       ``evt_alloc_miss_o``
     - *n*\+2, registered
   * - ``u_sample_table.dead_reset_o``
     - *n*\+2, combinational, applied at the end of *n*\+2 by the allocation
       table and the evaluator
   * - ``u_stride_engine.train_drop_o``
     - *n*\+2, or the cycle in which a waiting job that fails its parity
       check would start
   * - ``u_stride_engine.cand_valid_o``
     - *n*\+3 for the first candidate, then one per cycle
   * - ``u_stride_engine.page_cut_o``, ``u_stream_engine.page_cut_o``,
       ``u_cand_merge.evt_page_drop_o``
     - *n*\+3, registered in the engines
   * - ``u_sandbox.confirm_o``
     - *n*\+3, registered from the confirmation compare in *n*\+2
   * - ``u_cand_merge.filter_valid_o``
     - the pick cycle *f*, combinational (*n*\+3 for a candidate picked on
       arrival)
   * - ``u_sandbox.survivor_valid_o``, ``evt_filter_dup_o``,
       ``evt_filter_pinned_o``
     - the filter compare cycle *f*\+1, combinational
   * - ``u_sandbox.filter_report_o``
     - *f*\+1, registered at the filter stage
   * - ``u_pf_queue.evt_queue_drop_o``
     - the cycle of the push that overflows the queue (*f*\+1),
       combinational
   * - ``u_pf_queue.drop_armed_o``, with the oldest entry's location on
       ``invalidate_loc_o``
     - every cycle, combinational from the queue state and ``pf_ready_i``
   * - ``u_pf_queue.pf_valid_o``
     - the cycle after the output register loads (*n*\+6 at the earliest)
   * - ``u_pf_queue.unpin_valid_o``, ``issue_report_o``, ``evt_issued_o``
     - the issue handshake cycle *t*, combinational
   * - ``u_alloc_table.u_state_monitor.update_o`` (bound from ``dv/top``)
     - the cycle whose clock edge applies the change

Intake
------

The intake registers the record at the end of cycle *n* and handles it in
*n*\+1. The PC hash is ``pc_fold`` of ``yd_pkg``. With *P* the 50-bit zero
extension of the ``pc`` field, it is
*P*\[9:0] ^ *P*\[19:10] ^ *P*\[29:20] ^ *P*\[39:30] ^ *P*\[49:40].

The history holds the full 50-bit line of each of the last 16 records that
entered it, each with a valid bit cleared at reset. A valid record is checked
in this order, and it ends as exactly one of a flush drop, a suppressed record
and a demand.

1. Flush. While ``flush_active_i`` is high the record is dropped
   (``evt_flush_drop_o``) and changes nothing else. It adopts no ASID, is not
   written into the history and requests no flush. This holds for the first
   record after reset as well.
2. ASID. The first record after reset that passes step 1 adopts its ASID as
   the current ASID. A later record whose ASID differs from the current one
   makes its ASID current. If ``cfg.flush_en`` is set, ``flush_req_o`` pulses
   with the record's own ASID on ``flush_asid_o``, and the record is dropped
   (``evt_flush_drop_o``) without entering the history.
3. History. A record whose line equals a valid history entry is suppressed
   (``evt_suppressed_o``) and produces no demand. Any other record is a
   demand on ``demand_o``. In both cases the record is shifted into the
   history and the oldest entry falls out.

A record is thus compared with the 16 records taken before it that were not
dropped. A suppressed record still sets the current ASID in step 2, but it
neither trains, nor counts as a demand, nor confirms a prefetch.

.. include:: units/intake.rst

Allocation table
----------------

The table has 16 sets of 4 ways. The set is pc_hash[3:0], the tag is
pc_hash[9:4], and the entry index is set x 4 + way. An entry holds a valid
bit, the tag and four 5-bit engine states, indexed by engine ID. Each way
also has a 2-bit age, which reset sets to the way number, so the four ages
of a set are always 0 to 3.

Each demand looks up its set in *n*\+1. It hits when a valid way holds its
tag. On a miss, it takes the lowest-numbered invalid way or, if none is
invalid, the way of age 3, and the entry is written with the new tag and all
four states UI. A hit or an allocation gives the way age 0 and adds one to
the age of every way of the set that was younger than it. Lookup and
allocation are one stage, so a demand of the same PC in the next cycle hits.
Only demands look up the table, and ``evt_alloc_miss_o`` marks each miss.

The states of a set are read from a register file a cycle ahead of their use
(see Allocation table storage). The lookup read is launched in *n* with the
set bits of the PC hash folded from ``obs_i``, and the read for an epoch
result a cycle before the result, with the entry the evaluator names on
``result_next_entry_o``. The tags, valid bits and ages are flops, so the
compare and the replacement choice stay in *n*\+1.

Allocation states
~~~~~~~~~~~~~~~~~

The state of one engine for one PC is a ``yd_state_e``. Bit 4 marks IB with
its depth *k* in bits 3:0, bits 4:3 equal to 01 mark IA with its level *m* in
bits 2:0, and zero is UI. Other codes never occur.

.. list-table:: Engine states
   :header-rows: 1
   :widths: 20 20 60

   * - State
     - Encoding
     - Meaning
   * - UI
     - 0x00
     - Unidentified. Trains at the conservative degree.
   * - IA *m*, *m* = 0 to 5
     - 0x08 + *m*
     - Identified and aggressive. Trains at a raised degree.
   * - IB -*k*, *k* = 0 to 8
     - 0x10 + *k*
     - Identified and blocked. Does not train.

Routing identifier
~~~~~~~~~~~~~~~~~~

The routing identifier ``yd_route_t`` holds, for each engine *e* (index =
engine ID), a train bit, a degree and a queue level. It is computed in
*n*\+1 from the states as they stand in that cycle, before any update that
the same clock edge applies, and registered into ``routed_o``.

With *c* = ``cfg.cons_degree``, clamp(*d*) = max(1, min(*d*, 9, cap\ *e*,
*C*)), where cap\ *e* is ``degree_cap_i[e]`` from ``u_throttle`` and *C* is
``cfg.congestion_clamp`` of the congestion level registered at the end of
cycle *n*.

.. list-table:: Routing rule for engine *e*, first matching row applies
   :header-rows: 1
   :widths: 40 12 22 26

   * - Condition
     - train
     - degree
     - level
   * - ``cfg.engine_en[e]`` clear
     - 0
     - 0
     - 0
   * - ``cfg.bypass`` set
     - 1
     - clamp(*c*)
     - 0
   * - state UI
     - 1
     - clamp(*c*)
     - 0
   * - state IA *m*
     - 1
     - clamp(*c* + *m* + 1)
     - *m* + 1
   * - state IB (any depth)
     - 0
     - 0
     - 0

``routed_o`` (``yd_routed_t``) carries the demand, its routing identifier and
its entry index. Its ``demand.valid`` is the valid of the whole struct. The
table also sends the sample table ``sample_demand_o`` (``yd_sample_demand_t``)
in *n*\+2. Its ``has_ia`` is set when any of the four states that the lookup
read was IA, whatever ``cfg.engine_en`` and ``cfg.bypass`` say, and is clear
on a miss. ``sample_alloc_o`` is high with it when the demand allocated its
entry.

State updates
~~~~~~~~~~~~~

Three requests change the states of an entry.

* An allocation, at the end of *n*\+1, sets all four states to UI.
* A dead reset (``dead_reset_i``) sets all four states to UI.
* An epoch result (``eval_result_i``) applies the seven steps below.

A dead reset or an epoch result matches when its entry is valid, holds the
tag pc_hash[9:4] of the request and lies in set pc_hash[3:0]. A request that
does not match is discarded. A matching request is applied at the end of the
cycle in which it is valid. An allocation of the same entry in the same cycle
wins over both, and the dead reset or epoch result is discarded. A matching
dead reset wins over an epoch result of the same entry, which is then
discarded, but a dead reset that does not match leaves the epoch result to
apply.

The states never depend on ``cfg.engine_en`` or ``cfg.bypass``, so the states
of a disabled engine still move with its verdicts.

An epoch result carries a verdict per engine (see Epoch evaluator). The steps
run on the entry's current states, and *k* in step 5 is the IB depth:

1. UI: HIGH -> promotion candidate. LOW -> IB -8. MID, NONE -> stays UI.
2. If temporal is a promotion candidate and any other engine is a promotion
   candidate or already IA (before this update), temporal is not promoted and
   counts as a UI engine that did not qualify.
3. Promotion candidates -> IA 0.
4. IA *m*: HIGH -> IA min(*m*\+1, 5). MID or LOW -> IA *m*-1, and IA 0 ->
   UI. NONE holds.
5. IB -*k*, *k* > 0 -> IB -(*k*-1). IB 0 holds.
6. If any engine is IA after 1 to 5, every engine still UI that did not
   qualify -> IB 0 (an engine that fell from IA 0 to UI in step 4 also "did
   not qualify"). This is every engine that is UI after step 5.
7. If no engine is IA after 1 to 5, every engine that was IB 0 before the
   update -> UI.

The table has no port for its state changes. The testbenches bind
``yd_alloc_state_monitor`` (``dv/top``) into it as ``u_state_monitor``, and
the monitor rebuilds every change from the state write port and the UI bits
on its ``update_o``, declared as
``yd_state_update_t [YD_UPD_DEAD:YD_UPD_ALLOC]``.
Its lane *x* carries the request of cause *x*, because an allocation, an epoch
result and a dead reset of three different entries can apply in one cycle.
Every applied request is reported in the cycle whose edge applies it,
including one that leaves the states as they were, and a discarded request is
not reported. A lane carries the entry, the PC hash, and the states before and
after the change. For an allocation the PC hash is the new PC's, and the old
states are those the victim way held, or UI if the way was invalid.
``evt_dead_reset_o`` is high for a dead reset that the table applies,
which is the reset the DEAD_RESET event counts. A dead reset that does not
match or that loses to an allocation is not counted.

.. include:: units/alloc_table.rst

.. include:: units/sample_table.rst

Epoch evaluator
---------------

The evaluator gives each engine a ``yd_verdict_e`` from its issued count *i*
and confirmed count *k*, with PB = ``cfg.pb`` and DB = ``cfg.db`` as they
stand in the cycle the snapshot is taken (``snap_valid_i`` and
``snap_ready_o`` both high):

* NONE (0) if *i* = 0;
* HIGH (1) if 256\ *k* >= PB x *i*;
* LOW (3) if 256\ *k* < DB x *i*;
* MID (2) otherwise.

The rows are tried in this order. The products are exact for every counter
value, and no divider is used. The evaluator registers PB and DB with the
snapshot, so all four verdicts of a snapshot use one setting, and a THRESH
write while the snapshot is evaluated takes effect from the next snapshot.

Each engine passes through two pipeline stages and one engine enters per
cycle, so a snapshot takes four cycles of issue. ``snap_ready_o`` is low while
an evaluation is in progress and high in the cycle in which its last engine
issues, so the evaluator takes at most one snapshot every four cycles. The
result of a snapshot taken in cycle *s* is one pulse on ``result_o``
(``yd_eval_result_t``) with all four verdicts, in order of the snapshots, and
no later than cycle *s*\+6. The allocation table applies it at the end of that
cycle. In the cycle before the result, ``result_next_valid_o`` is high and
``result_next_entry_o`` names the result's entry, so the allocation table can
read the entry's states ahead.

The snapshot with its thresholds, the stage register, the collected verdicts
and the result payload are flops without reset, each group behind its own
clock gate. The gates open for a take, in every cycle of an evaluation, for a
compare of engines 0 to 2, and when the last engine leaves the stage. The
stage register and the result payload also load for a cancelled evaluation,
and only their valid flops are cleared, because the entry compare of a dead
reset is too deep for a gate enable. Unit synthesis of ``yd_epoch_eval``
gave 1,285 standard cells against a share of 1,500, with 195 flops and 4
clock gates. That run was made while the stage and result gates still
opened only for an issue and a result given, and it has not been repeated.

A dead reset on ``kill_i`` with the entry index of a snapshot taken in cycle
*s*, in any cycle from *s* up to the cycle of its result, cancels that
evaluation, and no result is given. This includes a dead reset in the very
cycle the snapshot is taken. An evaluation cancelled while it is issuing frees
the evaluator at once, so ``snap_ready_o`` can be high in the next cycle.

Sandbox
-------

The sandbox holds 256 lines in 2 banks of 32 sets of 4 ways. The bank is
line[0], the set is line[5:1], and the tag is ``sb_tag_fold`` of ``yd_pkg``,
line[39:6] ^ {24'b0, line[49:40]} (34 bits). Lines with equal bank, set and
tag are taken as the same line. Such aliasing can cost a dropped candidate or
a missed or false confirmation, never a duplicate issue.

The data word of a way is {tag, PC hash, engine}, 46 bits. The confirmation
port and the filter port each read their own copy, held as four
``yd_ram_1r1w`` of 64 x 46 (one per way) addressed by {bank, set}. An insert
writes both copies. Each way has a valid, a pin and a fresh flop, all zero at
reset. A way is pinned while its pin and valid bits are both set, and fresh
while it is valid and not yet used by a confirmation. The 3-bit replacement
tree of each set is held in a ``yd_ram_1r1w`` of 64 x 3, which is not reset
(see Sandbox storage below).

Filter
~~~~~~

The merge launches the filter read in the pick cycle *f*, and the compare is
in *f*\+1.

* Hit: a valid way holds the tag (used or not), and it is not the entry that
  the candidate's own survival drops from the queue (see below). The
  candidate is dropped as a duplicate (``evt_filter_dup_o``).
* Miss: the victim is the lowest-numbered invalid way, or else the way the
  replacement tree chooses. If all four ways are pinned, the candidate is
  dropped (``evt_filter_pinned_o``).
* Insert: the victim way gets the new data word, valid and pinned set, and
  used clear. The survivor (``yd_queue_entry_t``, carrying the way's bank, set
  and way as ``loc``) goes to the queue in the same cycle.

Every candidate that reaches the compare, dropped or inserted, gives one
``filter_report_o`` with its PC hash in the compare cycle.

The queue drops its oldest entry in the cycle of the push that overflows it,
which is the filter compare cycle of that survivor. So that the compare can
order the drop first, the queue reports in every cycle whether a push would
drop (``drop_armed_o``, high when it holds 32 entries and none moves to the
output register) and, while a drop is armed, the oldest entry's location
(``invalidate_loc_o``). When
the candidate's tag matches the way at that location, the way counts as
invalid for the compare. The candidate is then a miss, its set is not full,
and its victim is the lowest-numbered invalid way, which is the dropped way
unless a lower way is invalid. The candidate is inserted and pushed, and its
push drops the old entry. A candidate of any other line sees the dropped entry
valid and pinned.

Each bit of the replacement tree points at the next victim. ``upper`` chooses
the pair of ways 2 and 3 (1) or ways 0 and 1 (0), ``lower_odd`` chooses way 1
(1) or way 0 (0), and ``upper_odd`` chooses way 3 (1) or way 2 (0). When every
way is valid, the victim lies in the pair that ``upper`` points at, unless both
ways of that pair are pinned, in which case it lies in the other pair. Within
the pair it is the way that the pair's bit points at, unless that way is
pinned, in which case it is the other way. An insert into way *w* points
every bit on its path away from *w* (an insert into way 0 sets ``upper`` and
``lower_odd`` to 1). Only inserts move the tree, and filter hits and
confirmations leave it alone.

Pinning
~~~~~~~

A line's entry stays pinned while the line waits in the queue or the output
register. The queue unpins it (``unpin_valid_o``, ``unpin_loc_o``) when the
prefetch is accepted on the issue port, and invalidates it (clearing
valid, which ends the pin as well) when the queue drops the line. The
sandbox takes that drop from ``drop_armed_o`` and its own survivor, with the
location from ``invalidate_loc_o``; the queue's own ``invalidate_valid`` is a
signal of the checks and no port. The way state changes at the end
of the cycle, and the compares of that cycle see the releases in the order
given under Ordering and hazards. An unpinned valid entry keeps filtering its
line until it is replaced.

Confirmation
~~~~~~~~~~~~

Every demand, whatever its access type, launches a confirmation read in
*n*\+1, and the compare is in *n*\+2. A hit is a valid, unused way with equal
tag and equal PC hash (at most one way can match, because a valid tag is never
inserted twice in a set). A hit marks the way used. It counts a confirmation
only if the way is not pinned, and ``confirm_o`` then carries the demand's PC
hash and the way's engine in *n*\+3. A pinned hit marks used and counts
nothing.

Ordering and hazards
~~~~~~~~~~~~~~~~~~~~

Within one cycle the requests on one sandbox entry are ordered as follows:

#. the invalidate of a queue drop, for the filter compare of a candidate of
   the dropped line and for every confirmation compare;
#. the filter compare and its insert;
#. the invalidate of a queue drop, for the filter compare of a candidate of
   another line;
#. the unpin of an issue handshake, which the filter compare does not see;
#. the confirmation compare.

A demand that meets the insert of its own line with an equal PC hash is a
pinned hit. With a different PC hash it misses, and the new entry stays
unused. An insert that replaces the way a confirmation would hit evicts it
first, so that confirmation misses. A hit compared in the handshake cycle
of its line finds the entry unpinned and counts, however long the request
waited. A demand of a dropped line misses the dropped entry and is compared
against the cycle's insert, which can put the line back pinned.

Every read is compared against the inserts still on their way into the
macros. The sandbox behaves as if a filter compare in cycle *c* sees every
insert of the cycles before *c*, and a confirmation compare in *c* sees every
insert up to and including *c*. Two candidates of one line in consecutive
cycles therefore never both pass.

.. include:: units/sandbox.rst

Stride engine
-------------

The stride engine has 128 entries in one ``yd_ram_1r1w`` of 128 x 61 with
parity, with the valid bits in flops cleared at reset. The index is
pc_hash[6:0].

.. list-table:: Stride entry
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Content
   * - tag
     - 60:29
     - PC[32:1] (``pc`` field bits 31:0)
   * - last
     - 28:13
     - Low 16 bits of the last trained line
   * - stride
     - 12:6
     - Signed stride in lines, -32 to +32
   * - confidence
     - 5:4
     - 0 to 3
   * - generated
     - 3:0
     - Strides already generated ahead of the last line, 0 to 9

Training
~~~~~~~~

The engine trains in *n*\+2 on every routed demand whose stride train bit is
set, in the order the demands arrive, each on the entry as the previous
training left it. This holds at one demand a cycle from any number of PCs and
whatever the generation buffer holds. A demand whose job is dropped (see
Generation buffer and drop rule) still trains. With *L* the demand's line:

* Miss (entry invalid, tag differs, or its word fails its parity check, see
  Stride parity): the entry is written with the tag,
  last = *L*\[15:0], stride 0, confidence 0, generated 0, and its valid bit
  is set. No candidates.
* Hit: delta = *L*\[15:0] - last, taken as a signed 16-bit value.

  * delta = 0: nothing changes, nothing is written and no candidates are
    generated.
  * delta = stride: confidence = min(confidence + 1, 3), generated =
    max(generated - 1, 0).
  * delta differs from stride: generated = 0. If confidence >= 2, confidence
    drops by one and the stride is kept. Otherwise, if \|delta\| <= 32,
    stride = delta and confidence = 1, and if not, stride = 0 and
    confidence = 0.
  * last = *L*\[15:0] on every hit.

The table read is launched in *n*\+1 for every demand whose stride train bit
is set in ``lookup_train_o``. The entry is written in *n*\+3 on every miss and
every hit with a nonzero delta, including a demand whose job is dropped. A
read in a later cycle gets the written entry by forwarding (see Stride
storage), so demands of one PC one or two cycles apart train exactly as if
they came far apart.
``activity_o`` counts one in the cycle of each read and one in the cycle of
each write.

A flush (``flush_i``) clears every valid bit at the end of its cycle,
including one that a miss sets in the same cycle. It does not stop the
generation of candidates already under way.

Generation
~~~~~~~~~~

Call the generated count after the update the base, and *D* the routed
stride degree. The demand generates if, after the update, confidence >= 2 and
the stride is not 0. The reach *K* is the largest *j* from 0 to *D* for which
*L* + *j* x stride lies in *L*'s page (64 lines, or 32,768 lines when ``huge``
is set). Because the stride is fixed, every *j* up to *K* lies in the page and
every *j* above it lies beyond the page edge. The engine generates *L* + *j* x
stride for *j* = base + 1 up to *K*, nearest first, and writes the generated
count as *K*. If *K* is at or below the base, nothing is generated and the
base is written.

The generated count therefore covers only lines that were pushed or sit in
the generation buffer. When a job is dropped, the base is written instead of
*K*. The next demand of the PC on the same stride then starts at the dropped
job's first line, so it makes up every dropped line that lies within its own
reach and never generates a line twice. A dropped line is lost only when no
later demand reaches it, for example the line of that next demand itself or a
line that a stride change or a page edge leaves behind. For example, a
dropped job of lines *L* + 1 to *L* + 9 at a unit stride and degree 9 is made
up by the demand at *L* + 1, which generates *L* + 2 to *L* + 10. Only *L* + 1,
the demand's own line, is not prefetched.

The page cut of a generating demand is the number of *j* from base + 1 to *D*
that lie beyond *K*, that is max(0, *D* - max(base, *K*)). A demand that does
not generate, misses, repeats its last line or has its job dropped has a page
cut of 0.
The page cut is registered with the first candidate and is on ``page_cut_o``
in *n*\+3, whether or not a candidate is generated, and PAGE_DROP counts it.
For example, a trained stride of +8 at degree 8 from position 40 of a 4 KB
page generates *j* = 1 to 2 (positions 48 and 56) after a base of 0, and cuts
6. The same demand with a base of 4 generates nothing and cuts 4.

Each candidate (``yd_cand_t``) carries trigger = *L*, offset = *j* x stride,
the demand's ``huge``, engine STRIDE, the demand's PC hash and the routed
stride level. Candidates leave one per cycle on ``cand_valid_o`` and
``cand_o``, and the first candidate of a demand that finds no other work in
the engine is registered at the end of *n*\+2. A candidate counts as pushed
when it is on ``cand_valid_o``, whether or not the merge keeps it.

Generation buffer and drop rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lines that one demand generates form a job. The generation buffer holds 8
jobs, the job being pushed and up to 7 waiting, and a demand that generates
no line makes no job. Jobs are pushed in arrival order, one candidate a
cycle, and the candidates of a job nearest first.

The job of a routed training demand is dropped in its *n*\+2 only if all
three of these hold at the start of that cycle:

* The demand generates at least one line.
* The job being pushed, which is the next waiting job when ``cand_valid_o``
  carries the last candidate of its job, has two or more candidates left, not
  counting the one on ``cand_valid_o`` in that cycle.
* Seven other jobs are waiting.

Only the generation is dropped. The demand trains as given under Training
and writes its entry with the base as the generated count. It pushes no
candidate and has a page cut of 0.
``train_drop_o`` pulses in *n*\+2 for every dropped job, and the event
counter TRAIN_DROP1 counts these pulses, so for the stride engine it counts
dropped jobs, not lost trainings. A waiting job dropped for its parity also
pulses ``train_drop_o`` (see Stride parity). A demand that would generate nothing is
never dropped.

The buffer falls behind when the demands ask for more than one line a cycle
over a stretch. Two or three PCs on unit strides at degree 9, one demand a
cycle, ask for one line a cycle in steady state, and the bursts of 9 at each
page start build a backlog that does not drain. Jobs are then dropped now and
then and made up by the next demand of their PC, while the stride and
confidence of every PC keep training as if the buffer were empty.

``busy_o`` is high while the engine holds work of a demand from its *n*\+2
on: the training, the table write, or a job being pushed or waiting.
The flush controller relies on this when it counts quiet cycles, and two
assertions in the engine check it. With ``busy_o`` low and no training in the
two cycles before, the engine presents no candidate, table write or page cut.
With ``busy_o`` low and no demand in its *n*\+1 or *n*\+2, the next cycle
shows none of them either and ``busy_o`` stays low.

Stride storage
~~~~~~~~~~~~~~

The entries are one ``yd_ram_1r1w`` of 128 x 61. The read of *n*\+1 cannot
see the writes of *n*\+2 and *n*\+3 that are still on their way, so the
engine keeps the last two written entries in a write register and a retire
register and forwards them, the newer first.

The engine never reads an address of either register file in the cycle in
which it is written. The table read of a demand in its *n*\+1 meets the
table write of the demand two records earlier, which trained in cycle *n*
and writes in *n*\+1. When the write register holds the same index, the
macro read enable stays low, and the training in *n*\+2 takes the entry
from the retire register, which holds that write by then. The read still
counts in ``activity_o``, so the table activity does not change.

The candidate on ``cand_o`` is driven straight from the job it belongs to,
which holds the job fields, the offset of that candidate and the number of
candidates after it. A job whose last candidate is on the output still
occupies the buffer in that cycle, so up to eight jobs wait behind it and the
drop rule above counts the job at the head as the one being pushed. The
waiting jobs are a second ``yd_ram_1r1w`` of 8 x 85 (two 32 x 46 tiles),
written at the tail and read at the head one cycle ahead of the pop. A job
pushed while none waits and the output is empty or holds the last candidate
of its job is loaded straight into the output and is never written into the
file, so it takes no flip and moves no slot. The file is read only when a
job will still wait after the cycle's pop, not counting a job pushed in the
cycle. A job that becomes the head in the cycle it is written would be read
from the slot being written, so the read is skipped, and the job is loaded
into a bypass register and taken from there.

Stride parity
~~~~~~~~~~~~~

Both register files of the engine store even parity. An entry has one
parity bit in a spare column of its 128x64 macro, and a waiting job has two
parity groups (43 and 42 bits) in the spare columns of its two 32x46 macros.

The check of an entry arrives with the word in *n*\+2 and acts in the same
stage. A valid entry whose macro word fails trains as a miss, so it makes no
candidate and no page cut, and the demand writes it in *n*\+3 as a new
allocation. An entry taken from the write or retire register is not
checked, because it does not come from the macro. The first candidate of a
demand stays registered at the end of *n*\+2.

A waiting job is checked when it would become the job on the output. A head
read from the register file that fails is popped without being loaded, so
the output is empty for one cycle and the job behind it starts in the next.
The drop pulses ``train_drop_o``, so TRAIN_DROP1 counts it with the dropped
jobs. The failing head leaves the buffer in its cycle, so the drop rule
never drops a training in the same cycle, and ``busy_o`` stays high while a
job waits behind the empty output. A head taken from the bypass register is
not checked.

.. list-table:: Stride parity ports and reports
   :header-rows: 1
   :widths: 24 38 38

   * - Table
     - Report on ``par_error_o``
     - Flip on ``par_inject_i``
   * - Training entries, bit and entry 0 (``YD_PAR_STRIDE_TABLE``)
     - In *n*\+3 with the rewrite, index pc_hash[6:0]
     - The next table write
   * - Waiting jobs, bit and entry 1 (``YD_PAR_STRIDE_WAIT``)
     - In the cycle of the drop, index the slot of the head
     - The next job written into the register file

``par_inject_taken_o`` is high in the cycle of the write that carries the
flip. Assertions check that a failing entry makes no hit and no job and is
rewritten in the next cycle, that a dropped job leaves the output empty and
never meets a dropped training, and that a report comes only with its write.

The unit testbench keeps its own record of which entries and waiting jobs
hold a flip, from the write that took it. Its model reads an entry trained
in one of the two cycles before from the write registers, and a job that
starts in the cycle after its push from the bypass register, and takes
every other read from the macro. Directed cases flip a trained entry, an
entry read back through the write registers, an entry cleared by a flush, a
waiting job in a full buffer and a job in the bypass register. A stress run
of 20,000 cycles arms a flip of either table at random. Every candidate,
drop, report and take is checked against the model.

Stride clock gates
~~~~~~~~~~~~~~~~~~

The engine takes the free-running ``clk_i`` and the engine enable
``clk_en_i`` from ``yd_pf``. It has four clock gates, all ``yd_clock_gate``
on ``clk_i``, so every flop is one gate level from the clock root. The
engine gate is enabled by ``clk_en_i`` alone and clocks the flops that have
no group enable: the valid bits, the read flag, the write and retire
registers, the page cut, the valid flags of the job on the output and of the
bypass register, and the buffer pointers and count. The valid bits, flags,
pointers and count are reset. Each group gate is enabled by ``clk_en_i`` and
the group's own enable. A group enable is formed from registered state and
the routed demand, never from ``lookup_train_i``, so it settles early in the
cycle. A gate may open in a cycle without a write, and the flops then load a
value that is not read. ``test_en_i`` opens every gate for scan.

.. list-table:: Stride engine group gates (each also needs ``clk_en_i``)
   :header-rows: 1
   :widths: 24 10 66

   * - Group
     - Flops
     - Enable
   * - Job fields of the job on the output (trigger, page size, PC hash,
       level, stride)
     - 71
     - No candidate follows the one on the output, and a routed stride
       training arrives or a job waits
   * - Progress of the job on the output (offset, candidates after it)
     - 14
     - A candidate is on the output, a job waits, or a routed stride
       training arrives
   * - Bypass register for the waiting jobs
     - 85
     - A routed stride training arrives while no job waits, or one waits and
       no candidate follows the one on the output

Both register files take ``clk_i`` directly and have no gate. Their enables
are never high while ``clk_en_i`` is low. A table read needs a demand in
*n*\+1, and a table write, a push or a read of the waiting jobs needs a routed
demand in *n*\+2 or ``busy_o``, and ``u_flush_ctrl`` raises ``clk_en_i`` for
each of these. ``lookup_train_i`` drives only the table read enable and its
count in ``activity_o``. ``busy_o`` is the OR of the read flag, the table
write flag, the valid flag of the job on the output and a nonzero count of
waiting jobs.

Assertions on ``clk_i`` check that every gated group, the engine group
included, holds its value in a cycle after one with its gate enable low, that
no register file enable, training or ``busy_o`` is high while ``clk_en_i`` is
low, and that no read of either register file meets a write of its own
address.

Unit synthesis of ``yd_stride_engine`` (``YD_TOP=yd_stride_engine bash
syn/run_synth.sh``) gave 3,467 standard cells and three register file
macros against a share of 3,500, with 453 flops and three clock gates, and a
worst register-to-register setup slack of 1,874 ps at 320 MHz at the slow
corner. That run predates the single gate level and the training of every
routed demand. It was made with the three group gates under an engine gate
in ``yd_pf``. With the waiting jobs in flops and a separate candidate
register the unit gave 6,778 cells. The same command on the current
design, with parity on both register files, gave 3,659 standard cells, the same three macros, 454 flops
and four clock gates, and a worst register-to-register slack of 1,721 ps.
Its path from ``routed_i`` to ``par_inject_taken_o[1]`` misses the default
port budgets by 39.4 ps (see the known issues).

Candidate merge
---------------

The merge forms each candidate's line as trigger + offset (offset
sign-extended). The stream and stride engines keep every candidate inside its
trigger's page, a spatial candidate lies in its trigger's 2 KB region, and a
temporal candidate is its own trigger with offset 0, so the merge has no page
check. It keeps only the page offset bits of the sum (6 bits, or 15 when
``huge`` is set) and takes the bits above from the trigger. A candidate
enters its engine's 4-deep FIFO if the FIFO holds fewer than 4 candidates at
the start of the cycle, or holds 4 and its head is picked in that cycle.
Otherwise the candidate is dropped (``evt_fifo_drop_o`` for its engine).

The merge also adds the page cuts of the stream and stride engines
(``page_cut_i``) into ``evt_page_drop_o``, a 5-bit count of 0 to 18 that feeds
PAGE_DROP in the cycle it is valid.

Each cycle one candidate is picked from the FIFO heads, and a candidate that
arrives into an empty FIFO can be picked in the same cycle. The highest level
goes first. A round-robin pointer holds the engine of the last pick at any
level, and is 0 after reset. Among the heads of the highest level, the winner
is the first engine in the order pointer + 1, pointer + 2, and so on modulo 4,
ending with the pointer itself. The pick goes to the sandbox as ``filter_o``
(``yd_filter_req_t``). ``busy_o`` is high while any FIFO holds a candidate
or a candidate arrives.

.. include:: units/cand_merge.rst

Prefetch queue
--------------

The queue holds 32 entries in age order, plus the output register that drives
the issue port. The output register loads when it is empty or is accepted in
the cycle, with the oldest entry of the highest level among the entries held
at the start of the cycle. A survivor is written at the end of its cycle, so
an entry written at the end of *n*\+4 can be selected in *n*\+5. The fill
level is set at the load (see the interface specification).

A push when the queue, after the cycle's move to the output register, holds
32 entries drops the oldest remaining entry by age, whatever its level. The
queue invalidates that entry's sandbox location in the same cycle and counts
``evt_queue_drop_o`` for its engine. In every cycle ``drop_armed_o`` tells
the sandbox's filter compare whether a push would drop, with the oldest
entry's location on ``invalidate_loc_o``. Nothing is dropped from the output
register. A handshake always makes room, because the output register then
reloads from the queue, so an issue and a drop never happen in one cycle.

At an issue handshake in cycle *t* the queue unpins the entry's location and
sends ``issue_report_o`` (PC hash, engine) and ``evt_issued_o``, all in *t*.

.. include:: units/pf_queue.rst

.. include:: units/stream_engine.rst

.. include:: units/spatial_engine.rst

.. include:: units/temporal_engine.rst

.. include:: units/throttle.rst

.. include:: units/flush_ctrl.rst

.. include:: units/clock_gating.rst

.. include:: units/event_counters.rst

.. include:: units/parity.rst

Observation points
------------------

The reference model checks the design at these unit ports, reached by
hierarchical reference from the top. Each is sampled at the rising clock edge.

.. list-table:: Observation points
   :header-rows: 1
   :widths: 36 22 42

   * - Point
     - Type
     - What it shows
   * - ``u_alloc_table.routed_o``
     - ``yd_routed_t``
     - One demand with its routing identifier and entry index, in *n*\+2,
       when ``routed_o.demand.valid`` is high.
   * - ``u_alloc_table.u_state_monitor.update_o``
     - ``yd_state_update_t`` [``YD_UPD_DEAD``:``YD_UPD_ALLOC``]
     - Every applied allocation, epoch result and dead reset, one lane per
       cause, as given under State updates.
   * - ``u_sample_table.snap_valid_o``, ``snap_o``, ``snap_ready_i``
     - 1, ``yd_epoch_snap_t``, 1
     - An epoch snapshot is handed to the evaluator in a cycle with
       ``snap_valid_o`` and ``snap_ready_i`` high.
   * - ``u_stride_engine.cand_valid_o``, ``cand_o``
     - 1, ``yd_cand_t``
     - Each stride candidate pushed, in generation order.
   * - ``u_stride_engine.train_drop_o``
     - 1
     - In *n*\+2, the generation job of the routed demand shown on
       ``routed_o`` in the same cycle was dropped. The demand still trains.
   * - ``u_stream_engine``, ``u_spatial_engine``, ``u_temporal_engine``:
       ``cand_valid_o``, ``cand_o``
     - 1, ``yd_cand_t``
     - Each candidate of that engine pushed into its merge FIFO, in the order
       its unit page gives.
   * - ``u_stream_engine``, ``u_spatial_engine``, ``u_temporal_engine``:
       ``train_drop_o``
     - 1
     - The engine dropped the training of a routed demand, at the cycle its
       unit page gives.
   * - ``u_spatial_engine.update_drop_o``
     - 1
     - A pattern update was dropped by the conflict buffer.
   * - ``activity_o`` of each engine, and ``u_regs.events``
     - ``yd_activity_t``, ``yd_events_t``
     - Table reads plus writes of the cycle, as the event counters count
       them, and every event strobe of the cycle.
   * - ``u_temporal_engine.busy_o``, ``flush_active_i``, ``flush_i``
     - 1
     - Pending work of the temporal engine, and the flush sequence as the
       engines see it.
   * - ``u_intake.flush_active_i``, ``u_intake.flush_req_o``,
       ``u_sample_table.flush_i``, ``u_stride_engine.flush_i``
     - 1
     - The flush request, the drain and the clear. The model takes the flush
       timing from these, as it takes the timing of state changes from
       ``update_o``.
   * - ``u_alloc_table.degree_cap_i``
     - ``yd_degree_t`` [4]
     - The throttle's degree caps that the routing applies.
   * - ``u_cand_merge.filter_valid_o``, ``filter_o``, ``evt_fifo_drop_o``,
       ``u_sandbox.filter_report_o``
     - 1, ``yd_filter_req_t``, 4, ``yd_pc_report_t``
     - The merge's pick into the filter, its drops per engine, and the
       filter's report per PC.
   * - ``u_cand_merge.evt_page_drop_o``
     - ``yd_page_cut_t`` (5)
     - The sum of the stream and stride page cuts of the cycle, each in
       *n*\+3 of its demand.

A snapshot taken in cycle *s* gives at most one EPOCH change, no later than
*s*\+6. It gives none if a dead reset of its entry index fires from *s* up to
the result cycle, if an allocation of the entry applies in the result cycle,
or if the result no longer matches the entry when it applies. Because the
result cycle is bounded rather than fixed, the model takes the timing of every
state change from ``update_o`` and checks its content against the rules above.
