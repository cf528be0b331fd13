Spatial engine
--------------

The spatial engine learns which lines of a 2 KB region (32 lines) a program
touches after its first access there, and replays that footprint the next
time the same instruction opens a region at the same offset. An accumulation
table of 32 entries records the footprint of each open region. When an entry
is evicted, its footprint trains a pattern history of 512 rows, and the first
access to a new region reads one row to predict the lines that follow.

In this section *n* is the cycle of the record, so ``demand_i`` and
``lookup_train_i`` belong to *n*\+1 and ``routed_i`` to *n*\+2. A demand
trains the engine when ``routed_i.demand.valid`` and
``routed_i.route.eng[YD_ENG_SPATIAL].train`` are set. Its lookup is made in
*n*\+1, for every demand with ``demand_i.valid`` and ``lookup_train_i`` set.
Every routed training must have had its lookup one cycle earlier, with the
same line and PC hash, because the training takes its region tag, trigger
offset and pattern bank from that lookup.

.. list-table:: Spatial engine ports
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - Free-running block clock and the block reset
   * - ``clk_en_i``
     - in
     - Engine enable from ``u_flush_ctrl``, which every clock gate of the
       engine needs to open
   * - ``test_en_i``
     - in
     - Scan enable, which forces every storage clock gate open
   * - ``demand_i``, ``lookup_train_i``
     - in
     - Demand of *n*\+1 and its spatial train bit, for the lookup
   * - ``routed_i``
     - in
     - Routed demand of *n*\+2 with the spatial train bit, degree and level
   * - ``flush_i``
     - in
     - Flush-clear pulse of the ASID flush
   * - ``cand_valid_o``, ``cand_o``
     - out
     - One candidate a cycle into the spatial merge FIFO
   * - ``train_drop_o``
     - out
     - Pulse for a routed training that is dropped
   * - ``update_drop_o``
     - out
     - Pulse for a pattern update that is dropped
   * - ``activity_o``
     - out
     - Table reads and writes in the cycle, 0 to 5
   * - ``busy_o``
     - out
     - Work pending, which holds the engine enable high
   * - ``par_inject_i[1:0]``
     - in
     - A parity flip of the region words [0] or the pattern rows [1] is
       armed
   * - ``par_inject_taken_o[1:0]``
     - out
     - A write of that table in this cycle carries the flip
   * - ``par_error_o[1:0]``
     - out
     - Parity reports of the region words [0] and the pattern rows [1]
       (see Parity)

Structure
~~~~~~~~~

The engine is two modules. ``yd_spatial_engine`` holds the accumulation
table, the recency order, training, candidate generation and the outputs.
It instances ``yd_spatial_pattern`` as ``u_pattern``, which holds the four
pattern banks with their row valid flops and zero fill, and the conflict
buffer of pattern updates. The engine sends ``u_pattern`` every lookup with
its hit and pattern index, and every eviction with its row and footprint.
``u_pattern`` returns the prediction row in *n*\+2, decides which update
reads, and reports its drops, writes and pending work.

.. list-table:: Ports of ``yd_spatial_pattern``
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``clk_i``, ``clk_en_i``, ``rst_ni``, ``test_en_i``, ``flush_i``
     - in
     - The free clock, the engine enable, reset, scan enable and flush
   * - ``lookup_i``, ``lookup_hit_i``
     - in
     - Lookup of *n*\+1 and whether it hit the accumulation table
   * - ``lookup_row_i``
     - in
     - Pattern index *P* of the lookup
   * - ``arrive_i``, ``arrive_row_i``, ``arrive_footprint_i``
     - in
     - Update from an eviction in *n*\+2, with its row *P*\ :sub:`v` and
       its footprint of 32 lines
   * - ``predict_data_o``
     - out
     - Row read by the prediction of the last cycle's lookup, zero when
       the row is invalid or fails its parity check
   * - ``issue_on_hit_o``, ``issue_on_miss_o``
     - out
     - An update reads in the cycle if the lookup hits, and if it misses
   * - ``update_drop_o``
     - out
     - Pulse for a pattern update that is dropped
   * - ``write_o``
     - out
     - An update writes its bank in the cycle
   * - ``busy_o``
     - out
     - An update is in the buffer or has a write due
   * - ``par_inject_i``, ``par_inject_taken_o``, ``par_error_o``
     - in, out, out
     - Parity flip and report of the pattern rows, passed through the
       engine's ports [1]

The two update read outputs let the engine choose its activity count last,
after its tag compare, which keeps the compare off the activity path. The
parameters ``Rows`` (512) and ``RegionLines`` (32) are passed from the engine.

Accumulation table
~~~~~~~~~~~~~~~~~~

Tags, valid bits and ages are held in flops, so a lookup compares all 32 tags
in one cycle. The other fields of an entry are one 46-bit word of a
``yd_ram_1r1w`` of 32 x 46 with parity, at the address of the entry. The
word fills its macro, so the parity bit takes an added 32x46 macro. The ages
are not
stored per entry. The engine keeps a recency order instead, 32 positions of a
5-bit entry index with the most recently used entry in position 0, and the age
of an entry is its position.

.. list-table:: Accumulation entry
   :header-rows: 1
   :widths: 16 10 14 60

   * - Field
     - Bits
     - Held in
     - Content
   * - valid
     - 1
     - flop
     - Cleared at reset and by a flush, set by an allocation
   * - tag
     - 16
     - flop
     - Region tag of the region (see Hashes)
   * - age
     - 5
     - order
     - LRU age, 0 for the most recently used entry and 31 for the least
   * - pc_hash
     - 45:36
     - word
     - PC hash of the trigger
   * - trigger
     - 35:31
     - word
     - Trigger offset, line[4:0] of the trigger
   * - footprint
     - 30:0
     - word
     - Touched lines other than the trigger. Bit *j* holds line *j* of the
       region for *j* < trigger and line *j*\+1 otherwise

The trigger's own line counts as touched and has no bit of its own. Where
this section speaks of the footprint it means all 32 lines, with the
trigger's line set.

The ages of the 32 entries always hold each value from 0 to 31 once. Reset
sets the age of entry *i* to 31 - *i*, so the first allocations after reset
take entries 0, 1, 2 and so on. Touching entry *e* sets its age to 0 and adds
one to the age of every entry whose age was below that of *e*. In the
recency order this moves *e* to position 0 and every entry in front of its
old position back by one. A flush does not change the ages.

Hashes
~~~~~~

With *L* the demand's line and *h* the demand's 10-bit PC hash:

* Region tag: *L*\[20:5] ^ *L*\[36:21] ^ {3'b000, *L*\[49:37]}.
* Trigger offset *t*: *L*\[4:0].
* Pattern index *P* (9 bits): *h*\[8:0] ^ {*h*\[9], 3'b000, *t*}. The bank is
  *P*\[1:0] and the row within the bank is *P*\[8:2].

Two regions with equal tags are one region to the engine. This costs at most
a wrong footprint bit, because candidates are formed from the demand's own
line.

Training
~~~~~~~~

Trainings are applied one at a time in the order of their *n*\+2 cycles.
Each finds the table as the trainings before it and every earlier flush
left it, including a flush in its own *n*\+1. A training that is dropped
(see Generation buffer and drop rule) changes nothing in the table.

* Hit: a valid entry's tag equals the demand's region tag. The entry is
  touched. If the demand's line is not yet set in the footprint, its bit is
  set and the word is written. An access to the trigger line itself, or to a
  line already set, writes nothing. A hit generates no candidate.
* Miss: the entry of age 31 is the victim. If the victim is valid, its
  footprint updates its pattern row (see Pattern update). The victim is then
  allocated for the demand: valid set, tag, PC hash *h*, trigger *t*, an
  empty footprint, and it is touched. The pattern row at *P* gives the
  candidates (see Generation).

A region's demands that arrive back to back, in consecutive cycles or in one
burst, train exactly as if they came far apart. The second demand of a new
region hits the entry that the first allocated the cycle before, and sets
its bit in that entry's footprint. The prediction of an allocation is read
and used within its own *n*\+2, so no read is in flight when the next demand
of the region trains. A hit never cancels a candidate, even one for the line
it touches. The sandbox removes such duplicates.

Pattern history
~~~~~~~~~~~~~~~

The pattern history has 512 rows of 32 two-bit counters, one counter per
line of a region (counter *i* in row bits 2\ *i*\+1:2\ *i*). Row *P* is
address *P*\[8:2] of bank *P*\[1:0], each bank one ``yd_ram_1r1w`` of 128 x
64 with parity in an added 128x64 macro. A row is valid once an update has
written it since reset or the last flush. An invalid row reads as all
counters zero, and so does a valid row whose read fails its parity check.

The register files are not reset, so validity is kept in 128 flops, one per
row index *P*\[8:2], each shared by the four rows at that index. The flop is
cleared at reset and by a flush and set by each update write. The first
update write to an index after reset or a flush also writes zeros to that
index in the other three banks in the same cycle. Only one update writes in
a cycle, so those write ports are free, and the four rows then hold exactly
the counters that per-row valid bits would give. These zero writes are not
counted as table activity.

Each bank makes at most one read and one write a cycle. A read returns the
row as written by the end of the cycle before the read, and the valid flop of
its row index as it stood at the start of that cycle (see Register file
collisions for how this is kept when the row is written in the same cycle).
There are two kinds of read:

* Prediction read: made in *n*\+1 for every lookup that misses, including
  one whose training is later dropped. It always gets its bank. A lookup in
  the cycle of a flush sees no valid entry and reads its row as invalid.
* Update read: made for the one pattern update that wins its cycle (see
  Pattern update). It never uses the bank of the prediction read.

Pattern update
~~~~~~~~~~~~~~

An eviction in *n*\+2 creates an update of row *P*\ :sub:`v`, computed from
the victim's PC hash and trigger, with the victim's footprint *F*. The update
reads its row in a cycle *r* and writes it in *r*\+1. With *c* the old
counter (0 if the row was invalid), counter *i* becomes min(*c* + 1, 3) if
*F*\[*i*] is set and max(*c* - 1, 0) if not, for all 32 counters including
the trigger's. The write sets the row's valid flop.

The conflict buffer holds up to 2 updates in arrival order. In each cycle
the updates in the buffer and the update arriving in that cycle contend for
one update read, and the oldest of them that is not blocked reads, with the
arriving update counted as the youngest. An update is blocked in a cycle
when either of these holds:

* A prediction read uses its bank in the cycle.
* An update of its row is written in the cycle.

Updates of one row share a bank, so they are blocked together and read in
arrival order. An update that reads leaves the buffer, and the younger one
moves up. An arriving update that does not read enters the buffer behind
the updates still in it. It is dropped instead, and ``update_drop_o`` pulses
in that cycle, if the buffer held 2 updates at the start of the cycle and no
update reads in the cycle. A dropped update is never retried.

For example, a column walk of one PC that opens a region on every record
at one trigger offset puts every update in the bank of every prediction
read, so nearly all its updates are dropped. Four such PCs taking turns,
with their rows in the four banks, give three contenders in three banks
whenever the buffer is full. At most two of them are blocked, so the walk
drops no update once its own updates fill the buffer.

Register file collisions
~~~~~~~~~~~~~~~~~~~~~~~~

Four read collisions can happen in the engine. Only the first two deliver
a word that is used, and neither of them uses the undefined word.

.. list-table:: Register file collisions
   :header-rows: 1
   :widths: 30 30 40

   * - Read
     - Write in the same cycle
     - Handling
   * - Word read of a lookup in *n*\+1
     - Word write of the training in *n*\+2 to the same entry
     - Forwarded. The written word is kept in ``word_q`` for one cycle, and
       the training takes it in place of the read word when
       ``word_entry_q`` equals ``entry_q``.
   * - Prediction read of row *P*
     - Update write of row *P*
     - Avoided. The bank's read is not made (``predict_forward``). The
       bank's read port then still holds the word that the update read of
       *P* returned in the cycle before, which is row *P* as it stood at the
       end of that cycle, with its parity flag. If that update read found
       the row index invalid or the row failing, the prediction reads the
       row as zero.
   * - Prediction read of a row at index *P*\[8:2] in another bank
     - Zero write of the first update of that index
     - Not used. The index was invalid at the start of the cycle, so the
       prediction reads zero.
   * - Update read of a row at index *P*\[8:2] in another bank
     - Zero write of the first update of that index
     - Not used. The index was invalid at the start of the cycle, so the
       update starts from zero.

An update read never meets the write of its own row, because that update is
blocked (see Pattern update). A forwarded prediction read is counted as table
activity like any other prediction read, although its bank is not enabled.
With ``+ram_collisions`` the register file model prints every collision, so
the word read collisions and the zero write collisions are still reported in
simulation.

Parity
~~~~~~

Both tables of the engine store even parity, and each check acts in the
stage that uses its word.

A region word is checked in *n*\+2 when the training uses it, that is on a
hit and on the allocation of a valid victim, unless it is forwarded from
``word_q``. A hit whose word fails is allocated again in place. The entry
keeps its tag and valid bit, becomes the most recently used, and gets a
fresh word with the demand's PC hash, its line as trigger and an empty
footprint. A hit reads no prediction, so no candidate comes from it. A
victim whose word fails is overwritten by its allocation as usual but sends
no pattern update, so its row keeps its counters. A dropped training uses no
word and is not checked.

A pattern row is checked on the prediction read and on the update read of a
valid row index. A failing prediction reads as zero and makes no job. A
failing update read is taken as zero, so the update writes the row from
zero counters, as a row that was not valid, and only its own bank is
written.

.. list-table:: Spatial parity reports
   :header-rows: 1
   :widths: 24 40 36

   * - Table
     - Report on ``par_error_o``
     - Flip on ``par_inject_i``
   * - Region words, entry 0 (``YD_PAR_SPATIAL_WORDS``)
     - In *n*\+2 with the word write of the failing entry, index = entry
     - The next word write
   * - Pattern rows, entry 1 (``YD_PAR_SPATIAL_PATTERN``)
     - In the cycle of the update write of the failing row, index =
       *P*\[8:2]. A failure seen only by prediction reads is not reported.
     - The next update write, in every bank it writes (four on the first
       write of an index)

Both reports are formed in the cycle of the write, from the register file
flag, and go to ``yd_regs`` without a register. Assertions check that a
failing word is rewritten fresh, sends no update and makes no job, that a
failing prediction reads zero, and that a failing update starts from zero
and is not a filling write.

The unit testbench keeps its own record of the words and rows that hold a
flip, from the write that took it, including the three rows that a filling
write zeroes. Its model takes a word written in the cycle before from
``word_q`` and every other word and row from the macro. Directed cases flip
an allocated word that a hit then reads, the word of a victim whose update
would have lowered its row, and a row update whose prediction and next
update then fail. A patterned random run of 30,000 cycles arms a flip of
either table at random. Every candidate, drop, activity count, report and
take is checked against the model.

Generation
~~~~~~~~~~

An allocation prefetches each line of the region, other than the trigger,
whose counter in the prediction read is 2 or more. The lines are taken
nearest the trigger first, and for equal distance the line above the trigger
before the line below (offsets +1, -1, +2, -2 and so on, skipping lines
outside the region). At most the routed spatial degree of them are taken.
Each candidate (``yd_cand_t``) carries trigger = *L*, the signed offset of
the line from *L*, the demand's ``huge``, engine SPATIAL, the demand's PC
hash and the routed spatial level. A candidate counts as pushed when it is
on ``cand_valid_o``, whether or not the merge keeps it.

The candidates that one allocation takes form a job, and an allocation that
takes no line makes no job. Jobs are pushed in order of their *n*\+2, one
candidate a cycle. The first candidate of a job is on ``cand_valid_o`` in
cycle *n*\+3 when no job waits and no job is being pushed, or the job being
pushed pushes its last candidate in *n*\+2.

Generation buffer and drop rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The generation buffer holds two jobs, the job being pushed and one waiting
job. A routed training is dropped in its *n*\+2 only if all three of these
hold at the start of that cycle:

* Taken, it would allocate and make a job.
* The job being pushed has two or more candidates left, counting the one
  pushed in that cycle.
* A job is waiting.

A dropped training changes nothing. No entry is allocated or touched, no word
is written, no update is made and no candidate is generated.
``train_drop_o`` pulses in *n*\+2. The lookup, the word read and the
prediction read of *n*\+1 have still been made. A dropped training is never
retried, and a training that would make no job is never dropped.

Flush
~~~~~

A flush (``flush_i``) in cycle *f* takes effect at the end of *f*. It clears
the valid bit of every entry, including one allocated in *f*, and the valid
flop of every row index, including one written in *f*. Every update that has not
been written by the end of *f* is discarded, including updates in the
buffer, one arriving in *f* and one whose read is made in *f*. The reads of
*f* are still made and counted, and the drop rule for an update arriving in
*f* still applies. Discarded updates are not counted. Jobs and their
candidates are not affected, and the ages are kept. A lookup made in *f*
sees the flushed table, as described above.

Table activity
~~~~~~~~~~~~~~

``activity_o`` is the number of these events in the cycle:

* A lookup (one read of the tags and of the word of the hit or victim entry).
* A word write, made by an allocation or by a hit that sets a new footprint
  bit.
* Each prediction read and each update read of a bank.
* Each update write of a bank.

Age updates and the zero writes of the pattern history are not counted. The
largest count in one cycle is 5.

Clock gates and busy
~~~~~~~~~~~~~~~~~~~~

The engine runs on the free block clock ``clk_i``, and ``clk_en_i`` from
``u_flush_ctrl`` says in which cycles the engine may change. Every flop sits
behind exactly one ``yd_clock_gate`` on ``clk_i``. The gate enable of a group
is ``clk_en_i`` ANDed with the group's own enable. Flops that have no group
enable sit behind a gate opened by ``clk_en_i`` alone (``u_plain_gate`` in the
engine and in ``u_pattern``). The five register files take ``clk_i`` directly
and have no gate.

.. list-table:: Clock gates of the spatial engine
   :header-rows: 1
   :widths: 30 20 50

   * - Group
     - Flops
     - Enable with ``clk_en_i``
   * - Lookup registers, word forwarding copy, job valid bits, current job
       order and count (``u_plain_gate``)
     - 148
     - Always
   * - Row valid flops, read registers, update count and update write
       register (``u_pattern.u_plain_gate``)
     - 177
     - Always
   * - Valid bit and region tag of entry *i* (32 gates)
     - 17 each
     - Allocation of entry *i*, a flush, or reset
   * - Recency position *p* (32 gates)
     - 5 each
     - A training is taken and the touched entry sits at position *p* or
       behind it, or reset
   * - Conflict buffer slot 0 (``u_pattern``)
     - 41
     - The buffer holds an update, or an update arrives
   * - Conflict buffer slot 1 (``u_pattern``)
     - 41
     - The buffer holds an update and an update arrives
   * - Waiting job
     - 130
     - An allocation makes a job
   * - Current job trigger, huge, PC hash and level
     - 64
     - No job is being pushed, or its last candidate is pushed in the cycle

Every enable is formed from flops, from ``clk_en_i`` or from the pattern
read data, which is registered in the bank. The deepest are the allocation,
take and job enables, which pass through the drop decision after the
prediction row. Whether an update enters a conflict buffer slot or leaves it
depends on the bank of the lookup and on its tag compare, and neither may
reach a gate enable. The slot gates therefore open in every cycle in which a
slot may change, and the slots keep hold multiplexers. ``lookup_train_i``
and the tag compare drive the read enables of the word table and of the
banks, and no clock gate.

The register files run on the free clock, so they must not be enabled in a
cycle with ``clk_en_i`` low. Word reads and writes, prediction reads and
update reads and writes are counted in ``activity_o``, which ``yd_pf``
checks against the enable. The zero writes are not counted, and the
assertions ``words_idle_when_closed`` and ``banks_idle_when_closed`` check
every register file enable against ``clk_en_i``.

Each gate takes ``test_en_i``. Every group carries an assertion, sampled on
``clk_i``, that its flops hold in every cycle after one with the gate enable
low and ``test_en_i`` low. The assertion ``update_write_open`` checks that a
conflict buffer slot changes only in a cycle with its gate open. The entry and
recency position gates also open while the reset is asserted, and every gate
needs ``clk_en_i``, which ``u_flush_ctrl`` holds high in reset, so that the
reset flops see clock edges while they are held. A flush also clocks every
tag, which leaves a tag that is never compared because the entry is invalid.

``busy_o`` is high while the engine holds a lookup whose training is still
due, the forwarding copy of the last word write, a job, an update in the
buffer, or an update read whose write is due in the next cycle. It is an OR
of flops. With ``clk_en_i`` low and ``busy_o`` low, nothing in the engine
changes.

The flush controller's quiet cycles rely on this. The assertion
``quiet_when_not_busy`` checks, in every clock cycle with ``busy_o`` low and
no lookup or training in that cycle or the one before, that the engine
presents no candidate, reports no activity and no drop, and makes no word
write, pattern update, update read or update write. Inside ``u_pattern``,
``write_reaches_bank`` checks that a bank is written exactly when an update
write is due, and ``quiet_without_arrival`` checks that no update reads,
drops or writes while the buffer is empty, no write is due and no update
arrives. Together they extend the engine's check to the bank writes.

The gates of the entries, the recency positions and the waiting job have no
hold path, so with ``test_en_i`` high outside reset those flops load new
values at every edge and the table no longer works as described. You should
hold ``test_en_i`` low in functional operation. The unit testbench raises it
only while the reset is asserted, and checks that the slot and waiting job
gates then open.

Unit testbench
~~~~~~~~~~~~~~

The unit testbench drives ``clk_i`` freely and ``clk_en_i`` as
``u_flush_ctrl`` does for an enabled engine: high for a valid record in
*n*\+1, a routed spatial training in *n*\+2, ``busy_o``, a flush, a forced
clock and reset. In phases of the random traffic the record term is narrowed
to records with the spatial train bit, as for a disabled engine. It checks
that no output moves across a cycle with the enable low, and that the flops
without a group enable see no clock edge then. The directed case for the
enable idles the engine with the enable low, opens it with records that do not
train the engine, and checks that a learned pattern gives its first candidate
in *n*\+3 after a long idle. The directed case for the second collision above
makes a prediction read of a row in the write cycle of its update and checks
the candidates against the counters as they stood before the write.

Cost
~~~~

Unit synthesis of ``yd_spatial_engine``
(``YD_TOP=yd_spatial_engine make synth``) gave 7,519 standard cells with 1,305
flops and 70 clock gates, and 5 register file macros, with a worst register to
register slack of 1,729 ps at 320 MHz at the slow corner. With parity on the
region words and the pattern rows it gave 8,139 standard cells and 10
macros, the five added ones holding the parity columns, with a worst register
to register slack of 1,599 ps.
