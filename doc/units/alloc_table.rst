Allocation table storage
~~~~~~~~~~~~~~~~~~~~~~~~

The engine states sit in register files, and the tags, valid bits and ages in
flops behind clock gates. The lookup compares the four tags of a set in the
cycle of the demand, so the tags must be flops, while the states of a set are
needed only after the compare and can be read a cycle ahead.

The four states of the four ways of a set form one 80-bit word, and the 16
words are kept in two ``yd_ram_1r1w`` copies that are written together. The
lookup copy ``u_state_lookup`` is read in cycle *n* at the set of the record
on the observation port (``next_valid_i`` and ``next_pc_i``, which ``yd_pf``
connects to ``obs_i.valid`` and ``obs_i.pc``). The table folds the PC with
``pc_fold`` into the set, so its word arrives with the demand in *n*\+1. The
update copy ``u_state_update`` is read at the set of next cycle's epoch
result, which the evaluator names a cycle ahead on ``result_next_valid_o`` and
``result_next_entry_o``. Both reads must name the set that is used in the
following cycle, which two assertions check.

.. list-table:: Allocation table state
   :header-rows: 1
   :widths: 24 18 58

   * - State
     - Bits
     - Storage and access
   * - Engine states
     - 16 x 80, two copies
     - Register files. The lookup reads one set, the epoch result reads one
       set and writes it back with one way changed.
   * - UI bits
     - 64
     - Reset flops, set at reset. A set bit makes its entry read as all UI.
   * - Valid bits and ages
     - 16 x 4, 16 x 8
     - Reset flops, one clock gate each per set
   * - Tags
     - 64 x 6
     - Flops without reset, one clock gate per entry
   * - Forward register
     - 84
     - Set and whole word of the last state write
   * - Record valid and set
     - 6
     - ``next_valid_i``, the set folded from ``next_pc_i`` and
       ``eval_next_valid_i``, registered.
       They enable the gates.
   * - Routed and sample demand payload
     - 167
     - Loaded with each record through one clock gate

Only an epoch result writes a state word. An allocation and a dead reset set
the entry's UI bit instead, and an applied epoch result clears it, so one
write port serves all three changes of a cycle. The written word is the update
copy's word with the result's way replaced, so the other three ways are
written back as they were.

Read collisions
~~~~~~~~~~~~~~~

Both state copies can be read at the row written in the same cycle, and the
table forwards the written word in both cases:

* the lookup copy, when an epoch result writes the set of the record on the
  observation port (a demand of that set follows in the next cycle);
* the update copy, when an epoch result writes the set that the next result
  reads, which happens for back-to-back results of one set.

The forward register keeps the set and the whole 80-bit word of the last
write, and in the next cycle it replaces the read word of a copy whose read
set matches. That read was launched in the cycle of the write, so it is
exactly the read that collided. The forwarded word is the written word, so
routing stays in *n*\+2 and a forwarded read costs no cycle.

State transitions are not reported on a port. A testbench binds
``yd_alloc_state_monitor`` (in ``dv/top``) into the table. The monitor mirrors
the words written to the state copies, reads the UI and valid bits, and
rebuilds every allocation, epoch result and dead reset with its old and new
states in the cycle whose edge applies it. ``evt_dead_reset_o`` marks a dead
reset the table applies, and it drives the DEAD_RESET event.

Parity
~~~~~~

Both state copies store even parity, one bit for each way's 20 bits of
states, in the spare columns of their 32 x 46 macros. A way's word counts as
held while the way is valid and its UI bit is clear, because only an epoch
result writes a word. A flag of a way outside that state, or of a word taken
from the forward register, is ignored. Every failing word is acted on in the
cycle of its read, beside its use, so routing stays in *n*\+2.

.. list-table:: Parity outcomes of the allocation states
   :header-rows: 1
   :widths: 22 78

   * - Read
     - Outcome
   * - Lookup copy, hit way
     - The demand is taken as a miss of its own way. It routes as all UI
       (``has_ia`` clear), the way is allocated again with its own tag and
       its UI bit is set, and ``sample_alloc_o`` clears its sample entry in
       *n*\+2. The demand counts as ALLOC_MISS. The ways the demand does not
       hit are not used, so their flags are ignored.
   * - Update copy, every way of the set
     - Because the write puts the other three ways back as read, every
       failing held way of the set is acted on. Its UI bit is set, its bit of
       ``state_lost_o`` clears its sample entry in the same cycle, and the
       epoch result of that cycle, if it is for that way, is dropped.
       Results of its queued snapshots apply later as usual. A failing held
       way found by the read for a result that a dead reset cancels in its
       result cycle is acted on in the same way.

The error report (``par_error_o``, table 0) carries the set as its index. A
cycle in which both copies fail on different sets reports the lookup copy's
set only. An armed flip (``par_inject_i``) rides on the next epoch write and
flips the parity of the result's own way in both copies, and
``par_inject_taken_o`` marks that write.

.. list-table:: Parity ports of ``yd_alloc_table``
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Use
   * - ``state_lost_o[63:0]``
     - out
     - Entries whose states failed on the update read in this cycle
   * - ``par_inject_i``
     - in
     - A flip of table 0 is armed
   * - ``par_inject_taken_o``
     - out
     - The state write of this cycle carries the flip
   * - ``par_error_o``
     - out
     - ``yd_par_error_t`` of table 0

Clock gates
~~~~~~~~~~~

Every gate is a ``yd_clock_gate`` on the free ``clk_i`` whose scan input is
``test_en_i`` or reset, so the reset flops behind a gate see clock edges while
reset is held. Every enable is a flop or a shallow decode of flops. None
waits for the tag compare, so a gate opens for every record of its set and
its group loads a value that keeps it unchanged when the record is no demand
or hits. A flush leaves the tags and ages unchanged and clears the valid
bits.

.. list-table:: Clock gates of ``yd_alloc_table``
   :header-rows: 1
   :widths: 30 20 50

   * - Group
     - Flops
     - Enable
   * - Tag of entry *i* (64 gates)
     - 6
     - A record of the entry's set, and entry *i* is the way a miss would take
       (the lowest invalid way, else the way of age 3), found from the set's
       own valid bits and ages
   * - Ages of set *s* (16 gates)
     - 8
     - A record of set *s*
   * - Valid bits of set *s* (16 gates)
     - 4
     - A flush, or a record of set *s*
   * - Forward register
     - 84
     - An epoch result (``eval_next_valid_i`` registered)
   * - Routed and sample demand payload
     - 167
     - A record

The tag of the victim way loads the demand's tag on a miss outside a flush,
and its own tag otherwise. The ages load the touched order for a demand
outside a flush and the stored ages otherwise. The gates rely on the set of
the registered record being the demand's set, which holds in ``yd_pf`` because
the intake loads its record register every cycle, and an assertion checks it.
Each gated group carries an assertion that its flops hold in a cycle whose
gate was closed.

Cost
~~~~

Unit synthesis of ``yd_alloc_table`` (``YD_TOP=yd_alloc_table`` with
``syn/run_synth.sh``) gives 6,774 standard cells against a share of 12,000,
with four 32 x 46 register file macros, 880 flops and 98 clock gates. The
worst register-to-register setup slack is 2,078.3 ps at 320 MHz at the slow
corner, and the worst path overall, from a port to a port, has 219.0 ps. The
set's tags, valid bits, UI bits and ages are picked with a one-hot AND-OR
rather than a multiplexer tree, which saved about 200 cells. The whole-word
forward register and the victim way of each set, which the flop-driven gate
enables need, cost 135 cells over the table with compare-driven enables.

Parity took the table from 6,752 to 7,363 standard cells in a unit synthesis
of this tree before and after the change, with no added macro. The worst
register-to-register slack went from 2,144.3 ps to 1,946.1 ps, and the worst
path overall, from ``demand_i`` to the lookup's route output, from 210.7 ps
to 145.1 ps, both at the slow corner.

The lookup gives the engines only its train bits (``lookup_train_o``). The
unit once put out the whole route, degree and level included, which no unit
read in that cycle. Its unit build still had to time those bits, with the
block's port model and no budget, and the degree table read behind them
missed setup by 449.6 ps at WC after global routing. The degree and level
reach the engines with the routed demand one cycle later.
