Clock gating
------------

Each engine runs on its own clock from one ``yd_clock_gate`` in ``yd_pf``.
The gate of engine *e* is open in a cycle when any of these holds:

* a demand in *n*\+1 with the lookup's train bit for *e*, or the routed
  demand in *n*\+2 with the routed train bit for *e*;
* ``busy_o`` of the engine, which covers buffered training, candidates not
  yet pushed, pattern updates, and metadata accesses outstanding or being
  written back;
* a flush is active or clearing;
* ``cfg.clock_force`` (CTRL.CLOCK_FORCE) is set;
* ``test_en_i`` is high, through the gate's own test input;
* the block is in reset, so that every engine leaves reset on the same edge
  as the rest of the block.

The temporal gate also opens for a valid metadata response, so that a
response with an unexpected tag is taken while the engine is idle.

Clearing an engine's bit in CTRL.ENGINE_EN clears its train bit, so the
engine gets no new training. Work already inside it keeps its busy flag
high, and the gate stays open until that work drains. A disabled engine
therefore never loses a metadata response or blocks a flush.
Assertions in ``yd_pf`` check that an engine with a closed gate pushes no
candidate, reports no table access and drops no training.
