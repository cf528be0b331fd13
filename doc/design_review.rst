Yardarm-PF design review
========================

The architecture plan was reviewed before design work against the
requirements alone, by working concrete cases through it, and the faults
that a case could show were fixed in the plan. A second review of the fixed
plan found four more cases (S1 to S4), whose fixes are now part of the
design specification. A review of the plan for the remaining units and the
first area changes found R1 to R5. A review of the landed storage (register
files in place of flop arrays, gated flop groups and the split units) found
A1 to A6. A review of the plan to rebuild the clock tree and the port
boundary after the first layouts found C1 to C5, and one of the hardening
plan (register-file collisions, stride training at full rate and
simulation-only values) found H1 to H3. A review of the port model in
the architecture plan's section "Port timing and the clock tree after the
second layout", which times every port from one sink of the block's own
tree in place of the virtual clock of C3, found D1 to D4. Reading the
budget script against the plan for the unit-by-unit sign-off found E1, and a
review of that sign-off plan and of the plan for parity on the register-file
tables found P1 to P5.

Each row gives the failing case, its severity, the fix as built or the
reason for none, and the test or run that covers it. Unit tests carry the
unit's name, top-level tests start with ``top_``, and formal runs are the
tasks of ``make formal``. Where no test covers a claim, the row says so. A
row covered by a layout names the ``make pnr`` report, and the outcome of
each layout is given in the implementation flow (``doc/implementation.rst``).
The table records no test results, except the per-kernel figure that
finding O4 asks for.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 37 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - O1
     - A unit-stride PC at degree 9 with a demand every 4 cycles sends again,
       on every demand, the 8 lines it already sent. Its one new line comes
       last, where a full merge FIFO drops it, so the first useful prefetch
       of a trigger issues near *n*\+14 and promoted PCs lose coverage.
     - High
     - The stride entry counts the strides already generated and emits only
       new lines, nearest first. The temporal engine resumes a walk where the
       last one ended.
     - ``stride_engine``, ``top_o1_stride_steady``, ``top_latency``,
       ``temporal_engine`` (the testbench model resumes a walk where the
       last one ended, and the walks of isolated triggers are compared with
       it candidate by candidate)
   * - O2
     - A column walk at a 16-line stride on 4 KB pages passes the filter only
       on the first demand of each page. A counter that moves up one per
       empty demand and down one otherwise reaches 150 after about 300
       demands and resets an accurate stride PC to UI every few epochs.
       Spatial PCs fail the same way.
     - High
     - Candidates of the PC that reach the filter pull the dead counter down.
       The second review replaced the decrement with a clear (S2).
     - ``sample_table``, ``top_o2_column_walk``
   * - O3
     - A PC with no IA engine and one engine at IB -8 produces nothing, so the
       dead counter reaches 150 near demand 250 and unblocks the engine after
       about 1.5 epochs, over and over.
     - Medium
     - The dead counter moves only while the PC has an IA engine, which is
       the purpose the method gives it.
     - ``sample_table``, ``top_o3_blocked_nine``, formal
       ``ib_release:prove``
   * - O4
     - An index-gather load gets no prefetch from any engine. Every engine
       issues nothing, gets NONE and stays UI, so all four keep training on
       the PC as in bypass.
     - Medium
     - None. No transition was added, because the method defines none for an
       engine with no issued prefetch and the design implements its
       transitions as written. The loss is limited to PCs that no engine
       serves. The table-activity target is measured per kernel and over the
       mixed set, and a miss comes back for a decision.
     - ``top_trace_activity`` (``make test``): against bypass, the gather
       kernel makes 21.1% fewer table accesses and the list kernel 1.1%
       fewer, while the mixed set makes 55.2% fewer. The test fails only on
       the mixed-set figure, and the two kernels are listed in the known
       issues.
   * - O5
     - Under backpressure the queue drops line L. L is already counted as
       issued and its sandbox entry stays valid, so a later demand confirms a
       prefetch that never left and L stays hidden from the engines.
     - Medium
     - A prefetch counts as issued at the issue handshake. A queue drop
       invalidates the sandbox entry through the location its queue entry
       carries.
     - ``sandbox_queue``, ``top_o5_queue_overflow``
   * - L1
     - The temporal engine is disabled with 8 reads in flight. Its clock
       stops, the responses are lost, its slots leak, and the next ASID flush
       waits for ever.
     - High
     - The clock gate stays open for pending work and during a flush.
       Disabling an engine stops new training only.
     - ``top_tp_l1_disable``
   * - L2
     - The block resets with 8 metadata tags outstanding, reuses tag 0, and
       takes the stale tag-0 response for the new request.
     - High
     - The interface requires the L2 and its metadata responder to share the
       block's reset, so no response to a request made before a reset
       arrives after it. A response whose tag is not outstanding is accepted,
       dropped, counted in MD_TAG_ERROR and sets ``STATUS.MD_TAG_ERROR``.
     - ``top_tp_reset_outstanding`` (reset with all eight accesses
       outstanding, then a tag-0 response in the first cycle after it),
       ``top_reset_midtraffic``, ``top_md_unexpected_tag``,
       ``top_tp_unexpected`` and ``top_sys_reset_first_cycle`` (the
       MD_TAG_ERROR counter against the injected responses)
   * - L3
     - Line X waits in the output register under long backpressure. Four
       inserts into its set evict its sandbox entry, an engine generates X
       again, and X issues twice.
     - Medium-high
     - A sandbox entry is pinned while its line waits in the queue or the
       output register, and a candidate whose set is fully pinned is
       dropped.
     - ``sandbox_queue``, ``top_l3_pinning_backpressure``, formal
       ``issue_once:prove`` (the sandbox with an 8-entry queue)
   * - L4
     - With an epoch length of 1 and four PCs in turn, the 8-deep evaluation
       queue stays full and one PC's close always finds it full, so that PC
       is never evaluated.
     - Medium
     - The epoch length is at least 16, which keeps epoch closes slower than
       the evaluator's one snapshot per four cycles. The nine-epoch bound for
       a blocked engine is stated for a PC with no IA engine.
     - ``regs``, ``sample_table``, ``top_l4_min_epoch``, formal
       ``ib_release:prove``. The proof bounds the number of evaluations and
       leaves out the time a snapshot waits in the evaluation queue, which
       only ``top_l4_min_epoch`` measures.
   * - L5
     - Right after reset the spatial engine reads a pattern row never
       written and makes candidates from unknown counters.
     - Medium-high
     - One valid flop per pattern row, cleared at reset. An invalid row reads
       as all counters zero.
     - ``spatial_engine``, ``top_l5_pattern_unwritten``
   * - B1
     - About 22,800 flop bits at two cells each, plus read multiplexers, come
       to 75,000 to 85,000 cells, well over the 60,000-cell budget for placing
       the block whole.
     - High
     - Hashed 16-bit region tags, candidates as trigger line plus offset,
       event counters in a macro with pre-counters. The area changes then
       moved the engine states, the sample counters and the queue payloads
       into register files and put the remaining data flops behind group
       clock gates. The intake history went
       back to full lines (S4), which adds 544 flop bits.
     - ``make synth``
   * - B2
     - Two aggressive stride PCs P and Q demand back to back at degree 4. Q's
       first candidate waits behind four of P's, and at degree 9 it is
       dropped.
     - High
     - As O1, so a trigger in steady state yields one new line and that line
       is first. The latency target is measured for a trigger that finds no
       older candidate of equal or higher level waiting.
     - ``top_latency`` (isolated, steady state, and back to back)
   * - B3
     - Each temporal trigger needs a read-modify-write insert and one read
       per successor on a single metadata cache port, so training runs at
       1/5 to 1/11 of the record rate.
     - Medium-high
     - Eight 1R1W macros with one pair slot each, training before walks, the
       port-limited training rate stated, and training drops counted.
     - ``temporal_engine``, ``top_tp_full`` (rate against the stated rate),
       ``top_throughput`` (training drops per engine), ``top_sys_counters``
       (the temporal training drop counter against every drop)
   * - B4
     - A column walk with a 2 KB pitch opens and evicts a spatial region on
       every record and needs three pattern accesses a cycle on two ports.
     - Medium
     - Four 1R1W pattern banks of 128 x 64. A blocked update in the conflict
       buffer is passed by a younger one whose bank is free.
     - ``spatial_engine``, ``top_b4_column_walk``
   * - B5
     - A dead reset that waits behind seven snapshots in the evaluation queue
       lands about 32 demands late, past the dead threshold.
     - Medium
     - The dead reset is applied directly in the sample-update stage and
       discards the queued snapshots and any evaluation in flight of its
       entry.
     - ``sample_table``, ``top_b5_dead_full_queue``, ``top_sys_counters``
       (DEAD_RESET against the applied dead resets of the model), formal
       ``dead_reset:prove``
   * - S1
     - Near the end of a page, a stride PC's generated count took in lines
       beyond the page edge, which the merge drops. Once the trigger enters
       the next page, the count says those lines were sent, so the first
       lines of every new page are never prefetched.
     - High
     - The engine stops at the first line outside the trigger's page and
       advances its generated count only over lines it pushed, and the lines
       it cuts are counted in PAGE_DROP. Because every engine keeps its
       candidates in the trigger's page, the merge has no page check. The
       temporal engine advances its walk end only over successors it pushed.
     - ``stride_engine``, ``top_page_edge``
   * - S2
     - A PC whose candidates come in bursts, with more demands between bursts
       than lines in a burst (a spatial PC with one burst on a region's first
       access and about 31 demands without). Under the decrement rule of O2
       each burst takes off less than the demands between bursts add, so the
       counter climbs to 150 within a few regions and resets a productive PC.
     - High
     - A demand after any filter report of the PC clears the dead counter to
       0, and a demand after none adds one. Both apply only while the PC has
       an IA engine.
     - ``sample_table``, ``top_dead_bursty``
   * - S3
     - A demand for line L arrives while L's prefetch still waits in the
       queue or the output register. The demand fetches L itself, yet a
       confirmation is counted, so accuracy is overstated and a PC can be
       promoted on prefetches that never helped.
     - Medium-high
     - A hit on a pinned sandbox entry marks it used and counts nothing, and
       a demand that meets the insert of its own line is such a hit. Only a
       hit on an issued entry counts.
     - ``sandbox_queue``, ``top_late_confirm``, ``top_confirm_on_insert``
   * - S4
     - The intake history held 16-bit line hashes, so two lines with equal
       hashes within 16 records counted as a repeat. In a copy loop whose
       destination line hashes like the source line read just before it (for
       a hash of the low line bits, buffers a multiple of 2\ :sup:`16` lines,
       4 MB, apart), every store record is suppressed and the store PC never
       trains.
     - Medium
     - The history holds the full 50-bit line of each of the last 16
       records.
     - ``intake``, ``top_copy_loop``
   * - R1
     - Lower-level entries wait in the queue after a spell of backpressure,
       and the issue port is ready again. An IA stride PC triggers in cycle
       *n*, and its survivor is written into the queue at the end of *n*\+4.
       With the payload in register files, the pick in *n*\+5 first has to
       read its word, so the output register loads at the end of *n*\+6 and
       ``pf_valid_o`` rises in *n*\+7, one cycle past the latency target.
     - High
     - The queue works out the next pick one cycle ahead. A survivor that
       outranks every entry that stays is taken into a staging register
       straight from the push and loads the output register at the end of
       *n*\+5. Any other next pick has its word read a cycle ahead. A slot
       is never read and written in one cycle, because a push takes only a
       free slot or the slot that leaves in that cycle.
     - ``pf_queue``, ``sandbox_queue``, ``top_queue_latency_waiting``,
       ``top_queue_ready_toggle``, ``top_latency``, formal
       ``queue_token``
   * - R2
     - The L2 does not clear its data arrays at reset. A read of a metadata
       line that was never written can match a trigger tag by chance and send
       a random line to the merge as its own trigger, which lies in its own
       page and so passes any page rule.
     - Medium
     - A map of written metadata lines (4,096 bits in a 64 x 64 register
       file, with row valid flops cleared at reset). A miss on a line never
       written fills the cache line with empty pairs and issues no read.
     - ``temporal_engine``, ``top_tp_r2_r5`` (the metadata responder fills
       the reserved ways with random data before the first access)
   * - R3
     - The event counter register file is not reset, so a read in the first
       cycle after reset returns an old word plus the pre-counter. A read
       launched in the cycle the sweep writes the word gets the old word and
       the emptied pre-counter, so the counter steps back.
     - Medium
     - One zero flag per counter, set by reset and by the clear bit, makes
       the sweep and reads take the word as zero until its first sweep
       write. A read of the word being written takes the written value.
     - ``regs``, ``top_sys_counter_timing``, ``top_sys_reset_first_cycle``
   * - R4
     - A spatial PC with one burst per region and many demands between
       bursts reached the dead threshold under the old decrement rule.
     - Medium
     - Already handled by the clear rule of S2, which keeps the dead counter
       at the number of demands since the last burst.
     - ``top_r4_spatial_bursts``
   * - R5
     - Clearing the metadata cache in an ASID flush loses every dirty line,
       so a returning process relearns its lists.
     - Low
     - The metadata cache is keyed by physical line and is kept through the
       flush, like the sandbox. Only PC-keyed and region tables are cleared.
     - ``top_tp_r2_r5``, ``top_tp_flush_inflight``, ``top_tp_flush_random``
       (eight flushes, each with a walk pushing and a read outstanding)
   * - A1
     - A temporal trigger of PC P is taken in cycle *t*. In *t* the engine
       reads P's previous-line word and writes P's new word to the same
       entry, and the record stage needs the old word. The allocation table
       likewise reads set *s* in *t* for the record on ``obs_i`` while an
       epoch result writes set *s*, and it forwards only the changed way in
       *t*\+1. Both are right only if a register file read that meets a write
       of its own address returns the old word (for the allocation table,
       the old or the new word). The model in ``yd_ram_1r1w`` returned the
       old word, but the wrapper's own comment said that designs must not
       rely on it.
     - Medium
     - Replaced by the fix of H1. The model returns X for a read of an
       address written in the same cycle, and every unit either issues no
       such read or takes the word from its own write port.
     - As H1. ``wrappers`` (``test_read_during_write``) checks that the
       model no longer returns the old word. No run checks the macros
       themselves.
   * - A2
     - A demand in *n*\+1 hits an entry whose stride state is IB. The stride
       gate's enable is the lookup's train bit, which settles only after the
       register file read, the tag compare of the set and the state decode.
       The allocation table's tag and valid gates likewise wait for the
       allocate decision. The enable of an integrated gate has to settle
       before the rising edge, so these paths are as long as a flop's data
       path and longer than the shallow enables of the other groups.
     - Low
     - None needed while timing closes. The enable pin of each gate is a
       setup endpoint of the timing run, so a late enable shows as negative
       slack. The allocation table's unit run reports positive slack over
       every endpoint. The engine gates are timed only in the block run.
     - ``make synth``, and the ``make pnr`` report, which requires a timed
       setup and hold path to every gate enable at WC and BC
   * - A3
     - A simulation starts with ``rst_ni`` already low, so no reset edge
       occurs, and every gate enable is low. A reset flop behind a closed
       gate would see no clock edge and stay unknown after release.
     - High if it occurred
     - Handled. Every gate in front of reset flops also opens while the
       synchronized reset is low (the four engine gates, the allocation
       table's age and valid gates, the counter gates of the sample table,
       the configuration and latch gates of ``yd_regs`` and the spatial
       entry and recency gates). The other groups hold flops without reset,
       read only behind reset valid bits or states.
     - ``spatial_engine``, whose reset input starts low with no falling
       edge, checks that the engine's outputs are known and idle in that
       first reset. The other gates are not covered by a test. The top-level
       testbench drives a falling edge of the reset before the first clock
       edge, so ``top_sys_reset_first_cycle``, ``top_first_cycle`` and
       ``top_reset_midtraffic`` reset every flop through that edge and do
       not meet the case, and no other unit testbench sets the case up.
   * - A4
     - The temporal engine clears its line states and map rows in R to
       R\+63. A temporal demand in R\+3 records a pair, and a flush is
       requested in R\+5. A walk started in the clear could read a map row
       not yet cleared, find a random written bit and read a metadata line
       never written (as in R2).
     - Medium if it occurred
     - Handled. The record stage holds its pair until the clear ends, and
       later temporal demands are dropped and counted. A walk ends at its
       first probe while the clear runs, so it reads no map row. The clear
       holds ``busy_o`` high, so the flush waits for its end and its four
       quiet cycles.
     - ``top_sys_reset_first_cycle`` (demands from R\+1),
       ``top_tp_clear_drops`` (a pair waits for the clear, and each demand
       behind it is dropped and counted), ``top_tp_clear_first`` (a walk
       routed in the clear pushes nothing), ``top_tp_clear_flush`` (an ASID
       flush requested in the clear clears only after it),
       ``top_tp_clear_reset`` (a reset in the clear)
   * - A5
     - An epoch result writes set *s* in cycle *t*. In *t* the lookup copy
       is read at set *s* for the record on ``obs_i``, and the update copy
       at set *s* for the next result. If the two copies could differ, the
       routing and the epoch update would see different states of one entry.
     - High if it occurred
     - Handled. Both copies take one write enable, address and word, so
       they never differ. Each read uses the forward register for the write
       of the cycle before its use, and an allocation or dead reset changes
       only the reset UI bits, which mask both reads.
     - ``alloc_table`` (random phases, which meet reads and writes of one
       set in every cycle pattern)
   * - A6
     - The replacement trees of the sandbox sit in a register file without
       reset. After reset a set's first insert reads an unknown tree and
       writes back two bits of it unchanged.
     - Medium if it occurred
     - Handled. The victim is the lowest invalid way while any way of the
       set is invalid, so the tree is not used. Each way must be inserted
       before all four are valid, and those inserts write every bit of the
       tree, so the tree is known whenever it is used.
     - ``sandbox``, ``sandbox_queue`` (the simulations start every
       register file with random contents)
   * - C1
     - The stride engine is idle and an IA stride PC arrives in cycle *n*.
       Its table must be read in *n*\+1, but with gate enables from flops
       only, the engine gate takes its enable from the registered routing of
       the previous record and stays closed. The read never happens, and
       *n*\+2 trains on a stale word.
     - High
     - An engine whose table is read in the routing cycle (stream, stride,
       spatial) is enabled by the intake's registered record valid, and the
       lookup's train bit drives only the register file's read enable, where
       activity is counted. ``yd_pf`` asserts that no lookup read happens
       with the engine enable low.
     - ``top_latency_idle`` (idle periods of 200 to 2,000 cycles before the
       trigger), ``top_latency``, ``alloc_table`` (``stale_word``),
       ``stride_engine`` (``test_first_timing``, a demand after 60 cycles
       with the engine enable low trains on the stored word),
       ``spatial_engine`` (``test_clock_enable``)
   * - C2
     - Registering every input port moves the allocation state read, whose
       address comes from ``obs_i`` through the PC fold, to *n*\+1. Routing
       then lands in *n*\+3 and the first stride prefetch in *n*\+7.
     - High
     - That one path from a port to a register-file pin stays and is timed
       like any port path. Inputs whose timing is free are registered: the
       metadata response, feedback and APB.
     - ``top_latency``, ``top_throughput``, and the ``make pnr`` report,
       which requires a timed path from every input bit
   * - C3
     - The virtual clock of the ports has one latency below the tree's
       insertion delay. ``pf_valid_o`` can launch from a late sink while the
       far flop is taken as early, so timing passes a hold check that fails
       on the die.
     - Medium
     - Replaced by the port model of D1 to D4. The virtual clock is
       removed, and every port is timed against ``clk`` at one sink of the
       block's own tree, so the far side follows the tree at each corner
       and no latency is estimated.
     - The ``make pnr`` report (``syn/report_pnr.py``), which prints the
       reference sink's arrival beside the shortest and longest sinks at WC
       and BC, and fails when ``clk`` carries a source latency or the
       reference pin has no arrival. It does not check that the arrival lies
       between the two sinks.
   * - C4
     - A counter read needs a registered address, the counter file read, the
       pre-counter add and a registered PRDATA, which is two wait states and
       not one.
     - Low
     - ``pready_o`` rises from the flop that marks the read data loaded. The
       interface specification gives the wait states of each register group
       (one for writes and plain registers, two for counter reads).
     - ``top_apb_back_to_back``, ``top_apb_write_read``,
       ``top_apb_counter_live``, ``regs``
   * - C5
     - The boundary registers add about 700 flops, 512 of them for the
       metadata response data, to a block 4,161 cells under its budget.
     - Medium
     - The response data and tag load every cycle on the free clock with no
       gate and no hold multiplexer, so each bit costs one flop. The flat
       cell count binds and the shares stay a guide.
     - ``make synth``
   * - H1
     - The units rely on a read of a register-file address written in the
       same cycle returning the old word. The ASAP7 register-file views state
       no such rule, so on silicon the word can be the new one or a mix. The
       allocation state copies, the sandbox tag copies, the spatial pattern
       banks and the temporal training table used such words.
     - High
     - The behavioural model and the gate-level test models return X for
       such a read. Every unit either issues no such read or takes the word
       from its own write port, as the design specification lists per unit.
     - ``alloc_table`` (``state_collisions``), ``spatial_engine``
       (``test_predict_during_write``), ``temporal_engine``
       (``prev_forward``, ``probe_meets_allocation``), ``stride_engine``,
       ``sandbox``, every top-level test (the model's X reaches a used value
       as a random word)
   * - H2
     - Two stride PCs alternate every cycle in a copy loop. The generation
       buffer covers one PC at one demand a cycle, so a training is dropped,
       the next demand of that PC looks like a stride change, its generated
       count restarts and both PCs end blocked after one epoch.
     - High
     - Every demand routed to the stride engine trains its entry. Only the
       generation of a demand's new lines can be dropped, counted in
       TRAIN_DROP1, and the generated count then stays where it was, so the
       next demand generates those lines.
     - ``top_stride_two_pc``, ``stride_engine``
   * - H3
     - ``yd_alloc_table.update_o`` is zero in synthesis and reads a
       simulation-only view of the register file in simulation, so the
       simulated design is not the one that is built.
     - Medium
     - The port is removed. A monitor bound into the allocation table from
       the testbench rebuilds every state change from the state write port
       and the unidentified bits.
     - Every top-level test that checks state transitions (the scoreboard
       reads the bound monitor)
   * - D1
     - The port delays need one sink of the block's tree in every build, but
       no single register serves. The intake's record register has another
       name in the flat, the hierarchical and the unit netlists and is not
       part of any other unit's build, and in the stride, stream and spatial
       engines every flop sits behind a clock gate.
     - High
     - The SDC picks the sink per build on the synthesized netlist. In
       ``yd_pf`` it takes the ``CLK`` pin of an intake flop whose ``D`` pin
       is on an ``obs_i`` net, because synthesis renames the record
       register's flops, and requires that ``CLK`` pin to be on ``clk_i``.
       In a unit built alone it takes a flop on ``clk_i``, else a clock
       gate's ``CLK`` pin, which is what an engine gets. It stops with an
       error when it finds none.
     - The ``make pnr`` report of each build, which reads the reference pin
       back from the constraints in force and fails on none or more than
       one, and ``make elab``, which checks that every clock gate takes
       ``clk_i`` itself on its ``CLK`` pin. The clock gate case is not
       covered, because no engine whose flops are all gated has been built
       alone with these constraints, and no recorded run has met the
       error.
   * - D2
     - The unit port budgets do not add up to the cycle. Three units in
       stage *n*\+1, each built alone with 1,000 ps outside it on each
       side, may use 5,225 ps of a 3,125 ps cycle between them.
     - High
     - A unit's internal ports take their delays from the block's own
       timing of each net in ``make synth``, at WC for the maximum and BC
       for the minimum. The driving and receiving allowances of a net, the
       skew between two units and the wire between them add up to exactly
       the cycle, and every path through a unit keeps at least its own
       delay and a reserve (Port budgets of a unit build in the
       implementation guide). ``make pnr`` of a unit always takes its budget.
     - ``make budget``, which fails on any net that does not fit. The
       unit-by-unit sign-off has not been run with budgets, so the fix is
       not covered by a sign-off.
   * - D3
     - One minimum delay for inputs and outputs is optimistic. A far output
       flop clocked 30 ps late, with a 13 ps hold, needs the data held
       until 40 ps after the reference edge, which a common minimum delay
       of 20 ps does not ask for.
     - Medium
     - The minimum delay is +5 ps on inputs and -40 ps on outputs, from the
       BC clock-to-Q, wire and hold figures less 30 ps of skew between the
       die-level tree and the block's. These apply to the block's own ports,
       and the internal ports of a unit build with a budget take theirs
       from D2.
     - The port hold figures of the ``make pnr`` report at BC and WC, which
       fail on a negative slack at any port bit
   * - D4
     - The sign-off report checked the reference pin but not the ports.
       With ``-clock clk_io`` kept beside ``-reference_pin``, OpenSTA times
       no port at all, and the slack reads clean.
     - High
     - The delays name ``-clock clk``, and ``clk_io`` is removed. The report
       counts the timed setup and hold paths at every data port bit at each
       corner and fails on an untimed bit. An input bit that drives no pin
       in the build cannot be timed, so it is counted and listed apart and
       does not fail the report.
     - The ``make pnr`` report of every layout, and ``make elab``, which
       checks that no input port reaches an output port without a flop, so
       every port path that the report counts starts or ends at a flop,
       macro or gate pin of the block
   * - E1
     - The unit budgets gave each side of a net the whole slack of that
       net. On bit 0 of the intake's record into the allocation table the
       intake could take 3,055.7 ps to its pin and the allocation table
       3,025.7 ps from it, of a 3,125 ps cycle, so both units passed alone
       while the block missed.
     - High
     - The driving allowance, the receiving allowance, S and W of every net
       between two units add up to the cycle, and the budget is consistent
       along paths that pass through a unit (Port budgets of a unit build in
       ``doc/implementation.rst``). The hold figures come from the BC
       timing, and an output reached first by a path that enters its unit
       through a port promises its block arrival less S, because the skew
       was taken off at that port.
     - ``make budget``, which fails on a net whose allowances, S and W
       exceed the cycle or whose receiver expects the data later than the
       driver promises, the ``make pnr`` report of every unit (second
       attempt: 12 of the 15 units pass, and ``yd_alloc_table``,
       ``yd_stream_engine`` and ``yd_stride_engine`` miss, see Known
       issues), and ``make
       assemble``, which has run only in development mode on the units
       that pass
   * - P1
     - A parity error on a word never written. After reset the first read
       of an unwritten counter, sandbox set or stride entry fails parity
       about half the time, so status, the count and ``err_irq_o`` report
       errors that did not happen, and the gate-level run goes X.
     - High
     - A parity flag acts only on a word that its table holds as valid or
       written, and a table with no such state is swept with good parity
       after reset (``doc/units/parity.rst``).
     - ``top_par_clean`` from three random initial states of the register
       files, with no report, and ``make gls``, which checks that
       ``err_irq_o`` is known and low after reset on the netlist with
       parity
   * - P2
     - A failing sandbox word lets a queued line pass again. Line L waits
       in the queue, pinned in way 1, another engine's copy of L reaches the
       filter and way 1 fails parity, so L misses, takes way 2 and is queued
       twice. A failing replacement tree that picks a pinned way overwrites
       L's entry the same way.
     - Medium
     - On the filter port a failing valid way counts as a hit and drops the
       candidate, and on the confirmation port it is a miss. After a failing
       tree the victim is the first invalid way, then the first unpinned
       way, else the candidate is dropped.
     - ``top_par_sandbox_ways``, ``top_par_sandbox_tree`` and
       ``top_par_sandbox_backpressure``, with the scoreboard's
       no-duplicate and no-lost-candidate checks on
   * - P3
     - A queue location under parity can pin a way for good. The queue is
       full, the oldest entry is dropped, and its stored sandbox location
       fails parity, so no way is released, and four such events close a
       set until reset.
     - Medium
     - Each queue slot's sandbox bank, set and way stay in flops, so a
       failed or dropped entry always releases its way.
     - ``top_par_queue_payload``, ``top_par_queue_drops`` and
       ``top_par_queue_release``, and the proof ``queue_parity:prove``
       (a queue word that fails never reaches ``pf_o``)
   * - P4
     - Lines waiting in the queue could be confirmed ahead of issue. Under
       long backpressure, demands meet lines still queued, and if those
       counted, confirmed could exceed issued and keep a useless engine
       aggressive.
     - Medium
     - Already in the design. A confirmation counts only on an unpinned
       entry, and a hit on a pinned entry marks it used without a count.
     - ``top_late_confirm`` (pinned confirmations do not count) and
       ``top_l3_pinning_backpressure``, where the scoreboard compares the
       issued and confirmed counts of every epoch snapshot with the
       reference model
   * - P5
     - A gate pin as reference sink hides a skew that the tree above the
       units cannot remove. The stride, stream and spatial engines took the
       engine gate's ``CLK`` pin, some 100 ps ahead of their flops, while
       other units took leaf flops, so an assembled check that lines the
       references up passes whatever the offset.
     - Medium
     - Every unit build takes a flop as its reference sink, behind the
       engine gate where every flop is gated, and the sign-off report prints
       that flop's insertion delay at each corner. The insertion delays and
       the clock-input latencies that line the reference flops up are
       stated in ``doc/implementation.rst``.
     - The ``make pnr`` report of every unit and ``make assemble``
