Yardarm-PF interface specification
==================================

Yardarm-PF (top ``yd_pf``) is the L2 data prefetcher of one core. The L2
pipeline hands it one observation record per cycle, and it sends prefetch
requests back into the L2, one per cycle at most. The block runs in one clock
domain at 320 MHz and has one active-low asynchronous reset. This document
specifies what you see at the ports and registers. The units behind them, and
the rules that decide each prefetch, are given in the design specification.

Every type and width named here is defined in the package ``yd_pkg``. A packed
struct lists its fields from the most significant bit down.

Ports
-----

.. list-table:: Ports of ``yd_pf``
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type or width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock. Every input is sampled and every output changes on the rising
       edge.
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asserted asynchronously. Release is synchronized
       inside the block (see Reset).
   * - ``test_en_i``
     - in
     - 1
     - Scan test mode. It opens every clock gate of the block and passes
       ``rst_ni`` straight through the reset synchronizer (see Reset). Tie
       it low in functional operation.
   * - ``obs_i``
     - in
     - ``yd_obs_t`` (119)
     - Observation record from the L2 pipeline. No ready.
   * - ``pf_valid_o``
     - out
     - 1
     - Prefetch request valid.
   * - ``pf_ready_i``
     - in
     - 1
     - The L2 accepts the prefetch request.
   * - ``pf_o``
     - out
     - ``yd_pf_req_t`` (53)
     - Prefetch request payload.
   * - ``fb_unused_i``
     - in
     - ``yd_feedback_t`` (53)
     - A prefetched line was evicted from the L2 without being used. No
       ready.
   * - ``fb_late_i``
     - in
     - ``yd_feedback_t`` (53)
     - A demand hit a prefetch that was still in flight. No ready.
   * - ``md_req_valid_o``
     - out
     - 1
     - Metadata request valid.
   * - ``md_req_ready_i``
     - in
     - 1
     - The L2 accepts the metadata request.
   * - ``md_req_o``
     - out
     - ``yd_md_req_t`` (529)
     - Metadata request payload.
   * - ``md_rsp_valid_i``
     - in
     - 1
     - Metadata response valid.
   * - ``md_rsp_ready_o``
     - out
     - 1
     - The block accepts the metadata response.
   * - ``md_rsp_i``
     - in
     - ``yd_md_rsp_t`` (516)
     - Metadata response payload.
   * - ``congestion_i``
     - in
     - 2
     - Congestion level from the mesh, 0 (idle) to 3.
   * - ``psel_i``
     - in
     - 1
     - APB4 PSEL.
   * - ``penable_i``
     - in
     - 1
     - APB4 PENABLE.
   * - ``pwrite_i``
     - in
     - 1
     - APB4 PWRITE.
   * - ``paddr_i``
     - in
     - 12
     - APB4 PADDR, byte address.
   * - ``pwdata_i``
     - in
     - 32
     - APB4 PWDATA.
   * - ``pstrb_i``
     - in
     - 4
     - APB4 PSTRB.
   * - ``pprot_i``
     - in
     - 3
     - APB4 PPROT. Accepted and ignored.
   * - ``pready_o``
     - out
     - 1
     - APB4 PREADY.
   * - ``prdata_o``
     - out
     - 32
     - APB4 PRDATA.
   * - ``pslverr_o``
     - out
     - 1
     - APB4 PSLVERR.
   * - ``err_irq_o``
     - out
     - 1
     - Parity error interrupt, level, from a flop. High while a bit of
       PARITY_STATUS is set whose PARITY_IRQ_EN bit is set (see Parity
       errors).

The payload structs have these fields.

.. list-table:: Struct fields at the ports
   :header-rows: 1
   :widths: 18 16 10 56

   * - Struct
     - Field
     - Bits
     - Meaning
   * - ``yd_obs_t``
     - ``valid``
     - 118
     - A record is present.
   * -
     - ``pc``
     - 117:71
     - PC[47:1] of the instruction (field bit 0 is PC bit 1).
   * -
     - ``line``
     - 70:21
     - Physical line address PA[55:6] (field bit 0 is PA bit 6).
   * -
     - ``huge``
     - 20
     - The access lies in a 2 MB page. Clear for a 4 KB page.
   * -
     - ``access``
     - 19:18
     - ``yd_access_e``: load 0, store 1, atomic 2, software prefetch 3.
   * -
     - ``l2_hit``
     - 17
     - The access hit in the L2.
   * -
     - ``first_use``
     - 16
     - The access is the first use of a prefetched line.
   * -
     - ``asid``
     - 15:0
     - Address space identifier.
   * - ``yd_pf_req_t``
     - ``line``
     - 52:3
     - Line address PA[55:6] to prefetch.
   * -
     - ``fill``
     - 2
     - ``yd_fill_e``: fill into the L2 (0) or into the LLC only (1).
   * -
     - ``engine``
     - 1:0
     - ``yd_engine_e`` of the engine that generated the line: stream 0,
       stride 1, spatial 2, temporal 3.
   * - ``yd_feedback_t``
     - ``valid``
     - 52
     - An event is present.
   * -
     - ``engine``
     - 51:50
     - Engine that generated the prefetched line (``pf_o.engine`` of its
       request).
   * -
     - ``line``
     - 49:0
     - Line address PA[55:6].
   * - ``yd_md_req_t``
     - ``tag``
     - 528:525
     - Tag of the access, returned in its response.
   * -
     - ``write``
     - 524
     - Write access. Clear for a read.
   * -
     - ``index``
     - 523:512
     - Metadata line index, 0 to 4,095.
   * -
     - ``wdata``
     - 511:0
     - Data of a write. Ignored for a read.
   * - ``yd_md_rsp_t``
     - ``tag``
     - 515:512
     - Tag of the access being answered.
   * -
     - ``rdata``
     - 511:0
     - Data of a read. Ignored for a write acknowledgement.

Timing
------

Observation port
~~~~~~~~~~~~~~~~

A record is taken at the rising edge that ends cycle *n* when
``obs_i.valid`` is high. You can present a record in every cycle, and the
block never stalls the port. The other fields are ignored while ``valid`` is
low. Cycle *n* is the reference for every latency in this document.

The block does not turn every record into work. A record whose line equals
the line of one of the 16 most recent records that were not dropped is
suppressed. A record whose ASID differs from the current ASID is dropped
while ``CTRL.FLUSH_EN`` is set, and so is every record while the ASID flush
that it starts runs. Every other record is a demand for its PC.
The exact rules are those of the intake in the design specification.

Record pipeline
~~~~~~~~~~~~~~~

A record passes through a fixed pipeline. The table gives the cycle in which
each step compares or updates its state, which is the cycle that decides the
outcome when two requests meet (see Ordering). No stage stalls.

.. list-table:: Record pipeline
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - *n*
     - The record is on ``obs_i`` and is registered at the end of the cycle.
   * - *n*\+1
     - Intake: PC hash, comparison with the history, ASID check. Allocation
       table: lookup, LRU update, miss allocation, routing identifier. The
       stride table read and the sandbox confirmation read are launched.
   * - *n*\+2
     - The routing identifier reaches the engines. The sample table counts
       the demand (epoch and dead counters). The sandbox compares the
       confirmation. The stride engine trains and registers its first
       candidate.
   * - *n*\+3
     - A counted confirmation reaches the sample table. The stride engine
       writes its entry. The merge forms the candidate's line and picks one
       candidate for the filter.
   * - *n*\+4
     - The sandbox compares the candidate, inserts and pins a survivor, and
       the survivor is written into the queue. The filter report reaches the
       sample table.
   * - *n*\+5
     - The queue loads its output register.
   * - *n*\+6
     - ``pf_valid_o`` is high with the prefetch.

The first prefetch that a record's stride training produces is valid on the
issue port in cycle *n*\+6 when all of these hold:

* the stride engine trains on the record and its entry gives a new line (a
  trained stride in steady state, or the access that confirms a new stride),
  and the engine is not still generating for an earlier record;
* no other candidate of equal or higher level waits in the merge or the
  queue, none of a higher level reaches the merge in *n*\+3, and none of an
  equal level reaches it in *n*\+3 from an engine that the merge's round
  robin takes first;
* the sandbox passes the candidate, because its line is not held there and
  its set is not fully pinned;
* the output register is empty in cycle *n*\+5 or is accepted in it.

The latency target of the block is stated for a PC that is already IA on the
stride engine. Further candidates of the same record follow one per cycle.
Other candidates can go first by the rules of the merge and the queue, so
under load a prefetch can issue later than *n*\+6.

Prefetch issue port
~~~~~~~~~~~~~~~~~~~

The request is transferred in a cycle in which ``pf_valid_o`` and
``pf_ready_i`` are both high. While ``pf_valid_o`` is high and
``pf_ready_i`` is low, ``pf_o`` holds its value and ``pf_valid_o`` stays
high. Reset is the only exception, and it withdraws the request. After a
transfer, the next request, if any, is valid in the following cycle, so you
can take one request every cycle. The block never issues a line twice while
that line's sandbox entry lives, and you can drive ``pf_ready_i`` low for as
long as you like.

``pf_o.fill`` is chosen when the request is loaded into the output register,
one cycle before it is first valid. It is LLC when the registered congestion
level at that load is at or above ``CONGESTION.LLC_THRESHOLD``, and L2
otherwise. It does not change while the request waits.

Feedback port
~~~~~~~~~~~~~

Each of ``fb_unused_i`` and ``fb_late_i`` carries at most one event per cycle,
taken at the rising edge when its ``valid`` is high. The two ports are
independent, and both can carry an event in the same cycle. There is no
ready. Send ``fb_unused_i`` when a line filled by a prefetch is evicted
without a demand use, and ``fb_late_i`` when a demand hits a prefetch that is
still in flight. Both ports are registered on entry, so the throttle and the
event counters take an event of cycle *t* as an event of cycle *t*\+1 (see
Feedback throttle and Event counters).

Metadata port
~~~~~~~~~~~~~

The metadata port reads and writes 64-byte lines in the two L2 ways reserved
for temporal metadata. The 12-bit index addresses 4,096 lines, and the
mapping of the index onto L2 sets and ways belongs to the L2.

* A request is transferred in a cycle with ``md_req_valid_o`` and
  ``md_req_ready_i`` high. While it waits, the payload holds.
* The block has at most eight accesses outstanding. An access is outstanding
  from the transfer of its request to the transfer of its response. The
  outstanding accesses carry distinct tags and distinct indexes.
* The L2 answers every request, a read with its data and a write with a
  response that carries its tag. Responses can come in any order with any
  latency of one cycle or more.
* A response is transferred in a cycle with ``md_rsp_valid_i`` and
  ``md_rsp_ready_o`` high. ``md_rsp_ready_o`` comes from the last flop of the
  reset synchronizer and is high from the first cycle after reset, because
  every outstanding read has a line reserved for its data.
* The block registers ``md_rsp_valid_i`` and ``md_rsp_i`` on entry and uses a
  response in the cycle after its transfer. ``md_req_valid_o`` and every
  field of ``md_req_o`` come straight from flops.
* A response is judged against the accesses outstanding at the start of its
  transfer cycle. A request transferred in that same cycle is not yet
  outstanding, so a response that carries the tag of that request does not
  answer it.
* A response whose tag is not outstanding is accepted and dropped. It sets
  ``STATUS.MD_TAG_ERROR`` at the end of the cycle after its transfer and
  counts one MD_TAG_ERROR event. Its data is never used, and no access stops
  being outstanding because of it.
* The L2 and its metadata responder share the block's reset. You must
  guarantee that no response to a request made before a reset arrives after
  that reset.

.. include:: units/metadata_format.rst

Congestion input
~~~~~~~~~~~~~~~~

``congestion_i`` is registered on entry. The level you drive in cycle *n* is
the level used for the routing of a record taken in cycle *n* (the degree
clamp ``CONGESTION.CLAMPx``), and the level you drive in cycle *t* is the one
used for a fill decision made at a load in cycle *t*\+1. The register reads 0
during reset.

APB4 slave
~~~~~~~~~~

The register port is an APB4 slave. Every APB input is registered on entry,
and ``pready_o``, ``prdata_o`` and ``pslverr_o`` are driven from flops, so no
combinational path runs from an input port to an output port. Every transfer
therefore has at least one wait state. In the table, *a* is the first cycle of
the access phase, which is the cycle after the setup phase.

.. list-table:: Wait states per register group
   :header-rows: 1
   :widths: 32 12 14 42

   * - Transfer
     - Wait states
     - ``pready_o`` high in
     - Result
   * - Write, to any address
     - 1
     - *a*\+1
     - The write takes effect at the rising edge that ends *a*.
   * - Read outside the counter window
     - 1
     - *a*\+1
     - The value the register holds in *a*.
   * - Read of COUNTER_LO\ *k* or COUNTER_HI\ *k*
     - 2
     - *a*\+2
     - The count of the events whose event cycle is *a*\-1 or earlier.

An error (an unmapped address, or a write to a read-only register) has the
wait states of its kind. ``pslverr_o`` is then high in the ``pready_o`` cycle
and the read data is zero. ``pslverr_o`` is high only in a ``pready_o``
cycle, and ``prdata_o`` is zero except in the ``pready_o`` cycle of a read
without error. ``pready_o`` is low in setup phases, in idle cycles and during
reset. ``PADDR[1:0]`` and ``pprot_i`` are ignored.

You can start the next setup phase in the cycle after ``pready_o``, so
transfers back to back take three cycles each, or four for a counter read. A
read that follows a write in this way returns the written value.

The inputs are registered during reset too. A setup phase in the last cycle
of reset, or an access phase held through reset, starts a transfer whose
cycle *a* is the first cycle after reset, and you must hold such a transfer
until ``pready_o``. A master that gives up a transfer at reset must
therefore leave the bus idle before the last cycle of reset.

Port timing
~~~~~~~~~~~

Every data port is timed against ``clk_i`` at one sink of the block's own
clock tree, the clock pin of a flop of the intake's record register, so the
port timing follows the block's tree at each corner. You must clock the
flops on the other side of the ports from a die-level tree that is balanced
to the block's own insertion delay. The minimum delays below allow 30 ps of
skew between the two trees. The layout of the block is constrained with these
delays, drives and loads (``syn/constraint.sdc``).

.. list-table:: Port delays outside the block, from the clock at that sink
   :header-rows: 1
   :widths: 40 30 30

   * - Delay
     - Data inputs
     - Outputs
   * - Maximum
     - 1,000 ps
     - 1,000 ps
   * - Minimum
     - +5 ps
     - -40 ps
   * - Drive, at each corner's library
     - ``BUFx2_ASAP7_75t_R``
     -
   * - Load, at both corners
     -
     - 18 fF

The drive applies to every input but ``clk_i``, ``rst_ni`` and
``test_en_i`` included, and the load to every output. ``rst_ni`` and
``test_en_i`` are not timed. The reset asserts
asynchronously and its release is synchronized inside the block, and the
scan enable is held low in functional operation.

Registers
---------

The registers are 32 bits wide. An unmapped address, or a write to a
read-only register, returns PSLVERR. Such a read returns zero, and such a
write changes nothing. PSTRB selects the bytes written, and a write to a
writable register with PSTRB = 0 completes without error and changes nothing.
Where a field clamps its value, the clamp is applied to the value formed after
the PSTRB merge. A value that no clamp in the table covers is stored as
written, 0 included (PB, DB and THROTTLE.WINDOW, for example). Unused bits
read zero and ignore writes. A write-only register reads zero without error.

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 22 10 16 38

   * - Offset
     - Name
     - Access
     - Reset value
     - Notes
   * - 0x000
     - ID
     - RO
     - 0x5944_0100
     -
   * - 0x004
     - CTRL
     - RW
     - 0x0000_002F
     -
   * - 0x008
     - THRESH
     - RW
     - 0x000D_00C0
     -
   * - 0x00C
     - DEGREE
     - RW
     - 0x0000_0003
     -
   * - 0x010
     - EPOCH
     - RW
     - 0x0000_0064
     -
   * - 0x014
     - DEAD
     - RW
     - 0x0000_0096
     -
   * - 0x018
     - CONGESTION
     - RW
     - 0x0002_3699
     -
   * - 0x01C
     - THROTTLE
     - RW
     - 0x0000_4040
     -
   * - 0x020
     - STATUS
     - W1C
     - 0x0000_0000
     - Bit 1 is read-only.
   * - 0x024
     - COUNTER_CTRL
     - WO
     - 0x0000_0000
     -
   * - 0x028
     - PARITY_STATUS
     - W1C
     - 0x0000_0000
     - One bit per parity table.
   * - 0x02C
     - PARITY_ERROR
     - RO
     - 0x0000_0000
     - First error and error count.
   * - 0x030
     - PARITY_IRQ_EN
     - RW
     - 0x0007_FFFF
     - One interrupt enable per parity table.
   * - 0x034
     - PARITY_INJECT
     - RW
     - 0x0000_0000
     - ARMED is also cleared by the block.
   * - 0x040 + 4\ *e*
     - THROTTLE_STATE\ *e*
     - RO
     - 0x0900_0000
     - One register per engine, *e* = engine ID (0 to 3).
   * - 0x100 + 8\ *k*
     - COUNTER_LO\ *k*
     - RO
     - 0x0000_0000
     - Event counter *k* (0 to 31), bits 31:0.
   * - 0x104 + 8\ *k*
     - COUNTER_HI\ *k*
     - RO
     - 0x0000_0000
     - Event counter *k*, bits 47:32.

Every other offset is unmapped.

.. list-table:: Register fields
   :header-rows: 1
   :widths: 14 10 20 8 48

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning and write rule
   * - ID
     - 31:16
     - ID
     - 0x5944
     - Block identifier.
   * -
     - 15:0
     - VERSION
     - 0x0100
     - Version 1.0.
   * - CTRL
     - 3:0
     - ENGINE_EN
     - 0xF
     - One enable per engine, bit index = engine ID. A disabled engine does
       not train. Work already inside it drains.
   * -
     - 4
     - BYPASS
     - 0
     - Allocation bypass. Every enabled engine trains on every demand at the
       conservative degree and level 0. Tables and evaluator keep running.
   * -
     - 5
     - FLUSH_EN
     - 1
     - A change of ASID drops the record and starts a flush (see ASID flush).
   * -
     - 6
     - CLOCK_FORCE
     - 0
     - Holds the enables of the four engines high, which opens every gate
       that an engine enable alone controls. The group gates inside the
       engines and the gates of the other units keep their own enables. The
       field changes no result, only power.
   * - THRESH
     - 8:0
     - PB
     - 192
     - Proficiency boundary in 1/256 units. A value above 256 stores 256.
   * -
     - 24:16
     - DB
     - 13
     - Deficiency boundary in 1/256 units. A value above 256 stores 256.
   * - DEGREE
     - 3:0
     - CONS_DEGREE
     - 3
     - Conservative degree *c*. A value of 0 stores 1, above 9 stores 9.
   * - EPOCH
     - 7:0
     - EPOCH_LEN
     - 100
     - Demands per epoch. A value below 16 stores 16.
   * - DEAD
     - 7:0
     - DEAD_THRESHOLD
     - 150
     - Dead counter threshold. A value of 0 stores 1.
   * - CONGESTION
     - 3:0
     - CLAMP0
     - 9
     - Degree clamp at congestion level 0.
   * -
     - 7:4
     - CLAMP1
     - 9
     - Degree clamp at level 1.
   * -
     - 11:8
     - CLAMP2
     - 6
     - Degree clamp at level 2.
   * -
     - 15:12
     - CLAMP3
     - 3
     - Degree clamp at level 3. For every clamp, 0 stores 1 and a value
       above 9 stores 9.
   * -
     - 17:16
     - LLC_THRESHOLD
     - 2
     - Congestion level from which prefetches fill the LLC only.
   * - THROTTLE
     - 7:0
     - WINDOW
     - 64
     - Throttle window *W* in issued prefetches of one engine. A value of 0
       turns the throttle off (see Feedback throttle).
   * -
     - 15:8
     - UNUSED_THRESHOLD
     - 64
     - Unused share *T* that lowers an engine's cap, in 1/256 of the window.
   * - STATUS
     - 0
     - MD_TAG_ERROR
     - 0
     - Sticky. Set by a metadata response whose tag is not outstanding. A
       write with PSTRB[0] and PWDATA[0] set clears it.
   * -
     - 1
     - FLUSH_ACTIVE
     - 0
     - Read-only. High while an ASID flush runs.
   * - COUNTER_CTRL
     - 0
     - CLEAR
     - 0
     - A write with PSTRB[0] and PWDATA[0] set clears every event counter.
       Reads as 0.
   * - PARITY_STATUS
     - 18:0
     - TABLES
     - 0
     - Sticky, bit *t* for parity table *t*. Set by a parity error of that
       table. A write of one with its byte strobe clears the bit.
   * - PARITY_ERROR
     - 7:0
     - INDEX
     - 0
     - Word address of the first error in its table.
   * -
     - 12:8
     - TABLE
     - 0
     - Table of the first error.
   * -
     - 31:16
     - COUNT
     - 0
     - Parity errors since PARITY_STATUS was last all clear, saturating at
       65,535. The whole register reads 0 while PARITY_STATUS is 0.
   * - PARITY_IRQ_EN
     - 18:0
     - TABLES
     - 0x7FFFF
     - Bit *t* lets PARITY_STATUS bit *t* raise ``err_irq_o``.
   * - PARITY_INJECT
     - 4:0
     - TABLE
     - 0
     - Table whose next write is to carry a flipped parity bit.
   * -
     - 31
     - ARMED
     - 0
     - A write with PSTRB[3] set arms the flip when PWDATA[31] is set and
       cancels it when it is clear. The block clears the bit when the table's
       next write takes the flip. A write that leaves TABLE at 19 or above
       clears ARMED.
   * - THROTTLE_STATE\ *e*
     - 7:0
     - ISSUED
     - 0
     - Prefetches of engine *e* issued in the current window.
   * -
     - 15:8
     - UNUSED
     - 0
     - Unused feedback events of engine *e* in the current window,
       saturating at 255.
   * -
     - 23:16
     - LATE
     - 0
     - Late feedback events of engine *e* in the current window, saturating
       at 255.
   * -
     - 27:24
     - CAP
     - 9
     - Degree cap of engine *e*, 1 to 9.
   * - COUNTER_LO\ *k*
     - 31:0
     - COUNT_LO
     - 0
     - Bits 31:0 of event counter *k*. The read latches bits 47:32.
   * - COUNTER_HI\ *k*
     - 15:0
     - COUNT_HI
     - 0
     - Bits 47:32 of event counter *k* (see Event counters).

A register write whose access phase begins in cycle *w* is used by every
decision made in cycle *w*\+1 or later. The decisions that read each field
are made in these cycles.

.. list-table:: Cycle in which each field is read
   :header-rows: 1
   :widths: 40 60

   * - Field
     - Read in
   * - ENGINE_EN, BYPASS, CONS_DEGREE, CLAMP0 to CLAMP3
     - *n*\+1 of a record (routing)
   * - FLUSH_EN
     - *n*\+1 of a record (intake). It is not read while a flush runs.
   * - EPOCH_LEN, DEAD_THRESHOLD
     - *n*\+2 of a record (sample table)
   * - LLC_THRESHOLD
     - the cycle in which the queue loads its output register
   * - PB, DB
     - the cycle in which the evaluator takes a snapshot (``snap_valid_o``
       and ``snap_ready_i`` both high). All four verdicts of that snapshot
       use this one setting, and a THRESH write in either evaluation stage
       takes effect from the next snapshot.
   * - WINDOW, UNUSED_THRESHOLD
     - every cycle (throttle)
   * - CLEAR
     - the first access cycle of the write (see Event counters)
   * - PARITY_IRQ_EN, PARITY_INJECT
     - every cycle (see Parity errors)

A read of STATUS, PARITY_STATUS, PARITY_ERROR, PARITY_INJECT or
THROTTLE_STATE\ *e* returns the state held in the first cycle of its access
phase, so an event in that cycle shows in the next read.
Counter reads follow the rule in Event counters.

Feedback throttle
~~~~~~~~~~~~~~~~~

The throttle keeps three window counts and a degree cap for every engine *e*,
all visible in THROTTLE_STATE\ *e*. ISSUED counts the prefetches of engine *e*
accepted on the issue port (``pf_o.engine`` = *e* at the handshake). UNUSED
counts the events on ``fb_unused_i`` and LATE the events on ``fb_late_i`` whose
``engine`` field is *e*. Both feedback ports and an issue can fall in one cycle
for one engine, and each is counted.

A window of engine *e* ends in the cycle of an issue of engine *e* that brings
ISSUED to *W* or above. Feedback of that cycle counts in the ending window.
With *u* the UNUSED count including that feedback, the cap then moves as
follows:

.. list-table:: Cap step at a window end (*W* and *T* from THROTTLE)
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Cap
   * - 256 x *u* > *T* x *W*
     - lowered by one, not below 1
   * - 512 x *u* < *T* x *W*
     - raised by one, not above 9
   * - otherwise
     - held

ISSUED, UNUSED and LATE of the engine then restart from zero, and feedback
from the next cycle on counts in the new window. If you lower WINDOW below an
engine's ISSUED count, that engine's window ends at its next issue. While
WINDOW is 0, every count is held at zero and every cap at 9. Reset sets every
count to zero and every cap to 9, and feedback taken in the first cycle after
reset is counted.

The cap limits the degree in the routing of each engine. A trained engine's
degree is its state's degree limited by its cap and by the congestion clamp,
and never below 1. A cap that changes at the end of cycle *t* is used by
records whose routing is made in *t*\+1 or later. LATE is counted for you to
read and does not move the cap.

ASID flush
~~~~~~~~~~

The intake keeps the current ASID. The first record after reset sets it
without a flush. With FLUSH_EN set, a record whose ASID differs from the
current one is dropped, its ASID becomes the current ASID, and a flush starts.
FLUSH_ACTIVE rises in *n*\+2 of that record.

While the flush runs, every record is dropped and counted in FLUSH_DROP,
whatever its ASID, and no record changes the current ASID. No metadata read
is started. Prefetches already in the merge and the queue keep issuing. The
flush waits until no metadata access is outstanding, every engine is idle and
no epoch evaluation is pending, for four cycles in a row. It then clears the
PC-keyed tables (intake history, allocation table, sample table, evaluation
queue, the engines' PC and region tables and the spatial pattern history) in
one cycle and ends. The
sandbox, the queue, the merge FIFOs and the temporal metadata cache are kept.
FLUSH_ACTIVE is still high in the cycle of the clear. The clear comes in
*n*\+6 at the earliest, and no later than the last of the cycles that the
table below gives for the request and for the last event of each other kind
before the clear. A flush requested in the temporal engine's clear after reset
clears no later than R+69 (see Reset), or at the latest cycle of the table
if that is later. A parity error found during the flush can delay the
clear further, and no bound is given for it.

.. list-table:: Latest clear
   :header-rows: 1
   :widths: 64 36

   * - Event
     - Latest clear
   * - The request, in *n*\+1
     - *n*\+20
   * - A metadata response transferred in cycle *t*
     - *t*\+17
   * - A candidate of the stream, stride or spatial engine in cycle *c*
     - *c*\+5
   * - A candidate of the temporal engine in cycle *c*
     - *c*\+7
   * - A snapshot taken by the epoch evaluator in cycle *s*
     - *s*\+8

Every record whose *n*\+1 lies between the cycle of the request and the
cycle of the clear, both included, is dropped. A record whose *n*\+1 falls
after the earliest clear and no later than the latest clear may be dropped
or taken.

.. list-table:: Requests that meet a running flush
   :header-rows: 1
   :widths: 34 66

   * - Request
     - Outcome
   * - A record with a second new ASID
     - Dropped like every record of the flush. The flush neither restarts
       nor lasts longer. After the flush, the first record whose ASID differs
       from the adopted one starts a new flush.
   * - A write that clears FLUSH_EN
     - The running flush completes, and records are dropped until it ends.
       Later ASID changes only update the current ASID.
   * - Reset
     - The flush ends at once with the rest of the block. No ASID is held
       after reset, and the first record sets it without a flush.

Event counters
--------------

The block counts 32 kinds of event in counters of 48 bits. Every event is
counted exactly, and several events of one counter in one cycle all count.
The merge drops, the page cuts, the feedback events and the queue drops are
summed over the engines into one counter each (FIFO_DROP, PAGE_DROP, FB_LATE,
FB_UNUSED and QUEUE_DROP), because the block has 32 counters. Per-engine
feedback counts are in THROTTLE_STATE\ *e* for the current window.

.. list-table:: Event counters
   :header-rows: 1
   :widths: 8 18 54 20

   * - *k*
     - Name
     - Event
     - Event cycle
   * - 0
     - RECORD
     - A valid record taken on ``obs_i``. RECORD equals DEMAND plus
       SUPPRESSED plus FLUSH_DROP.
     - *n*\+1
   * - 1
     - DEMAND
     - A record that becomes a demand.
     - *n*\+1
   * - 2
     - SUPPRESSED
     - A record suppressed because its line matches a recent record.
     - *n*\+1
   * - 3
     - FLUSH_DROP
     - A record dropped for the ASID flush, the record that starts the flush
       included.
     - *n*\+1
   * - 4
     - ALLOC_MISS
     - A demand that misses the allocation table and allocates an entry. A
       hit whose states fail parity allocates its own entry again and is
       counted too.
     - *n*\+2
   * - 5
     - DEAD_RESET
     - A dead reset applied to an allocation entry. A dead reset discarded
       because an allocation of the same entry in the same cycle wins is not
       counted, and neither is one whose entry no longer holds its PC.
     - *n*\+2
   * - 6
     - EPOCH_CLOSE
     - An epoch close whose snapshot enters the evaluation queue.
     - *n*\+2
   * - 7
     - EPOCH_POSTPONED
     - An epoch close postponed because the evaluation queue is full.
     - *n*\+2
   * - 8 + *e*
     - ACTIVITY\ *e*
     - Table reads plus table writes of engine *e*, as each engine's section
       of the design specification counts them. Several can fall in one
       cycle. The temporal engine's clear after reset and the spatial
       engine's zero fill are not counted.
     - the access
   * - 12 + *e*
     - TRAIN_DROP\ *e*
     - A routed training that engine *e* drops. For the stride engine
       (*k* = 13) it is a demand whose generation job is dropped, because
       every routed demand still trains its entry, or a waiting job dropped
       because its word fails its parity check. For the spatial engine
       (*k* = 14) a dropped pattern-history update also counts.
     - the drop
   * - 16 + *e*
     - ISSUED\ *e*
     - A prefetch of engine *e* accepted on the issue port.
     - the handshake
   * - 20 + *e*
     - CONFIRMED\ *e*
     - A demand that confirms a prefetch of engine *e*.
     - *n*\+3 of the demand
   * - 24
     - FIFO_DROP
     - A candidate of any engine dropped at a full merge FIFO.
     - the push
   * - 25
     - PAGE_DROP
     - Candidate lines that the stream or the stride engine cut from a
       trigger's degree because they lie beyond the edge of the trigger's
       page. Each training adds its page cut, as the design specification
       gives it for the two engines (stream engine, Generation, and stride
       engine, Generation). A stream and a stride cut of one demand fall in
       one cycle, so one cycle can add up to 18.
     - *n*\+3 of the demand
   * - 26
     - FB_LATE
     - An event on ``fb_late_i``.
     - the cycle after it is taken
   * - 27
     - FB_UNUSED
     - An event on ``fb_unused_i``.
     - the cycle after it is taken
   * - 28
     - FILTER_DUP
     - A candidate dropped by the sandbox filter as a duplicate.
     - the filter compare
   * - 29
     - FILTER_PINNED
     - A candidate dropped because every way of its sandbox set is pinned.
     - the filter compare
   * - 30
     - QUEUE_DROP
     - A queue entry of any engine dropped when a survivor meets a full
       queue.
     - the push
   * - 31
     - MD_TAG_ERROR
     - A metadata response whose tag is not outstanding.
     - the cycle after the response

A counter read returns the events up to the cycle before its access phase,
as the APB4 slave section gives. Between two clears or resets, a later read
of a counter never returns less than an earlier one, unless the counter has
wrapped from 2\ :sup:`48`\-1 to 0 or was restarted after a parity error of
its word.

Read a counter low half first. A read of COUNTER_LO\ *k* returns bits 31:0 and
latches bits 47:32 of the same value. A read of COUNTER_HI\ *k* returns the
latched bits when the last COUNTER_LO read since reset or the last clear was
of counter *k*, and the current bits 47:32 otherwise. The latch holds until
the next COUNTER_LO read, so a low read followed by a high read of the same
counter always gives one 48-bit value, even while the counter moves.

Reset sets every counter to zero, and the events of the first cycle after
reset are the first to count. A read whose access phase begins in that cycle
returns zero. A write of COUNTER_CTRL.CLEAR whose access phase begins in cycle
*w* discards every event of cycle *w*\-1 and earlier, keeps the events of
cycle *w* and later, and empties the high latch.

A counter word is protected by even parity (see Parity errors). Once the
sweep has written a word since the last reset or clear, a read of
COUNTER_LO\ *k* or COUNTER_HI\ *k* whose word fails the check answers with
PSLVERR and zero data, keeps its two wait states and empties the high latch
if it is a low read. The sweep restarts the counter at its next write of
the word, at most 65 cycles later. The write stores the events not yet
added to the word and drops the old count, so the counter starts again from
about zero. That write reports the error once, as table 18 (event counters)
with index *k*, however many reads failed before it. A word never written
since the last reset or clear reports nothing and answers no PSLVERR, and a
clear before the restart makes a failing word such a word.

Parity errors
-------------

Every register-file table of the block that has parity reports a failing
word that it holds as written. The tables are numbered as below, and copies
of one table (for example the four sandbox ways) share one number. Only the
tables 0 to 16 and the event counters (18) have parity in this release.
Table 17 has no register file and never reports, so bits 0 to 16 and 18 can
be set.
A word that was never written since reset never reports an error, so a block
that comes out of reset with random register-file contents reports none.

.. list-table:: Parity tables
   :header-rows: 1
   :widths: 10 40 10 40

   * - *t*
     - Table
     - *t*
     - Table
   * - 0
     - Allocation states
     - 10
     - Waiting stride jobs
   * - 1
     - Sample counts
     - 11
     - Temporal previous keys
   * - 2
     - Demand and dead counters
     - 12
     - Temporal walk words
   * - 3
     - Counts waiting for evaluation
     - 13
     - Metadata cache line states
   * - 4
     - Sandbox ways
     - 14
     - Metadata cache pairs
   * - 5
     - Sandbox replacement trees
     - 15
     - Written-line map
   * - 6
     - Spatial training words
     - 16
     - Queue payload
   * - 7
     - Pattern history rows
     - 17
     - Queue release locations
   * - 8
     - Stream tracker words
     - 18
     - Event counters
   * - 9
     - Stride training entries
     -
     -

An error of table *t* in cycle *c* sets PARITY_STATUS bit *t* at the end of
*c*. Errors of several tables in one cycle set all their bits and all add to
COUNT. If PARITY_STATUS is all clear after the clears of cycle *c*, the
error of *c* with the lowest table number is taken as the first error into
TABLE and INDEX, and COUNT restarts from the errors of *c*. Otherwise the
first error is kept and COUNT goes on. A set and a clear of one bit in one
cycle leave the bit set.

``err_irq_o`` is high from cycle *c*\+1, in the same cycles as the status
bit, and is low during reset. It falls at the end of the cycle whose clear
or enable write leaves no enabled status bit set.

A write of PARITY_INJECT with ARMED set arms one flip for TABLE. The table's
next write, in any of its copies, stores a flipped parity bit and clears
ARMED. The flipped word fails when it is next read, and its unit handles it
with the outcome of that table (for the event counters, see Event counters).
A flip of a table without parity in this release stays armed until you
cancel it. The event counters are written by their sweep in nearly every
cycle, so their flip is taken within a few cycles of the write. A flip of an
engine table waits for a write of that table, which only that engine's
training traffic makes, and the engine outcomes are given in the design
specification (Register file parity).

Reset
-----

While the block is in reset, no port accepts a transfer.

* ``pready_o``, ``pf_valid_o``, ``md_req_valid_o``, ``md_rsp_ready_o`` and
  ``err_irq_o`` are low. ``prdata_o`` and ``pslverr_o`` are zero.
* ``obs_i``, ``fb_unused_i``, ``fb_late_i``, ``pf_ready_i``,
  ``md_req_ready_i``, ``md_rsp_valid_i`` and ``congestion_i`` are ignored.
* Every table, FIFO and queue is empty, every allocation state is UI, every
  counter is zero, the congestion register is 0, no ASID is held, and every
  register has its reset value.

Driving ``rst_ni`` low puts the block into reset at once, whether or not the
clock runs. Release goes through a two-stage reset synchronizer. Call E1 and
E2 the first two rising edges of ``clk_i`` after ``rst_ni`` rises. The block
is still in reset at E1 and at E2, and leaves it just after E2. The cycle that
begins at E2 is the first cycle after reset. If ``rst_ni`` rises within the
setup window of a clock edge, that edge may not count and the release can
come one cycle later, so a testbench releases ``rst_ni`` away from a rising
edge.

With ``test_en_i`` high the synchronizer is bypassed, and the block leaves
reset as soon as ``rst_ni`` rises, without waiting for E1 and E2. Scan mode
is for test only, and no functional timing in this document holds in it.

.. list-table:: First cycles after reset (cycle R begins at E2)
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - What you see
   * - before R
     - Every output as in reset. Inputs are ignored, including a record
       valid at E1 or E2.
   * - R
     - ``md_rsp_ready_o`` is high. An APB access phase held through reset
       is taken as if its first access cycle were R, so it completes with
       the wait states of its register group counted from R, and its write
       takes effect at the end of R. A record valid in R is taken
       (it is cycle *n* for that record) and its ASID becomes the current
       ASID. A metadata response valid in R is accepted and, because no tag is
       outstanding, sets ``STATUS.MD_TAG_ERROR`` at the end of R+1.
       ``pf_valid_o`` and ``md_req_valid_o`` are low.
   * - R+1 and later
     - Normal operation. ``pf_valid_o`` can first be high in R+8, because a
       stride PC needs three demands before it generates a line.

The temporal engine clears its cache line states and its written-line map in
the 64 cycles from R to R+63, one line and one map row a cycle, and holds its
``busy_o`` high throughout. Call a temporal trigger a demand routed to the
temporal engine that missed the L2 or is the first use of a prefetched line.
A trigger taken in the clear that records a pair waits until the clear ends,
so the later triggers of the clear are dropped and counted in
TRAIN_DROP\ *e* of the temporal engine. A walk started in the clear ends at
its first probe without a candidate. An ASID flush requested in the clear
waits for its end, because the flush controller waits for every engine to be
idle.

The spatial engine needs no clear. Its entry valid bits and the valid flops
of its pattern history rows are reset, so it trains from cycle R and a
pattern row not yet written reads as all counters zero. The other engines
and units have no clear period either.

A reset in mid-traffic discards all work in flight. Records already taken are
lost. A prefetch presented on ``pf_o`` and not yet accepted is withdrawn when
``pf_valid_o`` falls, is never issued, and is not counted as issued. Because
the L2 and its metadata responder are reset with the block, no response to a
request made before the reset may arrive after it. A response that breaks
this rule is handled as an unexpected tag.

Ordering
--------

The table gives the outcome wherever two requests meet on one address or
resource, or states that the order is free. "Same cycle" means the cycle in
which both compare or update, as given in the record pipeline. Allocation
states, the sandbox and the queue are described in the design specification.

.. list-table:: Outcomes where requests meet
   :header-rows: 1
   :widths: 34 66

   * - Requests that meet
     - Outcome
   * - A demand's confirmation and the insert of the same line, same cycle
     - The insert is ordered first. With an equal PC hash the demand finds
       the new entry pinned, marks it used and counts no confirmation. With a
       different PC hash it misses, and the new entry stays unused.
   * - A confirmation and an insert that picks the way the confirmation hits
     - The insert evicts the old entry first. The confirmation misses, counts
       nothing, and the new entry stays as inserted (unused).
   * - A confirmation of a line whose prefetch waits in the queue or output
       register, compared before the issue handshake cycle of the line
     - The entry is pinned. The demand marks it used and counts no
       confirmation, and the later issue still counts as issued.
   * - A demand's confirmation and the issue handshake of the same line,
       same cycle
     - The unpin is ordered first. The prefetch that leaves on the issue
       port in that cycle counts as issued. With an equal PC hash the demand
       marks the entry used and counts one confirmation for its PC and the
       entry's engine, as a demand compared one cycle later would. The
       issue report reaches the sample table in *t* and the confirmation in
       *t*\+1. With a different PC hash the demand misses, and the entry
       stays unused. The handshake cycle *t* is the cycle in which
       ``pf_valid_o`` and ``pf_ready_i`` are both high, however many cycles
       the request waited before it. The confirmation compare of a record
       on ``obs_i`` in cycle *n* is in *n*\+2, so the demand meets the
       handshake when its record is on ``obs_i`` in *t*\-2 and the intake
       neither suppresses nor drops it.
   * - A candidate's filter compare and the queue drop of the same line,
       same cycle
     - The invalidate is ordered first. A queue drop happens only in the
       filter compare cycle of the survivor whose push overflows the queue,
       so the candidate that meets the drop of its own line is the one whose
       survival causes that drop. They meet when, in the candidate's filter
       compare cycle (*n*\+4 for a candidate picked on arrival), the queue
       holds 32 entries besides the output register, ``pf_valid_o`` is high,
       ``pf_ready_i`` is low, and the oldest of the 32 by age, whatever its
       level, is of the candidate's line. The candidate finds no valid
       entry for its line and is new. It is inserted and pinned in the
       lowest-numbered invalid way of its set,
       with the dropped way counted as invalid, so it takes the dropped way
       unless a lower way is invalid. It goes to the queue as a survivor,
       and its push drops the old entry, which counts in QUEUE_DROP for that
       entry's engine. The candidate counts in neither FILTER_DUP nor
       FILTER_PINNED, because the dropped way is free. With ``pf_ready_i``
       high in that cycle the queue drops nothing, and the candidate is a
       duplicate.
   * - A candidate of another line and a queue drop, same cycle
     - The filter compare sees the dropped entry as it stood at the start of
       the cycle, valid and pinned, so the dropped way is neither a victim
       nor a free way for the candidate. A candidate whose set is fully
       pinned is dropped (FILTER_PINNED) and, having no push, causes no
       queue drop.
   * - A demand's confirmation and the queue drop of its line, same cycle
     - The invalidate is ordered first, so the demand misses the dropped
       entry and counts nothing. The entry was pinned, so it would count
       nothing either way. If the cycle's survivor is of the same line, the
       demand compares against the new entry as for a confirmation and an
       insert of the same line.
   * - A candidate's filter compare and the unpin of its line, same cycle
     - The entry stays valid, so the candidate is a duplicate. For the
       victim choice and the full-set check of a candidate of another line
       in that set, the entry counts as pinned until the end of the cycle.
   * - An allocation and a state update (epoch result or dead reset) of one
       entry, same cycle
     - The allocation wins and the update is discarded. A discarded dead
       reset does not count in DEAD_RESET.
   * - A dead reset and an epoch result of one entry, same cycle
     - The dead reset wins and the epoch result is discarded. A dead reset
       while the entry's snapshot is being evaluated drops that result too.
   * - A routing lookup and a state update of its entry, same cycle
     - The routing uses the states from before the update.
   * - An epoch close, or issued and confirmed increments, and a dead reset
       of one entry, same cycle
     - The close is discarded, and so is every snapshot of the entry still
       in the evaluation queue. The entry's counts, demand counter and dead
       counter clear, and the issued and confirmed increments of the cycle
       then count toward the cleared entry, as they do at an epoch close.
   * - An allocation of a sample entry and reports or the demand for its new
       PC, same cycle
     - The entry's counters clear first, then the reports and the demand
       apply. Reports for the evicted PC find no entry from this cycle on and
       are discarded.
   * - An epoch close and issued or confirmed increments of that entry, same
       cycle
     - The snapshot holds the counts from the start of the cycle. The
       increments count in the new epoch.
   * - An issued and a confirmed increment of one PC and engine, same cycle,
       with a counter at 255
     - Both counters halve once, then both increments apply.
   * - A filter report and a demand of one PC, same cycle
     - The report counts as arriving before the demand, so that demand
       clears the dead counter if the PC has an IA engine.
   * - Two candidates of one line in consecutive cycles
     - The second sees the first's insert and is dropped as a duplicate. If
       the first was dropped because its set was fully pinned, the second is
       judged on its own. Two candidates never reach the filter in one
       cycle.
   * - Issue of the output register and a queue overflow, same cycle
     - They never meet. A handshake reloads the output register from the
       queue, so a survivor pushed in that cycle finds room.
   * - A survivor and a queue selection, same cycle
     - The survivor is written at the end of the cycle and can be selected
       from the next cycle.
   * - Two demands of one PC in consecutive cycles
     - The second sees the first's allocation and LRU update, and the stride
       engine trains on them in order.
   * - Configuration write and a decision that reads the field, same cycle
     - The decision uses the old value.
   * - A metadata response and a metadata request of the same tag, same
       cycle
     - The response is unexpected (see Metadata port). The request stays
       outstanding, and its own later response is used as its answer.
   * - Set and clear of ``STATUS.MD_TAG_ERROR``, same cycle
     - The bit ends set.
   * - A parity error and the clear of its PARITY_STATUS bit, same cycle
     - The bit ends set. If no other bit stays set, the error becomes the
       first error and COUNT restarts from it.
   * - A write of PARITY_INJECT and the write that takes the armed flip,
       same cycle
     - The old flip is taken. A write with PSTRB[3] then arms or cancels
       by PWDATA[31], and a write without it leaves ARMED clear.
   * - A record with a new ASID
     - The current ASID takes the new value. With ``CTRL.FLUSH_EN`` set the
       record is dropped, is not put into the history, and a flush is
       requested. With it clear the record goes on as a normal record.
   * - Reset while a prefetch is presented and not accepted
     - The request is withdrawn and never counted as issued.
   * - First cycle after reset
     - As given in the table of the Reset section.
   * - A temporal trigger or an ASID flush and the temporal clear after
       reset
     - As given in the Reset section.
   * - Feedback and the issue that ends that engine's throttle window, same
       cycle
     - The feedback counts in the ending window.
   * - A record with a new ASID while a flush runs
     - As given under ASID flush.
   * - ``CTRL.FLUSH_EN`` cleared while a flush runs
     - The flush completes.
   * - ``COUNTER_CTRL.CLEAR`` and events, same cycle
     - The events of the clear's cycle count after the clear.
   * - Candidates of several engines in the merge, and entries in the queue
     - The merge picks by level and then round robin, and the queue by level
       and then age. The design specification gives both rules, and no order
       is left free.
