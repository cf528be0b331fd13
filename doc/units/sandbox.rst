Sandbox storage
~~~~~~~~~~~~~~~

The tags, PC hashes and engines of the 256 ways are held in the 16 register
files described above. The state that changes in the cycle of a compare is
held in reset flops, because one cycle can touch four different sets: an
insert, a confirmation, an unpin and an invalidate.

.. list-table:: Sandbox state in flops
   :header-rows: 1
   :widths: 26 14 60

   * - State
     - Bits
     - Written by
   * - Valid
     - 256
     - Insert (set), invalidate (clear)
   * - Used
     - 256
     - Insert (clear), confirmation hit (set)
   * - Pinned
     - 256
     - Insert (set), unpin and invalidate (clear)
   * - Replacement tree
     - 64 x 3
     - Insert
   * - Probe, candidate and insert registers
     - 169
     - Loaded every cycle and qualified by their valid flops

Cost
~~~~

Unit synthesis of ``yd_sandbox`` gives 9,868 standard cells and the 16 register
files, against a share of 7,000 cells, with a worst setup slack of 652 ps at
320 MHz at the slow corner. Loading the probe, candidate and insert
registers every cycle, instead of holding them, took the count down from
10,514. The rest is the 960 state flops and the logic around them. Each bit can
be changed by four requests in one cycle, and the filter and confirmation
compares each read one of the 64 sets through a multiplexer.

A register file cannot hold this state, because one cycle reads two sets and
writes up to four, and a compare must see the changes of the cycle before it.
The one cheaper structure is a clock gate per set, which removes the hold path
of each bit. By estimate it saves about 1,000 cells, which still leaves the
unit over its share. It is not used, because the formal proof of single issue
reads the sandbox with one global clock, and gated flops there would need a
model with several clocks.
