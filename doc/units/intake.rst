Intake storage
~~~~~~~~~~~~~~

The record register and the 16 history lines are data registers without
reset. The record register loads ``obs_i`` in every cycle on the block clock.
A gate enabled by ``obs_i.valid`` would take its enable straight from a port,
and that path missed hold in layout. The clock pin of this register is also
the reference sink against which ``syn/constraint.sdc`` times every port of
``yd_pf``, so the register must stay ungated on ``clk_i``. Each history line
sits behind its own ``yd_clock_gate``, opened by the accepted record that
writes the line. An ASAP7 flop has no enable, so a held bit would otherwise
cost a hold multiplexer beside its flop. The record valid bit, the history
valid bits, the write pointer and the current ASID are reset flops on the
block clock.

The registered valid bit leaves the unit on ``record_valid_o`` before any
suppression or flush drop. The flush controller enables the stream, stride
and spatial engines with it while their CTRL.ENGINE_EN bits are set, and the
allocation table registers its own copy from ``next_valid_i`` for its gates.

.. list-table:: Intake state
   :header-rows: 1
   :widths: 26 18 56

   * - State
     - Bits
     - Clock
   * - Record register, every field of ``obs_i`` but ``valid``
     - 118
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

``test_en_i`` opens every gate for scan. Each history line carries an
assertion that it holds in a cycle that follows one with its gate closed.

Cost
~~~~

The hierarchical run of ``make synth`` gives ``yd_intake`` 2,380 standard
cells against a share of 3,500. An earlier unit synthesis, made while the
record register sat behind a gate enabled by ``obs_i.valid``, gave 2,390
cells with a worst setup slack of 925 ps at 320 MHz at the slow corner. The
same unit with a hold multiplexer on every data bit in place of the gates
gave 4,490 cells.
