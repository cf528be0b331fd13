Allocation table storage
~~~~~~~~~~~~~~~~~~~~~~~~

Every field of the table is a reset flop, because each cycle reads and writes
it at several entries at once. The lookup reads the four ways of one set and
can allocate one of them. An epoch result and a dead reset each read and
write one more entry anywhere in the table, and all three changes apply at the
same clock edge. The routed demand and the sample demand are registered for
*n*\+2 with their own valid flops, and their payload loads every cycle.

.. list-table:: Allocation table state
   :header-rows: 1
   :widths: 24 16 60

   * - State
     - Bits
     - Access in one cycle
   * - Valid and tag
     - 64 x 7
     - Four ways read by the lookup, one entry read by each update, one
       written by an allocation
   * - Engine states
     - 64 x 20
     - Four ways read by the lookup, two entries read by the updates, up to
       three entries written
   * - Ages
     - 16 x 8
     - One set read and written by the lookup
   * - Routed and sample demand
     - 151
     - Loaded every cycle

Cost
~~~~

Unit synthesis of ``yd_alloc_table`` gives 18,299 standard cells against a
share of 12,000, with a worst setup slack of 184 ps at 320 MHz at the slow
corner. Loading the routed and sample demand every cycle took it from 18,847
to 17,974, and reporting an invalid victim way as UI added the rest. The
table holds 1,858 reset flops. Most of the remaining logic is the three read
ports into them (a whole set for the lookup and one entry each for the epoch
result and the dead reset, 64 to 1), the write logic of up to three entries a
cycle, and the buffers that drive the entry decodes.

A register file cannot hold the table, because one cycle needs three reads,
one of them four ways wide, and up to three writes, and the lookup must see an
allocation of the cycle before it. The cheaper structure that remains is a
clock gate per entry for its states and tag, which removes the hold path of
each bit. By estimate it saves 2,500 to 3,500 cells, which still leaves the
unit over its share. It is not used, because the formal proofs that read the
allocation table use one global clock, and gated flops there would need a
model with several clocks.
