Register file parity
--------------------

Every word held in a ``yd_ram_1r1w`` can carry even parity. The wrapper
generates the parity bits on write, stores them beside the data and checks
them when the word is read. The check result comes out as one error flag per
entry of the word, registered with the read data, so you see a failing word in
the same cycle as its data and can cancel its use in that stage.

Parity is enabled per instance with ``PARITY``. It defaults to off, and an
instance without it behaves exactly as before, with ``rd_error_o`` tied low
and ``wr_inject_i`` ignored. The tables take parity one at a time, so the
table below gives the plan for each of them. Every table that is held in a
register file now has ``PARITY`` set and is connected to ``yd_regs``.

.. list-table:: Parity parameters and ports of ``yd_ram_1r1w``
   :header-rows: 1
   :widths: 22 18 60

   * - Name
     - Kind
     - Meaning
   * - ``PARITY``
     - Parameter
     - Stores and checks parity when set (default 0).
   * - ``ENTRY_WIDTH``
     - Parameter
     - Width of one entry of the word (default ``WIDTH``). It must divide
       ``WIDTH``, and the wrapper stops elaboration when it does not.
   * - ``rd_error_o[WIDTH/ENTRY_WIDTH-1:0]``
     - Output
     - One flag per entry, set when any parity group of that entry fails.
       Valid and held exactly like ``rd_data_o``.
   * - ``wr_inject_i[WIDTH/ENTRY_WIDTH-1:0]``
     - Input
     - Flips the stored parity of the first group of each selected entry in
       the write of this cycle. Defaults to zero when left open.

Parity groups
~~~~~~~~~~~~~

Each entry is covered on its own, so a group never spans two entries that
share a word. An entry of at most 64 bits has one group. A wider entry is
split into the fewest groups of at most 64 bits, all of nearly equal width
and taken from the least significant bit upwards. An 85-bit entry has groups
of 43 and 42 bits, and a 130-bit entry groups of 44, 44 and 42 bits. Group
*g* of entry *e* is stored in bit ``WIDTH + e * G + g``, where *G* is the
number of groups per entry.

A group's stored bit makes the XOR of the group and its parity bit zero. A
read whose group XOR is one raises the flag of its entry. An error of one bit
in a group is always seen. Two errors in one group cancel, and two errors in
different groups are seen.

A unit that rewrites a whole word from a read of it must act on the flags of
every entry of that read. It would otherwise write a corrupt entry back with
good parity and lose the error.

Timing
~~~~~~

The write computes the parity from ``wr_data_i`` in the write cycle. The
check is a group XOR on the register file's output, so the flag appears at the
next edge after ``rd_en_i`` together with the data and holds while no read is
made. The same-address rule of the wrapper is unchanged. A read of the address
written in the same cycle gives no defined word, and its flag is also
undefined (X in simulation), so the unit must not use either. The wrapper
does not forward write data. A unit that forwards a word from its own write
port gives that word no error.

After reset the register files hold random data and random parity, so the
flag of a word that was never written is meaningless. A flag may only act on
a word that its table holds as valid and written. A table with no such state
must write every word with good parity after reset, before its first read.

Storage in the register files
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The parity bits take the columns above the data. The wrapper chooses its
macro as before from ``DEPTH`` and then places as many macros side by side as
``WIDTH`` plus the parity bits need. When the data leaves spare columns in its
last macro, the parity bits go there at no cost. When the data fills the
macro, one more macro is added for the parity column, and its other columns
are written as zero. A table whose word is padded with unused bits should
narrow ``WIDTH`` to the bits it uses, so that its parity fits in the freed
columns.

The generation and check trees are about two cells per data bit. A check of
the wrapper alone with Yosys and ABC on the ASAP7 RVT libraries gave these
counts.

.. list-table:: Wrapper cells with parity
   :header-rows: 1
   :widths: 30 20 20 30

   * - Geometry, entry width
     - Cells
     - Macros
     - Note
   * - 32 x 46, 46 or 23
     - 94
     - 2 x 32x46
     - Data fills the macro
   * - 64 x 46, 46
     - 93
     - 1 x 64x64
     - Parity in a spare column
   * - 64 x 12, 12
     - 25
     - 1 x 64x64
     -
   * - 64 x 64, 64, 32 or 16
     - 130
     - 2 x 64x64
     - Data fills the macro
   * - 128 x 64, 64 or 16
     - 130
     - 2 x 128x64
     - Data fills the macro
   * - 16 x 80, 20
     - 162
     - 2 x 32x46
     - Four entries in spare columns
   * - 8 x 85, 85
     - 172
     - 2 x 32x46
     - Two groups in spare columns

Without parity the wrapper has no cells besides its macros.

Error injection
~~~~~~~~~~~~~~~

``wr_inject_i`` flips the parity bit of the first group of each selected
entry in the word written in its cycle. It must only be set together with
``wr_en_i`` on an instance with parity, which an assertion checks. The word
then fails on every read until it is written again without injection. The
unit's inject register decides which write carries the flip, so the wrapper
has no state for it.

The register-file model has no switch that corrupts stored words. Random
upsets come from the top-level testbench, which inverts stored bits in the
model's array from outside (see Register-file upsets in the verification
plan).

Tables
~~~~~~

The design holds 45 macros in the tables below. The widths are those of the
RTL, and the used width is given where a word carries unused bits. An added
macro is needed where the used width fills the macro. The release copy of
the queue had a 32 x 46 register file of its own and is now held in flops.

.. list-table:: Register file tables and their parity bits
   :header-rows: 1
   :widths: 24 18 12 9 9 28

   * - Instance
     - Table
     - Depth x width
     - Entries per word
     - Parity bits
     - Parity placement
   * - ``yd_alloc_table`` ``u_state_lookup``, ``u_state_update``
     - Engine states of a set, two copies
     - 16 x 80
     - 4 (20 bits)
     - 4
     - Spare columns of the two 32x46 macros (92 columns), parity enabled
   * - ``yd_sample_counts`` ``u_counts``, three readers x two banks
     - Issued and confirmed counts
     - 64 x 64
     - 1
     - 1
     - Added 64x64 macro for each of the six, parity enabled
   * - ``yd_sample_epoch`` ``u_demand_state``
     - Demand and dead counters
     - 64 x 16
     - 1
     - 1
     - Spare columns of the 64x64 macro, parity enabled
   * - ``yd_sample_queue`` ``u_slot_counts``
     - Counts waiting for evaluation
     - 64 x 64, rows 0 to 7 used
     - 1
     - 1
     - Added 64x64 macro, parity enabled
   * - ``yd_sandbox`` ``u_filter_ram``, ``u_confirm_ram``, four ways each
     - Tag, PC hash and engine of a way
     - 64 x 46
     - 1
     - 1
     - Spare columns of each 64x64 macro (parity enabled)
   * - ``yd_sandbox`` ``u_plru_ram``
     - Replacement trees
     - 64 x 3
     - 1
     - 1
     - Spare columns (parity enabled)
   * - ``yd_spatial_pattern`` ``u_pattern``, four banks
     - Pattern history rows
     - 128 x 64
     - 1
     - 1
     - Added 128x64 macro for each of the four (connected)
   * - ``yd_spatial_engine`` ``u_words``
     - Region training words
     - 32 x 46
     - 1
     - 1
     - Added 32x46 macro (connected)
   * - ``yd_stream_engine`` ``u_words``
     - Tracker words
     - 32 x 22
     - 1
     - 1
     - Spare column of the 32x46 macro (connected)
   * - ``yd_stride_engine`` ``u_table``
     - Stride training entries
     - 128 x 61
     - 1
     - 1
     - Spare columns of the 128x64 macro (connected)
   * - ``yd_stride_engine`` ``u_wait``
     - Waiting generation jobs
     - 8 x 85
     - 1
     - 2
     - Spare columns of the two 32x46 macros (connected)
   * - ``yd_temporal_cache`` ``u_lines``
     - Metadata cache line states
     - 64 x 12
     - 1
     - 1
     - Spare columns (parity enabled)
   * - ``yd_temporal_cache`` ``u_slot``, eight slots
     - Metadata cache pairs
     - 64 x 64
     - 1
     - 1
     - Added 64x64 macro for each of the eight (parity enabled)
   * - ``yd_temporal_cache`` ``u_map``
     - Written-line map
     - 64 x 64
     - 1
     - 1
     - Added 64x64 macro (parity enabled)
   * - ``yd_temporal_engine`` ``u_prev_table``
     - Previous key of each training entry
     - 64 x 64
     - 1
     - 1
     - Added 64x64 macro (parity enabled)
   * - ``yd_temporal_engine`` ``u_walk_table``
     - Walk word of each training entry
     - 64 x 61
     - 1
     - 1
     - Spare columns, ``WIDTH`` narrowed to 61 (parity enabled)
   * - ``yd_pf_queue`` ``u_payload_low``
     - Queue payload, bits 44:0 of engine, location, line and PC hash
     - 32 x 45
     - 1
     - 1
     - Spare column of the 32x46 macro (parity enabled)
   * - ``yd_pf_queue`` ``u_payload_high``
     - Queue payload, bits 69:45 of engine, location, line and PC hash
     - 32 x 25
     - 1
     - 1
     - Spare columns (parity enabled)
   * - ``yd_pf_queue`` ``release_q``
     - Engine and sandbox location of each slot
     - 32 x 10 flops
     - 1
     - 0
     - No register file
   * - ``yd_event_counters`` ``u_counter_ram``
     - Event counters
     - 64 x 48, 32 words used
     - 1
     - 1
     - Spare columns of the 64x64 macro (parity enabled)

The map word holds one bit per metadata line, but every map write rewrites
its row from the read of that row, so the row is one entry. The two copies of
the allocation states, the sandbox ports and the three sample count readers
each store their own parity, because each copy is a register file of its own.

Written words and outcomes
~~~~~~~~~~~~~~~~~~~~~~~~~~

A flag acts only where the state in the second column says the word is held.
Outside that state the word is ignored as it is today. A failing word is
never used, and it is rewritten through the table's normal write port with
the value the outcome gives.

.. list-table:: Valid state and outcome on a parity error
   :header-rows: 1
   :widths: 22 30 48

   * - Table
     - Word is held while
     - Outcome on an error
   * - Allocation states
     - The way is valid (``valid_q``) and its ``ui_q`` bit is clear, because
       an allocation writes no word
     - The entry is routed and rewritten as a miss allocation, and its sample
       entry is cleared (see Allocation table storage, Parity).
   * - Sample counts
     - No clear is pending for the entry (``clear_pending_q``)
     - The PC's counts and epoch restart, and no verdict is taken from them
       (see Sample table, Parity).
   * - Demand and dead counters
     - No clear is pending for the entry (``state_clear_q``)
     - As for the sample counts.
   * - Counts waiting for evaluation
     - The queue slot is valid (``slot_valid_q``)
     - No verdict is taken from the slot, and the PC's counts and epoch
       restart while its entry still holds the PC.
   * - Sandbox ways
     - The way is valid (``valid_q``) for the filter copy, and fresh
       (``fresh_q``) for the confirmation copy
     - On the filter port a failing valid way counts as a hit, so the
       candidate is dropped and counted in FILTER_DUP. An unpinned failing
       way is invalidated, and a pinned one stays valid until its queue
       entry leaves, after which the next compare of its set invalidates it.
       On the confirmation port a failing fresh way is a miss and is marked
       used, so it is never confirmed.
   * - Replacement trees
     - All four ways of the set are valid, because the inserts that filled
       them wrote every tree bit
     - The victim is the first invalid way, else the first unpinned way, else
       the candidate is dropped, and the insert rewrites the tree. A tree of
       a dropped candidate is left as it is and acts again at its next read.
   * - Pattern history rows
     - The row is valid (``row_valid_q``)
     - The row reads as zero, and its next update writes it as a row that
       was not valid.
   * - Spatial, stream and stride training words
     - The entry is valid (``entry_valid_q``, ``valid_q``)
     - The entry is invalid and no candidate comes from it. The demand that
       read it allocates it again, which rewrites it.
   * - Waiting stride jobs
     - The slot lies between the wait head and tail, and the head is read
       from the register file rather than the bypass register
     - Not named by the architecture rules. The job is dropped when it would
       start, no candidate comes from it, and the drop counts on
       ``train_drop_o``.
   * - Metadata cache line states
     - Every line the sweep after reset has written. A read made in the
       sweep acts only for a line below the sweep's current line.
     - The line is dropped without write-back. A pending line keeps its
       reservation, because its state is rebuilt from the tracker slot that
       holds its index. An index that was never written back keeps a clear
       map bit, so its next miss fills it empty without a read.
   * - Metadata cache pairs
     - The line's state is valid, or the line is the victim of a write-back
       read
     - The line is dropped without write-back, so a corrupt successor never
       reaches the L2, and its map bit stays as it was. A victim whose
       write-back read fails is sent as an empty line (see Temporal engine,
       Parity).
   * - Written-line map
     - Every row, after the same sweep, which also clears the map rows
     - The row reads as zero, so none of its lines counts as written, and the
       row is rewritten.
   * - Temporal training words
     - The entry is valid (``entry_valid_q``)
     - The entry counts as a miss, so no pair, no resumed walk and no
       candidate come from it, and both words are rewritten in *n*\+3.
   * - Queue payload
     - The slot is occupied
     - The entry is not issued, and is dropped and counted in QUEUE_DROP
       for its engine. Its sandbox bank, set and way stay in flops, and its
       way is invalidated in the next cycle, so the way is always released.
   * - Release copy
     - No register file
     - The engine and sandbox location are held in flops and cannot fail.
   * - Event counters
     - The counter has no pending clear (``zero_q``, set by reset and by a
       clear)
     - The counter restarts at zero, and an APB read of it answers with
       PSLVERR.


Reporting and injection
~~~~~~~~~~~~~~~~~~~~~~~

Every table that software must tell apart has one value of
``yd_par_table_e`` in ``yd_pkg``. Copies of one table share the value: the
two allocation state files, the three sample count readers and their two
banks, the filter and confirmation files of the four sandbox ways, the four
pattern banks and the eight metadata cache slots. The two queue payload
files also share one value, because a failure of either has one outcome.
The values of one unit are consecutive.

.. list-table:: Parity tables (``yd_par_table_e``)
   :header-rows: 1
   :widths: 8 30 28 34

   * - Value
     - Name
     - Table
     - Owning unit
   * - 0
     - ``YD_PAR_ALLOC_STATE``
     - Allocation states
     - ``yd_alloc_table``
   * - 1
     - ``YD_PAR_SAMPLE_COUNTS``
     - Sample counts
     - ``yd_sample_table``
   * - 2
     - ``YD_PAR_DEMAND_STATE``
     - Demand and dead counters
     - ``yd_sample_table``
   * - 3
     - ``YD_PAR_SAMPLE_QUEUE``
     - Counts waiting for evaluation
     - ``yd_sample_table``
   * - 4
     - ``YD_PAR_SANDBOX_WAYS``
     - Sandbox ways
     - ``yd_sandbox``
   * - 5
     - ``YD_PAR_SANDBOX_PLRU``
     - Replacement trees
     - ``yd_sandbox``
   * - 6
     - ``YD_PAR_SPATIAL_WORDS``
     - Spatial training words
     - ``yd_spatial_engine``
   * - 7
     - ``YD_PAR_SPATIAL_PATTERN``
     - Pattern history rows
     - ``yd_spatial_engine``
   * - 8
     - ``YD_PAR_STREAM_WORDS``
     - Stream tracker words
     - ``yd_stream_engine``
   * - 9
     - ``YD_PAR_STRIDE_TABLE``
     - Stride training entries
     - ``yd_stride_engine``
   * - 10
     - ``YD_PAR_STRIDE_WAIT``
     - Waiting stride jobs
     - ``yd_stride_engine``
   * - 11
     - ``YD_PAR_TEMPORAL_PREV``
     - Previous keys
     - ``yd_temporal_engine``
   * - 12
     - ``YD_PAR_TEMPORAL_WALK``
     - Walk words
     - ``yd_temporal_engine``
   * - 13
     - ``YD_PAR_MD_LINES``
     - Metadata cache line states
     - ``yd_temporal_engine``
   * - 14
     - ``YD_PAR_MD_SLOTS``
     - Metadata cache pairs
     - ``yd_temporal_engine``
   * - 15
     - ``YD_PAR_MD_MAP``
     - Written-line map
     - ``yd_temporal_engine``
   * - 16
     - ``YD_PAR_QUEUE_PAYLOAD``
     - Queue payload, both files
     - ``yd_pf_queue``
   * - 17
     - ``YD_PAR_QUEUE_RELEASE``
     - Engine and sandbox location of each slot
     - ``yd_pf_queue``
   * - 18
     - ``YD_PAR_EVENT_COUNTERS``
     - Event counters
     - ``yd_event_counters`` in ``yd_regs``

The shared types are these.

.. list-table:: Parity types of ``yd_pkg``
   :header-rows: 1
   :widths: 26 74

   * - Type
     - Meaning
   * - ``yd_par_table_e``
     - Table number, ``YD_PAR_TABLE_W`` (5) bits, ``YD_PAR_TABLES`` (19)
       values.
   * - ``yd_par_error_t``
     - One report: ``valid``, ``table_id`` (``yd_par_table_e``) and
       ``index`` (``YD_PAR_INDEX_W``, 8 bits), the address of the failing word
       in its register file. A copy, way or bank number is not carried.
   * - ``yd_par_inject_t``
     - One bit per table, bit index = table number.
   * - ``yd_par_errors_t``
     - One ``yd_par_error_t`` per table, entry index = table number.

Each unit that owns tables gets these ports, with one entry or bit for each
table value it owns, in the order of the values.

.. list-table:: Parity ports of a unit that owns tables
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``par_error_o``
     - out
     - One ``yd_par_error_t`` per table, so errors of several tables in one
       cycle are all reported. An entry is valid for one cycle per failing
       word that the unit acts on, with ``table_id`` set to its own table
       and the word address in ``index``. A unit must report a failure once,
       either in the cycle in which it rewrites the word through the outcome
       of the table or in the cycle after it, so a word read several times
       before its rewrite counts once. A unit reports all of its tables with
       the same delay. ``yd_sandbox`` and ``yd_temporal_engine`` report in
       the cycle after the rewrite, from flops, and the other units in the
       cycle of the rewrite.
   * - ``par_inject_i``
     - in
     - One bit per table. High while a flip of that table is armed. The unit
       flips the parity of its next write of the table (every copy that the
       write touches) and takes the request with it.
   * - ``par_inject_taken_o``
     - out
     - One bit per table, high in the cycle of the write that carries the
       flip. It may only be high while the table's ``par_inject_i`` bit is,
       and ``yd_regs`` drops the request at the next edge.

``yd_regs`` takes ``par_error_i`` (``yd_par_unit_errors_t``) and
``par_inject_taken_i`` (``yd_par_unit_inject_t``) for every table but the
event counters, the last one (``YD_PAR_UNIT_TABLES`` entries), and drives
``par_inject_o`` (``yd_par_inject_t``) for every table. ``yd_pf`` connects
each unit's entries to the slices of its own values. The entries of the
event counters are formed inside ``yd_regs`` and placed above the others.
An entry valid in slot *t* must name table *t*, which an assertion checks.

``yd_regs`` sets the status bit of every valid entry of a cycle and adds
their number to the error count. When the status is all clear after the
clears of that cycle, the first-error record takes the valid entry with the
lowest table number. The status, the record, the count and ``err_irq_o``
are described in the interface specification (Parity errors).

The units were connected one at a time. ``yd_pf`` connects the three parity
ports of each unit straight to the slices of its tables, so it holds no logic
of its own for parity and ties off no entry.

A unit with several readers of one table can find two failing words of it in
one cycle (the two state copies, or the two count lanes and the snapshot).
It has one report for the table, so it reports one of them and acts on all,
and PARITY_ERROR.COUNT then counts one. The status bit is set either way.

.. list-table:: Connection to ``yd_regs``
   :header-rows: 1
   :widths: 30 8 22 40

   * - Table
     - Number
     - Unit
     - Status
   * - ``YD_PAR_ALLOC_STATE``
     - 0
     - ``yd_alloc_table``
     - Connected
   * - ``YD_PAR_SAMPLE_COUNTS``
     - 1
     - ``yd_sample_table``
     - Connected
   * - ``YD_PAR_DEMAND_STATE``
     - 2
     - ``yd_sample_table``
     - Connected
   * - ``YD_PAR_SAMPLE_QUEUE``
     - 3
     - ``yd_sample_table``
     - Connected
   * - ``YD_PAR_SANDBOX_WAYS``
     - 4
     - ``yd_sandbox``
     - Connected
   * - ``YD_PAR_SANDBOX_PLRU``
     - 5
     - ``yd_sandbox``
     - Connected
   * - ``YD_PAR_SPATIAL_WORDS``
     - 6
     - ``yd_spatial_engine``
     - Connected
   * - ``YD_PAR_SPATIAL_PATTERN``
     - 7
     - ``yd_spatial_engine``
     - Connected
   * - ``YD_PAR_STREAM_WORDS``
     - 8
     - ``yd_stream_engine``
     - Connected
   * - ``YD_PAR_STRIDE_TABLE``
     - 9
     - ``yd_stride_engine``
     - Connected
   * - ``YD_PAR_STRIDE_WAIT``
     - 10
     - ``yd_stride_engine``
     - Connected
   * - ``YD_PAR_TEMPORAL_PREV``
     - 11
     - ``yd_temporal_engine``
     - Connected
   * - ``YD_PAR_TEMPORAL_WALK``
     - 12
     - ``yd_temporal_engine``
     - Connected
   * - ``YD_PAR_MD_LINES``
     - 13
     - ``yd_temporal_engine``
     - Connected
   * - ``YD_PAR_MD_SLOTS``
     - 14
     - ``yd_temporal_engine``
     - Connected
   * - ``YD_PAR_MD_MAP``
     - 15
     - ``yd_temporal_engine``
     - Connected
   * - ``YD_PAR_QUEUE_PAYLOAD``
     - 16
     - ``yd_pf_queue``
     - Connected
   * - ``YD_PAR_QUEUE_RELEASE``
     - 17
     - ``yd_pf_queue``
     - Connected. The table has no register file, so it never reports and
       a flip armed for it is never taken.
   * - ``YD_PAR_EVENT_COUNTERS``
     - 18
     - ``yd_event_counters``
     - Connected inside ``yd_regs``

A waiting stride job is never rewritten, so it reports in the cycle in
which it is dropped. A pattern row is rewritten only by an update, so a row
that fails only on prediction reads is not reported until its next update
reads it, and a row that is never updated again is never reported. The unit
pages give the report cycle of every engine table.

The sandbox and the temporal engine register their reports, because the
error count in ``yd_regs`` would otherwise end the sandbox's paths from the
queue's drop and the engine's paths from the metadata port in the same
cycle. PARITY_STATUS, PARITY_ERROR and ``err_irq_o`` therefore react to an
error of tables 4, 5 and 11 to 15 one cycle later than to an error of the
other tables. The rule of the register block is unchanged, and its cycle
*c* is the cycle in which the report reaches ``yd_regs``.

Cost
~~~~

Where a table's used width leaves spare columns, parity costs only the
generation and check trees. The tables whose data fills their macros need
these added macros:

.. list-table:: Added macros
   :header-rows: 1
   :widths: 30 14 56

   * - Table
     - Added
     - Reason
   * - Sample counts
     - 6 x 64x64
     - Four pairs of 8-bit counts fill all 64 columns of each copy.
   * - Counts waiting for evaluation
     - 1 x 64x64
     - Same word as the sample counts.
   * - Pattern history rows
     - 4 x 128x64
     - 32 two-bit counters fill all 64 columns.
   * - Spatial training words
     - 1 x 32x46
     - PC hash, trigger and footprint fill all 46 columns.
   * - Metadata cache pairs
     - 8 x 64x64
     - A pair fills all 64 columns.
   * - Written-line map
     - 1 x 64x64
     - One bit per line fills all 64 columns.
   * - Previous keys
     - 1 x 64x64
     - PC tag and key fill all 64 columns.

This is 22 added macros on top of the 45 without parity. The sandbox and
queue tables need none, because their parity bits fit spare columns. The
eight slot files of
the metadata cache share their read and write addresses, so one 64x64 macro
written under a per-slot column mask could hold all eight parity columns and
save seven macros. The wrapper does not offer that arrangement today.

The allocation table and the sample table, the first units connected, grew
by 611 and 1,704 standard cells in unit synthesis, trees and outcome logic
together. The whole block has not been synthesized with them.

The generation and check trees of all tables, at the used widths above, come
to about 4,600 cells, taken as two cells per stored data bit from the wrapper
figures. Copies written with the same word (the allocation states, the two
sandbox ports and the sample count readers) can share one generation tree,
which saves about 500 of these cells. The unit logic that acts on the flags,
the status and inject registers and ``err_irq_o`` are not in this figure.

Block synthesis
~~~~~~~~~~~~~~~

``make synth`` of the block with parity on every table gives 65,535
standard cells in the flat run, with 67 register file macros, 11,251 flops,
338 clock gates and 5,461 buffers. This is 465 cells under the limit of
66,000 for the block with parity. The worst setup slack at WC before
placement, with the macros timed from their WC Liberty copies, is +332.5 ps
(from ``md_req_ready_i`` to PARITY_ERROR.COUNT) and +606.6 ps register to
register (from a metadata line state macro to PARITY_ERROR.COUNT).

The first run with parity gave 66,828 standard cells and 306 clock gates,
with slacks of +489.0 ps and +938.2 ps on the same two paths. Most of the
cells taken out since then were in the queue's release copy. Its 32 rows
kept a hold multiplexer each, and the pick and the oldest entry each had a
10-bit read over the 32 rows. The rows were put behind a clock gate each
and given one shared read, and the figures above come from that tree.
Neither change moves a cycle at the block's ports or changes a parity
outcome.

Since then the engine and location of each slot have been added to the
queue's payload word, so that the release copy is read only for drops and
failed picks (Prefetch queue, Queue storage), and the sandbox and the
temporal engine register their parity reports. The block has not been
synthesized with these changes.

The hierarchical run gives the unit builds below, and every cell of its
netlist lies in exactly one build (``syn/unit_builds.py``).

.. list-table:: Unit builds in the hierarchical run of ``make synth``
   :header-rows: 1
   :widths: 40 30 30

   * - Build
     - Standard cells
     - Macros
   * - ``yd_intake``
     - 2,329
     - 0
   * - ``yd_alloc_table``
     - 7,325
     - 4
   * - ``yd_sample_table``
     - 9,279
     - 15
   * - ``yd_epoch_eval``
     - 1,252
     - 0
   * - ``yd_stream_engine``
     - 4,550
     - 1
   * - ``yd_stride_engine``
     - 3,803
     - 3
   * - ``yd_spatial_engine``
     - 8,018
     - 10
   * - ``yd_temporal_engine``
     - 11,778
     - 22
   * - ``yd_cand_merge``
     - 3,389
     - 0
   * - ``yd_sandbox``
     - 6,793
     - 9
   * - ``yd_pf_queue``
     - 5,718
     - 2
   * - ``yd_throttle``
     - 1,425
     - 0
   * - ``yd_regs``
     - 4,235
     - 1
   * - ``yd_flush_ctrl``
     - 37
     - 0
   * - ``yd_reset_sync``
     - 7
     - 0
   * - All builds
     - 69,938
     - 67

The figures of ``yd_alloc_table``, ``yd_stride_engine`` and ``yd_throttle``
moved by up to 92 cells against the first run although their sources did
not change.
