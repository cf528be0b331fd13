Sample table
------------

The sample table has one entry per allocation entry, with the same index.
Each entry counts issued and confirmed prefetches per engine, and for its PC
holds a demand counter, a dead counter and a filter flag. The table closes
epochs into an evaluation queue and fires dead resets.

``yd_sample_table`` connects four kinds of unit by name. Three
``yd_sample_lookup`` instances (``u_issue_lookup``, ``u_confirm_lookup``,
``u_filter_lookup``) find the entry of each report. ``yd_sample_counts``
(``u_counts``) keeps the issued and confirmed counts, ``yd_sample_epoch``
(``u_epoch``) the demand and dead counters and the filter flags and decides
the epoch close and the dead reset, and ``yd_sample_queue`` (``u_queue``)
holds the evaluation queue.

.. list-table:: Ports of ``yd_sample_table`` (besides ``clk_i``, ``rst_ni``)
   :header-rows: 1
   :widths: 28 8 28 36

   * - Port
     - Dir
     - Type
     - Use
   * - ``test_en_i``
     - in
     - 1
     - Scan mode, opens the clock gates (low when not connected)
   * - ``cfg_i``
     - in
     - ``yd_cfg_t``
     - ``epoch_len``, ``dead_threshold``
   * - ``demand_i``
     - in
     - ``yd_sample_demand_t``
     - Demand in *n*\+2
   * - ``alloc_i``
     - in
     - 1
     - The demand allocated its entry
   * - ``lookup_valid_i``, ``lookup_entry_i``
     - in
     - 1, ``yd_alloc_idx_t``
     - Demand and its entry (hit or allocated way) in *n*\+1
   * - ``confirm_i``
     - in
     - ``yd_pc_engine_report_t``
     - Counted confirmation, *n*\+3
   * - ``filter_report_i``
     - in
     - ``yd_pc_report_t``
     - A candidate of the PC reached the filter, *f*\+1
   * - ``issue_report_i``
     - in
     - ``yd_pc_engine_report_t``
     - Prefetch accepted on the issue port, *t*
   * - ``flush_i``
     - in
     - 1
     - ASID flush clear
   * - ``tag_valid_i``, ``tag_i``
     - in
     - [64], [64] x 6
     - Allocation table valid bits and tags
   * - ``snap_ready_i``
     - in
     - 1
     - The evaluator takes the snapshot
   * - ``snap_valid_o``, ``snap_o``
     - out
     - 1, ``yd_epoch_snap_t``
     - Oldest queued snapshot
   * - ``dead_reset_o``
     - out
     - ``yd_dead_reset_t``
     - Dead reset, combinational in *n*\+2
   * - ``evt_epoch_close_o``, ``evt_epoch_postponed_o``, ``evt_dead_reset_o``
     - out
     - 1, 1, 1
     - Event strobes (a close pulses with each pushed snapshot)
   * - ``state_lost_i``
     - in
     - [64]
     - Entries whose allocation states failed parity, each cleared as at a
       dead reset (see Parity)
   * - ``par_inject_i``, ``par_inject_taken_o``
     - in, out
     - [3], [3]
     - Parity flips of tables 1 to 3, bit 0 for table 1
   * - ``par_error_o``
     - out
     - [3] x ``yd_par_error_t``
     - Parity reports of tables 1 to 3

An entry holds, per engine, an 8-bit issued and an 8-bit confirmed count, and
for the PC an 8-bit demand counter, an 8-bit dead counter and a filter flag.
All read as zero after reset. ``lookup_valid_i`` and ``lookup_entry_i`` must
name, in *n*\+1, exactly the demand that arrives on ``demand_i`` in *n*\+2,
because the table reads the entry a cycle ahead (see Storage).

Reports
~~~~~~~

``confirm_i``, ``filter_report_i`` and ``issue_report_i`` carry a PC hash. The
table finds the entry through the allocation tags as they stand at the start
of the cycle (set = hash[3:0], the way in that set whose tag is valid and
equals hash[9:4]) and discards the report if no way holds it. A confirmation
adds one to the confirmed count of its engine, an issue report adds one to the
issued count of its engine, and a filter report sets the filter flag.

If an increment would take the issued or the confirmed count of an engine past
255, both counts of that engine are first halved (shifted right by one) and
then the increments of the cycle apply. An issued and a confirmed increment of
one engine in one cycle both apply, with one halving at most.

Within one cycle the work on one entry is done in this order:

1. If ``alloc_i`` is high for the entry, all its counts, counters and the
   flag clear.
2. The reports of the cycle apply. A filter report therefore counts as
   arriving before a demand in the same cycle.
3. The demand applies to the dead counter and then to the demand counter.
4. A dead reset, if one fires, clears every count, counter and the flag of
   the entry. As at an epoch close, the issued and confirmed counts then
   restart from the same cycle's increments, so an issue or confirmation
   report in the cycle of the dead reset counts toward the cleared entry.

Epoch
~~~~~

Each demand adds one to its entry's demand counter (compared without
wrapping). When the new value is at least ``cfg.epoch_len``, the epoch
closes. The snapshot of the entry index, PC hash and the issued and confirmed
counts as they stood at the start of the cycle is pushed into the evaluation
queue. The counts restart from zero plus the increments of the same cycle, and
the demand counter restarts at 0. A new, smaller ``epoch_len`` thus takes
effect at the next demand.

The evaluation queue holds 8 snapshots and hands them to the evaluator in
arrival order through ``snap_valid_o``, ``snap_o`` and ``snap_ready_i``. It is
full when it holds 8 snapshots at the start of the cycle, and a snapshot
leaving or discarded in the same cycle does not make room. A close that finds
it full is postponed. The demand counter is then set to ``cfg.epoch_len``,
the counts keep counting, ``evt_epoch_postponed_o`` pulses, and the close is
tried again at the entry's next demand.

Dead counter
~~~~~~~~~~~~

The filter flag records that a candidate of the PC reached the filter (passed
or dropped) since the PC's previous demand. On each demand:

* if ``has_ia`` is set and the flag is set, the dead counter clears to 0;
* if ``has_ia`` is set and the flag is clear, the dead counter adds one, and
  when the new value is at least ``cfg.dead_threshold`` the dead reset fires;
* if ``has_ia`` is clear, the dead counter holds.

Every demand clears the flag. A dead reset drives ``dead_reset_o`` with the
entry index and PC hash in *n*\+2 and ``evt_dead_reset_o``. It clears the
entry as given above, discards an epoch close of the same entry in the same
cycle, and removes every queued snapshot of that entry index at the end of
the cycle. The allocation table sets the entry's states to UI, and the
evaluator drops an evaluation of that entry in flight.

A flush (``flush_i``) clears the demand counter, the dead counter and the
filter flag of every entry, including an entry that a demand updates in the
same cycle. The counts are not cleared, because every later use of an entry
follows an allocation, which clears them.

Storage
~~~~~~~

The counts, the demand and dead counters and the counts of queued snapshots
are held in eight ``yd_ram_1r1w`` register files of 64 words, 16 bits wide for
the demand and dead counters and 64 bits for the others. None of them is
reset. The timing at the ports is the same as with flops, so the rules above
describe the unit completely apart from parity, and you need the organisation
below only to read the RTL or its assertions and to know when a flipped word
is found (see Parity).

.. list-table:: Register files
   :header-rows: 1
   :widths: 24 22 26 28

   * - Instance
     - Written by
     - Read by
     - Word
   * - ``u_counts``, bank 0, three copies (in ``u_counts``)
     - issue lane
     - issue lane, confirmation lane, snapshot (one copy each)
     - The four issued and confirmed pairs of an entry
   * - ``u_counts``, bank 1, three copies (in ``u_counts``)
     - confirmation lane
     - issue lane, confirmation lane, snapshot (one copy each)
     - The four issued and confirmed pairs of an entry
   * - ``u_demand_state`` (in ``u_epoch``)
     - every demand in *n*\+2
     - ``lookup_entry_i`` in *n*\+1
     - Demand and dead counter, 16 bits
   * - ``u_slot_counts`` (in ``u_queue``)
     - an epoch close, at the free slot
     - the slot that will be the head in the next cycle
     - The counts of one queued snapshot (rows 0 to 7)

Each cycle can need two count updates and a snapshot read, and a register
file has one read and one write port. The count words are therefore split
into two banks with one writer each, and every reader has its own copy of
both banks. A latest-bank bit per entry selects the bank that holds the
newer word.

.. list-table:: Count pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - *t*
     - Reports are looked up in the tags. An issue and a confirmation that hit
       one entry are merged into the issue lane, so the two lanes never write
       one entry in the same cycle. Each lane reads its entry from both banks.
   * - *t*\+1
     - Each lane takes the newest word, halves and increments its pairs, and
       writes the whole word into its own bank.

The snapshot read is launched in *n*\+1 at ``lookup_entry_i``, so the word
arrives with the demand in *n*\+2.

Clears
~~~~~~

Allocation, close and dead-reset clears do not write the register files. They
set a pending-clear bit of the entry instead, and a word whose entry has the
bit set reads as zero. Reset sets every bit, so no word is used before it has
been written. A lane write clears the bit. A clear in the same cycle as a lane
write to the entry wins, because that write carries increments from before
the clear. Increments that land in the clear cycle are written in the next
cycle on top of the zero word, so the pairs restart from them as the rules
above require.

The demand and dead counters have their own clear bit per entry, set by reset
and by ``flush_i`` and cleared by a demand write. The filter flags, the
pending-clear and latest-bank bits, and the entry, PC hash and valid bit of
each queue slot are flops. The age order of the queue keeps one bit per pair
of slots, whether the lower-numbered slot is the older, because the order of
a pair is antisymmetric.

Forwarding
~~~~~~~~~~

A register file returns no defined word when one address is read and written
in one cycle, and a word written in cycle *t* can be read from the file from
*t*\+1 on. Every read that could collide with a write, or miss one, takes the
word from elsewhere as follows, so no collided word is ever used.

.. list-table:: Read after write
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Word used
   * - Pending clear on the entry
     - Zero
   * - A lane read in *t*\+1 of an entry written in *t*
     - The forward register of the latest bank, which holds every word written
       in *t*
   * - The snapshot in *n*\+2 of an entry a lane writes in *n*\+2
     - That lane's new word, so the snapshot includes every increment reported
       up to *n*\+1
   * - A demand in *n*\+2 of an entry that the demand of *n*\+1 wrote
     - The demand state forward register
   * - The queue head after a close into a queue that empties in the same
       cycle
     - The push register, which holds the counts written in that cycle
   * - Any other read
     - The word read from the register file (for counts, from the latest bank)

No close ever writes a valid slot, so the row of a waiting head never changes.

Read collisions happen in every register file of the unit, and the unit
forwards every one whose word it needs:

* a count copy of bank *b*, when a reader reads the entry that lane *b*
  writes in the same cycle. The entry's latest bank is then *b*, and the
  forward register of bank *b* holds the written word, so the read word is
  never used. A collision in the other bank's copy is not selected either.
* ``u_demand_state``, when the demand in *n*\+1 reads the entry that the
  demand in *n*\+2 writes (back-to-back demands of one entry). The demand
  state forward register supplies the word.
* ``u_slot_counts``, when a close is written into slot 0 of an emptying
  queue, which is the row read for the next head. The push register supplies
  the word.

A read of an entry with a pending clear may also collide, and reads as zero.

Parity
~~~~~~

Every register file of the unit stores even parity, one bit per word. The
count copies and the queued counts fill their 64 columns, so each takes a
second 64 x 64 macro for its parity bit. The demand and dead counters are
stored 16 bits wide, and their parity fits the spare columns. A flag acts only
on a word the unit holds and reads from its register file: a count word
without a pending clear, read from its entry's latest bank and not taken from
a forward register, a demand state word without its clear bit, and the row of
a valid queue slot that is not supplied by the push register. A word that
fails reads as zero and is never used.

.. list-table:: Parity outcomes of the sample table
   :header-rows: 1
   :widths: 24 76

   * - Failing word
     - Outcome
   * - Count word read by a lane
     - The lane writes the cycle's own increments, so the counts restart,
       and the entry's epoch restarts: the next demand of the entry counts
       from zero, including a demand in the cycle of the lane's write.
   * - Count word read for the demand's snapshot
     - The demand counts from zero, takes no close and postpones none, and
       the entry's counts clear as at a close.
   * - Demand and dead counters
     - Both read as zero, the demand counts from there and takes no close,
       and the entry's counts clear as at a close.
   * - Queued counts at the head
     - The head is not offered (``snap_valid_o`` low) and leaves the queue,
       so no verdict is taken from it. If the entry still holds the
       snapshot's PC, its counts clear as at a close, so the reports of that
       cycle count in the new epoch, and its epoch restarts after the demand
       of that cycle. An allocation of the entry to another PC since
       the push leaves the entry alone.

An entry in ``state_lost_i`` clears as at a dead reset. Its demand and dead
counters and its filter flag clear after the demand and the filter report of
that cycle, its issued and confirmed counts restart from that cycle's
reports, and its queued snapshots stay.

Each table reports on its own entry of ``par_error_o``, in the cycle of the
write that rewrites the word: the lane write, the pending clear of the
snapshot's entry, the demand write, or the slot leaving. The index is the
entry, or the slot for the queued counts. The two lanes and the snapshot can
find three failing count words in one cycle, and the report then names the
issue lane's entry, else the confirmation lane's, else the demand's. An armed
flip rides on the next write of its table: a lane write (the issue lane's
when both write, in the three copies of its bank), a demand write, or a push.

A flipped word is found only when it is read from the register file. A count
word written by the lanes in cycle *t* carries the reports of *t*\-1. A
report of that entry in *t* or a demand's snapshot in *t*\+1 takes the word
from the forward register, so a lane fails from a report in *t*\+1 on and a
snapshot from a demand in *t*\+2 on, and every later write of the entry
replaces the word. A demand state word written in *t* fails for a demand in
*t*\+2 or later, and a demand in *t*\+1 takes it from the forward register
and writes it again. A snapshot pushed into an emptied queue is offered first
from the push register, and fails in the next cycle if it is still waiting.

Assertions
~~~~~~~~~~

The RTL carries concurrent assertions on this organisation. In simulation a
flop mirror of every count word and of every queued snapshot's counts is kept
beside the register files.

.. list-table:: Storage assertions
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``view_matches_mirror``
     - Every word a lane or the snapshot uses equals the mirror
   * - ``queue_head_counts``
     - The head's counts equal the mirror of its slot
   * - ``forward_matches_bank``
     - The forward register equals the word in every copy of its bank
   * - ``state_forward_matches_ram``
     - The demand state forward register equals the written word
   * - ``view_matches_snapshot_copy``
     - A lane and the snapshot that read one entry see the same word
   * - ``lanes_same_entry``
     - The two lanes never write one entry in one cycle
   * - ``write_ends_clear``, ``clear_beats_write``
     - A lane write clears the pending bit and sets the latest bank, unless a
       clear of the entry lands in the same cycle
   * - ``snapshot_read_follows``
     - Every demand in *n*\+2 had its snapshot read launched in *n*\+1
   * - ``forward_holds``, ``slot_holds``, ``push_word_holds``
     - The flops behind a clock gate hold in a cycle whose gate was closed

Clock gates
~~~~~~~~~~~

Every gate is a ``yd_clock_gate`` on the free ``clk_i`` whose scan input is
``test_en_i``. The gates of ``u_counts`` also open in reset. Every enable is a
flop or a shallow decode of flops. The lane payloads have no gate and load in
every cycle, because a lane is formed by the tag compare of a report, which is
too late for a gate enable. An epoch close depends on the counters read in the
same cycle, so the queue gates open for every demand instead and load the
free slot, which is not read until a close makes it valid.

.. list-table:: Clock gates of the sample table
   :header-rows: 1
   :widths: 36 14 50

   * - Group
     - Flops
     - Enable
   * - Forward register of each bank (``u_counts``, 2 gates)
     - 70
     - The lane's write (the lane valid, registered)
   * - Demand state forward register (``u_epoch``)
     - 22
     - A demand in *n*\+2
   * - Entry and PC hash of each queue slot (``u_queue``, 8 gates)
     - 16
     - A demand in *n*\+2 while the slot is the lowest free slot
   * - Push register (``u_queue``)
     - 64
     - A demand in *n*\+2

Cost
~~~~

Unit synthesis (``YD_TOP=<unit> make synth``) gave the figures below, against
a share of 6,000 for the whole sample table, which is still 1,319 cells over.
Each lookup picks the four tags of a set with a one-hot AND-OR, which took a
lookup from 988 to 662 cells. The counter banks are the largest part: three
readers each select between two banks, a forward register and a pending clear
for 64 bits, and two lanes halve and increment a whole word. The worst
register-to-register setup slack of ``yd_sample_table`` is 1,727.4 ps at 320
MHz at the slow corner, and the worst path overall has 177.6 ps. Each unit row
was measured on that unit alone, so the rows do not add up to the total
exactly. These runs were made while the lane payloads sat behind gates opened
by the lane valid and the queue gates opened for a close, and they have not
been repeated.

.. list-table:: Standard cells of the sample table
   :header-rows: 1
   :widths: 40 20 40

   * - Unit
     - Standard cells
     - Flops
   * - ``yd_sample_table``
     - 7,319
     - 676
   * - ``yd_sample_counts``
     - 4,132
     - 296
   * - ``yd_sample_epoch``
     - 1,075
     - 151
   * - ``yd_sample_queue``
     - 799
     - 229
   * - ``yd_sample_lookup`` (each)
     - 662
     - 0

Parity took ``yd_sample_table`` from 7,531 to 9,235 standard cells in a unit
synthesis of this tree before and after the change, and added seven 64 x 64
macros. The worst register-to-register slack went from 1,764.3 ps to
1,519.2 ps and the worst path overall from 184.9 ps to 179.7 ps. The epoch
restart selects between two compares of the demand counter instead of
zeroing the adder's input, because the restart is known only after the
snapshot's parity check, and through the adder it missed the port budget of
the injection take by 53.4 ps.
