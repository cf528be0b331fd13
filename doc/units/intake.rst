Intake storage
~~~~~~~~~~~~~~

The record register and the 16 history lines are data registers without
reset. The record register loads ``obs_i`` in every cycle on the block clock.
A gate enabled by ``obs_i.valid`` would take its enable straight from a port,
and that path missed hold in layout. Each history line sits behind its own
``yd_clock_gate``, opened by the accepted record that writes the line. An
ASAP7 flop has no enable, so a held bit would otherwise cost a hold
multiplexer beside its flop. The record valid bit, the history valid bits, the
write pointer and the current ASID are reset flops on the block clock.

The registered valid bit leaves the unit on ``record_valid_o`` before any
suppression or flush drop. ``yd_pf`` enables the stream, stride and spatial
engines with it, and the allocation table registers its own copy from
``next_valid_i`` for its gates.

.. list-table:: Intake state
   :header-rows: 1
   :widths: 26 18 56

   * - State
     - Bits
     - Clock
   * - Record register
     - 119
     - Block clock, loads every cycle
   * - Record valid bit
     - 1
     - Block clock, reset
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
connected. Each history line carries an assertion that it holds in a cycle
that follows one with its gate closed.

Cost
~~~~

Unit synthesis of ``yd_intake`` gave 2,390 standard cells against a share of
3,500, with a worst setup slack of 925 ps at 320 MHz at the slow corner. That
run was made while the record register sat behind a gate enabled by
``obs_i.valid``, and it has not been repeated. The same unit with a hold
multiplexer on every data bit gave 4,490 cells.
