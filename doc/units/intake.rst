Intake storage
~~~~~~~~~~~~~~

The record register and the 16 history lines are data registers without
reset. Each sits behind its own ``yd_clock_gate``, opened by an arriving
record for the record register and by the accepted record that writes the
entry for a history line. An ASAP7 flop has no enable, so a held bit would
otherwise cost a hold multiplexer beside its flop. The valid bits, the write
pointer and the current ASID are reset flops on the block clock.

.. list-table:: Intake state
   :header-rows: 1
   :widths: 26 18 56

   * - State
     - Bits
     - Clock
   * - Record register
     - 119
     - Gated by ``obs_i.valid``
   * - History lines
     - 16 x 50
     - One gate per line, opened by the write of that line
   * - History valid bits and write pointer
     - 16 + 4
     - Block clock, reset
   * - Current ASID and its valid bit
     - 17
     - Block clock, reset

``test_en_i`` opens every gate for scan. It reads low where it is not
connected.

Cost
~~~~

Unit synthesis of ``yd_intake`` gives 2,390 standard cells against a share of
3,500, with a worst setup slack of 925 ps at 320 MHz at the slow corner. The
same unit with a hold multiplexer on every data bit gave 4,490 cells.
