Flush controller
----------------

``yd_flush_ctrl`` runs the ASID flush. The intake raises ``flush_req_i`` in
*n*\+1 of the record that changes the ASID, and drops every record while
``flush_active_o`` is high. The intake takes the new ASID with the request
itself, and records dropped during the flush change no ASID.

.. list-table:: Ports of ``yd_flush_ctrl``
   :header-rows: 1
   :widths: 24 8 12 56

   * - Port
     - Dir
     - Width
     - Use
   * - ``flush_req_i``
     - in
     - 1
     - ``u_intake.flush_req_o``. Never high while a flush runs.
   * - ``engine_busy_i``
     - in
     - 4
     - ``busy_o`` of each engine. The temporal engine's busy covers every
       outstanding metadata access.
   * - ``eval_busy_i``
     - in
     - 1
     - A snapshot waits in the evaluation queue or is in the evaluator.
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

Both outputs are a decode of the state register, so ``yd_pf`` can use them
in the engine enables and the allocation table in its valid-bit gate enables.
The controller has no clock gate and no register file.

The controller does not read ``CTRL.FLUSH_EN``, so clearing it during a flush
changes nothing until the flush ends. A reset ends a flush at once. The
outcomes at the ports are listed under ASID flush in the interface
specification.
