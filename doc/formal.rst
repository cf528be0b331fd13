Formal verification
===================

Eight properties of Yardarm-PF are proved with SymbiYosys on the units as
written, at their full size except the prefetch queue, which the three queue
proofs take at 8 entries, or 4 for ``queue_parity`` (``DEPTH`` of
``yd_pf_queue``). Each proof
instantiates one or more units in a formal wrapper, drives every input freely
in every cycle except where the conditions below restrict it, and states the
property as one-expression assertions. Where a proof needs a value fixed for
the whole run, such as the PC or the line it follows, the wrapper takes it
from a register that keeps its arbitrary start value.

Run ``make formal`` to run every proof and cover task. Continuous integration
runs it after ``make coverage``. The target calls ``dv/formal/run_formal.sh``, which
prints ``PASS`` or ``FAIL`` for each run with its wall time and the processor
time that SymbiYosys reports, and a count at the end. The script exits 0 only
when every run it was given prints ``PASS``, which needs the ``PASS`` status
from SymbiYosys and a zero exit. A proof that fails, times out or ends
undecided (``UNKNOWN``), a cover that is not reached, a missing tool or
``.sby`` file, or a run that prints no verdict makes it exit 1.

Each ``.sby`` file sets a time-out of 600 s for its tasks, except
``ib_release.sby`` at 900 s for the proof and 3,600 s for the cover, and the
script stops a run that hangs past 4,200 s. The runs start longest first, so
that the short ones fill the other jobs. ``.ci/run`` starts
``ib_release:cover`` on its own before the tests and runs ``make formal``
with ``FORMAL_SKIP=ib_release:cover`` later, as described in
``doc/implementation.rst``.

You can name runs on the command line as ``<folder>:<task>``, for example
``dv/formal/run_formal.sh queue_token:prove``. A run named twice is refused.
``FORMAL_JOBS`` sets how many runs go in parallel (2 by default),
``FORMAL_BUILD`` the work folder (``build/formal`` by default), and
``FORMAL_SKIP`` a space-separated list of runs to leave out of the default
list. The script prints each run it leaves out, and a run left out must be
run by another call, as ``.ci/run`` does. Each run
works in ``<work folder>/<folder>_<task>/``, which is cleared first, and its
log is ``<work folder>/<folder>_<task>.log``. The ``.sby`` files name their
sources from the repository root, so run ``sby`` by hand from there, for
example ``sby -f -d build/formal/x dv/formal/dead_reset/dead_reset.sby
prove``.

Reading the design
------------------

The proofs read the sources with ``read_slang --no-synthesis-define``, so the
RAMs are the behavioural model of ``yd_ram_1r1w``. The units' own assertions
use implication, which the formal front end does not read, so
``dv/formal/yd_formal_defs.svh`` is read first and defines the assertion macros
empty. Those assertions are therefore checked in simulation only.

The output register of ``yd_pf_queue`` is clocked through a ``yd_clock_gate``,
whose model is a latch and an AND of the clock. The two queue proofs read it
and then run ``simplemap t:$logic_and`` and ``formalff -declockgate``, which
turn each flop on a gated clock into a flop on the ungated clock with the
latched enable, so the proofs keep one global clock.

Reset is held in the first cycle and released for the rest of the run. Flops
without a reset start from any value, so the states that follow a reset in
mid-traffic are among those the proofs start from.

Six runs give the solver each RAM word as a flop instead of an array
(``smtbmc --nomem``, which maps every memory to flops and their read and
write logic before the model is written): ``alloc_route:prove``,
``dead_reset:prove`` and ``dead_reset:cover``, ``ib_release:prove`` and
``ib_release:cover``, and ``issue_once:cover``. The mapping keeps every word
and port, and a word starts from any value as before, so the properties,
conditions and depths are the same. It is done for speed. With arrays,
``ib_release:cover`` reached its cover at step 28 of its 30 after about 18
minutes and took 11 more to read its trace back from the solver, most of the
1,752 s of processor time in the table below. With flops it reaches the same
step 28 of the same depth 30 and writes its trace in a few seconds. The
other runs keep arrays. With flops, ``issue_once:prove`` took 123 s of
processor time against 106 s, and ``queue_token:prove`` was stopped after
four minutes of processor time without a verdict, against 314 s with arrays.
In the runs of ``.ci/run`` that ``doc/implementation.rst`` describes, all
thirteen runs passed, and ``ib_release:cover`` reached its cover at step 28
beside the test builds in 431 s, 793 s and 508 s on two cores and in 476 s
on eight.

Proofs
------

Every proof is run with ``mode prove``, which is k-induction in
``yosys-smtbmc``. The depth is the induction length and also the length of
the base case from reset. Each ``.sby`` file also has a ``cover`` task that
shows the property's trigger can be reached, with the depth given below.

.. list-table:: Proofs run by ``make formal``
   :header-rows: 1
   :widths: 20 34 22 10 14

   * - Proof
     - Property
     - Units
     - Depth
     - Solver, time-out
   * - ``alloc_route:prove``
     - A demand outside bypass whose entry holds engine *e* in IB gets train
       bit *e* clear, both on ``lookup_train_o`` and on ``routed_o``.
     - ``yd_alloc_table``
     - 4
     - bitwuzla, RAMs as flops, 600 s
   * - ``eval_verdict:verdict``
     - Each result carries, per engine, the verdict of the exact comparison
       of its snapshot's counts with the PB and DB of the cycle the snapshot
       was taken, for every 8-bit issued and confirmed count and every 9-bit
       PB and DB, while PB and DB change freely in every cycle.
     - ``yd_epoch_eval``
     - 3
     - bitwuzla, 600 s
   * - ``eval_verdict:ready``
     - ``snap_ready_o`` is low in the three cycles after a snapshot is taken
       and high otherwise, except that a dead reset of the snapshot's entry
       in the take cycle or in one of those cycles cancels the evaluation,
       after which ``snap_ready_o`` is high from the next cycle.
     - ``yd_epoch_eval``
     - 6
     - bitwuzla, 600 s
   * - ``dead_reset:prove``
     - A PC with no filter report returns to all UI on the demand that takes
       its count of demands with an IA engine to the dead threshold.
     - ``yd_alloc_table``, ``yd_sample_table``
     - 3
     - bitwuzla, RAMs as flops, 600 s
   * - ``ib_release:prove``
     - An engine in IB on a PC with no IA engine is UI once nine of the PC's
       snapshots have been evaluated.
     - ``yd_alloc_table``, ``yd_sample_table``, ``yd_epoch_eval``
     - 3
     - bitwuzla, RAMs as flops, 900 s
   * - ``issue_once:prove``
     - A line is not issued twice, and not inserted again, while its sandbox
       entry lives.
     - ``yd_sandbox``, ``yd_pf_queue`` (8 entries)
     - 3
     - bitwuzla, 600 s
   * - ``queue_token:prove``
     - The queue loses and duplicates no entry except by a drop that
       invalidates its location and counts its engine.
     - ``yd_pf_queue`` (8 entries)
     - 3
     - bitwuzla, 600 s
   * - ``queue_parity:prove``
     - A pick whose stored payload word fails its parity is never presented
       on ``pf_o`` in the cycle after it leaves the queue.
     - ``yd_pf_queue`` (4 entries)
     - 3
     - yices, 600 s

.. list-table:: Cover depths
   :header-rows: 1
   :widths: 30 70

   * - Cover task
     - Depth and what is reached
   * - ``alloc_route:cover``
     - 8. A demand of a PC with an engine in IB.
   * - ``eval_verdict:cover``
     - 12. Each of the four verdicts, a kill while a snapshot is issued, and
       a snapshot taken in the cycle after a cancel, once for a cancel in the
       take cycle and once for a cancel while the evaluation issues.
   * - ``dead_reset:cover``
     - 16. A dead reset at a threshold of 4.
   * - ``ib_release:cover``
     - 30. An engine blocked since IB -8 at IB -5 after three evaluations. A
       full release needs nine evaluations after IB -8, which take at least
       36 cycles of issue in the evaluator on top of the cycles to reach
       IB -8, so it lies deeper than this cover is run.
   * - ``issue_once:cover``
     - 40. An issue, a duplicate filtered after the issue, a new entry after
       the old one is replaced, a queue drop of the tracked line, and a new
       entry of the line in the cycle its old entry is dropped.
   * - ``queue_token:cover``
     - 40. An issue and a queue drop of the tracked entry.
   * - ``queue_parity:cover``
     - 12. A failing pick, and a failing pick taken in an issue handshake
       cycle.

Conditions of each proof
~~~~~~~~~~~~~~~~~~~~~~~~

``alloc_route`` drives the configuration, the demand, the caps, the epoch
results and the dead resets freely. The wrapper finds the hit way from
``tag_valid_o`` and ``tag_o`` and reads the states of that way.

``eval_verdict`` holds PB and DB at one arbitrary 9-bit value for the run,
because a snapshot evaluated while THRESH changes can get either value. The
snapshots, ``snap_valid_i`` and the kills are free. The verdict property is
proved as four assertions whose conjunction gives it. The compare of each
engine equals the integer comparison of the counts and thresholds the
evaluator took for that engine (``compare_is_exact``). Those counts are the
snapshot's own counts of that engine (``compare_operands``). The result
carries the entry and PC hash of the oldest live snapshot and the verdicts of
its four compares (``result_carries_compares``), no later than six cycles
after the snapshot was taken (``result_in_time``). A snapshot whose entry is
killed in any cycle from the one it is taken to the one before its result
gives no result, and a result with no live snapshot fails the check. A direct
check of the result against the integer comparison is not used, because it
makes the solver prove two multipliers equal across the pipeline, which did
not finish in ten minutes.

The ready property is read from the ports alone. The wrapper counts the
cycles since the last snapshot was taken and keeps its entry index. An
evaluation is in progress in the three cycles after the take. A dead reset
that carries its entry index in the take cycle or in one of those cycles
ends it, so no evaluation is in progress from the next cycle on. ``ready_low_while_busy`` checks that
``snap_ready_o`` is low while an evaluation is in progress, and
``ready_high_when_free`` that it is high otherwise. The second one reads the
specification's free evaluator as one that must raise ``snap_ready_o``, so a
design that held it low for longer would fail it. The ready task was checked
against four faults planted in a copy of ``yd_epoch_eval``, and each gave a
counterexample from reset within six cycles.

.. list-table:: Faults planted against ``eval_verdict:ready``
   :header-rows: 1
   :widths: 45 25 30

   * - Fault
     - Assertion that fails
     - Why
   * - A dead reset in the take cycle does not cancel (``busy_q`` set to 1
       on every take).
     - ``ready_high_when_free``
     - Ready stays low after a cancelled take.
   * - A dead reset while issuing does not free the evaluator (``issue``
       left out of the ``busy_q`` update).
     - ``ready_high_when_free``
     - Ready stays low until the fourth engine.
   * - ``snap_ready_o`` rises with the third engine instead of the last.
     - ``ready_low_while_busy``
     - Ready is high one cycle early.
   * - A dead reset of any entry cancels the held evaluation (entry compare
       left out of ``kill_held``).
     - ``ready_low_while_busy``
     - Ready rises after a dead reset of another entry.

``dead_reset`` follows one PC hash of any value, and assumes that no filter
report carries it. The dead threshold is any value from 1 to 255, held for the
run. The epoch results are free, because the evaluator is not part of this
proof, so they stand for every sequence of verdicts. The proof counts the
demands that see an IA engine at lookup from the PC's allocation or last dead
reset, and checks the entry's states in the cycle after the sample table sees
the demand that reaches the threshold.

``ib_release`` follows one PC hash and one engine of any value. The
configuration is free in every cycle, so the proof holds for every epoch
length and threshold. An engine is counted as blocked while the PC holds it
in IB, no engine of the PC is IA, and no dead reset of the entry fires. A
snapshot of the PC handed to the evaluator while the engine is blocked counts
as evaluated seven cycles later, when its result has applied. The property
fails if the engine is still blocked after nine evaluated snapshots, so the
bound includes the evaluator latency but not the time a snapshot waits in the
evaluation queue.

``issue_once`` drives the candidates from 128 lines: both banks, sets 0 to 7
and eight tags (line bits 0 to 3 and 6 to 8), so that sets overflow their
four ways. The confirmation port is idle, because it changes only the fresh
bits, which neither the filter nor the victim choice reads. The proof follows
one of the 128 lines from its insert to the replacement or invalidation of
its entry. A queue drop ends the entry ahead of the insert of its cycle, so
when the candidate whose survival drops the line is of that line, the proof
follows the new entry from that cycle.

``queue_token`` tags one push by a line and a location that no other push
carries, and checks that pushes of the token equal its copies held plus its
issues plus its drops. It also keeps a count of every entry pushed and not
issued or dropped, and checks it against the occupancy. An entry whose
payload failed counts as held in the cycle between its take and its
release. The wrapper keeps its engine and location from the take, because
the output register does not load on a failed pick, and
``failed_released`` checks that the invalidate of the next cycle names that
location and that ``failed_release_o`` marks it.

``issue_once`` and ``queue_token`` drive the parity flips of their units
(``par_inject_i``) freely, so a way, tree or payload word written with a
flipped parity bit is among the runs, and both properties are proved with
failing words. ``issue_once`` also ends the tracked entry when the sandbox
invalidates its way for parity.

``queue_parity`` drives the pushes, ``pf_ready_i`` and the payload flip
freely. The wrapper finds each pick that leaves the queue with its word read
from the payload files (not staged) and computes the parity of the stored
words of its slot from the register file model, independently of the
wrapper's check. ``failed_word_not_issued`` states that ``pf_valid_o`` is
low in the next cycle. The induction rests on the queue's own immediate
assertion that the held read word is the whole stored word of the pick's
slot, parity bit included. A copy of ``yd_pf_queue`` whose output register
loads a failing pick as valid made the proof fail.

The allocation table reads the states of a demand's set and of an epoch
result's set a cycle ahead. ``alloc_route`` and ``dead_reset`` therefore take
the demand and the epoch result on free inputs one cycle before the table
does, drive the read-ahead ports from them and register them into the table,
and ``ib_release`` does the same for the demand. The free demand's PC is not
tied to its hash, so the wrappers give ``next_pc_i`` the zero-extended hash,
whose fold is the hash itself. ``yd_formal_defs.svh`` defines
``YD_ONE_CLOCK``, under which the units read each clock gate as an enable of
the flops behind it, so the proofs keep one clock.

The allocation table opens its tag, age and valid gates from a registered
copy of the record valid and set, and only the oldest way's tag gate opens.
The three proofs of the table therefore also prove, as induction helpers,
that the registered copy holds the demand of the cycle (the wrappers assume
no demand and no result in the reset cycle, as the reset record register of
the intake gives) and that every set's ages stay a permutation of its ways.
With these helpers ``alloc_route:prove`` passed in 43 s with Bitwuzla and in
372 s with Yices on a loaded machine, so it now runs on Bitwuzla.

Queue size
~~~~~~~~~~

The queue proofs run at 8 entries because their induction at 32 entries does
not finish in a few minutes. Both ``.sby`` files have a ``prove32`` task
that reads the wrapper with ``-DFV_QUEUE_DEPTH=32``. ``queue_token:prove32``
was stopped after 13 minutes in its induction step without a verdict, and
``issue_once:prove32`` was not run. Neither task is part of ``make formal``.

The result at 8 entries carries to 32 by the argument below. It is an
argument and not a proof.

* The queue keeps its entries in age order at positions 0 to ``DEPTH``-1,
  with ``occupied_q`` as a mask that fills from position 0. Every rule is
  written once for all positions: the level match, the pick of the oldest
  entry of the highest level and of the runner-up, the shift on an issue or
  drop, and the insert at the first free position.
* Apart from loops over all positions, the logic reads only positions 0, 1,
  ``DEPTH``-2 and ``DEPTH``-1 (the head, the oldest read, the full test and
  the drop of the oldest). These positions exist at both sizes and play the
  same part.
* The widths of the slot index, the age order and the register-file address
  are computed from ``DEPTH`` by the same expressions, and the prefix OR of
  the pick takes log2(``DEPTH``) stages of the same shift. A width or stage
  count that were wrong for a size would be written the same way for 8.
* The properties follow one tagged line or compare two counts. A 32-entry
  queue can hold more entries than an 8-entry one, but the positions from 2
  to ``DEPTH``-3 follow only the loop rules, so the longer queue adds more
  of the same positions and no new rule.

The 32-entry queue of the block is also checked in simulation, by the bound
assertions of ``dv/formal/yd_pf_props.sv`` in every top-level test (see
`Simulation`_) and by the ``pf_queue`` and ``sandbox_queue`` unit tests.

Helper assertions
~~~~~~~~~~~~~~~~~

The allocation table's helpers state that the two state copies agree on every
entry whose UI bit is clear, that the lookup read and the epoch-result
read return the states the table holds, that every set's ages are a
permutation of its ways, and that the registered read-ahead flags hold the
valid and set of the cycle's demand and are set for every epoch result.

The wrappers tie the parity inject inputs of the allocation and sample tables
low. A flop or RAM word starts from any value in the induction, so a held
word could start with a failing parity bit and take a parity outcome that a
reachable state never takes. ``alloc_route`` therefore asserts that every
held way of both state copies passes parity (``entry_parity_ok``), and
``dead_reset`` and ``ib_release`` assert the same for the four ways of the
PC's set and for their demand and dead counter words (``state_parity_ok``).
Each of these holds by itself from one cycle to the next, because only a
write makes a word held and every write stores good parity. Outcomes on other
sets do not reach the two PC properties.

The queue proofs read the immediate assertions of ``yd_pf_queue``, which
also run in simulation. The register files hold each entry's engine and
location beside its line, and the release rows hold a second copy, written a
cycle after the push. An induction may start from a state where the two
copies differ, so the queue asserts that they agree for every held entry
(``word_rows_match``), that a pending row write belongs to the youngest
entry (``row_write_youngest``), that the armed drop reads the oldest entry's
row (``armed_release_oldest``), and that the release of a failed pick reads
the row as its take saw it (``failed_release_taken``). ``issue_once`` also
counts a failed entry in the cycle of its release among the held entries
whose ways must be pinned and distinct. With these helpers Yices still ran
``queue_token:prove`` into its 600 s time-out, and Bitwuzla proves it in
under a minute, so that task now runs on Bitwuzla. Its cover task keeps
Yices.

Each wrapper also asserts invariants that make the induction close. They are
proved like the property. The wrappers read signals inside the units, mostly
for these helpers, so a change inside a unit can break a helper while the
property still holds. Update the helper in that case.

.. list-table:: Unit signals read by the wrappers
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Signals
   * - ``yd_alloc_table``
     - ``state_q``, ``copies_agree``, ``lookup_matches_view``,
       ``update_matches_view``, ``ages_permuted``, ``next_valid_q``,
       ``next_set_q``, ``eval_next_valid_q``, ``entry_parity_ok``
   * - ``yd_sample_table``
     - In ``u_epoch``: ``state_clear_q``, ``state_forward_valid_q``,
       ``state_forward_entry_q``, ``state_forward_q``, ``filter_flag_q``,
       ``state_parity_ok`` and the ``mem_q`` of ``u_demand_state``
   * - ``yd_epoch_eval``
     - ``busy_q``, ``engine_q``, ``snap_q``, ``thresh_q``, ``issue``,
       ``issued``, ``confirmed``, ``product_valid_q``, ``product_q``,
       ``verdict``, ``verdict_q``
   * - ``yd_sandbox``
     - ``valid_q``, ``way_pinned``, the ``mem_q`` of each filter RAM, and
       ``filter_valid_q``, ``filter_q`` and ``filter_hit`` for a cover
   * - ``yd_pf_queue``
     - ``occupied_q``, ``entry_q``, ``select``, and for ``queue_parity``
       ``select_slot``, ``staged_push_q`` and the ``mem_q`` of both payload
       files

Results
-------

After the engine and location of each queue entry moved into the payload
files, the six tasks of the queue proofs were run with
``FORMAL_JOBS=3 dv/formal/run_formal.sh queue_token:prove issue_once:prove
queue_parity:prove issue_once:cover queue_token:cover queue_parity:cover``
and passed: ``queue_token:prove`` in 43 s (41 s of processor time),
``issue_once:prove`` in 103 s (102 s), ``queue_parity:prove`` in 5 s (4 s),
``issue_once:cover`` in 76 s (74 s), ``queue_token:cover`` in 3 s (2 s) and
``queue_parity:cover`` in 1 s (1 s). The other tasks were not run again.

Two faults were planted in a copy of ``yd_pf_queue``. A pick that takes the
staged push when it should take the read word, and the read word otherwise,
made ``queue_parity:prove`` fail in its base case on
``pick_release_ready``. A failed pick released from the oldest entry's row
instead of its own made ``queue_token:prove`` and ``issue_once:prove`` end
``UNKNOWN`` on ``failed_release_taken``, because the fault lies deeper than
the base case. A bounded check of depth 12 on the same copy failed from reset
on ``failed_release_taken`` in both wrappers, and with that assertion removed
on ``failed_released`` (``queue_token``) and ``queue_locs_distinct``
(``issue_once``).

The table gives one ``make formal`` with six tasks at a time, on a machine
shared with layouts and simulations, so the wall times are longer than on an
idle machine. It was run before the same-cycle orders of the issue unpin and
the queue drop were added to the sandbox. After that change the four tasks
of the sandbox and the queue were run again, two at a time, and passed:
``issue_once:prove`` in 119 s (89 s of processor time),
``issue_once:cover`` in 223 s (189 s), ``queue_token:prove`` in 368 s
(354 s) and ``queue_token:cover`` in 5 s (2 s). The other tasks were not run
again. The proofs ran at the depths given above, the
queue at 8 entries. ``ib_release:cover`` ran past its former time-out of
900 s in that run and was run again alone, where it passed in 1,747 s.

.. list-table:: One run of ``make formal`` before the same-cycle order change
   :header-rows: 1
   :widths: 40 20 20 20

   * - Task
     - Result
     - Wall time (s)
     - Processor time (s)
   * - ``queue_token:prove``
     - PASS
     - 378
     - 314
   * - ``issue_once:prove``
     - PASS
     - 164
     - 106
   * - ``issue_once:cover``
     - PASS
     - 191
     - 131
   * - ``dead_reset:prove``
     - PASS
     - 121
     - 99
   * - ``ib_release:prove``
     - PASS
     - 151
     - 88
   * - ``alloc_route:prove``
     - PASS
     - 71
     - 35
   * - ``eval_verdict:verdict``
     - PASS
     - 3
     - 2
   * - ``eval_verdict:ready``
     - PASS
     - 2
     - 1
   * - ``alloc_route:cover``
     - PASS
     - 10
     - 9
   * - ``eval_verdict:cover``
     - PASS
     - 2
     - 2
   * - ``dead_reset:cover``
     - PASS
     - 50
     - 49
   * - ``queue_token:cover``
     - PASS
     - 4
     - 3
   * - ``ib_release:cover``
     - PASS
     - 1,747
     - 1,752

To check that its short time does not come from a vacuous proof,
``queue_token:prove`` was run once against a copy of ``yd_pf_queue`` whose drop invalidates the
location of the output register instead of the oldest entry. It ended
``UNKNOWN`` with a failed induction step on ``token_drop_counted``, which
``make formal`` reports as a failure. The fault lies deeper than the base
case of depth 3, which therefore passed.

What is not proved
------------------

The proofs are limited to the properties and conditions above. In
particular, note the following gaps.

* ``ib_release`` counts an evaluation from the cycle the snapshot is handed
  to the evaluator. The time a snapshot waits in the evaluation queue is not
  bounded, and neither is the delay of a close postponed while the queue is
  full. The proof therefore does not show that nine epoch closes of the PC
  release the engine, nor that the release comes within a bounded number of
  cycles.
* ``ib_release:cover`` reaches only three evaluations (IB -8 to IB -5). No
  trace reaches the ninth evaluation or the step from IB 0 to UI, so that
  step rests on the induction proof alone.
* A dead reset in the cycle of a result does not stop the pulse on
  ``result_o``. The allocation table discards that result, and this discard is
  checked only inside ``dead_reset:prove``, whose epoch results are free.
* No proof reads the issue report of ``yd_pf_queue``. ``issue_once`` reads
  ``unpin_valid_o`` and ``unpin_loc_o`` in the handshake cycle, and
  ``ib_release`` drives the issue report of the sample table freely.
* Reset is applied in the first cycle only. A reset in mid-run is not driven,
  and stands only through the flops without a reset starting from any value.
* The queue proofs take an 8-entry queue. The 32-entry queue of the block
  rests on the argument under `Queue size`_ and on simulation for the
  properties of ``issue_once`` and ``queue_token``.
* A cover shows that one trace reaches its trigger within its depth. It says
  nothing about the other ways to reach it.

Simulation
----------

Every proved property is also written as concurrent SVA in
``dv/formal/yd_pf_props.sv``, which holds the module ``yd_pf_props`` and a
``bind`` of it into ``yd_pf``. The file is listed in ``dv/top/files.f``, so
every top-level test of ``make test`` runs its checks on real traffic at the
block's full sizes, the 32-entry queue included. Its ports reach the unit
registers it needs by hierarchical reference. The checks run outside reset
and report through the ``YD_ASSERT`` macros, so a failing check fails the
test.

.. list-table:: Concurrent assertions of each proof
   :header-rows: 1
   :widths: 26 40 34

   * - Proof
     - Assertions in ``yd_pf_props``
     - Also in the RTL
   * - ``alloc_route:prove``
     - ``blocked_lookup_trains``, ``blocked_routed_trains``
     - ``blocked_trains`` in ``yd_alloc_table``
   * - ``eval_verdict:verdict``
     - ``eval_result_expected``, ``eval_verdict_exact``,
       ``eval_result_late``, ``eval_too_many``
     -
   * - ``eval_verdict:ready``
     - ``ready_low_while_busy``, ``ready_high_when_free``
     -
   * - ``dead_reset:prove``
     - ``dead_returns_to_ui``
     -
   * - ``ib_release:prove``
     - ``blocked_after_nine``
     -
   * - ``issue_once:prove``
     - ``line_issued_twice``, ``line_inserted_twice``
     -
   * - ``queue_token:prove``
     - ``queue_count_conserved``, ``queue_push_new``,
       ``queue_issue_queued``, ``queue_drop_queued``, ``queue_drop_counted``
     -
   * - ``queue_parity:prove``
     -
     - ``failed_word_not_issued`` in ``yd_pf_queue``

The verdict check skips a snapshot evaluated while THRESH changes, and the
dead reset check counts filter reports the way the sample table does. The
ready check counts three cycles from each snapshot taken, and a dead reset of
the held snapshot's entry in the take cycle or in those three cycles ends the
count, as in the formal wrapper.
