Layout
======

We lay the block out on the ASAP7 platform of OpenROAD-flow-scripts, at the
clock of the specification (1.875 ns) and at both corners of the platform, WC
(SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 0 C). The router runs the stock flow
under ``pnr/config.mk`` with the netlist of our own synthesis, and every routed
netlist is proved equal to its RTL.

The default build has about 115,000 cells, well above the 40,000 cells that we
lay out in one run on this machine. The smallest top-level build (``NUM_CH =
1``, ``LANES_PER_CH = 1``, ``TAPS_PER_UI = 32``, ``NUM_FSP = 2``) still has
67,307 cells after synthesis (the layout builds' synthesis script, run by
hand at those parameters). We therefore lay out the units of
``mrw_top`` one at a time, at the default parameters.

Builds
------

============ ==================== ===================== =====================
Build        Top module           Cells after synthesis Copies in ``mrw_top``
============ ==================== ===================== =====================
``safe``     ``mrw_safe_state``   217                   1
``dfi``      ``mrw_dfi_ctrl``     665                   1
``filter``   ``mrw_rsp_filter``   1,039                 2
``recovery`` ``mrw_recovery``     1,103                 1
``store``    ``mrw_trim_store``   1,060 and 2 macros    1
``regs``     ``mrw_apb_regs``     19,021                1
``engine``   ``mrw_train_engine`` 28,688                2
``driver``   ``mrw_trim_driver``  34,816                1
============ ==================== ===================== =====================

Counting both copies of the engine and of the response filter, these units
make up 116,336 of the 120,740 cells that ``make synth`` gives for the default
build at seed 0 on commit ``7cae5b9``.
The rest, about 4,400 cells, is the lockstep comparator with the state
signatures, the reset synchronizer and the glue of ``mrw_top``, which no build
covers. The set holds the deepest logic of the block (the eye search,
sequencer and divider of the engine), its widest register bank (the active
bank, decoders and registered trim bus of the driver, where many of the closest
paths of ``make synth`` end) and its only SRAM macros (the shadow banks of the
store), so the floorplan, the macro halo and the power grid over the macros are
laid out too. A unit synthesized on its own is not exactly the logic it becomes
inside ``mrw_top``, where constants and unread outputs at its ports are
removed.

Constraints
-----------

Every build reads ``syn/mrw_top.sdc`` as it is. It defines ``clk`` on the clock
port and a virtual copy, ``clk_io``, for the port budgets. Every input but the
clock has a minimum and a maximum input delay on ``clk_io`` and every output a
minimum and a maximum output delay, through ``all_inputs -no_clocks`` and
``all_outputs``, so a unit's ports are covered without a list of names. The
only exception is the false path from ``rst_n``, whose reason is given in the
file, and it applies only where the reset synchronizer is in the design. A unit
laid out on its own takes the synchronized reset on its ``rst_n`` port, so
there the port keeps its delays and the recovery and removal checks of the
unit's registers are timed from it. The file names no corner, and ``CORNERS =
WC BC`` times it at both.

After routing, the final hook runs ``check_setup`` for ports without a minimum
or maximum delay, unclocked registers, unconstrained endpoints, loops and
clocks reaching one register. Any warning fails the build, so a gap in the
constraints cannot pass unseen.

The unit builds leave two things untimed or timed differently from
``mrw_top``:

* A unit's ports take the top-level budget of 30% of the period on each side.
  A path that crosses from one unit into another can use 70% of the period on
  each side and still pass both builds, so the unit builds do not show that
  such a path meets the clock. ``make synth`` times those paths in the whole
  build, with estimated wires.
* ``clk_io`` has no latency, so a port budget counts from the ideal clock edge
  and not from the clock at the registers. After the clock tree is built,
  input paths gain the tree's insertion delay for setup and lose it for hold,
  and output paths do the opposite. The trees of ``regs``, ``engine`` and
  ``driver`` reach their registers 130 to 185 ps after the clock port at WC.

Settings
--------

================================== ============ ==============================================
Variable                           Value        Reason
================================== ============ ==============================================
``CORNER``                         ``WC``       library of the steps that read one corner
``CORNERS``                        ``WC BC``    setup and hold timed at both in every step
``WC_LIB_FILES``, ``BC_LIB_FILES`` platform     the macro has one Liberty view, read at both
                                   files and
                                   the macro
``ADDITIONAL_LEFS``,               the macro    the shadow banks of the store
``ADDITIONAL_LIBS``
``GDS_ALLOW_EMPTY``                ``fake.*``   the macro has no layout
``MACRO_PLACE_HALO``               ``2 2``
``CORE_UTILIZATION``               40
``CORE_ASPECT_RATIO``              1
``PLACE_DENSITY``                  0.60         the platform's value
``HOLD_SLACK_MARGIN``              10           see below
``PRE_FLOORPLAN_TCL``,             recovery and the reset nets are buffered only after global
``PRE_GLOBAL_PLACE_TCL``           removal      placement
                                   checks off
``POST_FLOORPLAN_TCL``,            checks on    the floorplan writes the setting into the SDC
``POST_GLOBAL_PLACE_TCL``                       of every later step
``POST_FINAL_REPORT_TCL``          figures      read by the report check
================================== ============ ==============================================

An earlier run of ``recovery`` without the hold margin met every setup check
but missed hold at BC by 0.66 ps at outputs of ``rec_cmd_data`` (-6.12 ps in
all), and the open timer read the same layout at -4.38 ps. Hold is a matter of
the layout, so we set ``HOLD_SLACK_MARGIN`` to 10 ps, and every run in the
results below had it.

Running
-------

The layout runs outside CI.

.. code-block:: sh

   make pnr                        # every build of PNR_BUILDS, stops at the first failure
   make -k pnr                     # every build, going on after a failure
   make pnr-engine                 # one build
   make pnr PNR_BUILDS="store dfi" # a chosen set

Each build runs synthesis, the flow up to its final report with three cores,
the open timer, the report check and the equivalence check, in
``build/pnr/NAME``. The tools and their command lines are described in
*Tools*, section "Place and route". The builds are defined in the Makefile as
the top module, the expected macro count and any parameters, so a reduced
top-level build is one line (``PNR_BUILD_NAME := mrw_top 0 NUM_CH=1 ..``).

Checks
------

``pnr/check_reports.py`` reads the reports of the final step and fails on a
missing file, a missing section or a line that it cannot parse. It takes:

* the worst and total negative setup and hold slack at each corner, from the
  final hook, and checks the worst setup slack against the flow's
  ``report_worst_slack``;
* the open timer's worst setup and hold slack at each corner (OpenSTA on the
  routed netlist with the flow's extracted parasitics);
* the router's violation report and a second design-rule check of the final
  layout;
* the signal nets with two or more pins and no wire;
* the cells, macros and the area of ``report_design_area``;
* the clocks and the gaps that ``check_setup`` reports, and whether the
  recovery and removal checks were on;
* the failing paths of each corner, with start, end and slack.

A build passes when both timers show no negative setup or hold slack at either
corner, no net is unrouted, both rule checks are clean, the constraints have no
gap and the macro count is the expected one.

The equivalence checker compares the routed netlist (``6_final.v``, without
fillers and taps) with the RTL, the macros at their pins. Registers are
matched freely, so the resizing and buffering of the flow need no mapping, and
every power-up state of the netlist must act as one of the RTL. Only a proof
passes, and a run that ends without an answer fails the build. To see that the
check can fail, we changed one ``AND2`` of a copy of the engine's routed
netlist into an ``OR2``, and the checker reported the copy as not equal.

Results
-------

All eight builds were first run by one ``make -k pnr`` on the RTL of commit
``1f6216d``. The builds whose RTL changed after that run were then laid out
again, one at a time with ``make pnr-NAME``, on three cores of a machine shared
with other runs. The commits below are those that each build records, the last
commit of ``rtl/`` and the commit of the repository.

========== ============ ============== =========
Build      RTL          Repository     Wall time
========== ============ ============== =========
``dfi``    ``c813e1a``  ``6025ec0``    105 s
``regs``   ``c813e1a``  ``6025ec0``    438 s
``engine`` ``4d4db22``  ``7cae5b9``    735 s
========== ============ ============== =========

No commit after ``c813e1a`` changes the RTL of ``dfi`` or ``regs``, so their
runs hold for ``7cae5b9`` too. The place and route step took most of each
run (89, 265 and 448 s), and the equivalence check 4, 69 and 135 s. The rows of
``safe``, ``filter``, ``recovery``, ``store`` and ``driver`` are those of the
first run, because their RTL has not changed since ``1f6216d``. They were not
run again with the layout files of this commit, which differ from those of that
run in comments and in the synthesis scripts, whose library and file list set-up
was moved into one shared script. Every build met every check.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Area (um2)
     - WC setup WNS / TNS (ps)
     - WC hold WNS / TNS (ps)
     - BC setup WNS / TNS (ps)
     - BC hold WNS / TNS (ps)
     - Open timer hold WC / BC (ps)
     - DRC (router / final)
     - Unrouted nets
     - Equivalence
     - Target
     - Date
   * - ``safe``
     - 456
     - 58
     - 932.0 / 0.0
     - 25.1 / 0.0
     - 1104.8 / 0.0
     - 10.5 / 0.0
     - 25.1 / 5.6
     - 0 / 0
     - 0 of 528
     - pass
     - ``make pnr``
     - 2026-12-21
   * - ``dfi``
     - 939
     - 120
     - 464.7 / 0.0
     - 39.2 / 0.0
     - 620.3 / 0.0
     - 7.9 / 0.0
     - 39.2 / 1.2
     - 0 / 0
     - 0 of 1,044
     - pass
     - ``make pnr-dfi``
     - 2026-12-21
   * - ``filter``
     - 1,822
     - 227
     - 446.6 / 0.0
     - 25.4 / 0.0
     - 576.8 / 0.0
     - 10.7 / 0.0
     - 32.6 / 6.1
     - 0 / 0
     - 0 of 2,002
     - pass
     - ``make pnr``
     - 2026-12-21
   * - ``recovery``
     - 1,739
     - 227
     - 419.9 / 0.0
     - 25.4 / 0.0
     - 568.2 / 0.0
     - 10.2 / 0.0
     - 25.9 / 6.3
     - 0 / 0
     - 0 of 1,956
     - pass
     - ``make pnr``
     - 2026-12-21
   * - ``store``
     - 1,578 + 2 macros
     - 924
     - 282.2 / 0.0
     - 24.9 / 0.0
     - 499.9 / 0.0
     - 8.4 / 0.0
     - 25.4 / 0.6
     - 0 / 0
     - 0 of 1,749
     - pass
     - ``make pnr``
     - 2026-12-21
   * - ``regs``
     - 22,383
     - 3,390
     - 41.2 / 0.0
     - 26.6 / 0.0
     - 368.5 / 0.0
     - 14.4 / 0.0
     - 27.1 / 12.7
     - 0 / 0
     - 0 of 22,579
     - pass
     - ``make pnr-regs``
     - 2026-12-21
   * - ``engine``
     - 32,581
     - 4,637
     - 91.4 / 0.0
     - 37.8 / 0.0
     - 408.7 / 0.0
     - 20.6 / 0.0
     - 39.7 / 18.9
     - 0 / 0
     - 0 of 33,768
     - pass
     - ``make pnr-engine``
     - 2026-12-21
   * - ``driver``
     - 41,226
     - 5,298
     - 93.2 / 0.0
     - 32.2 / 0.0
     - 597.7 / 0.0
     - 24.9 / 0.0
     - 35.4 / 24.8
     - 0 / 0
     - 0 of 41,651
     - pass
     - ``make pnr``
     - 2026-12-21

Cells are those of the routed layout, buffers and the clock tree included,
taps and fillers not. The area is that of ``report_design_area`` (every cell
but the fillers). WNS is the worst slack, so a positive figure is the margin.
The open timer's column gives its worst hold slack at each corner, and its
setup figures are in ``figures.txt`` of each build.

Known issues
------------

* The default build and the smallest top-level build are not laid out whole,
  and the lockstep comparator, the signatures and the glue of ``mrw_top`` are
  in no build.
* The unit builds do not time paths that cross units, or port paths with the
  clock tree's latency (see Constraints). The reset of a unit is timed from its
  port with the budget of an input, not from the synchronizer of ``mrw_top``.
* The open timer reads hold at BC up to 8 ps lower than the router. Both are
  checked, and the repair margin of 10 ps covered the difference in these
  runs, with 0.6 ps left on ``store`` and 1.2 ps on ``dfi``.
* The platform's FF and SS libraries do not give ``XOR2`` and ``XNOR2`` the
  same timing groups, and both timers drop the FF groups that the SS cells
  lack, so BC timing through these cells is not fully that of the FF library.
* The closest setup path of ``regs`` (41.2 ps at WC) runs from the input
  ``dfi_regs_active_fsp`` to ``dflt_sbe_inc_q`` of the configuration tables.
  ``engine`` and ``driver`` keep 91.4 and 93.2 ps at WC, the engine's on a path
  from the input ``regs_eng_cfg`` straight to the output ``eng_drv_delta``.
  Paths that cross units in ``mrw_top`` are timed only by ``make synth``, which
  misses the clock on the same RTL at seeds 0, 1 and 2 (see the README).
* ``driver`` has 34,816 cells after synthesis and 41,226 after layout. The
  flow adds port buffers for its 1,348 output bits, hold buffers, clock
  buffers and the buffers of its timing and slew repairs.
* The macro has one Liberty view, so it is timed with the same figures at WC
  and BC.
* There is no design-rule deck for ASAP7 beyond the router's own rules, so
  both rule checks are the router's.
