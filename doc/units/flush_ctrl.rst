Flush controller
----------------

On a flush request the controller raises ``flush_active_i`` so the intake
drops records, waits until every metadata access is answered and every engine
pipeline is empty, clears every PC-keyed flop table (intake history,
allocation table, sample table, evaluation queue, and the engines' flop
tables including the valid bits of their RAM rows), and releases the intake.
RAM contents, the sandbox, the merge FIFOs and the queue are kept, because
they hold physical lines.
