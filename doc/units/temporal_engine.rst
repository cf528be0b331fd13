Temporal engine
---------------

The temporal engine learns, per PC, which miss followed which, and replays
those chains of physical lines. It keeps the pairs (trigger, successor) in
the L2's reserved ways in the format given under Metadata port in the
interface specification, and caches 64 metadata lines in the block. A
trigger *A* records the pair (previous trigger of its PC, *A*) and then walks
the recorded successors from *A*, nearest first, up to the routed temporal
degree.

The engine is built from four modules. ``yd_temporal_engine`` takes the
routed demand and holds the training table, the record stage and the
allocation of cache lines. ``yd_temporal_walk`` walks the successors and
drives the candidate port. ``yd_temporal_cache`` holds the line states, the
pair slots and the written-line map, and ``yd_temporal_tracker`` holds the
tracker slots and the request register of the metadata port.

In this section *n* is the cycle of the record, so ``routed_i`` belongs to
*n*\+2. Every rule below is decided on the state at the start of its cycle,
so a tracker slot freed in a cycle is free from the next cycle on. The line
hashes *F*, *T*, the index *F*\[11:0], the slot *F*\[14:12] and the 28-bit
key {*T*, *F*} of a line are those of the metadata format.

Successors as triggers
~~~~~~~~~~~~~~~~~~~~~~

A successor is a recorded physical line, not a line formed from the trigger.
Each candidate carries trigger = the successor line, offset 0, ``huge`` 0,
engine TEMPORAL, and the PC hash and routed temporal level of the demand
that started the walk. The merge's page check therefore compares the
successor with itself and always passes it. You must not clamp successors to
the trigger's page, because the lines of a pointer chase lie on unrelated
pages and nearly every successor would be dropped.

Training qualification and drop rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A routed demand qualifies in *n*\+2 when ``routed_i.demand.valid`` and
``routed_i.route.eng[YD_ENG_TEMPORAL].train`` are set and the demand missed
the L2 (``l2_hit`` clear) or was the first use of a prefetched line
(``first_use`` set). Nothing else reads or writes the engine's tables.

A qualifying demand is taken or dropped in its *n*\+2. It is dropped when the
record stage (see Record stage) holds an earlier trigger at the start of
*n*\+2 that does not complete in *n*\+2. A dropped demand changes nothing,
reads nothing and pulses ``train_drop_o`` in *n*\+2. A taken demand becomes
trigger *A*. In its *n*\+2 it reads the training table, enters the record
stage for *n*\+3, and starts its walk, which ends any walk still running.

Training table
~~~~~~~~~~~~~~

The training table has 64 entries at index ``pc_hash``\[5:0], in two
``yd_ram_1r1w`` read together in *n*\+2: the prev words in one of 64 x 64 and
the walk words in one of 64 x 61, which leaves out the zero field. The valid bit of each
entry is a flop, cleared at reset and by ``flush_i``.

.. list-table:: Training entry
   :header-rows: 1
   :widths: 18 18 64

   * - Field
     - Bits
     - Content
   * - PC tag
     - prev word 63:28
     - ``pc`` field bits 35:0 of the PC that owns the entry
   * - prev
     - prev word 27:0
     - Key of the PC's previous trigger
   * - (zero)
     - walk word 63:61
     - Not stored, read as zero
   * - pred valid
     - walk word 60
     - A predicted successor is held
   * - pred
     - walk word 59:32
     - Key of the predicted successor, the first successor found by the
       entry's last walk
   * - end
     - walk word 31:4
     - Key of the line where the last walk ended
   * - ahead
     - walk word 3:0
     - Number of chain lines from the predicted successor to the end,
       counting both, that have been pushed

An entry hits when its valid bit is set and its PC tag equals the demand's
``pc``\[35:0]. In *n*\+2 the trigger reads the entry and sets the valid bit,
and in *n*\+3 it writes the prev word (tag, prev = key of *A*). The record
stage keeps the prev key in a register from *n*\+3 on. If the entry missed,
the walk word is written as zero in *n*\+3, unless the walk writes it in that
cycle. The walk word is otherwise written when a walk ends (see Walk end). A
walk word is used only for an entry that hits, and every entry that hits has
had its walk word written since it was last taken over, so no walk-valid bit
is kept. A read in *n*\+2 returns every prev word and walk word written up to
and including *n*\+2, so back-to-back triggers of one PC see each other's
writes.

Record stage
~~~~~~~~~~~~

The record stage holds one trigger from its *n*\+3 until its pair is written
or abandoned. The pair (*P*, *A*) is recorded when the entry hit and the key
of *A* differs from prev (*P* below is the line with key prev). Otherwise the
trigger completes in *n*\+3 without a pair.

A trigger that records a pair needs the state of cache line *L* =
*F*\(*P*)[5:0] (see Metadata cache). The engine keeps the state of the line
of the last taken trigger, which that trigger's walk read in its *n*\+2, and
follows every write to it. When *L* is that line, which is the usual case
because *P* is most often the trigger taken before *A*, the stage is in state
CHECK from *n*\+3. Otherwise it reads the state of *L* in *n*\+3 and is in
state CHECK from *n*\+4. From then on it follows every change of *L*'s state.

The pair is written into slot *F*\(*P*)[14:12] of the cache line of index
*F*\(*P*)[11:0] as {1, *T*\(*P*), *A*}, which makes the line dirty. In each
cycle in state CHECK the stage does the first of these that applies to *L*:

#. The sweep after reset runs: wait, and read the state of *L* again.
#. *L* holds *P*'s index and is valid: the pair is written and the trigger
   completes, unless a read response is written in the cycle.
#. *L* is pending for *P*'s index (see Metadata cache) and its tracker slot
   is in phase WB_WAIT, RD_REQ, RD_WAIT or EMPTY_FILL: the pair is written
   and its slot is marked in the tracker slot's mask, unless a read response
   is written in the cycle. The trigger completes.
#. *L* is pending for another index, or for *P*'s index with its tracker
   slot in WB_READ, whose victim has not yet been read for its write-back:
   wait.
#. ``flush_active_i`` is high: the trigger completes with no pair.
#. No tracker slot is free, or a mark is pending (see Written-line map):
   wait.
#. Otherwise the miss unit reads the written-line map for *P*'s index, and
   the stage moves to state MAP for the next cycle.

In state MAP the stage allocates *L* for *P*'s index (see Allocation) unless
*L* now holds *P*'s index or is pending, ``flush_active_i`` is high (the
trigger then completes with no pair), no slot is free or a mark is pending.
It returns to CHECK for the next cycle in every case except two. With
``flush_active_i`` high the trigger completes, and in a cycle with a read
response written the stage stays in MAP and tries again in the next cycle.

Metadata cache
~~~~~~~~~~~~~~

The cache holds 64 metadata lines, direct mapped, and index *i* lives in line
*i*\[5:0] with cache tag *i*\[11:6]. Slot *k* of every cached line is word
*i*\[5:0] of the *k*-th of eight ``yd_ram_1r1w`` of 64 x 64. A line is valid
when it holds its index's pairs, and pending while an allocation for the index
in its tag is in progress. A pending line is never valid.

The state of every line is one word of a ``yd_ram_1r1w`` of 64 x 12.

.. list-table:: Line state
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Content
   * - tag
     - 11:6
     - Cache tag of the index the line holds or is allocated for
   * - valid
     - 5
     - The line holds its index's pairs
   * - pending
     - 4
     - An allocation of the line is in progress
   * - dirty
     - 3
     - The line changed while cached (read only while valid)
   * - slot
     - 2:0
     - Tracker slot of the allocation (read only while pending)

The record stage and the walk each read the state of their line once, the
record stage first when both ask in one cycle, and keep it in their own
register from the next cycle on. Every later write to that line replaces the
copy in the cycle it is written, so each reader sees its line as it stands
at the start of every cycle. One state is written a cycle, the first of these
that applies:

#. the sweep after reset, which writes every line as not valid and not
   pending, one a cycle;
#. a fill (see Tracker and requests), which makes the line valid;
#. a recorded pair into a valid clean line, which makes it dirty;
#. an allocation;
#. a cancelled read (see Tracker and requests);
#. the drop of a line whose state or pair failed its parity check (see
   Parity).

A pair recorded into a dirty or a pending line changes no state, because the
fill of a pending line takes its dirty bit from the slot's mask.

A flush leaves the cache, its dirty lines and the written-line map
untouched, because they are keyed by physical line.

Written-line map
~~~~~~~~~~~~~~~~

One ``yd_ram_1r1w`` of 64 x 64 holds a bit per metadata index (row
*i*\[11:6], bit *i*\[5:0]). A set bit means that the index has been written
to the L2 since reset, or that its write-back has been decided. The sweep
after reset writes every row as zeros. Bits are set only by marks, and never
cleared, except that a row failing its parity check is rewritten as zeros
(see Parity).

An allocation whose victim is dirty leaves a mark, which keeps the victim's
index and the allocation's tracker slot. While a mark is pending, no line is
allocated and neither the record stage nor the walk reads the map, so at
most one mark is pending. The mark reads the victim's row in the first cycle
in which no read response is written and the record stage is not in state
MAP. In the first later cycle in which no read response is written it writes
the row back with the victim's bit set, or leaves it unwritten if the bit is
already set, and the mark ends. An empty fill waits in the cycles of these
two steps.

The marked slot does not start its read, fill empty or get cancelled, because
its line then stops being pending and the victim can be looked up again. A
line filled empty therefore has a clear bit until its write-back is decided,
and a line dropped for a parity error before that leaves the bit clear, so
the index is filled empty again on its next miss.

A map read in a cycle returns every earlier map write, because no map read is
made in a cycle with a map write. The miss unit reads one row a cycle, and
the record stage has it before the walk.

Sweep after reset
~~~~~~~~~~~~~~~~~

In the 64 cycles after reset, *R* to *R*\+63 in the terms of the interface
specification, the engine writes line *j* of the line states and row *j* of
the map in cycle *R*\+*j*. ``busy_o`` is high throughout. A trigger taken in
the sweep trains the table as usual, but a pair it records waits in CHECK
until the sweep ends, and the demands that arrive meanwhile are dropped by the
usual rule. A walk that starts in the sweep ends at once and reads no line
state, so the trigger taken next, if it records a pair, reads its line in
*n*\+3. Nothing has been written to the metadata store since reset at that
point, so no walk could find a pair.

Allocation
~~~~~~~~~~

An allocation of line *L* for index *i* takes the free tracker slot with the
lowest number. It is made only in a cycle with no fill and no recorded pair
that makes its line dirty, because either writes a line state. The victim is
the index in *L*'s tag when *L* is valid. *L* becomes pending for *i*, not
valid and not dirty, and its state records the slot. The slot enters:

* WB_READ, if the victim was dirty (the victim is written back first, and
  the allocation leaves a mark, see Written-line map);
* RD_REQ, if the map bit of *i* is set;
* EMPTY_FILL, if it is clear.

After the write-back is acknowledged the slot enters RD_REQ or EMPTY_FILL by
the same map bit. Only the record stage allocates a line whose map bit is
clear. A walk that finds such an index ends instead.

Tracker and requests
~~~~~~~~~~~~~~~~~~~~

The tracker has 8 slots, and slot *s* uses tag *s* for every access it makes.
A slot has at most one access outstanding, so up to 8 accesses, reads and
write-backs together, are in flight. A slot keeps its phase, index, victim
cache tag, map bit and an 8-bit mask of slots written by the record stage
while the line was pending. One request register drives the metadata port, and
its payload holds until the transfer.

In each cycle in which the request register is empty, or transfers a read,
the lowest-numbered slot in WB_READ, or in RD_REQ without a mark, is started. Nothing is started
in the cycle after a WB_READ start or in a cycle in which a write transfers.

* WB_READ: all eight cache macros are read at *L* in the start cycle *c*.
  The eight words are registered in *c*\+1, every slot whose valid bit is
  clear as zeros, and the request register holds {tag *s*, write, index
  {victim tag, *L*}} from *c*\+2. The slot enters WB_WAIT in *c*\+1. A
  WB_READ is not started in a cycle in which a read response is written,
  and the lowest-numbered slot in RD_REQ, if any, starts instead.
* RD_REQ: the request register holds {tag *s*, read, index *i*} from the
  next cycle, and the slot enters RD_WAIT.

Every output of the metadata request (``md_req_valid_o`` and all of
``md_req_o``) comes straight from a flop. The write data register clears in
the first cycle after a write in which the request register is empty, and
after reset, so ``wdata`` of every read is zero.

While ``flush_active_i`` is high, no slot in RD_REQ is started. In each such
cycle with no fill and no recorded pair that makes its line dirty, the
lowest-numbered slot in RD_REQ without a mark is cancelled instead: *L* becomes not pending
and stays not valid, the pairs in its mask are lost, and the slot is freed. A
read that is already in the request register is issued.

A response is taken in every cycle with ``md_rsp_valid_i`` outside reset.
The engine registers ``md_rsp_valid_i`` and ``md_rsp_i`` at its input, so a
response transferred in cycle *t* is used in *t*\+1, and every rule of this
page that names a response cycle means *t*\+1. Beside them it registers
whether a request was transferred in *t*, and that request's tag. The two
valid flops are reset, and the tag and data flops load in every cycle on the
free clock.

The response is judged against the accesses outstanding at the start of *t*,
as the interface specification requires. Its tag is outstanding when slot
*tag* is in WB_WAIT or RD_WAIT in *t*\+1, its request is no longer in the
request register, and that request was not the one transferred in *t*. A
response that carries the tag of the request transferred in its own cycle is
therefore not outstanding, and the slot waits on for its own response.
Assertions check each response's outcome against the tags outstanding at the
port at the start of its transfer cycle, and check that a response with the
tag of a request transferred in the same cycle gives a tag error and no fill.

* RD_WAIT: the read response is written in *t*\+1. Every slot of *L*
  outside the mask is written with the response's slot, *L* becomes valid
  and not pending, dirty if the mask is not empty, and the slot is freed.
* WB_WAIT: the write is acknowledged in *t*\+1 and the slot enters RD_REQ
  or EMPTY_FILL.
* Not outstanding: the response is dropped and ``md_tag_error_o`` is high
  in *t*\+1, which sets STATUS.MD_TAG_ERROR at the end of *t*\+1 and counts
  an event of cycle *t*\+1.

A response in the first cycle after reset is therefore dropped with its tag
error in the second. Every response still has its line reserved, because a
slot waits in RD_WAIT or WB_WAIT until its response is used, so
``md_rsp_ready_o`` stays high outside reset.

In a cycle with no read response written, no pair written by the record
stage, no WB_READ started, no map read or write of a mark and the record
stage not in state MAP, the lowest-numbered slot in EMPTY_FILL without a
mark fills *L*: the valid bit
of every slot outside the mask is cleared, *L* becomes valid, dirty and not
pending, and the slot is freed. A write-back sends every
slot whose valid bit is clear as zeros, so the written line meets the
metadata format.

Because no two allocations can hold one cache line, the outstanding accesses
always have distinct indexes, and a victim's write is acknowledged before
its line is filled.

Register-file collisions
~~~~~~~~~~~~~~~~~~~~~~~~

The engine never uses the word of a read whose address is written in the
same cycle. The table lists every such collision that can happen and what
the reader uses instead.

.. list-table:: Collisions
   :header-rows: 1
   :widths: 22 34 44

   * - Register file
     - Collision
     - Handling
   * - Training table, prev word
     - A take in the *n*\+3 of the trigger before it, on the same entry
     - Forwarded. The reader's PC tag compare with the writer's tag is
       registered, and its prev key is the writer's key, loaded into the
       prev register in that cycle.
   * - Training table, walk word
     - A take in a cycle in which a walk word or the zero word is written to
       the same entry
     - Forwarded from the walk registers, or as zero, in the reader's *n*\+3
   * - Line states
     - A record-stage read or a walk probe in a cycle that writes the same
       line
     - Forwarded. Each reader takes the written state from the write port.
       For the probe's speculative pair read the walk also needs the state
       at the start of the cycle, which it takes from the writer: the record
       stage's own copy for a recorded pair or an allocation, and not valid
       for a fill or a cancellation, whose line was pending.
   * - Pair slots
     - A probe's pair read at a line that a fill or a recorded pair writes
       in the same cycle
     - Discarded. The line was pending, or held another index, at the start
       of the cycle, so the probe counts as a miss and the walk looks the
       line up again.
   * - Written-line map
     - None
     - Avoided. No map read is made in a cycle with a map write.

A write-back read never meets a pair write at its line, because the line is
pending in WB_READ and takes no fill and no recorded pair in that phase. A
lookup read never meets one either, because its line holds its index and a
recorded pair of the same index and slot blocks the read.

Walk
~~~~

One walk runs at a time. It starts with the trigger's *n*\+2 and looks up the
key of *A*. A lookup of key *X* in cache line *L* = *F*\(*X*)[5:0] begins with
a probe, which reads the state of *L* and, unless the read is blocked, macro
*F*\(*X*)[14:12] at *L*. A read is blocked while a WB_READ is started in the
cycle, or while the record stage holds a pair (*P*, *A*) with *F*\(*P*) =
*F*\(*X*), up to and including the cycle in which it writes it. A recorded
pair is therefore always seen by the walk's later reads. A probe waits while
the record stage reads a line state in the cycle, and in the sweep after reset
the walk ends at its probe.

A probe also reads the map for *X*'s index when the record stage neither
uses the miss unit in the cycle nor is in state MAP, no mark is pending, and
no fill or recorded pair writes a line state in the cycle. If *L*
held *X*'s index and was valid at the start of the probe cycle and the macro
was read, the walk reads the pair in the next cycle. Otherwise, from the next
cycle on, the lookup does the first of these that applies in its cycle, with
*L* as it stands at the start of that cycle:

#. *L* holds *X*'s index and is valid: macro *F*\(*X*)[14:12] is read at *L*
   unless the read is blocked, in which case the lookup waits, and the walk
   reads the pair in the next cycle.
#. *L* is pending for *X*'s index: wait.
#. *L* is pending for another index: the walk ends.
#. ``flush_active_i`` is high, or no tracker slot is free: the walk ends.
#. The map was read with the probe in the cycle before: the walk ends if the
   map bit of *X*'s index is clear, and otherwise allocates *L* as given
   under Allocation, or waits a cycle when a fill or a recorded pair writes
   a line state in the cycle.
#. The record stage uses the miss unit in the cycle or is in state MAP, or
   a mark is pending: wait.
#. Otherwise the miss unit reads the map. In the next cycle the walk ends if
   the map bit of *X*'s index is clear. If it is set, the walk allocates *L*
   as given under Allocation and then looks *X* up again in the following
   cycle. It looks *X* up again without allocating if *L* now holds *X*'s
   index or is pending, or if a fill or a recorded pair writes a line state
   in the cycle. It ends instead if ``flush_active_i`` is high or no slot is
   free.

The pair read matches when it is valid and its tag is *T*\(*X*), and then *S*
is its successor. The first pair read in a walk is that of *A*, and sets the
walk's new pred to the key of *S* (pred invalid if it does not match). The
trigger's own record is ordered before its walk. When the trigger records
(*P*, *A*) and *F*\(*P*) = *F*\(*A*), that pair replaces *A*'s pair, so the
first read counts as not matching, whatever it returned. The walk then
starts in one of two ways, using the entry as it stood after
every walk word written before *n*\+3:

* Resume, when the entry hit, pred valid is set, pred equals the key of *A*
  and ahead is 2 or more. The lines up to the old end are already pushed.
  The budget is degree - (ahead - 1), the new ahead is ahead - 1, the end is
  kept, and the walk next looks up the end. With a budget of zero or less it
  ends here.
* Fresh, otherwise. The budget is the degree, ahead is 0, the end is *A*.
  The walk ends here if the pair did not match, and otherwise continues
  with *S* as below.

From then on, a matching pair pushes *S* unless the index *F*\(*S*)[11:0]
equals that of *A*, of the end it resumed from, or of a line already pushed
in this walk. A push makes *S* a candidate on ``cand_valid_o`` in the next
cycle, sets end to the key of *S*, and adds one to ahead and subtracts one
from the budget. The walk then ends if the budget is 0, and looks up *S*
otherwise. A pair that does not match, or a repeated index, ends the walk.

A walk that finds every line in the cache pushes one candidate every two
cycles. For a trigger whose first lookup hits and that finds no other work in
the engine, the first candidate is on ``cand_valid_o`` in *n*\+4.

The next taken trigger ends the walk in the cycle it is taken, and the walk
does nothing in that cycle. A walk that the next trigger ends in the cycle in
which the walk would read its first pair has not read that pair, pushes
nothing and writes no walk word.

Walk end
~~~~~~~~

A walk ends as above, or when the next trigger is taken. In the cycle it
ends, it writes the walk word of its entry with pred, end and ahead as they
stand. A walk that ends before it has read its first pair writes nothing. A
walk waiting on a line does not cancel the line's allocation, which
completes as usual.

Sustained training rate
~~~~~~~~~~~~~~~~~~~~~~~

A trigger holds the record stage for 1 cycle when it records no pair or its
pair line is cached, 3 cycles when the pair line misses and the victim is
clean, and 4 cycles when the victim is dirty and the port does not push back.
Each of these is one cycle longer when the pair line is not the last trigger's
line, and a read response written in the cycle of the allocation or of the
pair write adds one more. Each miss holds a tracker slot for about *M* + 3
cycles with a clean victim and 2\ *M* + 7 with a dirty one, where *M* is the
metadata latency in cycles. With every pair line missing and every victim dirty, the engine
therefore sustains about min(1/4, 8 / (2\ *M* + 7)) triggers a cycle for the
triggers of one PC, one every 10.9 cycles at *M* = 40. A walk holds at most
one slot at a time. Triggers beyond this rate are dropped by the rule above
and counted as temporal training drops.

Table activity
~~~~~~~~~~~~~~

``activity_o`` in cycle *t*\+1 is the number of macro read and write enables
in cycle *t*. The count is registered for timing, so every count arrives one
cycle after its enables, and ``activity_o`` is zero in reset and in the first
cycle after it. Each of these counts one:

* the two training-table reads of a taken trigger in its *n*\+2, its
  prev-word write in its *n*\+3, and a walk-word write, including the zero
  word of an entry taken over;
* a line-state read and a line-state write, except the writes of the clear
  after reset;
* a map read, including those of the walk's probes and of the marks, and a
  map write, including the rewrite of a failing row, except the writes of
  the clear after reset;
* a pair read of a probe or a lookup, and the eight reads of a WB_READ start;
* a pair written by the record stage, and each slot written by a read
  response or an empty fill.

The largest count in one cycle is 15, which an assertion checks.

Reset, flush and busy
~~~~~~~~~~~~~~~~~~~~~

Reset clears every tracker slot, the training table's valid bits, the record
stage, the walk, the request register and the activity count, and starts the
sweep (see Sweep after reset), which clears the line states and the map.
``md_req_valid_o`` is low in reset and in the first cycle after it.

While ``flush_active_i`` is high no read enters the request register, the
slots in RD_REQ are cancelled one a cycle, the record stage and the walk
allocate nothing, and accesses already in the request register or
outstanding complete. ``flush_i`` clears the training table's valid bits at
the end of its cycle.

``busy_o`` is high while the sweep runs, the record stage holds a trigger, a
walk runs, a candidate is on ``cand_valid_o``, a tracker slot is in use, the
request register holds a request, the response register holds a response,
a failing line or map row waits for its rewrite or ``activity_o`` is not
zero. It is formed from flops with a few gates. With
``busy_o`` low and ``clk_en_i`` low, nothing in the engine changes but the
parity report registers, which clear after the last report (see Parity). An
assertion checks that, with ``busy_o`` low and no trigger taken in the cycle
or the one before, the engine shows no candidate, enables no macro and has no
request on the metadata port. The flush controller's quiet cycles rely on
this.

Clocking
~~~~~~~~

The engine and its three modules take the block's free-running ``clk_i`` and
the engine enable ``clk_en_i`` from ``u_flush_ctrl``. Every clock gate is one
``yd_clock_gate`` on ``clk_i``, forced open by ``test_en_i``, and no gate
drives another. The flops without an enable of their own sit behind one gate
per module, enabled by ``clk_en_i`` alone. A group gate is enabled by
``clk_en_i`` and the group's own enable, which is formed from flops with a few
gates. The twelve register files take ``clk_i`` directly and have their
enables asserted only in cycles in which ``clk_en_i`` is high. The response
register, the request tag registered beside it and the parity report
registers load on ``clk_i`` without a gate.

``u_flush_ctrl`` opens the engine for a routed temporal demand in *n*\+2, for
``busy_o``, during a flush and its clear, for CTRL.CLOCK_FORCE and in reset.
A response registered while the engine was idle raises ``busy_o``, so the
engine is open in the cycle that uses it. Assertions check that each group
holds in a cycle that follows one with its enable low, that no register file
is enabled while ``clk_en_i`` is low, and that ``clk_en_i`` is high whenever
a demand qualifies or a registered response is used.

.. list-table:: Clock gates
   :header-rows: 1
   :widths: 30 30 40

   * - Group
     - Flops
     - Enable with ``clk_en_i``
   * - Engine, walk, tracker and cache, 4 gates
     - Every flop without a group below
     - None
   * - Record trigger fields
     - entry, PC tag, demand line, key, entry valid (121)
     - A demand qualifies
   * - Record prev key
     - prev (28)
     - The first record cycle
   * - Walk trigger fields
     - PC hash, level, degree (17)
     - A demand qualifies
   * - Walk key
     - key (28)
     - A demand qualifies, or the walk reads a pair
   * - Walk prediction
     - pred valid, pred (29)
     - The walk reads its first pair
   * - Walk end key
     - end (28)
     - The first record cycle, or the walk reads a pair
   * - Walk resumed end
     - index (12)
     - The first record cycle
   * - Walk pushed index *v*, 8 gates
     - index (12 each)
     - The walk reads a pair with *v* lines pushed
   * - Tracker slot *s* fields, 8 gates
     - index, victim tag, map bit (19 each)
     - Slot *s* is free
   * - Tracker slot *s* mask, 8 gates
     - mask (8 each)
     - Slot *s* is free, or the record stage holds a trigger
   * - Write data
     - wdata (512)
     - The request register is empty, and a victim is registered or the
       register holds data

A free slot loads the allocation fields every cycle, so that the slot taken
holds them from its allocation on, and its mask is cleared while it is free.
The take of a qualifying demand waits for the record stage's completion,
which is too deep for a gate enable, so the record and walk trigger fields
keep hold multiplexers for a dropped demand. The request payload (tag,
write, index) keeps hold multiplexers as well, because it loads in the cycle
in which ``md_req_ready_i`` transfers the request before it.

Parity
~~~~~~

The five register-file tables of the engine store even parity, and each is
one table of ``yd_par_table_e`` (11 to 15). The engine checks a word beside
its first use and cancels that use in the same cycle, so the routing in
*n*\+2, the first candidate in *n*\+4 and the training rate do not change.
A flag acts only on a word that its table holds as written, so nothing is
reported after reset until a flip or an upset is read.

.. list-table:: Parity ports
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``par_inject_i``
     - in
     - ``yd_tp_par_inject_t``, bit 0 for table 11 (prev words) up to bit 4
       for table 15 (map). A set bit flips the parity of the table's next
       write.
   * - ``par_inject_taken_o``
     - out
     - High in the cycle of the write that carries the flip.
   * - ``par_error_o``
     - out
     - ``yd_tp_par_errors_t``, one report per table in the same order, with
       the entry, line or row in ``index``, from flops, in the cycle after
       the rewrite or capture that the table below names.

The write that takes a flip is the prev-word write, the walk-word write
(the zero word of an entry taken over included), the line-state write (the
sweep's included), the pair write (every slot file written in the cycle) and
the map write (the sweep's clear included).

.. list-table:: Checks, outcomes and reports
   :header-rows: 1
   :widths: 18 28 30 24

   * - Table
     - Checked
     - Outcome
     - Reported
   * - Prev words, walk words
     - In *n*\+3 for a valid entry, unless the word was forwarded from its
       writer
     - The entry counts as a miss. It records no pair, its walk starts
       fresh, and its prev word and walk word are rewritten in *n*\+3.
     - In *n*\+4, with the entry
   * - Line states
     - In the cycle after the read, for a line the sweep has written and
       that the read cycle did not write
     - The reader gets the rebuilt state, and the line is dropped.
     - In the cycle after the line's state is rewritten, with the line
   * - Pairs, walk read
     - In the cycle the walk uses the pair
     - The pair does not match, so no candidate and no pred come from it,
       and the line is dropped.
     - In the cycle after the line's state is rewritten, with the line
   * - Pairs, write-back read
     - In the capture cycle, all eight words of the victim
     - The victim is sent as an empty line.
     - In the cycle after the capture, with the line
   * - Map rows
     - In the cycle after the read
     - The row reads as zero while it is held, and is rewritten.
     - In the cycle after the row is rewritten, with the row

The reports are registered at the end of the cycle of their rewrite or
capture, so ``yd_regs`` counts them one cycle later than a report of a unit
that reports with its rewrite. The registers keep the error count in
``yd_regs`` off the end of the engine's paths from the metadata port. They
load on ``clk_i`` without a gate, so a report lasts exactly one cycle also
when ``clk_en_i`` is low in the cycle that shows it, which can be the first
cycle with ``busy_o`` low.

The rebuilt state of a line comes from the tracker. A line is pending
exactly while a busy slot holds its index, so the rebuilt state is pending
for that slot's index, or else not valid and not pending. A pending line
therefore keeps its reservation, and any other line loses its pairs.

From the cycle after a failure the dropped line counts as not valid for
both readers, and from the failure cycle on an allocation of the line makes
no write-back. Its state
is rewritten with the rebuilt state in the first cycle with no other
line-state write, no WB_READ start and no write-back capture. A fill, an
allocation or a cancellation of the line, from the failure cycle on, that
comes first rewrites it instead, and the report moves to that write, also
while another failing line waits. A recorded pair's write does
not count. One line waits at a time. A second failing line found meanwhile
is handed to its reader as rebuilt and waits until it is read again (see
the known issues).

A failing map row is rewritten by a mark's write of a bit in it, which then
writes the bit into a zero row, or else as zeros in the first
cycle with no map read, set or clear. A record stage that waits in state MAP
on a failing row keeps reading it as zero and reports it once. A failing
line or map row found in the cycle of the waiting one's rewrite takes its
place.

A victim whose write-back read fails is written as an empty line rather
than left out. Its mark has set its map bit, and its index may have no
earlier write to the L2 (a line filled empty), while the engine must write
an index before it reads it (see Metadata format). The empty line carries none of the
victim's pairs, and the failing words are rewritten by the line's next fill.

Cost
~~~~

Parity adds ten 64 x 64 macros: one for the prev words, one for the map and
one for each of the eight pair slots. The walk words and the line states keep
their parity in spare columns. In the hierarchical ``make synth`` run of the
block with parity the engine has 11,778 standard cells and 22 macros (see
Register file parity, Block synthesis). From the wrapper figures the
generation and check trees of the 713 stored data bits come to about 1,400
cells, and the line rebuild, the drop register and the map rewrite add an
estimated few hundred.

The figures below were taken before the response register, the write data
register and the flat gates were added, which add 1,062 flops, and before the
5 flops of the request tag beside the response register.

Synthesized alone for the ASAP7 slow corner
(``YD_TOP=yd_temporal_engine make synth``), the engine had 7,268 standard
cells, of which 799 are flops and 31 are clock gates, and 12 register files,
each on one 64 x 64 macro (eight pair slots, two training-table words, the map
and the line states). Its worst register-to-register setup slack at 320 MHz
was +1,478.4 ps, and its worst path, from ``md_rsp_i`` to ``train_drop_o``,
had +635.9 ps. That is about 1.3 times its share of 5,500 cells. The table gives each module synthesized alone
in the same way, so the figures add up to a little more than the engine's.

.. list-table:: Where the cells go
   :header-rows: 1
   :widths: 24 12 10 54

   * - Module
     - Cells
     - Flops
     - Largest parts
   * - ``yd_temporal_walk``
     - 3,216
     - 296
     - The 64-bit pair select from eight macros, the successor's key, ten
       12-bit index compares, and the key, end, pred, pushed-index and
       candidate registers
   * - ``yd_temporal_cache``
     - 1,816
     - 12
     - The 512-bit write data select and the 512-bit write-back gate, which
       ``wdata`` of a read needs, and the map write data
   * - ``yd_temporal_tracker``
     - 1,596
     - 257
     - Slot fields, phases and masks, and the slot selects of the port, the
       fills and the cancellations

The rest is the training table's valid bits, the record registers, the line
state writes and the activity count. The two 512-bit data paths and the
flops alone take about 1,900 cells.
