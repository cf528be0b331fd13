Clocking
--------

The block runs on ``clk_i`` alone. Every clock gate is a ``yd_clock_gate``,
which maps to the ASAP7 integrated clock gate in synthesis. There is one gate
level. Every group of flops that is written together sits behind at most one
gate, whose ``clk_i`` is the free-running block clock, because an ASAP7 flop
has no enable and a held bit would otherwise cost a hold multiplexer. No gate
drives another gate, and register files take the free clock with their own
read and write enables.

Engine enables
~~~~~~~~~~~~~~

``u_flush_ctrl`` forms an enable for each engine (``engine_clk_en_o``),
which reaches the engine as ``clk_en_i`` in place of a clock. Inside the
engine a group's gate enable is ``clk_en_i`` ANDed with the group's own
enable, and flops with no group enable sit behind one gate enabled by
``clk_en_i`` alone. The enable of engine *e* is high in a cycle when any of
these holds:

* for the stream, stride and spatial engines, which read their tables in the
  cycle routing is decided, the intake's registered record is valid
  (``u_intake.record_valid_o``, before suppression and flush drops) and the
  engine's bit of CTRL.ENGINE_EN is set;
* the routed demand in *n*\+2 has the routed train bit for *e*;
* ``busy_o`` of the engine, which covers buffered training, candidates not
  yet pushed, pattern updates, and metadata accesses outstanding or being
  written back;
* a flush is active or clearing;
* ``cfg.clock_force`` (CTRL.CLOCK_FORCE) is set;
* the block is in reset or in the first cycle after it (a flop that the
  reset sets), so that every engine leaves reset on the same edge as the
  rest of the block.

Every term is a flop or a shallow decode of flops. The lookup's train bit in
*n*\+1 is the result of the tag compare, so it drives only the read enable of
an engine's register file, which is counted as table activity and is never
high while the enable is low. The train bit and the record term read the same
CTRL.ENGINE_EN flop in the same cycle, so a lookup that trains always finds
its engine enabled, also in the first cycle after the bit is set. The
temporal engine registers the metadata response on entry, and the registered
valid raises its ``busy_o``, so the engine is enabled in the cycle that uses
the response.

Clearing an engine's bit in CTRL.ENGINE_EN clears its train bit, so the
engine gets no new training. Work already inside it keeps its busy flag
high, and the gate stays open until that work drains. A disabled engine
therefore never loses a metadata response or blocks a flush. Once its work
has drained, the gate of a disabled engine stays closed under traffic and
opens only for a flush, for CTRL.CLOCK_FORCE, in reset and in the first
cycle after it.

Assertions in ``yd_pf`` check that an engine whose enable is low pushes no
candidate, reports no table access, drops no training and reports no page
cut, and that the stream, stride and spatial engines get no lookup train bit
for a demand in such a cycle. ``disabled_idle_gate_open`` checks that the
enable of a disabled engine is low in every cycle without a routed training,
pending work, a flush or CTRL.CLOCK_FORCE, and ``routed_after_open_gate``
that a routed training of the stream, stride or spatial engine follows a
cycle in which its enable was high.

Disabled engines
~~~~~~~~~~~~~~~~

Because the record term needs the engine's CTRL.ENGINE_EN bit, the gate of a
disabled, idle stream, stride or spatial engine stays closed in cycles in
which a record alone would open it. In such a cycle the engine has no
lookup, no training, no pending work and no flush. Its valid flags,
pointers, recency order and table valid bits would load the values they
hold, except the stride engine's ``retire_valid_q``. The flops that would
load something new are data registers that load in every open cycle, from
the record's lookup in *n*\+1 or from the routed demand and the table word
in *n*\+2. The tables below give each such group and why holding it while
the gate is closed is safe. Two facts cover most rows:

* A training in *n*\+2 needs the lookup's train bit in *n*\+1, which opens
  the gate in *n*\+1, so a register loaded from the lookup is always
  reloaded in the cycle before its first use after the engine is enabled
  again (``routed_after_open_gate``).
* A register that is read only behind a valid flag is not read while that
  flag is low. The valid flags named below are part of ``busy_o``, except
  ``retire_valid_q`` of the stride engine, so they are low while the engine
  is idle, and the gate stays open until they fall.

The group gates of the engines open only for a training, a job or an update
that is present, so they are closed in these cycles either way, except the
current job fields of the spatial engine, listed below.

.. list-table:: Stream engine flops that load from the record
   :header-rows: 1
   :widths: 30 30 40

   * - Flop group
     - Loads from
     - Why safe
   * - ``read_q``, ``lookup_hit_q``
     - The lookup's train bit and tag compare in *n*\+1
     - Low without a lookup train bit. A set ``read_q`` is part of
       ``busy_o``, which keeps the gate open until both reload low.
   * - ``lookup_index_q``, ``same_region_q``
     - The tag compare of the record, and its region against the routed
       demand's
     - Read only by a training in *n*\+2, so reloaded in its *n*\+1
   * - ``alloc_index_q``, ``write_index_q``, ``write_word_q``,
       ``write_error_q``, ``retire_index_q``, ``retire_word_q``
     - The selected tracker, the trained word and its parity check in
       *n*\+2
     - Read only behind ``alloc_valid_q``, ``write_valid_q`` or
       ``retire_valid_q``
   * - ``next_q``
     - The next distance of the current or new job
     - Read only while ``cur_valid_q`` is set

.. list-table:: Stride engine flops that load from the record
   :header-rows: 1
   :widths: 30 30 40

   * - Flop group
     - Loads from
     - Why safe
   * - ``read_q``
     - The lookup's train bit in *n*\+1
     - Low without a lookup train bit, and part of ``busy_o``
   * - ``read_index_q``
     - The PC hash of the record
     - Read only by the assertion ``train_after_read`` for a training in
       *n*\+2, so reloaded in its *n*\+1
   * - ``write_index_q``, ``write_entry_q``, ``write_error_q``
     - The routed demand, the table entry and its parity check in *n*\+2
     - Read only behind ``write_valid_q``
   * - ``retire_valid_q``, ``retire_index_q``, ``retire_entry_q``
     - The write register
     - ``retire_valid_q`` is not part of ``busy_o`` and can stay set while
       the gate is closed. The three are read only by the forward of a
       training in *n*\+2, and the gate is open in its *n*\+1, which reloads
       them from the write register.

.. list-table:: Spatial engine flops that load from the record
   :header-rows: 1
   :widths: 30 30 40

   * - Flop group
     - Loads from
     - Why safe
   * - ``lookup_q``
     - The lookup's train bit in *n*\+1
     - Low without a lookup train bit, and part of ``busy_o``
   * - ``hit_q``, ``entry_q``, ``lookup_tag_q``, ``lookup_offset_q``
     - The tag compare, hit or victim entry, region tag and line offset of
       the record
     - Read only by a training in *n*\+2 (every entry, recency, word and
       job write needs it), so reloaded in its *n*\+1
   * - ``word_entry_q``, ``word_q``
     - The accumulation word written in *n*\+2
     - Read only behind ``word_write_q``
   * - ``cur_left_q``, ``cur_order_q`` and the current job fields behind
       the gate of ``u_cur_gate``, which opens with ``clk_en_i`` while no
       job runs
     - The job of the routed demand
     - Read only while ``cur_valid_q`` is set
   * - ``predict_bank_q``, ``predict_valid_q`` (``u_pattern``)
     - The pattern row of the record
     - Read only by a training in *n*\+2 that may make a job, so reloaded
       in its *n*\+1
   * - ``update_valid_q``, ``update_fill_q``, ``write_update_q``
       (``u_pattern``)
     - The update at the head of the conflict buffer, or the arrival
     - Read only behind ``write_pending_q``

The parity ports of the stride, stream and spatial engines add no term. A
flip is taken only by a register file write, and a report comes only with a
rewrite or with a waiting stride job that is dropped, all of which need the
engine's gate open. A flip armed for a closed engine stays armed, and the
new flops (``write_error_q`` of the stride and stream engines) are read only
behind ``write_valid_q``.

The temporal engine has no record term, so a record never opens its gate.
The stream engine's unit testbench enables the engine only for a lookup train
bit, a routed training, ``busy_o``, a flush, a forced enable and reset, so a
record without a train bit leaves its gate closed. The spatial and stride
testbenches do the same in some phases of their random runs, and open the
gate for every record in the others. Each testbench checks every training
against its reference model, so a lookup register used stale would show as
a wrong candidate, write or drop.

Gated flop groups
~~~~~~~~~~~~~~~~~

A group gate opens only in a cycle in which its group may load, and a gate
may open without a write, in which case the group loads a value that is
never read or the value it already holds. The flops behind a group gate
without reset hold data that is read only behind a valid bit or a state that
is reset. A group with reset flops also has its gate open while the reset is
asserted, so that those flops see clock edges while they are held. The
enable of an engine group includes the engine's ``clk_en_i``.

An enable must settle early in the cycle and must not come from a port, so
it is formed from registered state or from a shallow decode of it. Where a
group's only possible enable comes from a port or from a deep compare of the
same cycle, the group opens its gate on a registered condition that covers
every write and loads a value that leaves it unchanged otherwise (the
allocation table's tags and ages), loads a slot that is not yet read (the
sample queue), registers the write and makes it in the next cycle, with the
register forwarded to the readers in between (the release rows of the
prefetch queue), or loads in every cycle without a gate (the sample lanes, the
intake's record register, the temporal engine's response register and the
entry registers of ``yd_throttle``). These flops keep their hold multiplexers
instead:

* the order positions of the prefetch queue, which depend on the sandbox's
  filter compare;
* the queue's output register, whose load depends on ``pf_ready_i``, behind a
  gate that is open while the queue holds an entry;
* the conflict buffer slots of the spatial engine, behind gates that open in
  every cycle in which a slot may change;
* the record and walk trigger fields and the request payload of the temporal
  engine.

Every gated group carries an assertion, sampled on the free ``clk_i``, that
its flops hold in a cycle that follows one with the gate enable low.

.. list-table:: Gated flop groups
   :header-rows: 1
   :widths: 20 34 10 36

   * - Unit
     - Group
     - Gates
     - Enable
   * - ``yd_intake``
     - History line *i*
     - 16
     - The accepted record that writes line *i*
   * - ``yd_alloc_table``
     - Tag of entry *i*
     - 64
     - A registered record of the entry's set while entry *i* is the way a
       miss would take, or reset
   * -
     - Ages of set *s* (reset)
     - 16
     - A registered record of set *s*, or reset
   * -
     - Valid bits of set *s* (reset)
     - 16
     - A flush or a registered record of set *s*, or reset
   * -
     - Forward register of the state write
     - 1
     - A registered epoch result read, or reset
   * -
     - Routed and sample demand payload
     - 1
     - A registered record, or reset
   * - ``yd_sample_counts``
     - Forward register of each bank
     - 2
     - The lane's write, or reset
   * - ``yd_sample_epoch``
     - Demand state forward register
     - 1
     - A demand in *n*\+2
   * - ``yd_sample_queue``
     - Entry and PC hash of slot *q*
     - 8
     - A demand in *n*\+2 while *q* is the lowest free slot
   * -
     - Push register
     - 1
     - A demand in *n*\+2
   * - ``yd_epoch_eval``
     - Snapshot with its PB and DB
     - 1
     - A snapshot is taken
   * -
     - Stage register
     - 1
     - An evaluation is in progress
   * -
     - Collected verdicts
     - 1
     - A compare of engines 0 to 2
   * -
     - Result payload
     - 1
     - The last engine leaves the stage, whether or not the evaluation was
       cancelled
   * - Each engine
     - Flops without a group enable
     - 8
     - ``clk_en_i`` alone. One gate in the stream and stride engines, two in
       the spatial engine (the engine and ``u_pattern``) and four in the
       temporal engine (the engine, walk, tracker and cache)
   * - ``yd_stream_engine``
     - Tag and page size of tracker *i*
     - 32
     - A routed stream training misses and tracker *i* is the victim
   * -
     - Waiting job slot *k*
     - 3
     - A routed stream training arrives, the tail points at slot *k*, and
       the buffer is not full or the job being pushed ends
   * -
     - Job fields of the job being pushed
     - 1
     - No job is being pushed or its last candidate leaves, and a training
       arrives or a job waits
   * - ``yd_stride_engine``
     - Job fields of the job on the output
     - 1
     - No candidate follows the one on the output, and a training arrives or
       a job waits
   * -
     - Progress of the job on the output
     - 1
     - A candidate is on the output, a job waits, or a training arrives
   * -
     - Bypass register of the waiting jobs
     - 1
     - A training arrives while no job waits, or while one job waits and no
       candidate follows the one on the output
   * - ``yd_spatial_engine``
     - Valid bit and region tag of entry *i* (reset)
     - 32
     - Allocation of entry *i*, a flush, or reset
   * -
     - Recency position *p* (reset)
     - 32
     - A training touches the entry at position *p* or behind it, or reset
   * -
     - Conflict buffer slot 0 (``u_pattern``)
     - 1
     - The buffer holds an update, or an update arrives
   * -
     - Conflict buffer slot 1 (``u_pattern``)
     - 1
     - The buffer holds an update and an update arrives
   * -
     - Waiting job
     - 1
     - An allocation makes a job
   * -
     - Current job fields
     - 1
     - No job is being pushed, or its last candidate is pushed
   * - ``yd_temporal_engine``
     - Record trigger fields
     - 1
     - A demand qualifies
   * -
     - Record prev key
     - 1
     - The first record cycle
   * - ``yd_temporal_walk``
     - Trigger fields, key, prediction, end key, resumed end
     - 5
     - A take, a pair read or the first record cycle, as the temporal engine
       page gives them
   * -
     - Pushed index *v*
     - 8
     - The walk reads a pair with *v* lines pushed
   * - ``yd_temporal_tracker``
     - Fields of slot *s*
     - 8
     - Slot *s* is free
   * -
     - Mask of slot *s*
     - 8
     - Slot *s* is free, or the record stage holds a trigger
   * - ``yd_temporal_cache``
     - Write data
     - 1
     - The request register is empty, and a victim is registered or the
       register holds data
   * - ``yd_cand_merge``
     - Slot *k* of engine *e*
     - 20
     - A candidate of engine *e* arrives and the tail points at slot *k*
   * - ``yd_pf_queue``
     - Output register payload and fill level
     - 1
     - The queue holds an entry (``occupied_q[0]``)
   * -
     - Release row of slot *s*
     - 32
     - The registered push of the last cycle names slot *s*
   * - ``yd_regs``
     - Each configuration word
     - 7
     - The start cycle of an APB write to the word, or reset
   * - ``yd_event_counters``
     - Latched high half and its index
     - 1
     - The sum cycle of a low counter read, or reset

The gates in the table come to 338, which is the number of ``ICGx1`` cells
in the netlist of ``make synth``. ``make elab`` checks that every gate is
clocked by ``clk_i``.

The sandbox, the throttle and the flush controller have no gates. Their state
bits are written by several requests or change in most cycles, so a gate
would remove no multiplexer.

Scan
~~~~

``test_en_i`` drives the scan input of every gate, so in scan mode every
gate is open whatever its enable. It also passes ``rst_ni`` straight through
the reset synchronizer, so the reset of every flop is controlled from the
pin. CTRL.CLOCK_FORCE raises the four engine enables only, and leaves the
group enables of each engine to their own terms. Only ``yd_alloc_table``,
``yd_epoch_eval`` and ``yd_sample_table`` give ``test_en_i`` a default of
low. In every other unit you must connect it, also in a unit testbench.
