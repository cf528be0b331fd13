Sandbox storage
~~~~~~~~~~~~~~~

The tags, PC hashes and engines of the 256 ways are held in the eight register
files described above, one per way and read port, each 64 words deep with the
bank as the top address bit. A compare never needs a bank multiplexer, because
the read already names the bank. The replacement trees of the 64 sets are held
in one more ``yd_ram_1r1w`` of 64 x 3 (``u_plru_ram``), read together with the
filter's tag arrays in the pick cycle and written by every insert.

The tree needs no reset. Every insert writes the whole word, and the inserts
that fill the four ways of a set give every bit of its tree a defined value
(an insert into way 0 or 1 sets ``upper`` and ``lower_odd``, one into way 2 or
3 sets ``upper`` and ``upper_odd``, and each keeps the third bit as it read
it). The tree is read with every candidate but decides the victim only when
all four ways are valid. A filter compare whose set was written by the insert
of the previous cycle takes that insert's tree from the insert register,
because the register file read gives no defined word for an address written in
the same cycle.

The state that changes in the cycle of a compare is held in reset flops,
because one cycle can touch four different sets: an insert, a confirmation, an
unpin and an invalidate.

.. list-table:: Sandbox state in flops
   :header-rows: 1
   :widths: 26 14 60

   * - State
     - Bits
     - Written by
   * - Valid
     - 256
     - Insert (set), invalidate (clear)
   * - Pin
     - 256
     - Insert (set), unpin (clear)
   * - Fresh
     - 256
     - Insert (set), invalidate and confirmation hit (clear)
   * - Probe, candidate and insert registers
     - 172
     - Loaded every cycle and qualified by their valid flops
   * - Parity reports
     - 18
     - Loaded every cycle, the two valid flops cleared at reset

A way is pinned while its pin and valid bits are both set, so an invalidate
clears only the valid bit. A way is fresh while it is valid and has not been
used by a confirmation, which is the valid and unused way of the
confirmation rule. The filter compare reads the valid and pin bits of its set,
and the confirmation compare reads the fresh and pin bits of its set. A fresh
way is always valid, so the confirmation needs no valid bits.

Both compares take the insert of the previous cycle from the insert register
when it names their set. The filter compares that insert's tag once, and the
confirmation its tag and PC hash once, and the result replaces the compare
against the read data of that way. Neither port multiplexes whole words.

Releases in the compare cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The way state takes the unpin and the invalidate at the end of the cycle, and
each compare masks them in where its rule orders them first.

* The confirmation compares the unpin location and the invalidate location
  with the probe's bank and set. A way named by the unpin reads as unpinned,
  and a way named by the invalidate reads as not fresh, so it is missed. The
  insert of the same cycle still wins on its victim way.
* The filter compares the oldest queue entry's location with the candidate's
  bank and set when ``drop_armed_i`` is high, which gives the drop way. A
  tag match on that way is taken out of the hit, clears the full-set result
  and selects a second victim, the lowest invalid way with the drop way
  counted invalid. Both victims are formed side by side, and the match picks
  one.

The insert and the invalidate of a reused way meet in the update, where the
insert wins. The queue also invalidates the way of an entry whose payload
failed, one cycle after that entry left the queue, and such an invalidate
never meets an armed drop. The filter compare of that cycle sees the way
valid and pinned. Assertions check that, while a drop is armed, the queue
invalidates exactly when a survivor arrives (``invalidate_follows_survivor``), that the
armed location is pinned (``armed_names_pinned``), that a candidate of the
dropped line passes and takes an invalid way (``reuse_passes``,
``reuse_takes_invalid_way``), that a hit on a way unpinned in the cycle
counts (``unpinned_hit_counts``), and that a dropped way is hit only as the
new word of an insert (``dropped_way_missed``).

The sandbox does not wait for the queue's invalidate. While a drop is armed,
the queue drops exactly when a survivor leaves the filter, so the way state
and the confirmation take the drop from ``drop_armed_i`` and the sandbox's own
survivor, and the release of a failed pick from ``failed_release_i``, which
the queue drives from a flop in the cycle of that release. The invalidate
would otherwise come back from the queue late in the cycle, after the push
that causes it, and the confirmation and the way state would wait on it. The sandbox
therefore has no input for the queue's invalidate. The checks of ``yd_pf``
(``invalidate_taken_locally`` in the system properties) and the formal run
``issue_once`` check that the invalidate taken this way equals the queue's
``invalidate_valid`` in every cycle, and the unit tests of the sandbox
compare it with their model of the queue.

``drop_armed_i`` depends on ``pf_ready_i``, a block input, and reaches the
hit, the victim and so the queue push within the same cycle. By the
equations it joins the tag compare's result two or three gates ahead of
``survivor_valid_o``, and no clock-gate enable uses it. This path has not
been timed by synthesis.

Register-file collisions
~~~~~~~~~~~~~~~~~~~~~~~~

Three read collisions can happen, and the sandbox forwards the written word
in each of them instead of using the read word:

* The filter read of a candidate and the insert of the previous candidate
  name the same bank and set. Only the victim way's register file is
  written, and the next cycle's filter compare takes that way's tag from the
  insert register (``filter_forward``).
* The confirmation read of a demand in *n*\+1 and an insert name the same
  bank and set. The confirmation compare in *n*\+2 takes the victim way's tag,
  PC hash and engine from the insert register (``confirm_forward``).
* The replacement tree read of a candidate and the tree write of the insert
  name the same set. The filter compare takes the tree from the insert
  register.

The other ways of a set are not written in that cycle, so their words are
read normally. ``+ram_collisions`` can therefore report collisions of
``u_confirm_ram``, ``u_filter_ram`` and ``u_plru_ram``. Assertions
(``filter_collision_forwarded``, ``confirm_collision_forwarded``,
``plru_collision_forwarded``) check that every collided word is replaced.

Parity
~~~~~~

The eight way files and the tree file store even parity (``PARITY`` of
``yd_ram_1r1w``), one bit per word in a spare column of each macro. The
check runs on the read word beside the tag compare, so the compare cycles
do not move. A word taken from the insert register in place of a collided
read has no error.

.. list-table:: Parity ports of ``yd_sandbox``
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``par_inject_i[1:0]``
     - in
     - Flip armed for the ways (bit 0) or the trees (bit 1).
   * - ``par_inject_taken_o[1:0]``
     - out
     - High with the insert that carries the flip. A way flip goes into both
       copies of the victim way, and a tree flip into the tree of the set.
   * - ``par_error_o[1:0]``
     - out
     - Reports of ``YD_PAR_SANDBOX_WAYS`` (entry 0) and
       ``YD_PAR_SANDBOX_PLRU`` (entry 1), with ``{bank, set}`` as the index,
       from flops, in the cycle after the state change or insert that
       retires the failing word.

The filter compare acts on a failing word of a valid way. Such a way has no
tag to compare, so it counts as a hit and the candidate is dropped as a
duplicate (``evt_filter_dup_o``). This covers a line that still waits in the
queue under a failing way, which would otherwise pass again and issue twice.
An unpinned failing way is invalidated in that cycle and reported. A pinned
one stays valid and unreported, and the first compare of its set after its
queue entry leaves invalidates and reports it. The confirmation of that
cycle sees a way invalidated by the filter as invalid, because the filter is
ordered first.

The confirmation compare acts on a failing word of a fresh way. The way is
a miss, counts nothing and is marked used, which ends its confirmation
life, and the failure is reported. In a cycle in which the filter also
invalidates a failing way, the confirmation failure changes nothing and is
left for the next read of that way, so that each report names one word. The
filter and confirmation copies are separate words, so one way flip can give
two reports, one from each port.

A tree fails only where all four ways of its set are valid. A failing tree
is read as all zero, which makes the victim the first unpinned way, and a
set with every way pinned drops the candidate as before. The insert
rewrites the whole tree and reports the failure. A failing tree whose
candidate is dropped is not rewritten, and the next read of it acts again.

Assertions check that a failing way never lets a candidate pass
(``failing_way_passes``) or a demand confirm (``failing_word_confirms``),
that an unpinned failing way is invalid in the next cycle and a pinned one
stays valid (``failing_way_invalidated``, ``failing_pinned_way_kept``), that
a failing tree gives the first unpinned way (``failing_tree_victim``), and
that every report follows its state change or insert by one cycle.

The reports are registered. A failing word is reported in the cycle after
the invalidate, the marking as used or the insert that retires it, so
``yd_regs`` counts it one cycle later than a report of the other units. The
registers take the error count in ``yd_regs`` off the end of the path that
runs from ``pf_ready_i`` through the filter compare and the drop that its
survivor causes into the confirmation compare.

Clock gates
~~~~~~~~~~~

The sandbox has no clock gates. Every bit of the way state has two or three
writers (table above) and keeps its old value under the others, so its next
value depends on the old one whichever request would open a gate. A gate per
set or per way would remove no multiplexer and would add the gate and its
enable. The enables would also come from the compares of the same cycle
(the insert from the filter's tag compare, a confirmation hit from the
confirmation's compare), which settle late. This follows from the update
equations and was not measured. The probe, candidate and insert registers
load in every cycle and need no hold path.

Cost
~~~~

Unit synthesis of ``yd_sandbox`` (``YD_TOP=yd_sandbox make synth``) gave 6,100
standard cells, 956 flops and nine register files placed as 64 x 64 macros,
against a share of 7,000 cells, with a worst register to register slack of
2,049 ps at 320 MHz at the slow corner.

.. list-table:: Standard cells of ``yd_sandbox`` by step
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Standard cells
   * - Trees in flops, tag arrays in 16 register files of 32 x 46
     - 9,868
   * - Trees in a register file, each request decoded once to its set
     - 7,630
   * - Fresh bit in place of the used bit
     - 7,570
   * - Pin bit cleared by the unpin only
     - 7,444
   * - Tag arrays addressed by bank and set, previous insert compared once
     - 6,100

The register files take more area than before. The synthesis step reports
2,064 square micrometres for the nine macros of 64 x 64, against 1,321 for the
16 macros of 32 x 46.

These figures predate the release masks and the second victim described
under Releases in the compare cycle, and the unit has not been synthesized
since.
