Implementation flow
===================

Yardarm-PF is synthesized, placed and routed for ASAP7 with the OpenROAD flow
scripts, whose folder you give in ``FLOW_HOME``. Every step reads one flow
configuration, ``syn/config.mk``, and one constraint file,
``syn/constraint.sdc``. The same two files build the whole block or one unit
alone, which you select with ``YD_TOP`` (``yd_pf`` by default). The
synthesized netlist is also simulated at gate level with Icarus Verilog.

.. list-table:: Make targets
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it runs
   * - ``make synth``
     - ``syn/run_synth.sh``. The flow's synthesis step, flat and
       hierarchical, a timing report of the netlist at the WC corner, the
       counts of standard cells, macros, flops, clock gates and buffers, and
       the cells of every unit build (see Unit builds).
   * - ``make pnr``
     - ``syn/run_pnr.sh``, which without ``YD_TOP`` runs
       ``syn/run_units.sh``: ``make budget``, every unit build through the
       flow and ``syn/report_pnr.py``, and ``make assemble`` (see
       Unit-by-unit sign-off). ``YD_TOP=<unit>`` runs one unit build and
       ``YD_TOP=yd_pf`` the whole block, to the final report in
       ``build/pnr/<top>``, and neither is the sign-off.
   * - ``make pnr-units``
     - Another name for the sign-off of ``make pnr``.
   * - ``make assemble``
     - ``syn/run_assemble.sh``. One OpenSTA run over the routed unit builds
       that times every path between units (see Assembled timing check).
   * - ``make budget``
     - ``syn/run_budget.sh``. The port budgets of the units from the
       hierarchical netlist of ``make synth`` (see Port budgets of a unit
       build).
   * - ``make gls``
     - ``dv/gls/run_gls.sh``. A check of the register file test models, then
       the gate-level test on the RTL with Verilator and on the synthesized
       netlist with Icarus Verilog.

None of these targets is part of continuous integration.

Flow configuration
------------------

The block runs at 320 MHz (3,125 ps) at both corners, WC and BC. The register
file macros behind ``yd_ram_1r1w`` are listed in ``ADDITIONAL_LEFS``, their
Liberty copies of each corner in ``WC_LIB_FILES`` and ``BC_LIB_FILES`` (see
Timing constraints), and their empty GDS is allowed by
``GDS_ALLOW_EMPTY = fake.*``. The settings that are chosen for this design
are these.

.. list-table:: Settings of ``syn/config.mk``
   :header-rows: 1
   :widths: 30 18 52

   * - Variable
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40
     - The whole block gets a 212 um square die, on which the standard
       cells fill 23% of the core after the floorplan step.
   * - ``PLACE_DENSITY``
     - 0.55
     - Leaves room for the routes of a design whose cells are mostly
       small gates.
   * - ``MACRO_PLACE_HALO``
     - 3 3
     - A 3 um ring around every macro keeps its pins reachable. At 2 um the
       macro placement of the current netlist left a 1.8 um channel on M2
       that the power grid step could not repair (PDN-0179).
   * - ``MACRO_ROWS_HALO_X``, ``MACRO_ROWS_HALO_Y``
     - 3, 3 (2, 2 in ``yd_temporal_engine`` and ``yd_sandbox``)
     - Cuts the standard cell rows as far from each macro as the placement
       halo. At the platform's 2 um, two macros of ``yd_pf_queue`` placed
       one halo apart left row pieces of 1.8 um that no power strap
       reached, and the power grid check failed on their cells (PSM-0069).
       At 3 um the clock tree step of ``yd_temporal_engine`` could not
       place two clock buffers, and the detailed placement of
       ``yd_sandbox`` two flops (DPL-0036), so those builds keep 2 um.
   * - ``RTLMP_BOUNDARY_WT``
     - 500
     - Pushes the macros to the die edge (10 times the default weight).
   * - ``REMOVE_ABC_BUFFERS``
     - 1
     - The floorplan step removes the buffers of synthesis, and placement
       buffers again from placed distances.
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - Hold is repaired on the estimates of placement, and the routed
       parasitics take part of the margin.
   * - ``PLACE_PINS_ARGS``
     - 4 tracks apart
     - Pins spread along every edge instead of packing at the track pitch.
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/report_corners.tcl``
     - Writes the sign-off figures per corner (see Sign-off report).

The flow's own default uses every core. ``syn/run_pnr.sh`` sets
``NUM_CORES`` to 2 unless you set it, because the machines are shared.

Timing constraints
------------------

``syn/constraint.sdc`` defines the clock ``clk`` on ``clk_i`` with a setup
uncertainty of 50 ps and a hold uncertainty of 10 ps.

The flops on the other side of the ports sit on a die-level tree that is
balanced to the block's own insertion delay. Every data port is therefore
timed against ``clk`` at one sink of the block's own tree, which the input
and output delays name with ``-reference_pin``. OpenSTA launches an input and
captures an output at the clock arrival at that pin, which follows the
block's tree at each corner and after every step, so no latency has to be
estimated before the layout. The SDC picks the pin on the synthesized
netlist, when the flow first reads it, and stops with an error when it
finds none. The flow then writes the pin into the constraints of every
later step.

.. list-table:: Port constraints
   :header-rows: 1
   :widths: 26 22 52

   * - Constraint
     - Value
     - Basis
   * - Reference sink of ``yd_pf``
     - ``CLK`` of a flop of ``u_intake.record_q``
     - The intake's record register is not gated and loads every cycle.
       Synthesis names its flops after the outputs they drive (such as
       ``u_intake.demand_o[0]``), so the SDC finds one by its ``D`` pin on
       ``obs_i``.
   * - Reference sink of a unit built alone
     - ``CLK`` of the first flop, by full instance name, whose ``CLK`` is
       on ``clk_i``. In a unit without one, ``CLK`` of the first flop by
       name behind the engine gate (an ``ICG`` cell named after
       ``u_engine_gate`` with its ``CLK`` on ``clk_i``).
     - The record register is not part of a unit build, and the stride,
       stream and spatial engines clock every flop from a gate. The sink is
       always a flop, never a gate pin, so its insertion delay is that of a
       leaf of the tree. The SDC prints the pin it takes and stops with an
       error when it finds none.
   * - Maximum input and output delay
     - 1,000 ps
     - A third of the cycle outside the block on every data port.
   * - Minimum input delay
     - +5 ps
     - A BC clock-to-Q of about 32 ps and 3 ps of wire, less 30 ps of skew
       between the die-level tree and the block's.
   * - Minimum output delay
     - -40 ps
     - 3 ps of wire, less a 13 ps hold and the same 30 ps of skew.
   * - Driving cell of every input but ``clk_i``
     - ``BUFx2_ASAP7_75t_R``, from the library of each corner
     - The buffer that the flow places on a port of the sending block or
       unit. ``rst_ni`` and ``test_en_i`` get it too, so no input has an
       ideal edge.
   * - Load on every output
     - 18 fF, minimum and maximum
     - The input pin of the same buffer (0.51 fF at SS to 0.58 fF at FF,
       taken as 0.6 fF) and 100 um of signal wire at 0.1733 fF/um, the
       platform's ``set_wire_rc -signal`` figure. The length is half the
       edge of the block's 212 um die, the route from the block to the L2 or
       from a unit to its neighbour. The wire delay between units is timed
       apart by W in the port budget.
   * - False path from ``rst_ni`` (``yd_pf`` and ``yd_reset_sync``)
     -
     - It asserts asynchronously, and its release is retimed by the reset
       synchronizer. The synchronizer's output is timed to every flop by the
       recovery and removal checks. In any other unit built alone,
       ``rst_ni`` is the synchronizer's output and is timed as a data input.
   * - False path from ``test_en_i``
     -
     - The scan enable is held low in functional operation.

Note that OpenSTA times a port only from a reference pin on the network of
the named clock. Any other pin leaves every port untimed, and the worst
slack then reads clean, so the sign-off report counts the timed paths at
every data port bit.

Every clock gate is an ``ICGx1`` cell. The cell's own setup and hold arcs
time its enable against the clock at its ``CLK`` pin, and OpenSTA reports
them as clock gating checks. Every enable is decoded from flops and none
comes from a port, because the intake's record register loads every cycle.
``set_clock_gating_check`` adds a margin of 50 ps for setup and 20 ps for
hold to any gate that the tools infer on a clock net. OpenSTA's
``write_sdc`` leaves that command out, so the margin is not in the
constraints of any flow step after synthesis (``yd_flush_ctrl`` and
``yd_epoch_eval`` runs of ``make pnr``), and only ``make synth`` applies it.
The sign-off report counts the clock gates, requires a timed path to every
enable at both corners, and fails on a negative slack.

The platform serves the ``fakeregfile`` macros at ``tt_1.0_25.0`` only, with
constant arcs. ``syn/macro_corners.py`` therefore writes a WC and a BC copy
of each of the three Liberty files into ``build/macro_lib``, and
``syn/config.mk`` runs it whenever the flow reads the configuration. Every
``values`` table of a delay, an output transition and a setup or hold
constraint is multiplied by the factor of its corner, and so is
``min_period``. The WC copies are in ``WC_LIB_FILES`` and in
``ADDITIONAL_LIBS``, which synthesis reads with the WC standard cells, and
the BC copies are in ``BC_LIB_FILES``. Every target that reads the corner
libraries (``make synth``, ``make budget``, ``make pnr``, ``make pnr-units``
and ``make assemble``) takes them from the flow's configuration, so all of
them get the copies.

.. list-table:: Corner factors of the macros, against the typical file
   :header-rows: 1
   :widths: 22 12 12 54

   * - Tables
     - WC
     - BC
     - Basis
   * - Clock-to-data delay
     - 1.50
     - 0.70
     - The SS and FF ratios of the clock-to-``QN`` delay of
       ``DFFHQNx1_ASAP7_75t_R`` and ``DFFHQNx2_ASAP7_75t_R`` (1.47 to 1.50,
       0.71 to 0.72) and of the delay of ``BUFx2_ASAP7_75t_R`` (1.38 to
       1.44, 0.72 to 0.75). The slowest WC and the fastest BC ratio are
       taken, to two places.
   * - Output transition
     - 1.60
     - 0.69
     - The output transitions of the same cells (1.48 to 1.61, 0.69 to
       0.74).
   * - Setup and hold
     - 1.60
     - 1.00
     - The setup ratio of the ``D`` pin of ``DFFHQNx1_ASAP7_75t_R`` is 1.57
       at SS and 0.62 at FF, and its positive hold ratio is 1.42 at SS and
       0.81 at FF. BC keeps the typical figures, which is pessimistic for
       hold, the check that matters at that corner.

The ratios are read at the middle point of each table of the RVT libraries
that the flow uses (SS for WC, FF for BC) against the TT library. They stand
in for corner files of the macros, which the platform does not have.

Before placement the reset tree is not buffered, so ``make synth`` times data
pins only. It sets a false path from the reset synchronizer's flops in
``yd_pf``, and from ``rst_ni`` in a unit.

Port budgets of a unit build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most ports of a unit are nets inside ``yd_pf``. When every unit is laid out
alone, the units on such a net must between them leave room for the route
that joins them and for the offset of their clock trees. The port budget
gives every net between units a boundary time t at its driver, and both
units on the net are constrained by it.

.. list-table:: Terms of a budget
   :header-rows: 1
   :widths: 22 78

   * - Term
     - Meaning
   * - Cycle T
     - 3,125 ps.
   * - Skew S
     - 50 ps. The offset left between the reference flops of two units once
       the tree above the units balances their leaf insertion delays. The
       assembled timing check applies the same figure as its clock
       uncertainty, once per path and in place of the 50 ps setup
       uncertainty, so the budget, which charges both, is the stricter.
   * - Wire W
     - 100 ps. Setup allowance for the route between two units, which the
       assembled timing check adds to every net arc between units.
   * - Reserve RHO
     - 80 ps. Room handed to the receiving unit on every crossing, for its
       own wires and buffers after layout.
   * - Boundary time t
     - The time from the clock to the data at the driving pin of the net,
       A + (R - A) (kb + 1) / (kb + 1 + ka), where A, R, kb and ka are the
       figures of that pin defined below.

``make budget`` times the hierarchical netlist of ``make synth``
(``build/syn/hier``), in which every unit keeps its port pins, in OpenSTA
with ``syn/constraint.sdc``, an ideal clock and the reset synchronizer as a
false path, as in ``make synth``. In the WC run every net arc from a leaf driver in one unit
to a leaf load in another gets a delay of C = S + W + RHO = 230 ps, rising and falling (``set_assigned_delay -net``,
OpenSTA's form of ``set_annotated_delay``). Wires have no delay before
placement, so the arc delay is C alone. At every driver of such a net the
run then reads the latest arrival A and the setup required time R. R holds
the capture's setup time, the 50 ps setup uncertainty of
``syn/constraint.sdc`` and the C of every crossing after the driver, so
every path through the pin is charged S, W and RHO once for each crossing
that it makes, and not only the worst path.

The driving unit must bring its data to the pin by t, and the receiving
unit sees its input arrive at t + S + W. The driving allowance t, the
receiving allowance T - t - S - W, S and W therefore add up to exactly T on
every net. The receiving allowance holds the capture's setup time and the
setup uncertainty. The driving unit's build applies the same uncertainty
to its outputs, so its maximum output delay gives the 50 ps back.

The boundary time gives the driving side the fraction
f = (kb + 1) / (kb + 1 + ka) of the slack R - A at the driver. kb is the
largest number of crossings on any path into the driver, and ka the largest
number on any path from the driver to a capture, the driver's own crossing
included. The WC run counts them with one more timing in which every
crossing arc gets C + D, with D = 100,000 ps. It reads A' and R' at every
driver in the same way as A and R, and takes kb = round((A' - A) / D) and
ka = round((R - R') / D). It then sets C again and times the block once
more, so every figure written comes from the timing with C. A net whose
paths all run from a flop in one unit to a flop in the next has f = 1/2. On
a single path with n crossings, every segment gets (R - A) / (n + 1) of the
slack.

The rule is consistent along every path. Across a crossing kb grows and ka
falls by at least one, so f grows strictly along every path. Take a segment
of delay d inside a unit, from the input pin fed by driver x to driver y.
From x to y, A and R both grow by at least C + d, so t_y - t_x is at least
C + d + (f_y - f_x) (R_x - A_x). The unit's allowance for the segment,
t_y - t_x - S - W, therefore holds its own synthesized delay, RHO and the
share f_y - f_x of the slack at x. A launching segment gets its own delay
plus f (R - A), and a capturing segment its own delay, RHO and
(1 - f) (R - A). Both allowances of a net come from its one t, so every net
still adds up to exactly T. With t halfway between A and R, as before, a
through segment got only its own delay and RHO, which the layouts of
``yd_alloc_table`` exceeded on its paths from ``demand_i`` to
``lookup_route_o``.

A net with loads in several units has one t, at its driver, so every
receiving pin on the net has the same input delay. Logic of ``yd_pf``
itself, if any, counts as an owner of its own, so its arcs to and from the
units are charged as crossings. The netlist of the figures below holds
none.

The minimum delays come from the BC run, which charges no crossing. The
driving unit promises an earliest arrival P at its pin, and its minimum
output delay is P, negated, plus the 10 ps hold uncertainty, which its own
build applies again. The receiving unit takes the skew off that promise
once, so it holds the data for its own hold time, the hold uncertainty and
S beyond it.

A path that enters a unit through an input port has already had S taken
off at that port. Such a unit cannot promise the block's earliest arrival
at an output that the path reaches, because its own run sees the data S
early. The BC run therefore times the block twice. The first run gives the
earliest arrival E at every driver. The second gives every crossing arc a
delay far above the cycle, so the earliest arrival left at a driver, E_in,
is that of the paths that start in the driver's own unit and enter it
through no port. The promise and the receiver's figure follow from the two.

.. list-table:: Minimum delays of a net between units
   :header-rows: 1
   :widths: 34 33 33

   * - Earliest paths to the driver
     - Promise P of the driving unit
     - Receiver's earliest arrival
   * - Only from the driving unit (E = E_in)
     - E
     - P - S
   * - Through a port first (E < E_in)
     - E - S
     - P - S
   * - Only through a port (no E_in)
     - E - S
     - P

The skew is then charged once on every path from a launching flop to a
capturing flop, however many units it passes. Where only through paths
reach the driver, the skew was taken off at the port where the path entered
the driving unit, so the receiver takes it off no more. Where E equals
E_in, a through path may still come within S of E_in, and the promise is
then harder than needed, which the driving unit's own run checks. On the
netlist of the figures below 33 output bits have only through paths and 92
have a through path first.

.. list-table:: Delays of a budgeted port bit
   :header-rows: 1
   :widths: 16 42 42

   * - Delay
     - Input bit
     - Output bit
   * - Maximum
     - t + S + W
     - T - 50 ps setup uncertainty - t
   * - Minimum
     - The receiver's earliest arrival above
     - P, negated, plus the 10 ps hold uncertainty

OpenSTA keeps no timing node on a hierarchical pin, so the script reads the
leaf pins of the same net, the driver for A and R and the loads inside the
receiving unit for the margin of an input bit. Each figure is the worst over
the rising and falling edges, which can cost a few ps where the latest
arrival and the earliest required time are on different edges.

When some driver has negative slack with RHO at 80 ps, the run prints the
tightest drivers, lowers RHO in steps of 10 ps to the largest value that
leaves no negative slack, and uses that value for every crossing. When even
RHO = 0 leaves negative slack, RHO goes back to 80 ps, because the short nets
then fail at any reserve and the other nets keep their room. The value is
written at the head of every unit's file. On the netlist of the figures
below every crossing has room at RHO = 80 ps.

A bit in one of the classes below keeps the delays of
``syn/constraint.sdc`` and is listed as a comment in the unit's file.

.. list-table:: Port bits without a budget
   :header-rows: 1
   :widths: 20 80

   * - Class
     - Bit
   * - ``block_port``
     - Its net is also a port of ``yd_pf``, so it keeps the 1,000 ps model.
   * - ``constant``
     - Its net has no driver, or OpenSTA's constant propagation finds a
       constant on the driver.
   * - ``unloaded``
     - An input without a load inside the unit, or an output without a load
       outside it. Such an output keeps the block's 1,000 ps model in its
       unit build although no unit reads it, so a unit should not put out
       bits that no unit reads.
   * - ``reset``
     - ``rst_ni`` of a unit or ``rst_no`` of the synchronizer, untimed
       because the reset tree is a false path before placement.

A bit with R < A means that the block cannot take S + W + RHO on some path
through it. Its t lies halfway between A and R, whatever its crossing
counts, so both units on the net get a budget that they cannot meet, and
their sign-off reports fail on that net. The step names such bits, writes
every file, marks the file of each unit on such a net with a ``FAIL`` line,
and then fails. ``make pnr`` lays out every unit all the same and fails
at the end. The step fails
before it writes any file when a unit port bit fits none of the classes
above (untimed, or a net with several drivers), when an output is driven
from outside its unit or an input from inside it, when the two corners
classify a bit differently, when a budgeted bit has no crossing counts, or
counts that do not give its fraction, and when a unit asked for has no
instance, or several, in the netlist. OpenSTA stops when a count is not
within 0.25 of a whole number.

You write the budgets of every unit build with one ``make budget`` after
``make synth``. ``YD_UNITS`` picks units (every unit of
``syn/unit_builds.txt`` by default), ``YD_BUDGET_DIR`` moves the output
from ``build/budget``, and ``YD_SYN_WORK`` names another synthesis folder.
The two OpenSTA runs go in parallel. The BC run takes about a minute, and
the WC run, which times the block once for every step of RHO and twice
more for the counts, took ten minutes when RHO stepped down to zero.

.. list-table:: Files of ``make budget``
   :header-rows: 1
   :widths: 26 74

   * - File
     - Contents
   * - ``<unit>.sdc``
     - One maximum and one minimum delay for every budgeted port bit, with
       ``-clock clk -reference_pin $reference_pin``.
   * - ``<unit>.nets``
     - One line per port bit: the pins at the other end of its net (unit
       port pins, or ``top:`` cells of ``yd_pf``), A and R at the driver
       (WC), kb, ka and f, t, the unit's allowance and its margin over the
       unit's own delay, the BC earliest arrival E, the promise P, the
       receiver's earliest arrival, the class of its earliest paths
       (``only`` or ``first`` through a port, or ``-``), and the BC hold
       spare (the block's hold slack less the skew charged on the net,
       which the receiving unit must make up with delay when it is
       negative).
   * - ``pairs.nets``
     - Every pair of a driving and a receiving unit pin on one net, with kb,
       ka, f and t of the driver, both allowances, their sum with S and W,
       E, P, the receiver's earliest arrival and the class of the driver's
       earliest paths.
   * - ``ports_WC.txt``, ``ports_BC.txt``
     - The figures that OpenSTA read for every port bit at each corner, with
       kb, ka and f in the WC file. ``sta_WC.log`` and ``sta_BC.log`` hold
       the runs.
   * - ``netlist.txt``
     - The netlist that the budgets were taken from.

``make pnr`` of a unit takes ``<unit>.sdc`` from ``YD_BUDGET_DIR``
(``build/budget`` by default) and stops when the file is missing, is older
than the hierarchical netlist, or was written from another netlist. It
copies the file into its work folder as ``port_budget.sdc`` and passes it
in ``YD_PORT_BUDGET``, which ``syn/constraint.sdc`` sources after its own
port delays in a unit build only. The sign-off run of ``make pnr``
(``syn/run_units.sh``) runs ``make budget`` once and then every unit build,
largest first by the standard cells that ``syn/unit_builds.py`` counts, as
described under Unit-by-unit sign-off.

The figures below come from ``make budget`` on the hierarchical netlist of
``make synth`` of the sign-off tree (Unit-by-unit sign-off), which keeps all
15 unit builds, as the first step of its ``make pnr``. With C charged on
every crossing and RHO at 80 ps, the tightest nets keep 25.0 ps of slack,
so every net has room.

.. list-table:: Budget of the hierarchical netlist of the sign-off tree
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Net arcs between units charged with C
     - 9,928, from 1,986 drivers
   * - RHO used
     - 80 ps
   * - Budgeted port bits
     - 4,079
   * - Pairs of a driving and a receiving unit pin on one net
     - 2,253
   * - Crossing counts (kb, ka) of the output bits
     - (0, 3) 618, (0, 1) 493, (0, 2) 474, (1, 1) 194, (1, 2) 19, (2, 1) 14,
       (3, 1) 8, (2, 2) 3, (0, 4) 2, (1, 3) 1. At most 4 crossings on one
       path.
   * - Tightest bits (R - A at the driver)
     - +25.0 ps, on the loop from the queue's ``drop_armed_o`` through the
       sandbox's filter compare to its ``survivor_valid_o``, back into the
       queue's ``push_valid_i`` and on to ``evt_queue_drop_o[3]`` and the
       event counters' ``strobes_i[28]`` in ``yd_regs``
   * - Smallest driving allowance over own delay
     - 6.2 ps, at ``drop_armed_o`` of ``yd_pf_queue`` (allowance 1,280.0 ps,
       from ``pf_ready_i`` at the block's 1,000 ps input delay)
   * - Smallest receiving allowance over own delay
     - 86.2 ps, at the register block's ``strobes_i[28]`` (allowance
       298.3 ps)
   * - Maximum input delays
     - 368.3 to 2,847.8 ps (minimum -34.2 to +142.7 ps)
   * - Maximum output delays
     - 377.2 to 2,856.7 ps (minimum -182.7 to +1.3 ps)
   * - Input bits whose BC hold slack in the block is less than S
     - 797. Each receiving unit must add that delay in its own build.

The budget times the block with the nets between units unloaded, while
every unit build loads its outputs with 18 fF, so a driving allowance holds
no time of its own for the output buffer that the load needs. The reserve
RHO and the driver's share of the slack must cover it. A run that loaded
every net between units with 18 fF in the block timing was tried and
dropped: the synthesized netlist drives those nets from small gates without
the buffer that a unit build adds, so the load cost about 100 ps per
crossing and left 60 port bits without room at any reserve.

The hierarchical run of ``make synth`` maps every unit anew whenever any
part of the RTL changes, so the figures move between runs even for units
whose RTL is the same. On the tree before the allocation table's lookup
output was narrowed, with the same queue, sandbox and register RTL, the
loop above kept 241.7 ps of slack and ``yd_pf_queue`` had 5,816 standard
cells, against 25.0 ps and 5,696 on the sign-off tree. A unit layout
therefore holds only for the budget and netlist that it was made with.

The own delay of a receiving pin is here the cycle less the earliest
required time at its loads inside the unit, which already holds the C of
any later crossing.

One unit was laid out to clock tree synthesis with an earlier budget, with
the boundary time halfway between A and R and the nets between units
unloaded (``YD_TOP=yd_epoch_eval YD_PNR_TARGET=cts NUM_CORES=2 make pnr``). Its
reference pin is ``busy_q$_DFF_PN0_/CLK``, and ``4_cts.sdc`` carries the
budget. Clock tree synthesis found no setup violation and inserted 126
hold buffers, after which hold met the 20 ps margin (+20.06 ps at WC).

.. list-table:: Path from ``kill_i[16]`` to ``result_next_valid_o`` in ``yd_epoch_eval``
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Earlier split rule
     - Boundary times
   * - Input delay of ``kill_i[16]``
     - 2,567.0 ps
     - 2,016.0 ps
   * - Driving allowance of ``result_next_valid_o``
     - 2,660.2 ps
     - 2,207.8 ps
   * - Time left inside the unit
     - 93.2 ps
     - 191.8 ps
   * - Path through the unit after clock tree synthesis
     - 143.7 ps
     - 183.3 ps, of which 29.0 ps is a hold buffer
   * - Setup slack at WC after clock tree synthesis
     - -50.5 ps
     - +8.50 ps, the worst of the unit

In the block the same path takes at most 133.0 ps inside the unit (the
arrival at the driver of ``result_next_valid_o`` less that of ``kill_i[16]``
and less C). The unit build adds an input and an output buffer and the hold buffer that keeps the
output from arriving before its promised BC earliest arrival, so it used
about 50 ps more than its synthesized delay, and 8.5 ps of the room is left
before routing.

Structural checks
-----------------

``make elab`` reads the synthesis build in Yosys (``syn/elab.ys``), fails on
a latch or on any problem that ``check`` finds, and then checks two rules
that the timing constraints rely on. The design is first mapped to
single-bit cells and wires, with a buffer on every direct connection of two
wires, so that a selection follows each bit and each wire. The target fails
when either selection is not empty, and Yosys prints the objects it holds.

.. list-table:: Checks of ``syn/elab.ys``
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - How it is checked
   * - Every clock gate is clocked by ``clk_i``
     - ``select -assert-none`` over the ``ICGx1_ASAP7_75t_R`` cells that do
       not have the wire ``clk_i`` on their ``CLK`` pin. A gate clocked by
       another gate's ``GCLK``, by an inverted clock or by any other net is
       listed. The script also requires at least one gate.
   * - No combinational path from an input port of ``yd_pf`` to an output
       port
     - The flops, latches, register file macros and clock gates are deleted,
       and ``select -assert-none`` over the output ports in the output cone
       of the input ports (``i:* %co* o:* %i``) lists every output that an
       input still reaches.

Counted with ``select -count`` on this tree, the design holds 306 clock
gates, all on ``clk_i``, and the output cone of the input ports holds 22,571
objects and none of the 619 output bits. The script was also run on scratch
copies of the RTL with one fault each, and it failed on every copy: a gate of
``yd_epoch_eval`` clocked by another gate's output, the same gate clocked by
``~clk_i``, ``md_rsp_ready_o`` driven through logic from ``md_rsp_valid_i``,
and ``md_rsp_ready_o`` wired to ``md_req_ready_i``.

Synthesis results
-----------------

The synthesis figures of the whole block come from the flat run of
``make synth`` on this tree, with the clock tree of one gate level, the
registered port boundary and the sandbox orders of the issue handshake and
the queue drop.

.. list-table:: Cells of the flat netlist (``make synth``)
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Count
     - Note
   * - Standard cells
     - 57,746
     - The target is at most 60,000. The tree before the sandbox order
       change gave 58,461.
   * - Register file macros
     - 46
     - 11 ``fakeregfile_32x46``, 30 ``fakeregfile_64x64``, 5
       ``fakeregfile_128x64``
   * - Flops
     - 10,727
     - 2,944 ``DFFASRHQNx1`` with reset, 7,783 ``DFFHQx4`` without
   * - Clock gates
     - 306
     - ``ICGx1``, every one clocked by ``clk_i`` (``make elab``)
   * - Buffers
     - 4,512
     - 4,446 of them ``BUFx2``
   * - Standard cells after the floorplan step
     - 57,476
     - Release 1.0 netlist before this change (55,839 cells): 4,445 buffers
       removed and 6,084 tie cells added (``make pnr``, ``2_1_floorplan``
       metrics). Not taken again for this netlist.

Synthesis with parity
~~~~~~~~~~~~~~~~~~~~~

The figures above are those of the tree without parity, on which the unit
layouts below were run. With parity on every register-file table,
``make synth`` gives 66,590 standard cells in the flat run, 590 over the
limit of 66,000 for the block with parity (see the known issues), with 67
register file macros, 11,230 flops, 338 clock gates and 5,533 buffers, and a
worst setup slack at WC of +635.5 ps before placement, +855.7 ps register
to register. Before the queue's release and the parity reports were
changed to cut the chain between units, the same run gave 65,535.
Parity bits go into spare columns where a table leaves them, and the tables
whose data fill their macros take the added macros below, 22 in all.

.. list-table:: Register file macros added for parity
   :header-rows: 1
   :widths: 30 14 56

   * - Table
     - Added
     - Reason
   * - Sample counts
     - 6 x 64x64
     - Four pairs of 8-bit counts fill all 64 columns of each copy.
   * - Counts waiting for evaluation
     - 1 x 64x64
     - Same word as the sample counts.
   * - Pattern history rows
     - 4 x 128x64
     - 32 two-bit counters fill all 64 columns.
   * - Spatial training words
     - 1 x 32x46
     - PC hash, trigger and footprint fill all 46 columns.
   * - Metadata cache pairs
     - 8 x 64x64
     - A pair fills all 64 columns.
   * - Written-line map
     - 1 x 64x64
     - One bit per line fills all 64 columns.
   * - Previous keys
     - 1 x 64x64
     - PC tag and key fill all 64 columns.

Unit builds
~~~~~~~~~~~

Past 40,000 cells the requirements allow the block to be signed off unit by
unit, and ``yd_pf`` is signed off that way. Each unit build is laid out alone
with ``YD_TOP=<unit> make pnr`` from the same ``syn/config.mk`` and
``syn/constraint.sdc``, and ``make assemble`` then times the paths between
them. The builds are listed once, with their instance in ``yd_pf``, in
``syn/unit_builds.txt``, which the flow configuration and the scripts read.

.. list-table:: Unit builds
   :header-rows: 1
   :widths: 50 50

   * - Build
     - Instance
   * - ``yd_intake``, ``yd_alloc_table``, ``yd_sample_table``,
       ``yd_epoch_eval``, ``yd_stream_engine``, ``yd_stride_engine``,
       ``yd_spatial_engine``, ``yd_temporal_engine``, ``yd_cand_merge``,
       ``yd_sandbox``, ``yd_pf_queue``, ``yd_throttle``, ``yd_regs``,
       ``yd_flush_ctrl``, ``yd_reset_sync``
     - ``u_`` and the name without ``yd_`` (``u_intake`` and so on)

``yd_pf`` must hold these 15 instances and nothing else, so that every cell
of the block is laid out in exactly one build.

In the hierarchical run of ``make synth``, ``syn/config.mk`` sets
``SYNTH_KEEP_MODULES`` to the modules of the builds and
``SYNTH_MINIMUM_KEEP_SIZE`` to 100,000,000, far above the block, so that the
flow keeps exactly these modules and flattens everything below and beside
them. The slang front end names the module of each instance
``<module>$yd_pf.<instance>`` (``yd_intake$yd_pf.u_intake``), and the keep
list uses those names. Neither setting reaches the flat run, whose netlist
does not change.

``syn/unit_builds.py`` reads the hierarchical netlist, walks every leaf cell
from ``yd_pf`` and counts the standard cells and macros of each build. It
fails when a build is missing or empty, when a leaf cell lies in no build
(a cell directly in ``yd_pf`` counts as in no build) or in two, and on a
line of the netlist that it does not parse. ``make synth`` runs it last, and
``make assemble`` runs it first.

.. list-table:: Cells per unit build, hierarchical run of ``make synth`` on this tree
   :header-rows: 1
   :widths: 40 20 20

   * - Build
     - Standard cells
     - Macros
   * - ``yd_temporal_engine``
     - 9,087
     - 12
   * - ``yd_sample_table``
     - 7,442
     - 8
   * - ``yd_spatial_engine``
     - 7,414
     - 5
   * - ``yd_alloc_table``
     - 6,741
     - 4
   * - ``yd_sandbox``
     - 6,349
     - 9
   * - ``yd_pf_queue``
     - 4,674
     - 3
   * - ``yd_stream_engine``
     - 4,527
     - 1
   * - ``yd_cand_merge``
     - 3,603
     - 0
   * - ``yd_stride_engine``
     - 3,512
     - 3
   * - ``yd_regs``
     - 3,333
     - 1
   * - ``yd_intake``
     - 2,329
     - 0
   * - ``yd_throttle``
     - 1,460
     - 0
   * - ``yd_epoch_eval``
     - 1,252
     - 0
   * - ``yd_flush_ctrl``
     - 37
     - 0
   * - ``yd_reset_sync``
     - 7
     - 0
   * - In the builds
     - 61,767
     - 46
   * - Directly in ``yd_pf``, in no build
     - 0
     - 0

Each figure equals the module's count in the flow's ``synth_stat.txt`` of
the same run, less its macros. Every cell is in exactly one build, so the
check passes. Each build is optimized alone, so the 61,767 cells of the
hierarchical run are 3,741 more than the flat netlist of 58,026, whose count
binds.

The ``BUFx2`` cells are the fanout trees that ABC builds in the ``buffer``
steps of the flow's mapping script (``abc_speed.script``). In the 85,052-cell
netlist before the area work, 6,553 of its 8,796 ``BUFx2`` drove exactly ten
loads and 4,051 were driven by another ``BUFx2``.

The floorplan step first gives every constant pin its own tie cell, which
adds 5,611 ``TIEHIx1`` and 473 ``TIELOx1`` cells. Most ``TIEHIx1`` cells hold
the unused set pin of a ``DFFASRHQNx1`` flop or a write mask bit of a
register file macro. It then removes every buffer of synthesis. The memory of
the layout follows the instance count that this step leaves, 57,476 standard
cells and 46 macros. The flow's floorplan target alone shows the count::

    YD_PNR_TARGET=floorplan YD_PNR_WORK=build/floorplan/yd_pf make pnr

Place and route
---------------

``make pnr``, run after ``make synth``, is the layout sign-off. The block
is about 65,500 standard cells, and a detailed route of the whole block needs
more than the machine's 24 GB and many hours, so the release is signed off
unit by unit, as the requirements allow past 40,000 cells. Every unit build
is laid out alone from the one ``syn/config.mk`` and ``syn/constraint.sdc``.
``make pnr`` runs three steps in order:

1. ``make budget`` writes the port budget of every unit build from the
   hierarchical ``make synth`` netlist (Port budgets of a unit build).
2. Every unit build of ``syn/unit_builds.txt`` is laid out with its budget,
   largest first, ``YD_PNR_PARALLEL`` at a time with two threads each, in
   ``build/pnr/<unit>`` with its log in ``pnr.log``.
3. ``make assemble`` times the paths between the routed units (Assembled
   timing check).

Every unit is laid out even when the budget fails. The run then prints one
verdict line for the budget, one for every unit and one for the assembled
check, and it fails when any of them fails. A unit passes only when its run
ended with status 0, its sign-off report passed and it wrote
``yd_reference.txt``, so a run that crashed or was killed counts as failed.
Without the ``make synth`` netlist the run lays out nothing and fails.
``make pnr-units`` is another name for the same run.

Each unit starts from empty flow folders. The flow reruns a step only when
a file that it tracks has changed. The port budget is read inside the
constraints and is not tracked, so a layout left from an earlier budget
would otherwise be reported again.

.. list-table:: Settings of the sign-off run
   :header-rows: 1
   :widths: 24 20 56

   * - Variable
     - Default
     - Effect
   * - ``YD_PNR_PARALLEL``
     - 4
     - Unit layouts at a time, each with ``NUM_CORES=2``
   * - ``YD_PNR_REUSE``
     - 0
     - At 1, a unit whose layout passed in an earlier sign-off run is kept
       when its budget file, the ``make synth`` netlist, the RTL and the
       flow files (``syn/config.mk``, ``syn/constraint.sdc``,
       ``syn/report_corners.tcl``, ``syn/macro_corners.py`` and
       ``syn/run_pnr.sh``) are unchanged. Its report is read again, and the
       unit is laid out again unless that report passes. The run names the
       reused units, and their verdict lines say so.
   * - ``YD_PNR_ROOT``
     - ``build/pnr``
     - Folder of the unit layouts
   * - ``YD_ASSEMBLE_WORK``
     - ``build/assemble``
     - Folder of the assembled check
   * - ``YD_SYN_WORK``, ``YD_BUDGET_DIR``
     - ``build/syn``, ``build/budget``
     - Folders of ``make synth`` and ``make budget``
   * - ``YD_PNR_UNITS``
     - all units
     - Development run on the listed units, with a partial assembled check.
       Its pass is marked as not a sign-off.

A layout is marked for reuse only when it passed and its inputs did not
change while it ran. Any later run of ``syn/run_pnr.sh`` in the same folder
removes that mark.

``YD_TOP=<unit> make pnr`` builds one unit alone with its budget from
``make budget``, and ``YD_TOP=yd_pf make pnr`` builds the whole block.
Neither is the sign-off. Both run the stock flow with ``make -C $FLOW_HOME
DESIGN_CONFIG=syn/config.mk WORK_HOME=build/pnr/<top>`` and its ``finish``
target, then the report script. ``YD_PNR_TARGET`` stops at another flow
target, ``YD_PNR_WORK`` moves the work folder, and ``YD_PNR_CLEAN=1`` clears
the flow's folders first. The sign-off refuses these settings.

Every file of a run, the flow's logs, objects, reports and results included,
is written in its work folder, and ``syn/run_pnr.sh`` locks the folder for
the length of the run. A second run on the same folder stops at once, so you
give two runs of one unit their own ``YD_PNR_WORK``. The settings of the run
(top, target, threads and commit) are kept in ``yd_run.txt`` in the folder.
A single build reruns only the flow steps whose tracked inputs changed since
the layout was made, so to report an existing layout you set
``YD_PNR_REPORT_ONLY=1``, which runs the report script alone.

Every step up to global routing of the whole block stays under 2.4 GB.
Detailed routing with six threads grew to 22.9 GB in its first iteration,
which is about the whole memory of a 24 GB machine, so a whole-block run
needs a swap area or a larger machine, and nothing else large beside it.
The block has not yet been laid out to the end with the constraints above.

Unit-by-unit sign-off
~~~~~~~~~~~~~~~~~~~~~

The release is to be signed off unit by unit, because a whole-block layout needs
more than a working session and the machine's whole memory in detailed
routing (see the whole-block runs below). Every leaf cell of the
hierarchical ``make synth`` netlist sits in exactly one of the 15 builds of
``syn/unit_builds.txt``, and each build is laid out alone from the one
``syn/config.mk`` and ``syn/constraint.sdc`` with its port budget. The only
settings that differ between builds are the fixed die of ``yd_flush_ctrl``
and ``yd_reset_sync`` and the row halo of ``yd_temporal_engine`` and
``yd_sandbox`` (Flow
configuration). ``make pnr`` lays out every build and then times every
path between the routed builds with ``make assemble``.

The third attempt ran on the tree with parity (commits ``96bdedc`` and, for
``yd_sandbox``, ``97336bb``, which moves that build to the 2 um row halo),
with the port drives and loads and the corner copies of the macro Liberty
files. Its RTL is the tree with parity before the mend of the temporal
engine's written-line map, so ``yd_temporal_engine`` was not
laid out in it. The budgets came from one ``make budget`` on the
hierarchical ``make synth`` netlist of that RTL (65,522 standard cells flat,
69,765 hierarchical). That run failed: 70 port bits of ``yd_pf_queue``,
``yd_sandbox``, ``yd_regs`` and ``yd_temporal_engine`` have no room for
their crossings at any reserve, the worst by 1,120.4 ps at
``u_sandbox/par_error_o[13]`` (see Known issues). The other 11 builds had
budgets with room on every net, RHO at 80 ps and 794 input bits that need
hold delay. The 14 builds were laid out five at a time with two threads
each (``YD_TOP=<unit> make pnr`` with that budget folder), and every one
routed with no unrouted net and no router DRC violation.

.. list-table:: Third attempt of the unit builds (``make pnr`` report of each)
   :header-rows: 1
   :widths: 22 14 16 16 32

   * - Build
     - Standard cells after routing
     - Worst setup slack, WC and BC
     - Worst hold slack, WC and BC
     - Result
   * - ``yd_sample_table``
     - 11,923
     - 10.16, 73.76 ps
     - 39.55, 10.00 ps
     - PASS
   * - ``yd_spatial_engine``
     - 10,203
     - 49.41, 104.86 ps
     - 14.26, -35.01 ps
     - FAIL, hold at BC on a port path
   * - ``yd_alloc_table``
     - 9,847
     - -141.87, 243.97 ps
     - 76.87, 9.83 ps
     - FAIL, setup at WC on port paths
   * - ``yd_sandbox``
     - 8,886
     - -17.10, 185.13 ps
     - 27.15, 11.74 ps
     - FAIL, budget without room; setup at WC on a port path
   * - ``yd_pf_queue``
     - 7,533
     - -610.23, -302.09 ps
     - 16.76, 19.97 ps
     - FAIL, budget without room
   * - ``yd_regs``
     - 5,748
     - -463.01, -238.40 ps
     - 24.11, 16.60 ps
     - FAIL, budget without room
   * - ``yd_stream_engine``
     - 5,508
     - 5.11, 61.06 ps
     - 10.76, -61.02 ps
     - FAIL, hold at BC on a port path
   * - ``yd_cand_merge``
     - 5,069
     - -38.87, 108.00 ps
     - 51.95, 6.43 ps
     - FAIL, setup at WC on port paths
   * - ``yd_stride_engine``
     - 5,000
     - 2.88, 78.52 ps
     - 30.85, -44.43 ps
     - FAIL, hold at BC on a port path
   * - ``yd_intake``
     - 3,185
     - 81.71, 205.89 ps
     - 25.68, 15.47 ps
     - PASS
   * - ``yd_throttle``
     - 1,724
     - -2.26, 93.29 ps
     - 35.99, -22.23 ps
     - FAIL, setup at WC and hold at BC on port paths
   * - ``yd_epoch_eval``
     - 1,673
     - 158.33, 285.28 ps
     - 29.75, 18.23 ps
     - PASS
   * - ``yd_flush_ctrl``
     - 77
     - -41.11, 57.40 ps
     - 41.44, 14.09 ps
     - FAIL, setup at WC on an output path
   * - ``yd_reset_sync``
     - 16
     - 1,839.71, 1,963.89 ps
     - 57.26, 20.86 ps
     - PASS
   * - ``yd_temporal_engine`` (commit ``2a11f93``)
     - 18,622
     - 30.01, 87.71 ps
     - 12.46, 4.56 ps
     - PASS, with a budget in which 13 of its port bits have no room

Five builds pass. Every other miss is on a path that ends at a port.

``yd_temporal_engine`` was laid out later in the same attempt, on commit
``2a11f93``, which holds the engine's written-line map, its marks and the
marks' and the record stage's holds on empty fills as they are now. Its
budget came from one ``make budget`` on the ``make synth`` netlist of that
commit (65,535 standard cells flat, 69,938 hierarchical). That run also
failed: 78 port bits of ``yd_pf_queue``, ``yd_sandbox``, ``yd_regs`` and
``yd_temporal_engine`` have no room, the worst by 1,110.0 ps at
``u_pf_queue/invalidate_valid_o``. The engine's own bits are 13 of
``par_error_o``, on the chain into PARITY_ERROR.COUNT, the worst with a
required time of 1,958.2 ps against an arrival of 2,315.6 ps. The engine's
run used four threads, took 45 minutes, and routed 19,867 nets with none
unrouted and no router DRC violation. Its report passes, but the nets
without room are not closed by that pass. A run at 40% utilization on an
earlier commit (``a0859d3``) stopped in macro placement (MPL-0040), and its
budget had the engine enable on a path into the tracker's fills, which the
next commit took out. A second run of ``2a11f93`` at 35% utilization, side
by side with the first, was killed for memory in detailed routing and is
not counted. The other 14 builds were not laid out again, because their RTL
did not change. The
hold misses of the three engines and the throttle are the double charge of
the skew that the second attempt found. The setup misses of the builds
with room end at output ports, which now carry 18 fF, and only the first
was traced. In ``yd_flush_ctrl``
the worst path runs from ``rst_ni`` (1,000 ps, as a reset bit without a
budget) to ``engine_clk_en_o[3]``, and its output buffer takes 35.3 ps to
drive the load. The budget's block timing gives the nets between units
their crossing delay but no load, so the driving allowance of such an output
holds no time for it. At its first try ``yd_sandbox`` stopped in detailed
placement at the 3 um row halo (DPL-0036, two flops not placed), and the run
above is the second, at 2 um.

The second attempt ran on commit ``6a7202a``, whose RTL is that of the
first attempt, with the same ``make synth`` netlist (58,026 standard cells
flat, 61,767 in the hierarchical run) and budgets from one ``make budget``
with the rules above: RHO of 80 ps, the promise of an output reached first
through a port taken at its block arrival less S (25 output bits with only
such paths and 19 with one first), and 832 input bits that need hold delay
in their unit. ``YD_PNR_PARALLEL=6 make pnr-units`` laid out every build,
largest first, six at a time with two threads each, beside 16 GB of swap.
No run was stopped or ran out of memory. ``yd_temporal_engine`` first
stopped in its clock tree step, where the legalizer could not place two
clock buffers with the rows cut 3 um from its macros (DPL-0036). It was run
again at once with the platform's 2 um (commit ``86c3ea6``, which changes
that setting alone), and that run is the one below.

.. list-table:: Second attempt of the unit builds (``make pnr`` report of each)
   :header-rows: 1
   :widths: 18 20 14 14 13 13 8

   * - Build
     - Standard cells after routing, unrouted nets, router DRC violations
     - Worst setup slack, WC and BC
     - Worst hold slack, WC and BC
     - Reference flop insertion, late, WC and BC
     - Clock-input latency that lines it up, WC and BC
     - Result
   * - ``yd_temporal_engine``
     - 15,432, 0, 0
     - 409.03, 574.62 ps
     - 32.53, 8.51 ps
     - 348.86, 201.85 ps
     - 0.00, 0.00 ps
     - PASS
   * - ``yd_sample_table``
     - 9,458, 0, 0
     - 8.16, 66.38 ps
     - 62.72, 5.96 ps
     - 302.81, 167.59 ps
     - 46.05, 34.26 ps
     - PASS
   * - ``yd_spatial_engine``
     - 8,981, 0, 0
     - 42.97, 225.47 ps
     - 33.23, 13.83 ps
     - 240.85, 129.68 ps
     - 108.01, 72.17 ps
     - PASS
   * - ``yd_alloc_table``
     - 10,448, 0, 0
     - -81.66, 103.02 ps
     - 68.76, -0.51 ps
     - 334.77, 178.07 ps
     - 14.09, 23.78 ps
     - FAIL
   * - ``yd_sandbox``
     - 8,371, 0, 0
     - 5.52, 225.86 ps
     - 34.54, 17.94 ps
     - 194.69, 115.54 ps
     - 154.17, 86.31 ps
     - PASS
   * - ``yd_pf_queue``
     - 5,672, 0, 0
     - 53.82, 196.63 ps
     - 47.80, 12.73 ps
     - 202.42, 111.29 ps
     - 146.44, 90.56 ps
     - PASS
   * - ``yd_stream_engine``
     - 5,665, 0, 0
     - 26.60, 116.09 ps
     - -6.67, -50.14 ps
     - 207.26, 108.73 ps
     - 141.60, 93.12 ps
     - FAIL
   * - ``yd_cand_merge``
     - 4,951, 0, 0
     - 13.84, 123.44 ps
     - 42.75, 5.80 ps
     - 222.28, 116.80 ps
     - 126.58, 85.05 ps
     - PASS
   * - ``yd_stride_engine``
     - 4,944, 0, 0
     - 10.47, 90.05 ps
     - 18.40, -51.09 ps
     - 214.55, 111.11 ps
     - 134.31, 90.74 ps
     - FAIL
   * - ``yd_regs``
     - 4,534, 0, 0
     - 202.79, 306.64 ps
     - 27.56, 13.77 ps
     - 191.92, 98.22 ps
     - 156.94, 103.63 ps
     - PASS
   * - ``yd_intake``
     - 3,247, 0, 0
     - 122.44, 319.04 ps
     - 25.63, 15.32 ps
     - 186.06, 95.28 ps
     - 162.80, 106.57 ps
     - PASS
   * - ``yd_throttle``
     - 1,820, 0, 0
     - 19.32, 101.85 ps
     - 57.09, 14.56 ps
     - 124.69, 57.69 ps
     - 224.17, 144.16 ps
     - PASS
   * - ``yd_epoch_eval``
     - 1,789, 0, 0
     - 11.23, 123.91 ps
     - 42.74, 15.59 ps
     - 175.80, 92.13 ps
     - 173.06, 109.72 ps
     - PASS
   * - ``yd_flush_ctrl``
     - 83, 0, 0
     - 11.66, 78.49 ps
     - 49.22, 18.14 ps
     - 59.42, 32.09 ps
     - 289.44, 169.76 ps
     - PASS
   * - ``yd_reset_sync``
     - 17, 0, 0
     - 1891.51, 1989.17 ps
     - 57.26, 20.86 ps
     - 57.08, 30.56 ps
     - 291.78, 171.29 ps
     - PASS

Every build routed with no unrouted net and no router DRC violation, and
``yd_pf_queue`` passed the power grid check with the rows cut as far as the
macro halo. The four output bits of the stream and stride engines that were
untimed in the first attempt are tied to a constant (``activity_o[3:2]`` and
``cand_o[14:13]``) and are now listed apart.

``yd_alloc_table`` misses setup at WC by 81.66 ps (863.47 ps in all) on the
paths from its demand input to the routing outputs (``lookup_route_o[19]``,
``[11]`` and ``[3]`` the worst), and hold at BC by 0.51 ps. These paths pass
through the unit without a flop, and the layout adds more to them than the
reserve of 80 ps that the budget gives such a segment over its synthesized
delay.

``yd_stream_engine`` and ``yd_stride_engine`` miss hold at BC by 50.14 and
51.09 ps, both on the path from ``lookup_train_i`` to ``activity_o[1]``,
which passes through the engine without a flop. The driver of
``lookup_train_i`` is a routing bit of the allocation table
(``lookup_route_o[7]`` and ``[15]``) whose earliest path enters that unit
through a port, so it promises its block arrival less S (70.8 - 50 ps), and
the engine takes S off that promise again (-29.2 ps). ``activity_o[1]`` is
reached first by a path from the engine's own flops, so it promises its
full block arrival (85.0 and 89.9 ps). The through path in the engine then
has to be 2 S slower than in the block, and the flow's hold repair stopped
at that bit, because the same path has only 26.60 ps of setup slack at WC
in the stream engine. The skew is charged twice on that path, once at each
crossing, although the data crosses from one launching flop to one
capturing flop. All three runs count as second attempts.

A third run of the two engines tried a later rule, in which every receiving
unit takes the block arrival less S (20.8 ps at ``lookup_train_i``), and the
sign-off report checks that the paths from the driving unit's own flops to
an output promised below their earliest arrival still arrive no earlier
than that arrival (commit ``2d18fe4``). Under that rule
``yd_stream_engine`` passed (worst hold slack 8.21 ps at BC) and
``yd_stride_engine`` missed hold at BC by 1.18 ps on the same path.
Reported again under that rule, the finished builds show its gap: in ``yd_intake`` the flop paths to ``demand_o[112]`` arrive
30.79 ps before their own block arrival, because its constraints carry only
the lower promise, which the flow repairs to, and in ``yd_sample_table`` no
flop path to ``dead_reset_o[16]`` was found among the first 2,000 paths.
The flow can only repair what the constraints carry, so the rule needs a
constraint on the flop-to-port paths of such outputs, which has not been
written, and it was not kept.

``make assemble`` needs every build to pass, so it was not run as a
sign-off. ``YD_ASSEMBLE_UNITS`` with the twelve builds that had passed when
it ran (every build but the two engines and the allocation table) timed the
810 net arcs between them in 66 s. No path failed: the worst setup slack was
+846.81 ps at WC and the worst hold slack +32.13 ps at BC (from
``u_sample_table`` to ``u_epoch_eval``). The run still failed its own check
that each reference flop sits where its unit report put it: in the
assembled run the reference flops arrive up to 20.33 ps earlier at WC
(``u_sandbox``, 174.36 against 194.69 ps) and 17.83 ps at BC, because the
``clk_i`` net into each unit is only partly annotated without a top-level
SPEF, so the clock-input latencies that line them up leave offsets of the
same size. That limit is listed in ``doc/known_issues.rst``.

The first attempt ran on the RTL of commit ``4fc6a5f``, with the
``make synth`` netlist of that RTL (58,026 standard cells flat) and its
budgets from one ``make budget`` (RHO of 40 ps, 822 input bits that need
hold delay in their unit). ``YD_PNR_PARALLEL=8 make pnr-units`` started the
eight largest builds. The other seven were started by hand with
``YD_TOP=<unit> NUM_CORES=2 make pnr`` while those ran, and the two smallest
again after their die was fixed, on commit ``4000550``, which changes
nothing but that die. The sample table's detailed routing was
killed once when the machine ran out of memory and was resumed from its
global routing. Builds that had not finished when the working time ran out
were stopped.

.. list-table:: First attempt of the unit builds (``make pnr`` report of each)
   :header-rows: 1
   :widths: 22 22 16 16 14 10

   * - Build
     - Standard cells after routing, unrouted nets, router DRC violations
     - Worst setup slack, WC and BC
     - Worst hold slack, WC and BC
     - Reference flop insertion, late, WC and BC
     - Result
   * - ``yd_temporal_engine``
     - killed by the machine running out of memory in detailed routing
     - no report
     - no report
     - no report
     - none
   * - ``yd_sample_table``
     - killed by the machine running out of memory in detailed routing, resumed, then stopped to free the machine
     - no report
     - no report
     - no report
     - none
   * - ``yd_spatial_engine``
     - stopped in detailed routing to free the machine
     - no report
     - no report
     - no report
     - none
   * - ``yd_alloc_table``
     - stopped in detailed routing to free the machine
     - no report
     - no report
     - no report
     - none
   * - ``yd_sandbox``
     - killed by the machine running out of memory in detailed routing
     - no report
     - no report
     - no report
     - none
   * - ``yd_pf_queue``
     - routed; the final report step stopped at PSM-0069 (VSS connectivity of the power grid check), so no sign-off report
     - no report
     - no report
     - no report
     - none
   * - ``yd_stream_engine``
     - 5,688, 0, 0
     - 3.34, 91.97 ps
     - 36.63, -14.91 ps
     - 207.48, 110.58 ps
     - FAIL
   * - ``yd_cand_merge``
     - stopped in detailed routing to free the machine
     - no report
     - no report
     - no report
     - none
   * - ``yd_stride_engine``
     - 5,070, 0, 0
     - -12.65, 58.50 ps
     - 22.51, -8.52 ps
     - 217.30, 112.64 ps
     - FAIL
   * - ``yd_regs``
     - 4,491, 0, 0
     - 230.77, 330.92 ps
     - 25.49, 14.51 ps
     - 190.34, 96.99 ps
     - PASS
   * - ``yd_intake``
     - 3,288, 0, 0
     - 29.66, 253.28 ps
     - 21.87, -7.35 ps
     - 185.67, 94.89 ps
     - FAIL
   * - ``yd_throttle``
     - 1,821, 0, 0
     - -12.31, 71.10 ps
     - 9.06, -36.22 ps
     - 126.12, 60.02 ps
     - FAIL
   * - ``yd_epoch_eval``
     - 1,788, 0, 0
     - 7.86, 108.75 ps
     - 44.04, 15.73 ps
     - 175.85, 92.13 ps
     - PASS
   * - ``yd_flush_ctrl``
     - 85, 0, 0
     - -5.26, 41.73 ps
     - -8.10, -36.01 ps
     - 59.48, 32.26 ps
     - FAIL
   * - ``yd_reset_sync``
     - 17, 0, 0
     - 1891.51, 1989.17 ps
     - 57.26, 20.86 ps
     - 57.08, 30.56 ps
     - PASS

In ``yd_throttle`` and ``yd_flush_ctrl`` the worst failing setup and hold
paths run from an input port to an output port through the unit without a
flop: the report gives the same worst figure for the input ports and for
the output ports, which only such a path can. The hold budget charges S on both sides of such a path, so the unit must
make it S slower than in the block, and the reserve of 40 ps does not cover
the wires and buffers that a small die adds between two edges. Both causes
are listed in ``doc/known_issues.rst``, with the change to the budget that
they need. ``yd_stream_engine``, ``yd_stride_engine`` and ``yd_intake``
failed the same way, by 14.91, 8.52 and 7.35 ps of hold at BC with the same
worst figure at an input and an output port, ``yd_stride_engine`` also by
12.65 ps of setup at WC, and four output bits of ``yd_stream_engine`` were
not timed, which the report counts as a failure. ``yd_pf_queue`` routed, but the flow's final report step
stopped at PSM-0069, the connectivity check of VSS in the power grid
analysis, so it has no sign-off report, and its run counts as its first
attempt. The builds that were killed or stopped had not failed a check of
their own, so their runs are not counted as attempts.

The reference flops and their insertion delays are given in the
table, but no clock-input latency has been set from them, because
``make assemble`` needs every build routed and passing.

First whole-block run with the reference-pin port model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One run of ``make pnr`` (``NUM_CORES=6``) was made on the tree of commit
``30b0ea5``, whose SDC picks the same reference pin as the committed one
(``u_intake.flush_asid_o[0]$_DFF_P_/CLK``, a flop of the record register)
and whose RTL is the tree before the sandbox order changes. The flow's clock
tree options were its defaults. The run went through clock tree synthesis
and global routing with no setup violation and hold repaired to the 20 ps
margin. It was stopped in the pin access of detailed routing, 66 minutes
after clock tree synthesis began, because the machine was needed for the
other checks, so it is neither a pass nor a miss of the sign-off.

.. list-table:: Whole-block run (``make pnr``), by step
   :header-rows: 1
   :widths: 24 76

   * - Step
     - Result
   * - Synthesis to placement
     - 58,507 cells in the flow's synthesis report (macros included). The
       steps took 51 minutes on a machine shared with other builds, the
       longest global placement (23 minutes, 1.4 GB).
   * - Clock tree synthesis
     - 1,819 clock buffers under 306 clock gates. Sinks from 540.22 to
       751.57 ps at WC (211.35 ps skew) and from 351.03 to 514.21 ps at BC
       (163.17 ps), on placement parasitics. Before repair, 3,326 endpoints
       were short of hold, the worst by 79.2 ps (``md_req_o[72]``, most of
       them metadata request outputs), with no setup violation. Hold repair
       inserted 8,941 buffers, within the flow's limit, and ended at the
       20 ps margin. 16 minutes, 1.3 GB.
   * - Global routing
     - 78,204 nets routed with no overflow after 7 extra iterations.
       777 endpoints short of hold on the routed estimates (worst 63.9 ps,
       at a write address pin of the temporal engine's written-line map),
       repaired with 920 buffers to the 20 ps margin. No setup violation
       (worst setup slack +245.4 ps at WC). No antenna violation. 47
       minutes, of which 22 for pin access, 2.4 GB.
   * - Detailed routing
     - Stopped in pin access, before the first routing iteration.

The tree figures come from ``report_clock_latency`` at both corners on the
placement parasitics after clock tree synthesis, the same in the clock tree
pass with timing repair skipped as in the full run.

Second whole-block run
~~~~~~~~~~~~~~~~~~~~~~

The second run of ``make pnr`` (``NUM_CORES=6``, on six cores of eight) was
made on the tree of commit ``33efeb3`` with ``MACRO_PLACE_HALO`` at 3 3.
Its RTL is the current one except for comments. With the halo at 2 2 the
power grid step stopped on a 1.8 um channel on M2 that it could not repair
(PDN-0179), after a macro placement that differed from that of the first
run, and the halo was widened for that reason. The reference pin and the
clock tree options were those of the first run.

.. list-table:: Second whole-block run (``make pnr``), by step
   :header-rows: 1
   :widths: 24 76

   * - Step
     - Result
   * - Synthesis to placement
     - 57,792 cells in the flow's synthesis report. The step logs add up to
       27 minutes, of which 7 for global placement (1.4 GB).
   * - Clock tree synthesis
     - No setup violation before repair (worst setup slack +381.9 ps at
       WC). 2,359 endpoints short of hold, the worst by 104.8 ps at the
       temporal engine's response register, repaired with 1,853 buffers to
       the 20 ps margin. 8 minutes, 1.3 GB.
   * - Global routing
     - 74,990 nets routed with no overflow after 3 extra iterations, 754 mm
       of wire. 1,040 endpoints short of hold on the routed estimates,
       repaired with 1,502 buffers, after which the worst hold slack was
       +17.0 ps and the worst setup slack +304.8 ps. No antenna violation.
       37 minutes, 2.4 GB.
   * - Detailed routing
     - Pin access in 11 minutes. The first routing iteration took 91
       minutes and left 23,769 violations (most of them end-of-line
       keep-out, shorts and spacing on M2 and M3), with a peak of 22.9 GB.
       The second iteration reached 10% in 9 minutes. The run was stopped
       there, 2 hours after detailed routing began, because it could not
       finish within the working time, and the machine was needed for the
       eight-core run of ``.ci/run``.

The slack figures of this table are the flow's own step reports at WC.
The sign-off report was not run, because the layout did not finish.

Clock tree passes of the whole block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The placement of that run was copied and its clock tree step rerun alone
with timing repair skipped (the flow's ``cts`` target with
``SKIP_CTS_REPAIR_TIMING=1``), once per setting. Each pass was measured with
``report_clock_latency`` at both corners on placement parasitics. The aim
was about 100 ps of skew at WC, and no setting reached it.

.. list-table:: Clock tree passes of ``yd_pf`` (sink insertion delay in ps)
   :header-rows: 1
   :widths: 40 20 20 10 10

   * - Setting
     - WC min to max (skew)
     - BC min to max (skew)
     - Clock buffers
     - Pass (s)
   * - Flow defaults
     - 540.22 to 751.57 (211.35)
     - 351.03 to 514.21 (163.17)
     - 1,819
     - 720
   * - ``-macro_clustering_size 2``
     - 539.13 to 746.20 (207.07)
     - 356.01 to 514.01 (158.00)
     - 1,934
     - 206
   * - ``-macro_clustering_max_diameter 20``
     - 570.40 to 808.51 (238.11)
     - 373.37 to 580.59 (207.22)
     - 1,825
     - 525
   * - ``CTS_BUF_LIST`` of ``BUFx8``, ``BUFx12f`` and ``BUFx16f``
     - 494.45 to 735.84 (241.39)
     - 320.07 to 498.51 (178.45)
     - 1,846
     - 588
   * - ``CTS_CLUSTER_SIZE`` 30, ``CTS_CLUSTER_DIAMETER`` 100
     - 531.19 to 746.94 (215.75)
     - 350.04 to 512.74 (162.69)
     - 1,690
     - 789
   * - ``-sink_clustering_enable`` alone (no ``-repair_clock_nets``)
     - 592.95 to 803.69 (210.74)
     - 398.52 to 563.97 (165.45)
     - 1,818
     - 797
   * - ``-no_insertion_delay``, with or without ``-balance_levels``
     - 444.46 to 854.05 (409.58)
     - 303.13 to 661.32 (358.19)
     - 1,654
     - 494
   * - ``-macro_clustering_size 1``, with or without a 20 um diameter
     - the tool crashed (segmentation fault)
     -
     -
     - 32

With the defaults, clock tree synthesis builds one tree for the 2,964
ungated flops and one for the macro clock pins and the 306 clock gates, and
then balances the gated branches with delay buffers. The ungated flops alone
spread from 592 to 744 ps at WC, so much of the skew lies in the main tree
itself and not only between gated and ungated sinks. Alone, ``yd_intake``,
``yd_cand_merge`` and ``yd_stride_engine`` reached 50, 35 and 72 ps of skew
at WC with the defaults. No gate was resized or split, and
``syn/config.mk`` sets no clock tree option, because none of the settings
above improved on the defaults by more than 5 ps.

Whole-block attempts with the earlier port model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two attempts were made after the clock tree was rebuilt with one gate
level, with the earlier port model, in which every port was timed against a
virtual clock with an early and a late source latency.

.. list-table:: Whole-block attempts (``make pnr``)
   :header-rows: 1
   :widths: 30 35 35

   * - Figure
     - Attempt 1
     - Attempt 2
   * - Port clock source latencies (early, late)
     - 70 ps, 450 ps
     - 300 ps, 800 ps
   * - Cells after synthesis (flow's report, macros included)
     - 58,507
     - 58,507
   * - Clock tree after clock tree synthesis, WC
     - 503.1 to 740.5 ps (237.4 ps skew)
     - Not measured (the step stopped before it wrote the tree)
   * - Clock tree after clock tree synthesis, BC
     - 338.5 to 510.6 ps (172.2 ps skew)
     - Not measured
   * - Outcome
     - Stopped in clock tree synthesis. 4,730 endpoints short of hold, the
       worst by 578.5 ps (the metadata response register), and hold repair
       reached the flow's buffer limit (RSZ-0060) after 14,198 buffers.
       The worst hold slack after repair was -268.7 ps (total -113,219 ps).
       No setup violation.
     - Stopped in clock tree synthesis. 3,553 endpoints short of hold, the
       worst by 459.4 ps (total -305,587 ps), and hold repair reached the
       flow's buffer limit after 14,198 buffers with -245.8 ps left (total
       -134,014 ps). No setup violation.

Attempt 1 ran on the tree before the last collision fixes of the spatial,
stride and stream engines, and attempt 2 on the tree of ``make synth``
above. The tree figures of attempt 1 come from a copy of its placement with the
clock tree step rerun without timing repair (``SKIP_CTS_REPAIR_TIMING=1``)
and reported with ``report_clock_latency`` at both corners on placement
parasitics. ``doc/known_issues.rst`` gives the cause and the next step.

Sign-off report
~~~~~~~~~~~~~~~

``syn/report_pnr.py`` reads the flow's reports and prints the figures below.
Most of them come from ``6_yd_signoff.rpt``, which ``syn/report_corners.tcl``
writes in the flow's final report step with OpenSTA on the routed
parasitics. The script exits non-zero when a report, a section, a figure or
a corner is missing or a line does not parse, and when a figure is out of
bounds.

.. list-table:: Figures of the sign-off report
   :header-rows: 1
   :widths: 30 40 30

   * - Figure
     - Source
     - Fails when
   * - Standard cells, macros, die area
     - Checked against the flow's ``6_report.json``
     - zero, or the two sources differ
   * - Nets routed and unrouted
     - Signal nets of two or more pins with and without wires
     - any net unrouted
   * - Router DRC violations
     - The last count of ``5_2_route.log``, checked against
       ``5_route_drc.rpt``
     - any violation, or the two sources differ
   * - Worst and total setup and hold slack, WC and BC
     - OpenSTA per corner
     - any negative slack
   * - Clock gate setup and hold, WC and BC
     - The timed paths to each ``ENA`` pin and their worst slack
     - an enable without a timed path, or a negative slack
   * - Data port bits
     - Every input bit except ``clk_i``, ``test_en_i`` and, in ``yd_pf``,
       ``rst_ni``, and every output bit
     -
   * - Output bits tied to a constant
     - Outputs whose net is driven by a ``TIEHI`` or ``TIELO`` cell in the
       routed netlist. They have no path to time and are listed apart.
     - the list and its count disagree
   * - Port setup and hold, WC and BC
     - The timed paths from each data input bit and to each output bit that
       is not tied (``find_timing_paths``), with their count and worst
       slack
     - a bit without a timed path, or a negative slack
   * - Input drive, WC and BC
     - The slew at every input port but ``clk_i`` (``report_slews``), and
       that of the first data input
     - an input with a slew of zero, which has no drive
   * - Output load
     - The external pin and wire capacitance of every output port, minimum
       and maximum, and that of the first output
     - an output without a load
   * - Macro clock-to-data delay, WC and BC
     - The delay of the ``rclk`` to ``rdata_out[0]`` arc of every register
       file macro (``report_dcalc``), and that of the first macro
     - a macro with the same delay at both corners, which is timed from the
       typical file, or a WC delay not above the BC delay
   * - Reference pin of the port delays
     - Read back from the constraints in force (``write_sdc`` to
       ``6_yd_constraints.sdc``)
     - none, or more than one
   * - Reference cell, the instance and library cell of that pin
     - The routed netlist
     - not found
   * - Shortest and longest sink insertion delay of ``clk``, with the sink
       of each, and their difference (skew), WC and BC
     - ``report_clock_latency`` on the rising edge at every flop and macro
       clock pin
     - the three figures disagree
   * - Clock insertion delay of the reference pin, early and late, WC and
       BC
     - ``report_arrival`` on the rising edge
     - no arrival

Standard cells exclude the tap and filler cells, which are counted apart.

When every check passes, the script writes ``yd_reference.txt`` beside the
flow's reports (``reports/asap7/<top>/base``) for the assembled check. It
removes the file first, so a unit whose report fails has none.

.. list-table:: Lines of ``yd_reference.txt``
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Content
   * - ``design <top>``
     - The build
   * - ``reference_pin <pin>``
     - The reference pin, named inside the build
   * - ``reference_cell <instance> <cell>``
     - Its instance and library cell
   * - ``insertion <corner> <early> <late>``
     - Its rising clock arrival in ps, one line for WC and one for BC
   * - ``end``
     - Closes the file

Unit runs with the current constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two small units were laid out alone with the constraints above, one at a
time with two threads on a shared machine, and both passed the sign-off
report.

.. list-table:: ``YD_TOP=<unit> make pnr`` with port delays from a reference pin
   :header-rows: 1
   :widths: 30 35 35

   * - Figure
     - ``yd_flush_ctrl``
     - ``yd_epoch_eval``
   * - Standard cells after routing, die
     - 49, 5.2 x 5.2 um
     - 1,781, 23.9 x 23.9 um
   * - Nets routed, unrouted, router DRC violations
     - 56, 0, 0
     - 1,874, 0, 0
   * - Reference pin
     - ``state_q[1]$_DFFE_PN0P_/CLK``
     - ``result_valid_q$_DFF_PN0_/CLK``
   * - Data port bits, each timed for setup and hold at WC and BC
     - 9 (7 in, 2 out)
     - 140 (107 in, 33 out)
   * - Input bits without a load
     - 0
     - 71 (61 of ``cfg_i``, 10 of ``kill_i``)
   * - Worst setup slack, WC and BC
     - +1,860.07 ps, +1,976.82 ps
     - +875.70 ps, +985.41 ps
   * - Worst hold slack, WC and BC
     - +51.47 ps, +21.06 ps
     - +53.94 ps, +16.60 ps
   * - Worst port hold slack at BC, inputs and outputs
     - +21.06 ps, +21.30 ps
     - +20.81 ps, +16.60 ps
   * - Clock gates, worst setup and hold slack (WC, BC)
     - none
     - 4 timed, +1,800.35 and +193.78 ps (WC), +1,941.67 and +86.81 ps (BC)
   * - Clock tree at WC, reference arrival (early, late)
     - 47.33 to 51.01 ps, 47.33 and 50.57 ps
     - 148.20 to 180.60 ps, 173.24 and 175.84 ps
   * - Clock tree at BC, reference arrival (early, late)
     - 23.56 to 25.02 ps, 23.56 and 24.89 ps
     - 75.89 to 92.31 ps, 90.95 and 92.12 ps
   * - Flow run time
     - 174 s
     - 1,601 s

In both runs every written constraint file, from ``1_synth.sdc`` to
``6_final.sdc``, kept the reference pin on every port delay. After clock tree
synthesis OpenSTA launched the inputs and captured the outputs at the
propagated clock arrival at that pin. The report was also run on copies of
the ``yd_flush_ctrl`` reports with one fault each, and it failed on every
copy: the BC corner removed, one port bit fewer timed, an unparsed line, the
reference pin removed, a port section removed, and, with the final report
step rerun on the changed constraints, the delays of ``flush_req_i`` removed
and every port delay moved to a virtual clock with the same reference pin.
In the last copy no port was timed, and the worst slack was still positive
at both corners.

Earlier unit runs
~~~~~~~~~~~~~~~~~

The unit runs below were made with earlier port constraints, first against
the ideal clock and then against a virtual port clock whose early and late
source latencies were set for each run to enclose the unit's tree. Their
port checks do not carry over to the constraints above, and none of them
has been repeated. Two units were placed and routed alone with
``YD_TOP=<unit> make pnr``, one at a time, and both passed the sign-off
report of the time.

.. list-table:: Unit layouts (``YD_TOP=<unit> make pnr``)
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - ``yd_epoch_eval``
     - ``yd_intake``
   * - Standard cells after synthesis
     - 1,651
     - 2,390
   * - Standard cells after routing (without taps and fillers)
     - 1,804
     - 3,166
   * - Die
     - 25.3 x 25.3 um
     - 38.8 x 38.8 um
   * - Nets routed, unrouted
     - 1,897, 0
     - 3,227, 0
   * - Router DRC violations
     - 0
     - 0
   * - Setup slack WC, worst and total
     - +1,100.27 ps, 0
     - +734.96 ps, 0
   * - Hold slack WC, worst and total
     - +71.80 ps, 0
     - +25.50 ps, 0
   * - Setup slack BC, worst and total
     - +1,548.69 ps, 0
     - +921.35 ps, 0
   * - Hold slack BC, worst and total
     - +4.44 ps, 0
     - +18.08 ps, 0
   * - Clock gates, worst setup and hold slack (WC, BC)
     - none
     - 17 timed, +1,625.63 and +198.49 ps (WC), +1,800.44 and +135.53 ps
       (BC)
   * - Flow run time, peak memory
     - 734 s, 1.6 GB
     - 1,671 s, 3.3 GB

Both runs shared the machine with other jobs, so the run times are long.
Three earlier runs failed and led to the settings above. The first
``yd_epoch_eval`` run, before the hold margin and the port clock, routed
cleanly but ended 0.57 ps short of hold at BC (total -1.94 ps), which the
report script flagged.
The first two ``yd_intake`` runs, with the ports timed against the ideal
clock, stopped in clock tree synthesis when hold repair reached the flow's
buffer limit (RSZ-0060) with -221 ps and -132 ps left. The record flops of
``yd_intake`` sit behind a clock gate whose tree reached 237 ps of insertion
delay against 104 ps to an ungated flop, and hold repair still added 343
buffers on the final run. The sign-off report of the final ``yd_intake`` run
first failed with 16 of its 17 clock gates untimed, because the report hook
looked the enable pins up as one list and lost the escaped names. The hook
was fixed and the flow's final report step rerun on the same layout.

A third unit, ``yd_pf_queue`` with its three register file macros, also
ran through the flow to its final report. The macro placer put the three
macros at the top and left edges of a 49.3 um square die, and hold repair
added 67 buffers. The detailed router went from 2,048 violations to 0 in
five iterations, every net was routed (5,209) and the sign-off figures of the
flow's final report step were 5,074 standard cells, 3 macros, worst setup
slack +743.56 ps (WC) and +914.42 ps (BC) and worst hold slack +40.70 ps (WC)
and +18.29 ps (BC), with no negative total. The report script itself did not
run on this layout. ``syn/run_pnr.sh`` was edited while the run was going, so
its last step failed to parse, and a second call to get the report
restarted the flow and was stopped by a time limit after it had overwritten
the route log. This unit is therefore not counted as passed.

Earlier unit-by-unit sign-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit of ``yd_pf`` was placed and routed alone with ``YD_TOP=<unit>
make pnr`` on the RTL of commit ``7541f46``, with the virtual port clock.
Each run used one thread (``NUM_CORES=1``), and at most three ran at a time
on a machine shared with two whole-block layouts and several simulations,
so the run times are long. Each unit first ran a clock tree pass, the flow's
``cts`` target with ``SKIP_CTS_REPAIR_TIMING=1``, whose tree set the port
clock latencies of its full run.

.. list-table:: Unit layouts
   :header-rows: 1
   :widths: 22 12 10 10 12 7 11 16

   * - Unit
     - Cells after synthesis
     - Cells after routing
     - Die (um)
     - Nets routed, unrouted
     - DRC
     - Run time (s), pass and full
     - Result
   * - ``yd_flush_ctrl``
     - 28
     - 45
     - 5.2 x 5.2
     - 52, 0
     - 0
     - 242, 361
     - PASS
   * - ``yd_throttle``
     - 1,342
     - 1,571
     - 22.2 x 22.2
     - 1,593, 0
     - 0
     - 299, 1,165
     - PASS
   * - ``yd_regs``
     - 3,281 + 1 macro
     - 5,184
     - 44.2 x 44.2
     - 5,427, 0
     - 0
     - 406, 4,315
     - FAIL (sign-off report)
   * - ``yd_epoch_eval``
     - 1,266
     - 2,014
     - 23.9 x 23.9
     - 2,107, 0
     - 0
     - 277, 1,607
     - PASS
   * - ``yd_intake``
     - 2,353
     - 3,891
     - 38.9 x 38.9
     - 3,954, 0
     - 0
     - 336, 4,477
     - FAIL (sign-off report)
   * - ``yd_cand_merge``
     - 3,294
     -
     -
     -
     -
     - 340, 357
     - FAIL (clock tree synthesis)
   * - ``yd_stride_engine``
     - 3,475 + 3 macros
     -
     -
     -
     -
     - 388
     - stopped (detailed routing)
   * - ``yd_stream_engine``
     -
     -
     -
     -
     -
     -
     - not started
   * - ``yd_spatial_engine``
     -
     -
     -
     -
     -
     -
     - not started
   * - ``yd_pf_queue``
     -
     -
     -
     -
     -
     -
     - not started
   * - ``yd_temporal_engine``
     -
     -
     -
     -
     -
     -
     - not started
   * - ``yd_sample_table``
     -
     -
     -
     -
     -
     -
     - not started
   * - ``yd_sandbox``
     -
     -
     -
     -
     -
     -
     - not started
   * - ``yd_alloc_table``
     -
     -
     -
     -
     -
     -
     - not started

.. list-table:: Slack of the unit layouts in ps, worst and total
   :header-rows: 1
   :widths: 24 17 17 17 17 8

   * - Unit
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Clock gates
   * - ``yd_flush_ctrl``
     - +1,825.14, 0
     - +31.43, 0
     - +1,916.69, 0
     - +36.27, 0
     - 0
   * - ``yd_throttle``
     - +738.05, 0
     - +28.99, 0
     - +1,384.04, 0
     - +10.92, 0
     - 0
   * - ``yd_regs``
     - +1,452.68, 0
     - +38.92, 0
     - +1,667.73, 0
     - -1.03, -2.39
     - 8
   * - ``yd_epoch_eval``
     - +604.98, 0
     - +21.74, 0
     - +778.47, 0
     - +16.44, 0
     - 4
   * - ``yd_intake``
     - +500.65, 0
     - +31.72, 0
     - +717.85, 0
     - -5.06, -6.05
     - 16

.. list-table:: Clock tree of the units in ps, min to max insertion delay
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Unit
     - WC, pass
     - BC, pass
     - WC, routed
     - BC, routed
   * - ``yd_flush_ctrl``
     - 47.99 to 51.47
     - 24.48 to 25.88
     - 47.30 to 50.99
     - 23.55 to 25.01
   * - ``yd_throttle``
     - 96.91 to 109.10
     - 50.13 to 56.06
     - 91.13 to 105.41
     - 45.19 to 52.87
   * - ``yd_regs``
     - 177.25 to 212.16
     - 98.26 to 123.56
     - 161.31 to 194.65
     - 84.38 to 98.49
   * - ``yd_epoch_eval``
     - 150.38 to 182.74
     - 79.24 to 96.97
     - 147.59 to 179.94
     - 75.71 to 92.79
   * - ``yd_intake``
     - 173.89 to 221.18
     - 92.07 to 122.17
     - 164.80 to 209.95
     - 81.99 to 109.85
   * - ``yd_cand_merge``
     - 206.50 to 240.29
     - 113.53 to 132.17
     -
     -
   * - ``yd_stride_engine``
     - 200.02 to 252.16
     - 114.62 to 158.92
     -
     -

Cells after synthesis are the standard cells of the clock tree pass, with
the register file macros counted apart. Cells after routing exclude tap and
filler cells. The run times are the flow's own times of the clock tree pass
and of the full run. In the clock tree table, "pass" is the tree of the clock
tree pass on placement parasitics and "routed" is the tree of the sign-off
report.

In the three units that passed, the routed tree was 0.5 to 5.8 ps shorter
than in the clock tree pass at each end and corner.

``yd_regs`` routed cleanly but failed the sign-off report on hold at BC,
worst -1.03 ps and total -2.39 ps, at three outputs (``prdata_o[19]``,
``prdata_o[18]`` and ``prdata_o[21]``). The virtual clock captured every
output at its late latency at BC as well, 245 ps against a flop clock of
90.84 ps on the worst path, so hold repair placed five buffers behind the
flop, and the routed parasitics took the rest of the 20 ps margin. It was
not rerun, because the full run took 72 minutes.

``yd_intake`` failed the same way, worst -5.06 ps and total -6.05 ps of
hold at BC, at three outputs (``demand_o[25]``, ``evt_flush_drop_o`` and
``flush_req_o``). On the worst path the flop's clock arrives at 89.49 ps
and the output is required at 215 ps, and the path holds a placement buffer
and an output buffer but no hold buffer. It was not rerun either.

``yd_cand_merge`` failed in clock tree synthesis of its full run, with port
latencies of 95 and 275 ps. Hold repair found 1,366 endpoints short of the
20 ps margin, worst -93.45 ps, and reached the flow's buffer limit
(RSZ-0060) after 869 buffers with -20.86 ps worst and -645.59 ps total
left. The worst endpoints in its log were first the D pins of the 1,260
candidate FIFO flops (``fifo_slot``), which capture their ports directly,
and later the outputs ``filter_o`` and ``evt_page_drop_o``. The likely cause
is the one pair of port clock latencies for both corners, which asks for
about 100 ps of hold delay on a port path at one corner or the other. This
reading was not confirmed with a path report, and the unit was not rerun.

``yd_stride_engine`` was stopped in detailed routing, after the first
iteration had left 1,173 violations.

Three of the 14 units passed the sign-off report of the time. A unit whose
full run had not finished when the runs were stopped is listed with the
stage that it had reached. The units ran smallest first, and the runs were
stopped after about two hours, so the last seven units in that order were
not started. Neither kind counts as passed. The block is signed off unit by
unit only when every unit passes with its port budget (finding D2 in
``doc/design_review.rst``), and these runs had none, so they do not sign
it off.

Assembled timing check
----------------------

``make assemble`` times every path between the routed unit builds in one
OpenSTA run (``syn/run_assemble.sh`` and ``syn/assemble.tcl``). It is the
last step of ``make pnr``, and you can also run it alone on the layouts in
``build/pnr``. It first runs
``syn/unit_builds.py`` on the hierarchical netlist of ``make synth`` and
stops when a cell lies in no build or in two. It then requires, for every
build, the routed netlist ``6_final.v``, the parasitics ``6_final.spef`` and
the ``yd_reference.txt`` of a passed sign-off report in
``build/pnr/<unit>/results`` and ``reports``, and stops with the list of
units that lack any of them.

The run reads the WC and BC libraries of ``syn/config.mk`` as two corners,
the routed netlist of every unit and the top module ``yd_pf`` of the
hierarchical netlist, whose unit instances are renamed to the unit modules.
It reads each unit's SPEF with ``read_spef -path <instance>``. The flow
extracts one SPEF per layout, which serves both corners. The clock ``clk``
on ``clk_i`` is propagated, and ``rst_ni`` and ``test_en_i`` are false
paths.

.. list-table:: What the assembled check adds to the routed units
   :header-rows: 1
   :widths: 26 22 52

   * - Item
     - Value
     - How it is applied
   * - Clock latency of each unit
     - the target less the clock arrival at the unit's reference pin in
       this run before any latency, per corner, early and late apart. The
       target is the latest reference insertion delay of the unit reports.
     - The net arcs from ``clk_i`` to the unit's first clock pins get their
       delay from the routed parasitics plus the latency, with
       ``set_assigned_delay -net`` (OpenSTA's form of
       ``set_annotated_delay``), which replaces an arc's delay. The run
       reads the clock arrival at every reference pin before and after, and
       fails when a pin did not move by exactly its latency (to 0.05 ps, the
       rounding of the report), when it does not sit on the target to
       within 0.5 ps afterwards, or when a latency is below zero.
   * - Clock uncertainty
     - S
     - ``set_clock_uncertainty`` for setup and for hold
   * - Setup allowance for a net between units
     - W
     - Every net arc whose driver and load lie in different units gets its
       routed delay plus W as its maximum delay at both corners, also
       with ``set_assigned_delay -net``. Its minimum delay is left alone, so
       W does not help hold. A path through a unit from one net to another
       collects W twice.

A path between units is a path through the load pin of such a net arc. For
each corner and check the run takes the worst path to every endpoint
through any of these pins (``find_timing_paths -through``), and it lists
every such pin that no constrained path reaches. Paths wholly inside one
unit do not pass these pins and are left to the unit's own sign-off report.
Arcs from tie cells are counted apart and not timed.

``syn/report_assemble.py`` reads the figures that the run writes to
``build/assemble/assemble.rpt``, prints them, and fails on negative slack at
either corner, on a corner or check with no path, on a load pin between
units without a timed path, on a reference pin that did not move or line
up, on an unparsed line and on a report cut short. It also fails when
OpenSTA stops. For every unit it prints the lost ``clk_i`` wire, the unit
report's insertion delay less the arrival in this run before the latency,
and the largest per corner.

The check does not model the top-level route or the clock tree that joins
the units. Both are stood in for by S and W alone, and the clock reaches
every unit from an ideal port with the latencies above. No SPEF covers the
top level, so OpenSTA annotates every net between units, ``clk_i``
included, only partly (the run prints the count) and gives its wire arcs no
delay. The wire inside a unit from its pin to the first cell is therefore
lost as well, and a reference pin arrives earlier than in its unit's
report, by up to 20.33 ps at WC in the second attempt's development run.
Each latency is taken from the arrival in this run, so the lost wire is made
up on the clock and every reference pin sits on the target. On the data
nets it stays lost (see ``doc/known_issues.rst``). The block's own ports are
not timed here, because each unit build times them against its own
reference pin.

For development, ``YD_ASSEMBLE_UNITS`` lists the units to include::

    YD_ASSEMBLE_UNITS="yd_throttle yd_flush_ctrl" make assemble

The other instances are then left out of the top, and the cells still in
``yd_pf`` stay in it, unrouted. The run prints the coverage result without
stopping, lists the untimed load pins without failing on them (the nets to
the missing units have no driver or no load), and ends with a pass that is
marked as not a sign-off. The release run sets no ``YD_ASSEMBLE_UNITS``.
``YD_SYN_WORK``, ``YD_PNR_ROOT`` and ``YD_ASSEMBLE_WORK`` move the synthesis,
layout and output folders.

Development run with the latency from the assembled arrival
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The present alignment was tried on commit ``903d1c8`` with the ``make synth``
netlist and ``make budget`` folder of that commit. That budget fails on
other units, which does not stop a unit with a budget of its own. The three
smallest builds were laid out alone with ``YD_TOP=<unit> NUM_CORES=2 make
pnr``, two at a time. Their RTL is that of the commit.

.. list-table:: Unit builds of the development run (``make pnr`` report of each)
   :header-rows: 1
   :widths: 18 20 16 16 16 14

   * - Build
     - Standard cells after routing, nets routed, unrouted nets, router DRC violations
     - Worst setup slack, WC and BC
     - Worst hold slack, WC and BC
     - Reference flop insertion, late, WC and BC
     - Result
   * - ``yd_epoch_eval``
     - 1,673, 1,766, 0, 0
     - 158.33, 285.28 ps
     - 29.75, 18.23 ps
     - 176.52, 92.56 ps
     - PASS (648 s of flow time)
   * - ``yd_flush_ctrl``
     - 76, 94, 0, 0
     - -113.91, -16.05 ps
     - 40.72, 12.02 ps
     - 59.22, 31.99 ps
     - FAIL, setup at WC and BC on output paths
   * - ``yd_reset_sync``
     - 16, 19, 0, 0
     - 1,839.71, 1,963.89 ps
     - 57.26, 20.86 ps
     - 57.08, 30.56 ps
     - PASS (291 s of flow time)

The worst path of ``yd_flush_ctrl`` is the one of the third attempt, from
``rst_ni`` (1,000 ps, a reset bit without a budget) to
``engine_clk_en_o[3]``, whose budget requires it by 1,129.92 ps at WC.

``YD_ASSEMBLE_UNITS`` with all three units stopped before OpenSTA, because
``yd_flush_ctrl`` has no passed sign-off report. With ``yd_reset_sync`` and
``yd_epoch_eval`` the run passed, marked as not a sign-off. The two units
share one net arc, the synchronized reset into ``yd_epoch_eval``.

.. list-table:: Development run of ``make assemble`` on ``yd_reset_sync`` and ``yd_epoch_eval``
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Value
   * - Target, early and late
     - 173.91 and 176.52 ps at WC, 91.35 and 92.56 ps at BC (the insertion
       delay of ``yd_epoch_eval``)
   * - Lost ``clk_i`` wire, early and late
     - ``u_epoch_eval`` 0.13 and 0.17 ps at WC, 0.13 and 0.16 ps at BC.
       ``u_reset_sync`` 1.11 and 1.27 ps at WC, 1.05 and 1.21 ps at BC
   * - Latency, early and late
     - ``u_epoch_eval`` +0.13 and +0.17 ps at WC, +0.13 and +0.16 ps at BC.
       ``u_reset_sync`` +118.94 and +120.71 ps at WC, +62.35 and +63.21 ps
       at BC
   * - Reference arrival after the latency
     - on the target at both corners, to the 0.01 ps of the printout
   * - Clock arcs with latency
     - 3
   * - Net arcs between units
     - 1, from ``u_reset_sync`` to ``u_epoch_eval``
   * - Setup, WC and BC
     - 5 endpoints, worst +2,715.73 and +2,853.39 ps
   * - Hold, WC and BC
     - 5 endpoints, worst +179.40 and +54.08 ps
   * - Untimed load pins
     - 0

Development runs on an earlier tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the logic of ``yd_pf`` moved into the units and before the current
budget, two unit builds were laid out with no port budget, ``YD_TOP=yd_throttle NUM_CORES=2 make pnr`` and
``YD_TOP=yd_flush_ctrl NUM_CORES=2 make pnr``, side by side on a shared
machine. Both passed the sign-off report and wrote their reference figures.

.. list-table:: Reference figures of the two unit builds (``yd_reference.txt``)
   :header-rows: 1
   :widths: 22 38 20 20

   * - Build
     - Reference pin
     - WC early, late (ps)
     - BC early, late (ps)
   * - ``yd_throttle``
     - ``status_o[9]$_DFFE_PN0P_/CLK`` (``DFFASRHQNx1``)
     - 94.18, 102.23
     - 46.74, 50.28
   * - ``yd_flush_ctrl``
     - ``state_q[1]$_DFFE_PN0P_/CLK`` (``DFFASRHQNx1``)
     - 47.33, 50.57
     - 23.56, 24.89

``yd_throttle`` took 505 s of flow time, with 1,585 standard cells after
routing, worst setup slack +775.63 ps (WC) and worst hold slack +15.33 ps
(BC). The figures of ``yd_flush_ctrl`` are those of the table in Unit runs
with the current constraints.

``make assemble`` with every build required stopped before OpenSTA. It
listed the 197 cells in ``yd_pf`` and the 13 builds without a layout
(every build except these two), and failed on both.

``YD_ASSEMBLE_UNITS="yd_throttle yd_flush_ctrl" make assemble`` ran in 10 s
and failed, as it should in a run whose glue flops have no clock tree. The
11 net arcs it timed join the two units to the glue in ``yd_pf``, because
the two units share no net.

.. list-table:: Development run of ``make assemble`` on two units
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Value
   * - Latency of ``yd_flush_ctrl`` (``yd_throttle`` gets none)
     - +46.85 ps early and +51.66 ps late at WC, +23.18 and +25.39 ps at BC
   * - Reference arrival after the latency, ``yd_throttle`` and
       ``yd_flush_ctrl``
     - 93.22 and 94.08 ps early, 101.17 and 102.10 ps late at WC, 45.83 and
       46.65 ps early, 49.27 and 50.17 ps late at BC
   * - Net arcs between units
     - 6 from the glue to ``yd_throttle``, 1 to ``yd_flush_ctrl``, 4 from
       ``yd_flush_ctrl`` to the glue
   * - Setup, WC and BC
     - 80 endpoints, worst +1,978.06 and +2,520.50 ps
   * - Hold, WC
     - worst +15.97 ps
   * - Hold, BC
     - 17 of 80 endpoints failing, worst -21.19 ps, from the glue flop
       ``fb_late[50]`` (clocked straight from ``clk_i``) to a
       ``yd_throttle`` flop at 45.83 ps
   * - Untimed load pins
     - 5, on nets whose other end is in a unit left out of the run

The path report of the worst setup path shows W in the delay of the
throttle's input buffer (141.42 ps, of which 100 ps is W on the net arc in
front of it).

Gate-level simulation
---------------------

``make gls`` simulates the netlist of ``make synth``
(``build/syn/results/asap7/yd_pf/base/1_2_yosys.v``), or the netlist that
``YD_GLS_NETLIST`` names, in Icarus Verilog 13. The standard cells are the
platform's Verilog models (``platforms/asap7/verilog/stdcell``, RVT, TT).
Icarus reads them and prints a ``sorry`` for three ``ifnone`` edge paths in
their specify blocks, which it ignores. The script runs on a copy of the
sequential models in ``build/gls`` that delays every flop output by 100 ps.
With zero-delay flops, a flop behind a clock gate would sample data launched
at the same edge, because the gated clock arrives a few delta cycles later.

The register file macros are simulated with the test models of
``dv/gls/yd_regfile_models.v``, whose ports follow the Liberty pins of
``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64``. Read
data is registered one cycle after ``ren_in`` and held otherwise. A read of
the address written in the same cycle returns X, as in the simulation model
of ``yd_ram_1r1w``, so a unit that uses such a word spreads X through the
netlist. The platform's own Verilog of these macros is not used, because it
ORs written data into the word, ignores the write mask and drives X in a
cycle without a read.

The macros have no reset pin, so each model watches ``rst_ni`` of the
testbench that the define ``YD_REGFILE_TB`` names (``tb_gls`` in the netlist
run). Its handling of an unknown input changes when that reset is first
released, as the table gives.

.. list-table:: Unknown inputs of the register file test models
   :header-rows: 1
   :widths: 34 30 36

   * - Input
     - Before the first reset release
     - After it
   * - ``wen_in``, or ``waddr_in`` with ``wen_in`` high
     - Every word is set to random data
     - Reported, and every word is set to X
   * - A bit of ``wdata_in`` or ``wmask_in`` in a write
     - Stored as a random bit
     - Stored as X, not reported
   * - ``ren_in``, or ``raddr_in`` with ``ren_in`` high
     - The read data is set to random data
     - Reported, and the read data is set to X

Before the release the flops still hold X, and the design masks every word
that it has not written, so random data stands for the arbitrary contents
of a register file. X words there would let the cell models pass a masked
word as X where the mask and the read bit meet again in the netlist (see
Gate-level test in the verification plan). A report is an ``$error`` with
the time, the instance and the pin, counted in ``regfile_errors`` of the
testbench, and ``gls_stride_aggressive`` fails at its end if the count is
not zero. An unknown data bit is not reported, because the design writes
words whose unused fields are not reset. After reset the sweep of the
temporal line states writes every line as not valid, with the tag of the
tracker slot fields, which are loaded only while the engine runs. The X then
shows only where a read uses the bit. Note that such a word also holds an
unknown parity bit, so in the netlist run a read of a swept line before its
first fill gives an unknown parity flag.

Before the netlist runs, ``dv/gls/tb_regfile_models.sv`` drives 20,000
cycles of random reads and writes into each model and into ``yd_ram_1r1w``
in Verilator, a quarter of them to one address in one cycle. It compares
the read data of every read of a written word that did not collide, and
requires the data of a colliding read of a written word to be neither the
old nor the written word, in both models. Because Verilator holds no X, its
module ``tb_regfile_unknown`` then runs in Icarus Verilog. It drives each
unknown input of the table into all three models, before and after a reset
release, and requires a report from each of the three models where the
table gives one, and the data that the table gives.

The test ``gls_stride_aggressive`` (``dv/gls/tb_gls.sv``) runs the same
source on the RTL with Verilator (``YD_GATE`` undefined) and on the netlist.

1. The netlist runs three cycles before reset, and the test requires a control
   output at X, which shows that the flops start at X. The RTL gets a falling
   reset edge before its first clock edge instead, and its assertions are off
   until reset has been held for four cycles. Without that, an immediate
   assertion of ``yd_pf_queue`` fired at time 0 on the random start state with
   four of five seeds.
2. Reset is held for four cycles, in which every control output must be low.
   From the first cycle after reset (the second rising edge after release)
   to the end of the test, ``pf_valid_o``, ``md_req_valid_o``,
   ``md_rsp_ready_o``, ``pready_o`` and ``pslverr_o`` must be known every
   cycle. In that first cycle ``md_rsp_ready_o`` must be high and the others
   low.
3. CTRL enables the stride engine alone, EPOCH_LEN is set to 16 and THRESH to
   PB 128 and DB 13, and a read of each of the three registers must return
   the value written. The APB master holds every access phase until
   ``pready_o``. A write or a register read must complete after exactly one
   wait state and a counter read after two. ``pready_o`` must be low in the
   setup phase and outside access phases, ``pslverr_o`` must stay low, and
   ``prdata_o`` must be zero outside the ``pready_o`` cycle of a read.
4. One PC sends 56 demands with a stride of one line, 16 cycles apart, in a
   2 MB page. A reference written from the design specification trains the
   stride entry, counts issued and confirmed prefetches per epoch, gives the
   verdict at each epoch close and moves the allocation state (UI, then IA 0
   after demand 16, IA 1 after demand 32 and IA 2 after demand 48). The
   degree grows with each level, so the demand after each promotion
   generates two lines.
5. Every predicted line must issue on ``pf_o`` in order, in cycle *n*\+6 of
   its demand and one cycle apart for further lines of the demand, with fill
   L2 and engine stride. A line that is missing, late, early, out of order or
   not predicted fails the test.
6. An APB read of ISSUED1 and CONFIRMED1 must return the counts of the
   reference (59 and 53).

.. list-table:: Runs of ``gls_stride_aggressive``
   :header-rows: 1
   :widths: 46 18 36

   * - Design
     - Result
     - Figures
   * - RTL, Verilator 5.052
     - PASS
     - 59 prefetches in order at their cycles, ISSUED1 59, CONFIRMED1 53,
       every transfer with its wait states
   * - Netlist of the flat ``make synth`` run of the tree with parity,
       65,535 standard cells and 67 macros, Icarus Verilog 13
     - PASS
     - 59 prefetches in order at their cycles, every transfer with its wait
       states, ISSUED1 59, CONFIRMED1 53 (see Gate-level test in the
       verification plan). The control outputs were X before reset, and they
       and ``err_irq_o`` were known from the first cycle after it. No
       register file enable or address was unknown after reset release.

Earlier runs compared the two counters with ``!=``, which an X count passes,
so their counter figures are not confirmed. The same test also passed on the
netlists of the tree before parity (58,026 cells) and of the tree before the
sandbox order change (58,461 cells), with models that did not report an
unknown input after reset. Earlier versions of the test, with zero wait
states, passed on the netlist of an earlier tree (55,839 cells) and on the
85,052-cell design before the area work. The netlist simulated is the one
of ``make synth``, not a routed one, because no whole-block layout has been
routed yet.

Run time of continuous integration
----------------------------------

``.ci/run`` aims at half an hour on eight cores and must finish within 60
minutes on two (``taskset -c 0,1``, ``JOBS=2``), because a CI run is stopped
after 120 minutes and a later machine may have two cores only. Every check of
the README test command runs in full. The time is saved in the way the
checks are built and ordered.

``.ci/run`` starts ``ib_release:cover``, the longest single job, in its own
process group before anything else. It then runs ``make lint`` and ``make
elab`` side by side, ``make test``, ``make coverage``, ``make formal`` with
``FORMAL_SKIP=ib_release:cover`` and ``make mutants``, and at the end waits
for the cover and fails when the cover failed. ``make formal`` runs
``JOBS - 1`` tasks while the cover still runs and ``JOBS`` otherwise. Each
target is timed in a shell of its own, and the cover prints its own time in
``build/formal_cover.log``.

.. list-table:: Build and run measures of ``.ci/run``
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Measure
   * - ``make test``
     - One top-level model serves every top-level test. Every build carries
       the line, branch and cover-point counters, so ``make coverage`` only
       merges the data files of the test runs. The builds and runs that took
       longest start first.
   * - ``make test``, top level
     - The C++ is split into small files and functions and joined into
       ``2 x JOBS`` groups. The code that evaluates the design every cycle
       is compiled at ``-O1``, and the construction code and the testbench
       threads at ``-O0``.
   * - ``make test``, units
     - The C++ is compiled at ``-O0`` with Verilator's gate optimization off
       (``-fno-gate``), which took 90% of the verilation of the larger unit
       testbenches. Each design module stays a class of its own, and each
       class is one compiler call, or parts of about 4 MB of C++ when it is
       larger.
   * - ``make formal``
     - Six runs model the memories as flops (``smtbmc --nomem``, see
       ``doc/formal.rst``), at the same depths. ``ib_release:cover`` fell
       from 1,747 s alone to the figures below.
   * - ``make mutants``
     - Each row is built the way ``make test`` builds its unit test, so the
       object cache (``ccache`` in ``build/ccache``) serves every compiler
       call that the mutation does not change. The first row of each test
       runs before the others of that test, longest build first. A
       simulation stops at its first ``FAIL`` line, and each row runs only
       its own unit test.

Measured runs
~~~~~~~~~~~~~

The runs were made on clean clones with an empty HOME, from the repository
root of the clone. The two-core runs used::

   env -i PATH="$PATH" FLOW_HOME="$FLOW_HOME" HOME= JOBS=2 taskset -c 0,1 .ci/run

Run 3 was made on commit ``fe4a0bc``, whose checks are those of this tree
(later commits change documents only). It passed in 3,115 s (51 min 55 s)
with 90 min of user and 9 min of system processor time. Cores 2 to 7 carried
the detailed routing of a whole-block layout, which held 21 to 23 GB of the
machine's 24 GB, so part of the memory of the run was in a swap area and
the figure is that of a loaded machine. Run 4 was made on eight cores of the
otherwise idle machine with ``env -i PATH="$PATH" FLOW_HOME="$FLOW_HOME"
HOME= .ci/run`` (``JOBS=8``) on commit ``4ddfe93``, which has the same
checks, and passed in 1,196 s (19 min 56 s) with 93 min of user and 8 min
of system processor time. Its targets took 44 s (lint and elab), 415 s
(test), 7 s (coverage), 258 s (formal without the cover), 476 s
(``ib_release:cover``, beside the first targets) and 470 s (mutants, 67
killed, m70 and m74 proved equivalent with eqy, m50 and m58 waived).

Run 5 was made on commit ``5154ef1``, the tree with parity, on eight cores
with one unit layout on the same machine, and passed in 1,001 s: 28 s (lint
and elab), 351 s (test, 147 passed and 5 known), 5 s (coverage), 209 s
(formal without the cover, 14 of 14), 405 s (mutants, 91 rows, 87 killed,
m70 and m74 proved equivalent with eqy, m50 and m58 waived) and 360 s
(``ib_release:cover``, beside the first targets). Run 6 was made on the same
commit on two cores and took 38 s (lint and elab), 1,045 s (test), 5 s
(coverage) and 408 s (formal without the cover), all passing, and then
stopped in ``make mutants`` when the disk of the machine filled with the
build folders of other runs, so its total is not known. The two-core time
of the tree with parity has therefore not been measured.

Runs 1 and 2 came before it and did not finish. Run 1 was made on the tree
before the large unit testbench classes were compiled in parts. Its clone
had one local change, which let ``.ci/run`` go on after ``make coverage``
failed on the cover point that the tree did not yet hit. It was stopped
after 21 of the 71 mutant rows, because four rows of ``alloc_table`` each
recompiled the whole 17 MB testbench class (about 225 s each). Run 2 was
made with the same local change, which did not act because ``make
coverage`` passed. Another job, pinned to the same two cores, ran
equivalence checks beside both runs (from about the 39th minute of run 1,
and at about three quarters of one core for the whole of run 2), and run 2
was stopped in its mutants.

.. list-table:: ``.ci/run`` on two cores, per target as ``.ci/run`` prints it
   :header-rows: 1
   :widths: 28 24 24 24

   * - Target
     - Run 3, wall (processor)
     - Run 2, wall (processor)
     - Run 1, wall (processor)
   * - ``make lint elab``
     - 61 s (59 s)
     - 131 s (71 s)
     - 50 s (52 s)
   * - ``make test``
     - 1,332 s (2,209 s)
     - 2,460 s (2,494 s)
     - 1,339 s (1,849 s, see below)
   * - ``make coverage``
     - 7 s (7 s)
     - 12 s (7 s)
     - 8 s (5 s)
   * - ``make formal`` without ``ib_release:cover``
     - 328 s (595 s)
     - 586 s (639 s)
     - 330 s (332 s)
   * - ``ib_release:cover``, beside ``make lint elab`` and ``make test``
     - 508 s (482 s)
     - 793 s (518 s)
     - 431 s (401 s)
   * - ``make mutants``
     - 1,385 s (2,566 s), 67 killed, m70 and m74 proved equivalent with
       eqy, m50 and m58 waived
     - 29 of 71 rows in 15 min, then stopped
     - stopped after 21 of 71 rows at 13 min
   * - Whole run
     - 3,115 s, passed
     - not completed, 3,189 s to the start of ``make mutants``
     - not completed

In run 1 the time line of ``make test`` read 2,250 s of processor time,
which included the 401 s of the cover, because the shell of ``.ci/run``
reaped the cover while ``make test`` ran. Each target is now timed in a
shell of its own. In run 2 the builds of ``make test`` took 1,628 s and its
test runs 865 s of processor time, against 1,226 s and 622 s in run 1. The
top-level build, whose options were the same in both runs, took 498 s of
processor time in run 2 against 371 s in run 1, so sharing the cores also
raised the processor time by about a third.

The top-level build was measured before and after the split into small
groups on the same single core (``taskset -c 1``) of a shared machine, with
Verilator run directly, the object cache off and ``JOBS=1``. Verilator joins
its C++ into as many files as there are build jobs unless
``--output-groups`` says otherwise, so the build before the change compiled
two files of about 30 MB at ``-O1``, and its coverage set-up alone, one
function of some 15,000 lines, took 304 s to compile at ``-O1``. The build
before the change still ran two compilers, because its ``--build-jobs 2`` was
fixed.

.. list-table:: Top-level testbench build on one core
   :header-rows: 1
   :widths: 40 30 30

   * - Build
     - Processor time
     - Wall time
   * - Before (2 groups, all at ``-O1``)
     - 1,850 s
     - 1,956 s
   * - After (16 groups, construction code at ``-O0``)
     - 1,007 s
     - 1,838 s

The wall times are close because the second build got about half of its
core from the other jobs on the machine, so they do not measure the change.
