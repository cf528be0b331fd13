Queue storage
~~~~~~~~~~~~~

The queue keeps only the order of its entries in flops. Each of the 32
positions holds the level of an entry and the slot that holds its payload,
with position 0 the oldest. An occupied mask marks the positions in use, which
always run from 0 upwards, and a slot mask marks the slots in use. An entry
that leaves closes the gap by shifting the younger positions down by one, and
a push is appended after the youngest.

The payload of a slot (line, PC hash, engine and sandbox location, 70 bits)
is held in two ``yd_ram_1r1w`` of 32 x 45 and 32 x 25 with parity, each in
one 32x46 macro with its parity bit in a spare column. The pick's engine and
location come from that word, like its line. The engine and location of each
slot (10 bits) are also held in flops, the release copy. A drop must report
the oldest entry in the cycle of the push while the two files are busy reading
the next pick, and every entry that leaves must release its sandbox way even
when its payload word fails, so drops and failed picks take these fields from
the release copy.

The push's engine, location and slot are registered, and the slot's release
row is written from that register in the next cycle, behind a clock gate of
its own. One read of the release rows serves the whole queue. It names the
failed entry's slot in the cycle after a failed pick and the oldest entry's
slot in every other cycle. Its address comes from flops, so that
``pf_ready_i``, which decides the ``take``, does not reach the drop's location
and through it the sandbox. No drop falls in the cycle after a failed pick.
The oldest entry of a full queue was pushed at least two cycles earlier, so
its row is written, which an assertion checks (``oldest_row_unwritten``), and
a push into the failed entry's slot in the cycle of the failure reaches the
row only at the end of the next cycle, so the row still holds the failed
entry.

.. list-table:: Queue state
   :header-rows: 1
   :widths: 26 22 52

   * - State
     - Held in
     - Content
   * - Order
     - 32 x 8 flops
     - Level and slot of each position, oldest first, cleared at reset
   * - Occupied, slots in use
     - 2 x 32 flops
     - Positions and slots that hold an entry, cleared at reset
   * - Payload
     - Two register files
     - Line, PC hash, engine and location of each slot
   * - Release copy
     - 32 x 10 flops
     - Engine and sandbox location of each slot, written in the cycle after
       its push
   * - Release write
     - 16 flops, the valid flop cleared at reset
     - Engine, location and slot of the last cycle's push
   * - Staging register
     - 70 flops
     - Payload of the cycle's push
   * - Failed release
     - 6 flops, cleared at reset
     - A pick whose payload failed left in the last cycle, and the pick's
       slot of the last cycle
   * - Output register
     - 71 flops
     - Payload and fill level of the request on the issue port

Pick one cycle ahead
~~~~~~~~~~~~~~~~~~~~

A register file returns its word in the cycle after the read, so the queue
prepares in each cycle the entry that will be picked in the next one. The
current pick is the oldest entry of the highest level. If it moves to the
output register in the cycle, or is dropped as the oldest entry, the next pick
is the entry that the same rule chooses once it has gone. Otherwise the
current pick stays the next pick.

The push of the cycle becomes the next pick when the queue holds no entry that
stays, or when the push has a higher level than the next pick found above. Its
payload is then taken straight into the staging register. In every other case
the next pick's word is read from the payload register files. In the following
cycle the output register loads the payload from the staging register or
from the read data, whichever the previous cycle chose.

.. list-table:: Survivor that outranks every waiting entry, record in cycle *n*
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - *n*\+4
     - The survivor is pushed. It outranks every entry that stays, so its
       payload goes into the staging register and its word is written into
       its slot.
   * - *n*\+5
     - The survivor is the pick. The output register loads it from the
       staging register, and the word of the next pick is read.
   * - *n*\+6
     - ``pf_valid_o`` is high with the prefetch.

The timing at the ports is thus the same as with a payload held in flops.
A survivor of a level equal to or lower than the next pick is only written
into its slot, and it is read a cycle before it becomes the pick, so a queue
that drains under a ready issue port still loads one entry each cycle.

Slot use
~~~~~~~~

A push takes the lowest free slot. When the queue is full, it takes the slot
that leaves in the same cycle, either the slot of the pick that moves to the
output register or the slot of the oldest entry that is dropped. The read of
the next pick always names an entry that stays, so a slot is never read and
written in one cycle. The drop report takes the oldest entry's engine and
location from the release read.

Drop report
~~~~~~~~~~~

A push into a queue that holds 32 entries after the cycle's move drops the
oldest entry and invalidates its sandbox location (``invalidate_loc_o``).
The queue forms the invalidate as ``invalidate_valid`` for its checks and
puts it out on no port: the sandbox takes the drop from ``drop_armed_o`` and
its own survivor, so no unit would read it. The push comes from the sandbox's filter compare of
the same cycle, and that compare must know the drop beforehand to order it
first for a candidate of the dropped line. The queue therefore drives
``drop_armed_o`` in every cycle, high when the last position is occupied and
no entry moves to the output register, and keeps ``invalidate_loc_o`` on the
oldest entry's location whatever the push while ``drop_armed_o`` is high.
Outside the cycle after a failing pick, ``invalidate_loc_o`` shows the oldest
entry's location in every cycle, and it does not depend on ``pf_ready_i``.
An immediate assertion checks the armed location against the oldest entry
(``armed_loc_oldest``). The drop equals ``push_valid_i`` and
``drop_armed_o``, which an assertion checks (``invalidate_when_armed``). ``drop_armed_o`` is formed from
``occupied_q``, ``out_valid_q`` and ``pf_ready_i`` in a few gates.

Register-file collisions
~~~~~~~~~~~~~~~~~~~~~~~~

The queue avoids every read collision instead of forwarding. The pick read
names an entry that stays, and the push takes a free slot or the slot that
leaves in its cycle, so the two payload files are never read and written at
one slot in one cycle. An assertion (``read_write_same_slot``) checks this
outside reset.

Parity
~~~~~~

Both payload files store even parity. The check runs on the read word at the
start of the pick's cycle, beside the load of the output register, so the
pick, the load and the issue cycles do not move. A pick taken from the
staging register has no error, because it is forwarded from the write port.

.. list-table:: Parity ports of ``yd_pf_queue``
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``par_inject_i[1:0]``
     - in
     - Flip armed for the payload (bit 0) or the release copy (bit 1).
   * - ``par_inject_taken_o[1:0]``
     - out
     - Bit 0 is high with the push that carries the payload flip, into both
       files. Bit 1 is never high, because the release copy is held in
       flops, so a flip armed for it stays armed until it is cancelled.
   * - ``par_error_o[1:0]``
     - out
     - Reports of ``YD_PAR_QUEUE_PAYLOAD`` (entry 0), with the slot as the
       index, and of ``YD_PAR_QUEUE_RELEASE`` (entry 1), which is never
       valid.

A pick whose word fails in either file leaves the queue as a take does and
frees its slot, but the output register stays empty, so ``pf_valid_o`` is low
in the next cycle and the entry is never issued. The failure is reported in
the cycle of that take, which happens only once per entry. A pick that fails
while the output register waits on a stalled port stays the pick until the
register empties. The output register keeps its content on a failed pick, so
the failing word never reaches ``pf_o``.

In the next cycle the queue invalidates the failed entry's sandbox way
(``invalidate_loc_o`` from the release read of the failed entry's slot) and counts it in ``evt_queue_drop_o`` for its
engine. ``failed_release_o``, driven from the flop that marks the failure,
tells the sandbox that this invalidate is not a drop. The output register is
empty in that cycle, so the take of that cycle leaves the queue short of
full and no drop or handshake can meet the release. ``drop_armed_o`` is low
in that cycle for the same reason. A failing pick costs one cycle of the
issue port.

Assertions check that a failed pick is not on the port in the next cycle
(``failed_word_not_issued``), that an invalidate has a drop or a failed
release as its cause and that the release meets neither a drop nor a
handshake (``invalidate_has_cause``, ``failed_release_meets_drop``), and
that a report comes only with a take of a word read from the files.

Clock gates
~~~~~~~~~~~

``pf_valid_o`` and ``pf_o`` come straight from the output register and its
valid flop. The register loads when the pick moves in (``take``), which
depends on ``pf_ready_i``. A block port must not reach a gate enable, so the
register sits behind one ``yd_clock_gate`` that is open while an entry is
held, and keeps a hold multiplexer for the cycles in which the issue port
stalls. The gate takes ``test_en_i``, which forces it open.

.. list-table:: Clock gates of ``yd_pf_queue``
   :header-rows: 1
   :widths: 30 12 58

   * - Group
     - Flops
     - Enable
   * - Output register payload and fill level
     - 71
     - ``occupied_q[0]``: an entry is held
   * - Release row of slot *s*, 32 gates
     - 10 each
     - The registered push of the last cycle names slot *s*

Assertions check that the register keeps its value in a cycle that follows
one with its gate enable low, and in every cycle that follows one without a
``take``, and that each release row keeps its value in a cycle that follows
one with its gate enable low (``release_row_holds``).

The order positions keep their hold multiplexers. A position is written by a
shift or by the push, and both depend on ``push_valid_i``, which the sandbox
forms from its filter compare in the same cycle (a push into a full queue
drops the oldest entry and shifts every position). That enable would settle
too late for a gate. The staging register loads in every cycle. The order
positions and the occupied and slot masks are reset control state. A free
position is never read in the RTL, but the pick logic of the netlist reads
the level and slot of every position, so without the reset a position never
written since reset spreads X in the gate-level run.

Cost
~~~~

Unit synthesis of ``yd_pf_queue`` (``YD_TOP=yd_pf_queue make synth``) gave
4,566 standard cells, 464 flops, one clock gate and three register files of 32
x 46, against a share of 5,000 cells, with a worst register to register slack
of 1,720 ps at 320 MHz at the slow corner. With ``take`` as the gate enable
and no hold multiplexer the unit gave 4,483 cells, and with a hold multiplexer
and no gate 4,820 cells. These runs predate the drop report, parity and the
release flops.

With parity and the release flops, the unit gave 7,110 standard cells and 774
flops while every release row kept a hold multiplexer and the pick and the
oldest entry each had a read of their own. With the rows behind their gates,
written in the cycle after the push, and one shared read, it gave 5,608
standard cells, 790 flops, 33 clock gates and two register files of 32 x 46,
with a worst register to register slack of 1,627.2 ps at the slow corner
before placement. With the engine and location in the payload word and the
release read addressed from flops, the unit build in the hierarchical
``make synth`` netlist holds 5,816 standard cells and two register files.
