Stream engine
-------------

The stream engine follows sequential streams in up to 32 regions at once. A
region is the 4 KB page of the demand (64 lines), or its 2 MB page (32,768
lines) when ``huge`` is set. Each tracker holds one region. Its tag, page size
and valid bit are flops, so that all 32 tags are compared in one cycle, and
its training fields are one word of a ``yd_ram_1r1w`` of 32 x 22 with
parity. Each
tracker's tag and page size sit behind their own clock gate (see Clock gates).
A tracker learns a direction from three accesses that move the same way. Once
trained, it keeps a prefetch frontier ``degree`` lines ahead of the latest
access and generates only the lines that the frontier passes over, nearest
first.

.. list-table:: Tracker fields
   :header-rows: 1
   :widths: 14 10 14 62

   * - Field
     - Bits
     - Held in
     - Content
   * - valid
     - 1
     - flop
     - Cleared at reset and by a flush, set by an allocation
   * - huge
     - 1
     - flop
     - Page size of the region
   * - tag
     - 16
     - flop
     - Hashed region number (see Region and tag)
   * - order
     - 32 x 5
     - flop
     - Tracker indices from the most recently used (place 0) to the least
       recently used (place 31), one list for the whole table
   * - last
     - 21:7
     - word
     - Position *p* of the last trained line in its region, 0 to 63 or 0 to
       32,767
   * - run
     - 6:5
     - word
     - 0 after allocation, 1 after one move, 2 when trained
   * - down
     - 4
     - word
     - Direction of the last move, 1 for falling lines
   * - ahead
     - 3:0
     - word
     - Lines already generated beyond ``last`` in the trained direction, 0 to
       9

The word of tracker *i* is at address *i*. Its parity bit sits in a spare
column of the 32x46 macro.

Region and tag
~~~~~~~~~~~~~~

With *L* the demand's line, the region number *R* is *L*\[49:6] for a 4 KB
page and *L*\[49:15] for a 2 MB page, and the position in the region is
*p* = *L*\[5:0] or *p* = *L*\[14:0]. *R* is zero-extended to 48 bits and
folded into the tag:

   tag = *R*\[15:0] XOR *R*\[31:16] XOR *R*\[47:32]

A demand hits tracker *i* when *i* is valid and both its tag and its huge bit
equal those of the demand. A miss is the only way to allocate, so no two
valid trackers share a tag and page size, and at most one tracker hits. Two
regions with the same tag and page size share a tracker, and the demand then
trains on that tracker as if it were its own.

Lookup and replacement
~~~~~~~~~~~~~~~~~~~~~~

A demand that trains and misses allocates one tracker:

1. the invalid tracker with the lowest index, if any is invalid;
2. otherwise the tracker in place 31, which is the least recently used.

The allocated tracker gets valid, the demand's huge bit and tag, last = *p*,
run 0, down 0 and ahead 0, and generates nothing.

A hit or an allocation that is taken makes its tracker the most recently used.
It moves to place 0 of the order, and every tracker that stood ahead of it
moves back one place. The order is tracker 0 to tracker 31 after reset, is
kept by a flush, and always holds each index once. Among valid trackers it
gives the order of their last use, so you can model it by the cycle of each
tracker's last use. A dropped training leaves the order unchanged.

Training
~~~~~~~~

The engine trains in *n*\+2 on every routed demand whose stream train bit is
set (``routed_i.route.eng[YD_ENG_STREAM].train``) and whose training is not
dropped, in arrival order, each on the tracker as the previous training left
it. On a hit, with the move *d* = *p* - last as a signed integer:

* *d* = 0: the fields are not changed or written, and nothing is generated.
  The tracker still becomes the most recently used.
* *d* differs from 0: let the move direction be down = (*d* < 0), and let the
  tracker be *continuing* when it had run = 2 and the same direction before
  this demand.

  * If run was 0, run becomes 1. Otherwise run becomes min(run + 1, 2) when
    the move keeps the stored direction, and 1 when it reverses it. In every
    case down takes the move direction and last = *p*.
  * The base is ahead - \|\ *d*\| when the tracker is continuing and ahead >
    \|\ *d*\|, and 0 in every other case.
  * The tracker generates when run is 2 after the update.

A reversal therefore drops the tracker back to one move in the new direction,
and it trains again on the next move that keeps that direction. Allocation
also resets the direction, and a flush invalidates every tracker.

Generation
~~~~~~~~~~

Let *s* be +1 for a rising tracker and -1 for a falling one, and room the
number of lines between *p* and the edge of the region in that direction
(63 - *p* or 32,767 - *p* when rising, *p* when falling). With *D* the routed
stream degree, the far end is *J* = min(*D*, room). A generating tracker
pushes the lines *L* + *s* x *j* for *j* = base + 1 up to *J*, nearest first,
and writes ahead = *J*. When *J* is at or below the base, nothing is pushed
and ahead = base, so the frontier never moves back. This covers a degree that
fell below the lines already ahead, and a trigger near the region edge. A
tracker that does not generate writes ahead = 0.

The frontier is last + *s* x ahead. Under a steady stream of one line per
demand at a fixed degree, each demand after the first trained one pushes
exactly one new line, at *D* lines ahead. A degree raised between demands
pushes the lines up to the new frontier at once. The frontier never leaves the
region.

The page cut of a generating tracker is the number of *j* from base + 1 to *D*
that lie beyond room, that is max(0, *D* - max(base, room)). A training that
does not generate (a miss, an allocation, *d* = 0, run below 2 after the
update) or is dropped has a page cut of 0. The page cut is registered in
*n*\+2 and is on ``page_cut_o`` in *n*\+3, whether or not a candidate is
pushed, and PAGE_DROP counts it. For example, a rising tracker at *p* = 60 of
a 4 KB page with base 0 and *D* = 6 pushes *j* = 1 to 3 and cuts 3, and a
falling one at *p* = 0 pushes nothing and cuts 6.

Each candidate (``yd_cand_t``) carries trigger = *L*, offset = *s* x *j*, the
demand's ``huge``, engine ``YD_ENG_STREAM``, the demand's PC hash, and the
routed stream level.

Pipeline and back-to-back demands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Stream pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - *n*\+1
     - For ``demand_i.valid`` and ``lookup_train_i``, the tags are compared and
       the word of the matching tracker is read
   * - *n*\+2
     - The hit is corrected for the allocation and flush of *n*\+1 (see
       below), the tracker trains, the victim is picked, the flops and the
       order are updated at the end of the cycle, and the first candidate is
       registered
   * - *n*\+3
     - The first candidate is on ``cand_valid_o`` and ``cand_o``, and the
       trained word is written

The first candidate of a demand that finds the generation buffer empty, or
finds only a job that pushes its last candidate in *n*\+2, is on
``cand_valid_o`` in *n*\+3. A candidate counts as pushed when it is on
``cand_valid_o``.

The *n*\+1 compare of a demand cannot see the allocation made by the demand
before it, and its read cannot see the two words still on their way into the
RAM. The engine corrects the hit against that allocation and forwards both
words, so demands of one tracker in consecutive cycles train exactly as if
they came far apart. You can model the engine as trainings applied one at a
time in arrival order.

Generation buffer and drop rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lines that one demand generates form a job of 1 to 9 candidates. The
generation buffer holds 4 jobs, the job being pushed and up to 3 waiting. A
demand that generates no line makes no job. Jobs are pushed in arrival order,
one candidate a cycle with no gap between jobs, and the candidates of a job
nearest first. A new job that finds the buffer empty, or finds only a job
pushing its last candidate, becomes the job being pushed at the end of
*n*\+2. Otherwise it waits.

A routed training is dropped in its *n*\+2 only if all three of these hold at
the start of that cycle:

* Trained as if it were taken, it would generate at least one line.
* The job being pushed has two or more candidates left, counting the one on
  ``cand_valid_o`` in that cycle.
* Three jobs are waiting.

A dropped training changes nothing. No tracker is allocated, trained or
written, the order does not change, no candidate is generated, and
``train_drop_o`` pulses in *n*\+2. Its *n*\+1 read has still been made. A
dropped training is never retried, and a training that would generate nothing
is never dropped.

Table activity
~~~~~~~~~~~~~~

``activity_o`` counts, in each cycle, one read for the lookup of *n*\+1 (the
tag compare and word read, made for every demand with ``demand_i.valid`` and
``lookup_train_i``, whether or not it later trains or is dropped) and one
write for the word write of *n*\+3. A word is written after every taken
allocation and every taken hit with *d* other than 0. ``activity_o`` is
therefore 0, 1 or 2. The order flops and the tag flops written with an
allocation are not counted separately.

Flush and idle
~~~~~~~~~~~~~~

A flush (``flush_i``) clears every valid bit at the end of its cycle,
including one that an allocation sets in the same cycle. A demand whose
*n*\+1 falls in the flush cycle then misses in its *n*\+2. A training in the
flush cycle is otherwise applied in full, and jobs already in the generation
buffer keep pushing their candidates. Words and the order are kept. The flush
controller waits for ``busy_o`` to fall before it clears, so in the block none
of this work is normally under way.

``busy_o`` is high while the engine holds any work of a demand from its
*n*\+2 on (a training, a word write, a forwarding register still loaded, or a
job being pushed or waiting). With ``busy_o`` low, no flush and no demand in
its *n*\+1 or *n*\+2, a clock edge changes no valid bit, tag, order place,
word or job. The pipeline registers that it does load are not read before
they are loaded again, so ``clk_en_i`` can be low in such a cycle.
Two assertions in the engine check what the flush controller relies on. With
``busy_o`` low and no training in the two cycles before, the engine presents
no candidate, word write or page cut. With ``busy_o`` low and no demand in its
*n*\+1 or *n*\+2, the next cycle shows none of them either and ``busy_o``
stays low.

Clock gates
~~~~~~~~~~~

The engine takes the free-running ``clk_i`` and the engine enable ``clk_en_i``
from ``u_flush_ctrl``. Every ``yd_clock_gate`` of the engine is driven by
``clk_i`` itself, so the clock tree sees one gate level. The flops that have
no write enable of their own sit behind one gate enabled by ``clk_en_i``. Each
other group has a gate whose enable is ``clk_en_i`` ANDed with the group's own
enable, because an ASAP7 flop has no enable and a held bit would otherwise
cost a hold multiplexer.

Every group enable is formed from flops and the routed demand, which the
allocation table registers. The victim of the next allocation is kept
one-hot in 32 flops, loaded from the next valid bits and order, so the tag
gates need no search of the valid bits in their own cycle. A dropped training
always hits, so an allocation is known from the routed demand and the
registered lookup alone. A gate may open in a cycle without a write, and its
flops then load a value that is never read. ``test_en_i`` opens every gate
for scan. The port has no default value, so a testbench must drive it.

.. list-table:: Stream engine clock gates
   :header-rows: 1
   :widths: 26 12 62

   * - Group
     - Flops
     - Enable
   * - Valid bits, order, next victim, lookup, write and forwarding
       registers, page cut, job distance, buffer pointers
     - 310
     - ``clk_en_i``
   * - Tag and page size of tracker *i*, one gate each
     - 32 x 17
     - ``clk_en_i`` and a routed stream training misses with tracker *i* as
       the victim
   * - Waiting job slot *k*, one gate each
     - 3 x 73
     - ``clk_en_i`` and a routed stream training arrives, the tail points at
       slot *k*, and the buffer is not full or the job being pushed ends in
       the cycle
   * - Job fields of the job being pushed (trigger, page size, PC hash,
       level, direction, last distance)
     - 69
     - ``clk_en_i`` and no job is being pushed or it pushes its last
       candidate, and a routed stream training arrives or a job waits

Each group carries an assertion, sampled on ``clk_i``, that its flops keep
their value in a cycle that follows one with its gate enable low.

The word register file takes ``clk_i`` without a gate. Its read enable is the
lookup of *n*\+1 and its write enable the write register of *n*\+3, and both
are counted in ``activity_o``, so ``yd_pf`` checks them against
``clk_en_i``. The engine also asserts that a read, a write, a training and a
flush come only with ``clk_en_i`` high. ``busy_o`` is an OR of five flops.

Parity
~~~~~~

The parity check of a word arrives with the word in *n*\+2 and acts in the
same stage. A hit whose word comes from the macro and fails is taken as an
allocation of the same tracker. Its tag and page size stay, so no other
tracker can match the region, and the word is written in *n*\+3 with last =
*p*, run 0, down 0 and ahead 0, as for any allocation. The tracker becomes
the most recently used, and it generates no candidate and no page cut. A
word taken from the write or retire register is not checked, because it did
not come from the macro. A miss uses no field of the word, so its check is
ignored.

.. list-table:: Stream parity ports
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Use
   * - ``par_inject_i``
     - in
     - A flip of the tracker words (``YD_PAR_STREAM_WORDS``) is armed
   * - ``par_inject_taken_o``
     - out
     - The word write of this cycle carries the flip
   * - ``par_error_o``
     - out
     - Report in *n*\+3 with the rewrite of the failing word, index =
       tracker

The flag of the training is registered with the write as ``write_error_q``,
so the report leaves from flops. Assertions check that a failing word
generates nothing and is rewritten with run 0 in the next cycle, and that a
report comes only with a write.

The unit testbench keeps its own record of which trackers hold a flip, from
the write that took it, and reads a tracker trained in one of the two cycles
before from the write registers in its model. A directed case flips a
trained tracker, a tracker read back through the write registers and a
tracker cleared by a flush, and a random run of 20,000 cycles over 8 streams
arms a flip at random. Every candidate, write, report and take is checked
against the model.

Register-file collisions
~~~~~~~~~~~~~~~~~~~~~~~~

The lookup read of *n*\+1 and the word write of an earlier training can name
the same tracker in one cycle, and the read word is then undefined. The
engine never uses such a word. The training in the next cycle takes the word
of that tracker from the retire register, which holds the colliding write,
or from the write register when a newer write of the same tracker is under
way. A miss reads tracker 0 and may collide as well, but a miss uses no field
of the word. ``+ram_collisions`` therefore can report collisions of
``u_words``, and none of them reaches a tracker field.

Cost
~~~~

Unit synthesis of ``yd_stream_engine``
(``YD_TOP=yd_stream_engine make synth``) gave 4,600 standard cells and one
register file macro against a share of 4,500, with 1,136 flops and 37 clock
gates, and a worst register-to-register setup slack of 1,605 ps at 320 MHz at
the slow corner.
The next victim register accounts for 124 of these cells, because the same
unit with the victim decoded from the valid bits and the order in the cycle
of the allocation gave 4,476. The unit gave 4,344 cells with the group gates
under an engine gate in ``yd_pf``, and 6,144 cells in the hierarchical run
of ``make synth`` before the group gates. With parity on the tracker words
the unit gave 4,677 standard cells, one macro and 1,137 flops, with a worst
register-to-register slack of 1,717 ps.
