Olite-TSN layout
================

The switch is laid out unit by unit. The whole design is about 1.44 million
cells, far more than one layout run can take in reasonable time, so each of
the seven units (``ol_rx``, ``ol_tx``, ``ol_cls``, ``ol_frer``, ``ol_qm``,
``ol_buf`` and ``ol_csr``) is synthesized and laid out as its own top, with
its macros placed inside it. ``ol_rx`` and ``ol_tx`` are laid out once and
stand for all eight of their instances. Every unit uses the same flow
settings (``syn/config.mk``) and the same constraints (``syn/ol_switch.sdc``),
the ones that synthesis reads too, so that the figures of synthesis and
layout are comparable and a unit is never signed off under a looser clock.

``make pnr`` runs the sign-off outside CI, and ``make pnr-UNIT`` (such as
``make pnr-ol_csr``) runs it for one unit. Results go to ``build/pnr/UNIT``,
equivalence runs to ``build/eq/UNIT`` and gate-level simulation to
``build/gls``. Each step is described in ``tools/README.rst`` where it names
a tool.

Steps
-----

.. list-table::
   :header-rows: 1

   * - step
     - what it does
   * - synthesis
     - ``make synth TOP=UNIT``, at the slow corner, keeping the inner stages
       for the equivalence check
   * - place and route
     - the stock OpenROAD-flow-scripts flow on ASAP7, from the synthesized
       netlist (``SYNTH_NETLIST_FILES``) to GDS, timed at the corners WC
       and BC
   * - report check
     - ``syn/pnr_check.py`` reads the flow's reports and fails on any miss
       of the pass criteria, a missing report or section, or a line that it
       does not understand
   * - equivalence
     - the routed netlist of the unit is proved equal to its RTL, macros
       compared at their pins
   * - gate-level simulation
     - the synthesized netlist of the whole switch runs the ``smoke`` test,
       and a reset bench (``dv/gls/ol_gls_reset_tb.sv``) from unknown state

A unit passes when every signal net is routed, the router reports no DRC
violation, no setup or hold slack is negative at WC or BC at 533 MHz
(1,876 ps), and its routed netlist is proved equal to its RTL.

Constraints
-----------

The constraints give every port a maximum and a minimum delay. Each value
can be set from the environment (``OL_SDC_CLOCK_PERIOD``,
``OL_SDC_INPUT_MAX``, ``OL_SDC_INPUT_MIN``, ``OL_SDC_OUTPUT_MAX``,
``OL_SDC_OUTPUT_MIN``, ``OL_SDC_RESET_PORTS``), so a unit can be given the
budget of its neighbours. The sign-off uses the defaults below.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
     - reason
   * - clock ``clk``
     - 1,876 ps (533 MHz)
     - the specification's clock
   * - input and output delay, maximum
     - 563 ps (30% of the period)
     - logic outside the unit on each side of a port
   * - input and output delay, minimum
     - 0 ps
     - a driving register whose clock arrives at the ideal edge, so hold at
       the ports is padded for the whole clock tree latency of the unit
   * - reset ports (``rst``)
     - false path until the clock tree is built
     - the reset net has no buffer tree before placement, so its paths are
       timed from clock tree synthesis on (``syn/time_resets.tcl``)

Every unit's reset fans out to thousands of registers. Before placement its
paths would be timed through one unbuffered net and would dominate both
synthesis and timing-driven placement, so only data paths are timed until
the flow has buffered the net. The hook removes the exception before clock
tree synthesis, and every later repair and the sign-off time the reset
paths in full.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - variable
     - value
     - reason
   * - ``CORNER``, ``CORNERS``
     - ``WC``; ``WC BC``
     - repair and sign-off at the slow and the fast corner
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the corner's cells and ``ADDITIONAL_LIBS``
     - the macros are timed at both corners
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - every macro that the RAM wrappers can choose
     - a unit without macros is not affected
   * - ``MACRO_PLACE_HALO``
     - ``5 5``
     - 5 um around each macro, in place of the platform's 10 um, for the
       wires into the macro pins, which all lie on one edge
   * - ``POST_PDN_TCL``
     - ``syn/macro_pins.tcl``
     - puts a routing blockage of each macro signal pin's size on the layer
       above the pin, so the router reaches the pin along the pin layer
       (see below)
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the ASAP7 macros have no GDS
   * - ``CORE_UTILIZATION``
     - 50%
     - room for the clock tree, repair buffers and hold padding
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - hold is repaired to 10 ps, so that routing and extraction can take
       some of it back
   * - ``TNS_END_PERCENT``
     - 100
     - every failing endpoint is repaired, not only the worst
   * - ``PRE_CTS_TCL``
     - ``syn/time_resets.tcl``
     - the reset paths are timed from the clock tree on
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/signoff.tcl``
     - writes ``6_signoff.rpt``: worst slack and negative endpoints for
       each corner, setup and hold, after extraction, and the count of
       signal nets without wires

The report check reads ``6_signoff.rpt``, the router's DRC report
(``5_route_drc.rpt``) and the router's log, whose last violation count must
agree with the report.

The ASAP7 macros have 24 nm square signal pins on M4 at one edge, and M4
power rails 24 nm inside that edge. A via dropped onto such a pin from M5
has an M4 enclosure that reaches within spacing of those rails, so without
the blockages the router left several hundred violations along the pin
edge of a macro, unless a power stripe on M5 happened to cover that edge.
With the blockages every pin is reached along M4 from outside the macro.

``make pnr`` runs the units one after another, each on every core
(``PNR_CORES``, the core count by default), and goes on after a unit that
fails. It prints each unit's result and figures and fails if any unit or
the gate-level run failed. A unit leaves ``build/pnr/UNIT/passed`` when it
passes every check.

Results
-------

The figures below were measured by ``make pnr-UNIT`` with the settings
above, each unit once, on the RTL that the unit has in this revision, while
the machine ran other work. ``ol_qm`` ran on 8 cores, ``ol_frer`` and
``ol_cls`` on 2, and ``ol_buf`` on 3. ``ol_csr``, ``ol_tx`` and ``ol_rx``
were laid out before the macro pin blockages were added, which change
nothing in a unit without macros. ``make pnr`` as a whole, with every unit
on every core, was not run on this revision. Run times are
wall-clock times of the whole flow to GDS under that load, and memory is
the peak of the largest single process. Slacks are in ps after
extraction, as worst slack and total negative slack (TNS).

.. list-table::
   :header-rows: 1

   * - unit
     - synthesized cells
     - setup WC / BC
     - hold WC / BC
     - TNS
     - DRC
     - signal nets routed
     - equivalence
     - layout run time, peak memory
   * - ``ol_csr``
     - 57,208
     - +217.3 / +495.8
     - +57.7 / +23.0
     - 0
     - 0
     - 77,496 of 77,496
     - equal
     - 3.4 min, 1.0 GB
   * - ``ol_tx``
     - 17,294
     - +82.0 / +444.4
     - +75.2 / +19.6
     - 0
     - 0
     - 21,136 of 21,136
     - equal
     - 0.9 min, 0.47 GB
   * - ``ol_rx``
     - 17,496
     - +338.9 / +547.3
     - +53.4 / +22.5
     - 0
     - 0
     - 19,927 of 19,927
     - equal
     - 3.5 min, 0.47 GB
   * - ``ol_frer``
     - 44,403 (4 fakeregfile_128x64, 1 fakeram7_256x256)
     - +186.3 / +474.0
     - +49.4 / +26.4
     - 0
     - 0
     - 51,634 of 51,634
     - equal
     - 3.7 min, 0.89 GB
   * - ``ol_cls``
     - 127,976 (no macro)
     - +86.8 / +452.1
     - +48.7 / +8.5
     - 0
     - 0
     - 153,196 of 153,196
     - equal
     - 7.6 min, 2.2 GB
   * - ``ol_qm``
     - 614,706 (18 fakeram7_2048x39)
     - +10.9 / +434.3
     - +60.2 / +7.7
     - 0
     - 0
     - 760,087 of 760,087
     - equal
     - 20.7 min, 8.3 GB
   * - ``ol_buf``
     - 332,507 (32 fakeram7_256x256, 4 fakeram7_2048x39, 2 fakeregfile_128x64)
     - -37.2 / +395.0
     - +38.7 / +8.0
     - -638.4 at WC, 62 endpoints
     - 0
     - 494,266 of 494,266
     - not run, the report check stopped the target
     - 31.4 min, 6.3 GB

``ol_buf`` routes with no DRC violation but misses setup at WC. Every
failing path starts at an input port of the unit (``s_desc_valid``,
``s_desc_pch``, ``s_desc``, ``s_dw`` and ``rst``) and ends in the read
engines' progress and FIFO registers or the contexts' data registers. Such
a path carries the 563 ps input delay and the hold buffers that the 0 ps
minimum input delay needs against the unit's clock tree latency.
Registering these inputs where they enter would move the descriptor
handshake between queue management and the read engines by a cycle,
against a cut-through latency that is at its 64-cycle limit at 2.5 Gb/s,
and was not done.

The minimum port delay of 0 ps costs hold buffers at the inputs: in
``ol_csr`` repair before routing inserted 9,930 of them (11.7% more cell
area), because every input path must outlast the clock tree latency of the
unit. At the top level the driving registers have clock latency of their
own, so a unit can be given a larger ``OL_SDC_INPUT_MIN`` once that latency
is known.

Gate-level simulation
---------------------

The synthesized netlist of the whole switch (1,440,612 cells) runs in the
simulator with the PDK's cell models and specify blocks off, so cell delays
are zero (``make pnr-gls``). It runs without the bound checkers, which look
inside the RTL's modules, and with ``OL_GATE_LEVEL`` defined, which leaves
out the testbench's one deposit into an RTL register (so ``cnt_bytes_wrap``
cannot run there). Both runs start with every register unknown.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - run time, peak memory
   * - ``smoke``, seed 1, with the capture checks of the regression
     - passed
     - 97 s of simulation, beside a unit layout
   * - reset bench: ``rst`` held for four cycles, then 5,000 cycles with
       idle inputs
     - passed: every ``valid``, ``ready`` and ``irq`` output low from the
       third edge of reset and known throughout; some data outputs stay
       unknown while their ``valid`` is low
     - not timed

The routed netlists are not simulated. They contain the clock tree, whose
buffers make zero-delay simulation race, and the equivalence check covers
them instead.

Open items
----------

- ``ol_buf`` misses setup at WC by 37.2 ps, as described under Results,
  so ``make pnr`` cannot pass. The report check stops its target before
  the equivalence check, so its routed netlist has not been proved equal.
- ``make pnr`` as a whole was not run on this revision. Its build folder
  needs about 40 GB of free disk, most of it for ``ol_qm`` and ``ol_buf``.
- The units were laid out on their own, with port delays in place of their
  neighbours. The top-level connection of the units, a top-level clock tree
  and timing across unit borders are not built.
- The Liberty of the macros is read twice in some steps, because the
  platform adds ``ADDITIONAL_LIBS`` to the corner's files as well; the
  timer only warns.
