Merge storage
~~~~~~~~~~~~~

Each engine's FIFO is four slots of 63 bits (line, PC hash and level), with a
head pointer, a tail pointer and a count in reset flops. The engine ID is not
stored, because the FIFO index names it. Each slot is a data register without
reset behind its own ``yd_clock_gate``, which a push into that slot opens. An
ASAP7 flop has no enable, so a held bit would otherwise cost a hold
multiplexer beside its flop. ``test_en_i`` opens every gate for scan, and it
reads low where it is not connected.

Cost
~~~~

Unit synthesis of ``yd_cand_merge`` gives 3,706 standard cells against a share
of 3,000, with a worst setup slack of 327 ps at 320 MHz at the slow corner. The same unit gave 6,405 cells with a hold multiplexer on every
slot bit, and 4,183 with the slot gates but the pick read through index
multiplexers, before the pick became one-hot and-or terms over the 16 slots
and four arrivals. The 1,008 slot flops are a floor, because the FIFO depth,
the slot content and one FIFO per engine are fixed by the design. A register
file does not serve, because all four engines can push in one cycle and the
pick must see its head in the cycle of the arrival. The remaining logic is the
pick, the line forming and page check of four candidates, and the FIFO
counters.
