Flush controller
----------------

``yd_flush_ctrl`` runs the ASID flush and forms the four engine enables. The
intake raises ``flush_req_i`` in *n*\+1 of the record that changes the ASID,
and drops every record while ``flush_active_o`` is high. The intake takes the
new ASID with the request itself, and records dropped during the flush change
no ASID.

.. list-table:: Ports of ``yd_flush_ctrl``
   :header-rows: 1
   :widths: 24 8 12 56

   * - Port
     - Dir
     - Width
     - Use
   * - ``cfg_i``
     - in
     - ``yd_cfg_t``
     - ``engine_en`` and ``clock_force``, for the engine enables only
   * - ``record_valid_i``
     - in
     - 1
     - ``u_intake.record_valid_o``, the registered record in *n*\+1
   * - ``routed_i``
     - in
     - ``yd_routed_t``
     - ``u_alloc_table.routed_o``. Its valid bit and train bits only.
   * - ``flush_req_i``
     - in
     - 1
     - ``u_intake.flush_req_o``. Never high while a flush runs.
   * - ``engine_busy_i``
     - in
     - 4
     - ``busy_o`` of each engine. The temporal engine's busy covers every
       outstanding metadata access.
   * - ``snap_valid_i``, ``snap_ready_i``
     - in
     - 1 each
     - ``u_sample_table.snap_valid_o`` and ``u_epoch_eval.snap_ready_o``.
       The evaluator is busy while a snapshot waits (valid high) or is
       inside it (ready low).
   * - ``flush_active_o``
     - out
     - 1
     - High from the cycle after the request to the clear cycle. It stops
       the intake, stops the temporal engine from starting metadata reads,
       holds the engine enables high and reads as STATUS.FLUSH_ACTIVE.
   * - ``flush_clear_o``
     - out
     - 1
     - One cycle. Every PC-keyed flop table clears at its end.
   * - ``engine_clk_en_o``
     - out
     - 4
     - Enable of each engine, ``clk_en_i`` of the engine, indexed by engine
       ID

.. list-table:: Flush states
   :header-rows: 1
   :widths: 16 84

   * - State
     - Action
   * - IDLE
     - A request moves to DRAIN.
   * - DRAIN
     - Counts the cycles in a row with every busy input low. A busy cycle
       restarts the count. After four idle cycles, moves to CLEAR.
   * - CLEAR
     - Drives ``flush_clear_o`` and returns to IDLE.

Four idle cycles cover the two cycles that a demand registered before the
request takes to reach the engines and the two cycles from the end of an
evaluation to its state update. With every unit idle, the clear therefore
comes in the fifth cycle after the request. The clear empties the intake
history, the allocation, sample and evaluation tables and the engines' PC
and region tables, including the valid bits of their RAM rows. RAM contents,
the sandbox, the merge FIFOs, the queue and the temporal metadata cache are
kept, because they hold physical lines.

Both flush outputs are a decode of the state register, so the engine
enables and the allocation table's valid-bit gate enables can use them. The
controller has no clock gate and no register file.

The engine enables are formed here from the flush state and the inputs
above, with the terms that Clocking lists under Engine enables, so that
``yd_pf`` holds no logic of its own. Every term is a flop or a shallow
decode of flops, and the block reset holds every enable high.

The controller does not read ``CTRL.FLUSH_EN``, so clearing it during a flush
changes nothing until the flush ends. A reset ends a flush at once. The
outcomes at the ports are listed under ASID flush in the interface
specification.
