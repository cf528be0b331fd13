Event counters
--------------

The 32 event counters are 48 bits wide and live in one ``yd_ram_1r1w`` of
64 x 48 with parity (words 0 to 31), whose parity bit sits in a spare column
of its 64x64 macro. Small pre-counters in flops take the events, and a sweep
adds them into the register file. The register file is not reset, so a zero
flag per counter stands in for its word until the sweep first writes it.
The parity flag of a word acts only while its zero flag is clear. The counter list and the read rules seen through APB are in
the interface specification.

The counters are the module ``yd_event_counters``, instanced as
``u_counters`` in ``yd_regs``. The register block decodes the registered APB
address and passes the counter access to it, and it returns the counter read
data one cycle later.

.. list-table:: Ports of ``yd_event_counters``
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``clk_i``, ``rst_ni``, ``test_en_i``
     - in
     - Block clock, reset and scan enable
   * - ``events_i``
     - in
     - Events of the cycle (``yd_events_t``)
   * - ``read_i``
     - in
     - First access cycle of an APB read in the counter window
   * - ``clear_i``
     - in
     - First access cycle of a write of the clear bit of COUNTER_CTRL
   * - ``index_i``, ``hi_i``
     - in
     - Counter index and half, from registered address bits 7:3 and 2
   * - ``image_o``
     - out
     - Counter read data in the cycle after ``read_i``, which ``yd_regs``
       registers for PRDATA
   * - ``read_error_o``
     - out
     - The word of that read fails its parity check, valid with
       ``image_o``. ``yd_regs`` then answers with PSLVERR and zero data.
   * - ``par_inject_i``
     - in
     - A flip of the counter table is armed (PARITY_INJECT)
   * - ``par_inject_taken_o``
     - out
     - The sweep write of this cycle carries the flip
   * - ``par_error_o``
     - out
     - Parity report (``yd_par_error_t``), table
       ``YD_PAR_EVENT_COUNTERS``, index = counter

Events
~~~~~~

``yd_pf`` passes the strobes of the units to ``yd_regs`` on ``strobes_i``
(``yd_event_strobes_t``), and ``yd_regs`` folds them every cycle into
``yd_events_t`` for ``yd_event_counters``. Each field of ``yd_events_t``
counts the events of its cycle. A 1-bit field is one event, a per-engine
vector holds one event per engine, and ``activity``, ``train_drop`` and
``page_drop`` are counts. ``yd_event_counters`` folds them into one step per
counter.

.. list-table:: Sources of the events
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Source
   * - ``record``
     - ``u_intake`` demand, ``evt_suppressed_o`` or ``evt_flush_drop_o``,
       ORed in ``yd_regs``
   * - ``demand``, ``rec_suppressed``, ``rec_flush_drop``
     - ``u_intake.demand_o.valid``, ``evt_suppressed_o``,
       ``evt_flush_drop_o``
   * - ``alloc_miss``
     - ``u_alloc_table.evt_alloc_miss_o``
   * - ``dead_reset``
     - ``u_alloc_table.evt_dead_reset_o``, a dead reset that the table
       applies
   * - ``epoch_close``, ``epoch_postponed``
     - ``u_sample_table.evt_epoch_close_o``, ``evt_epoch_postponed_o``
   * - ``activity[e]``
     - ``activity_o`` of the engine (stride: table read plus table write)
   * - ``train_drop[e]``
     - ``train_drop_o`` of the engine, plus ``update_drop_o`` for the
       spatial engine, added in ``yd_regs``
   * - ``fifo_drop``, ``page_drop``
     - ``u_cand_merge.evt_fifo_drop_o``, ``evt_page_drop_o``
   * - ``filter_dup``, ``filter_pinned``
     - ``u_sandbox.evt_filter_dup_o``, ``evt_filter_pinned_o``
   * - ``queue_drop``, ``issued``
     - ``u_pf_queue.evt_queue_drop_o``, ``evt_issued_o``
   * - ``confirmed[e]``
     - ``u_sandbox.confirm_o`` for its engine, decoded in ``yd_regs``
   * - ``fb_late[e]``, ``fb_unused[e]``
     - ``u_throttle.evt_fb_late_o`` and ``evt_fb_unused_o``, one cycle
       after the port, because the throttle registers the feedback on entry
   * - ``md_tag_error``
     - ``md_tag_error_i`` of ``yd_regs``, which is
       ``u_temporal_engine.md_tag_error_o``

Pre-counters and sweep
~~~~~~~~~~~~~~~~~~~~~~

The step of each counter is registered, so an event of cycle *t* reaches its
pre-counter at the end of *t*\+1. In every cycle in which no counter read
takes the read port, the sweep reads the next word of the register file. In
the cycle after, it adds the word, or zero while the word's zero flag is set,
to the pre-counter, writes the sum back, clears the zero flag and reloads the
pre-counter with that cycle's step only.

Counter reads take the read port at least four cycles apart, so the sweep
reads every word at least once in 64 cycles. A write is held for one cycle
when it meets a read of its own word (see below), so a pre-counter is
emptied at least once in 65 cycles. Each pre-counter is sized for 65 cycles
of its largest step. The assertion ``pre_count_overflow`` checks the carry
out of every pre-counter, and ``sweep_period_bound`` checks that every word
is written within 65 cycles.

.. list-table:: Pre-counter widths
   :header-rows: 1
   :widths: 40 20 20 20

   * - Counters
     - Largest step
     - 65 x step
     - Width
   * - ACTIVITY (8 to 11)
     - 15
     - 975
     - 10
   * - TRAIN_DROP (12 to 15)
     - 3
     - 195
     - 8
   * - PAGE_DROP
     - 18
     - 1,170
     - 11
   * - FIFO_DROP, FB_LATE, FB_UNUSED, QUEUE_DROP
     - 4
     - 260
     - 9
   * - every other counter
     - 1
     - 65
     - 7

Reads
~~~~~

``yd_regs`` registers every APB input and starts a transfer in the cycle in
which the registered copy shows its setup phase. That cycle is *a*, the first
access cycle at the port. Three flops follow the transfer: ``count_wait_q``
for the wait cycle of a counter read, ``pready_q``, which drives
``pready_o``, and ``tail_q`` for the cycle in which the registered copy still
shows the answered access phase. No transfer starts while one of them is
set. ``prdata_o`` and ``pslverr_o`` come from flops that are loaded in
every cycle, with zero outside a response.

.. list-table:: Transfer pipeline of ``yd_regs``
   :header-rows: 1
   :widths: 28 24 24 24

   * - Transfer
     - Cycle *a*
     - Cycle *a*\+1
     - Cycle *a*\+2
   * - Write
     - Decode and write, clamped word stored at the end of *a*
     - ``pready_o``
     -
   * - Read outside the counter window
     - Decode, image loaded into the PRDATA flops
     - ``pready_o``
     -
   * - Counter read
     - ``read_i``, register file read
     - Sum formed and loaded into the PRDATA flops, low half latched
     - ``pready_o``

A counter read takes the register file's read port in *a* for its word. In
*a*\+1 the adder forms the word plus the pre-counter, which by then holds the
events up to *a*\-1, and the low or high half is loaded into the PRDATA
flops. A low read also latches bits 47:32 with the counter index in *a*\+1.
A high read returns the latched bits when the index matches and the current
bits otherwise. A clear or a reset empties the latch.

If the sweep is about to write the same word in *a*, the write waits one
cycle and is made in *a*\+1 from the same sum that the read returns. The
read therefore never sees the old word with an emptied pre-counter, and a
later read never returns less.

The clear bit sets every zero flag and empties every pre-counter at the end
of the first access cycle of its write. A sweep write in that cycle is made
but is ignored, because the zero flag of its word is set. A clear never falls
in *a*\+1 of a counter read, because no transfer starts in that cycle.

The bus flops take no reset and load during reset too. A transfer whose
setup phase is in the last cycle of reset, or whose access phase is held
through reset, therefore starts in the first cycle after reset, and a counter
read started there returns zero, because every zero flag is set and every
pre-counter is empty.

Parity errors
~~~~~~~~~~~~~

The adder takes a word whose parity fails and whose zero flag is clear as
zero, so the sum is the pre-counter alone. A sweep write of that sum
restarts the counter and drops the lost count. The report leaves with that
write (``par_error_o.valid`` with ``sweep_write``), so a word counts once
however often it is read before the sweep reaches it. A held write that
meets a counter read restarts the word from the read's sum, and reports in
the same way.

A counter read whose word fails sets ``read_error_o`` in *a*\+1, and the
read answers with PSLVERR in *a*\+2, so its wait states are unchanged. A
failing low read does not load the high latch and empties it. The read
itself does not write the word, because the sweep's read of the next word
in *a*\+1 could fall on the same address, so the word fails every read
until the sweep's next write of it, at most 65 cycles later.

``par_inject_i`` is high while PARITY_INJECT is armed for the counters. The
next sweep write flips its parity bit through ``wr_inject_i`` and raises
``par_inject_taken_o``, which clears the arm at the same edge. The sweep
writes in nearly every cycle, so the flip lands on whichever word the sweep
writes next.

Register-file collisions
~~~~~~~~~~~~~~~~~~~~~~~~

Every word that the unit uses avoids a read collision:

* The sweep writes word *i* in the cycle in which it reads word *i*\+1, so
  its own read and write never meet.
* A counter read that takes the read port in the cycle in which the sweep
  writes the same word holds the write for one cycle. The held write then
  stores the sum that the read returns, so the word read is never the one
  being written.

The assertion ``ram_collision`` checks that no read and write of one address
fall in one cycle, and the unit testbench ``tb_regs`` passes with
``+ram_collisions`` and reports no collision.

Clock gates
~~~~~~~~~~~

Each configuration word of ``yd_regs`` is stored behind its own
``yd_clock_gate``, so its fields need no hold path. The gate opens in cycle
*a* of an APB write to its word, and the field values are formed from the
merged and clamped write data whatever the address. Every gate is also open
while the reset is asserted. The flops take their reset values through the
asynchronous reset, but a simulation that starts with the reset already low
sees no reset edge, and the open gate then loads the reset values at the
first clock edge. The high half latched at a low counter read has a gate of
its own in ``yd_event_counters``. Every gate takes ``test_en_i``, which
forces it open. The configuration words have no hold path, so while
``test_en_i`` is high every word loads the merged data of the registered bus
at each edge. The unit testbench checks exactly that, and that the words
hold again once ``test_en_i`` falls.

.. list-table:: Clock gates of ``yd_regs``
   :header-rows: 1
   :widths: 30 12 58

   * - Group
     - Flops
     - Enable
   * - CTRL
     - 7
     - Start of a write to CTRL, or reset
   * - THRESH
     - 18
     - Start of a write to THRESH, or reset
   * - DEGREE
     - 4
     - Start of a write to DEGREE, or reset
   * - EPOCH
     - 8
     - Start of a write to EPOCH, or reset
   * - DEAD
     - 8
     - Start of a write to DEAD, or reset
   * - CONGESTION
     - 18
     - Start of a write to CONGESTION, or reset
   * - THROTTLE
     - 16
     - Start of a write to THROTTLE, or reset
   * - Latched high half and its index
     - 21
     - Sum cycle (*a*\+1) of a low counter read, or reset

Every enable is formed from flops. The write enables come from the
registered select, write and address bits, and the three transfer flops,
through the address compare. The latch enable comes from the registered read
and half flags, and reset is the output of the reset synchronizer. Every word
is mapped and writable, so no error decode lies on the write enables.
Assertions check that every group holds while its gate is closed and that one
word at most is written in a cycle. The parity registers (status, first error, count,
interrupt enables and inject) are plain flops without a gate, because most
of them change on reports from the units rather than on APB writes.

Unit synthesis of ``yd_regs`` with its counters (``YD_TOP=yd_regs`` with
``syn/run_synth.sh``) gives 3,281 standard cells, 540 flops and 8 clock
gates, with a worst register to register slack of 2,157 ps at 320 MHz at
the slow corner. OpenSTA finds no path from any input port of the unit to
any of its output ports. Most of the cells are the 32 pre-counters with their
registered steps, which change in every cycle and gain nothing from a gate.
These figures were taken before the parity registers and the counter parity
were added and have not been measured again.
