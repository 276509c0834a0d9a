Coverage
========

We measure line and branch coverage of the RTL with Verilator, on the same
testbenches the simulator runs (``mrw_tb`` and ``mrw_eye_tb``, plus the
SECDED smoke testbench). The target is 90% of the lines and 90% of the
branches of the RTL in ``rtl/mrw.f``, over all units together, with every
exclusion carrying its reason. The cover properties of the checkers are
counted in the same run, and each must be hit at least once.

How it runs
-----------

``make coverage`` uses one Verilator model for every testbench and parameter
set that has a ``vlt`` line in the test list. Every line of the list that uses
one of these models is run against it, ``vlt`` or not. At present these are
the default build of ``mrw_tb``, ``mrw_eye_tb`` at the default and at
``TAPS_PER_UI`` 100, ``mrw_secded_tb`` and the model self-test.

The merge takes the lines of these builds from every list:
``dv/tests/tests.txt`` and the lists it includes (``train.txt``, ``rsp.txt``,
``scrub.txt``, ``drift.txt``, ``track.txt``, ``range.txt``, ``gate_job.txt``
and ``restore.txt``). It leaves out lines at a parameter set without a ``vlt``
line (for example ``-GNUM_CH=4 -GLANES_PER_CH=4``), because each set would be
one more top-level build, and these run in the simulator in ``make test``
only. A macro-build line (``macros``) at a measured parameter set runs on a
model of its own that reads the SRAM model, and the testbench reaches its
shadow banks through the model's own access functions.

The models are those of ``make test``. Every Verilator model is built with
``--coverage-line --coverage-user`` into ``build/vlt``, so the two targets
share one build, and each ``vlt`` run of ``make test`` writes its counts next
to its log. The coverage target takes those counts as they are when the run
passed and its data file is newer than the model, and runs only the other
lines. A second build of a model that is up to date takes a few seconds,
because Verilator skips identical output and make finds every object current.
Line points in the testbench and checkers are switched off by a
configuration file (``dv/coverage/verilator.vlt``), because only the RTL is
measured and the top-level model is large.

Every run must pass by the rule of ``make test``, whether its line has
``vlt`` or not, and a run that fails or reaches the wall-clock limit fails
the target. The only exception is a line known to fail, flagged ``xfail``,
or ``xfail-vlt`` when it fails under Verilator alone. Its reason is written
in the comment lines directly above it in the list, which the list parser
requires for ``xfail-vlt``. Such a run is reported as ``XFAIL`` with that
reason, in the output and in ``summary.txt``, is left out of the merge, and
stands in the README's known issues. The figures are still worked out, over
the runs that passed, so that one failing run does not hide them. The data
files are merged with ``verilator_coverage`` after the instance path is
stripped from every line and branch point, so the eye search unit testbench
and the top level add up on the same source lines.

We checked the rule on the default ``mrw_tb`` model with two temporary
lists, each of ``reg_access`` seed 1 and ``reg_access`` seed 2 with
``+MAX_CYCLES=2000``, whose watchdog stops it, and with the figure and
cover-point bars lowered for the small data set. Without a flag the second
run failed the target. With ``xfail-vlt`` and a comment above it, it was
reported as ``XFAIL`` with that comment and the target passed. A list of
``reg_access`` seed 1 and ``gate_job_hold`` seed 2 failed the target on the
second run, whose testbench reported at cycle 61,956 gate steps of
handed-over channels pending for 64 cycles of the job.

Runs start longest first, by the times of the last run in the same output
folder (``run_times.txt``), and a run with no recorded time starts before
every timed one.

Lines with ``randinit`` start from Verilator's randomized reset, drawn from
the line's seed (``+verilator+rand+reset+2`` and ``+verilator+seed``). It
randomizes every variable of the model, testbench and checkers included, so
the testbench sets its own state at time 0. The initial-edge option of the
build clocks every flop once at time 0, on that random state. The testbench
therefore holds ``rst_n`` low from time 0, so the device model takes its
reset branch at that edge, and keeps the bound checkers off until the reset
has reached the flops.

The fault-injection tests run in these models as in the simulator. An engine
upset is a plain write of the flipped value into the flop's variable (the
table in ``dv/tb/mrw_tb_upset.svh``, written by ``dv/scripts/engine_flops.py``
from a synthesis netlist of ``mrw_train_engine``), because a forced variable
gets a second driver in the Verilator build. The checkers inside the upset
engine are turned off until the clear resets both engines, since an upset
puts that engine in a state no legal sequence reaches.

Verilator inlines every task at every call site, so the APB transfer and the
large checks of the fault, corner and drift tests run in server processes
that the tests post requests to. This keeps the top-level model's C++ to a
size the compiler can take.

The results are written under ``build/coverage``:

=================== ==========================================================
File                Contents
=================== ==========================================================
``summary.txt``     lines and branches per module and in total, cover points
``uncovered.txt``   every line and branch of the RTL with a count of zero
``annotated/``      sources annotated by ``verilator_coverage``, zero counts
                    marked ``%000000``
``merged.info``     the merged data in lcov form
``runs/``           one log and one data file per run
``run_times.txt``   wall time of each run, read by the next run
=================== ==========================================================

Note that an annotated file starts with one header line, so its line numbers
are one above those of the source.

The target fails when a run fails that is not flagged as an expected
failure, when the line or branch total is below 90%, when a cover point has
no hit and no waiver, when an exclusion or a waiver matches no
point, when a waived point was hit, when a file of ``rtl/mrw.f`` was read by
no model, or when a figure or record cannot be parsed. A file that a model
read but that produced no point (``mrw_train_engine``) is listed as such.

Cover points
------------

Every cover property of the bound checkers and every bin of a covergroup is
one point, summed over all runs and instances. A cover property is named by
its file and label (``dv/checkers/mrw_apb_chk.sv:c_shadow_access``), a
covergroup bin by its file and ``<covergroup>.<coverpoint>.<bin>``. The
summary lists each point with its count, and then every point that was not
hit, with its waiver if it has one.

A point that is never hit fails the target unless ``dv/coverage/cover_waivers``
lists it, one point a line, as the point's name followed by the reason:

::

    dv/checkers/mrw_dfi_chk.sv:c_phyupd_timeout  no test withholds the phyupd acknowledge yet

The reason must have at least three words. The file holds no waiver at
present.

Exclusions
----------

``dv/coverage/exclusions`` holds one exclusion a line, as a file, a line range
or a function name, optionally limited to lines or branches, followed by its
reason. A function name is looked up in the current source, so the exclusion
follows the function when the file is edited.

================================================= =====================================================
Excluded                                          Reason
================================================= =====================================================
``mrw_ucode_pkg`` (whole file)                    builder functions of the program ROM constant,
                                                  folded at elaboration
``kind_reset_codewords`` (``mrw_cfg_tables``)     builds ``KIND_RESET_CW``, folded at elaboration
``slot_table``, ``reset_table``                   build ``WORD_SLOT`` and ``WORD_RESET_CW``, folded
(``mrw_trim_driver``)                             at elaboration
``word_index`` (``mrw_trim_driver``)              an ``if`` arm holding only a ``return`` is never
                                                  counted
branches of ``slot_kind`` (``mrw_pkg``)           as ``word_index``, and the falling counts of the
                                                  following ``else`` arms show every arm is taken
``offset_add`` (``mrw_trim_delta``)               a ``case`` arm holding only a ``return`` is never
                                                  counted
``item_entry`` (``mrw_recovery``)                 as ``offset_add``
================================================= =====================================================

Both ``return`` limits are those of Verilator 5.052. The ``if`` form was shown
on a small probe module, in which such an arm counted zero although the
function's results prove it was taken. The ``case`` form shows in
``item_entry`` itself, whose ``case`` line counts 48 while every arm counts
zero. Note that the saturation arms of ``offset_add`` are therefore not
measured at all.

The SRAM macro model (``rtl/sim``) is not measured, because the coverage
models use the default build with flop RAMs.

Build and run times
-------------------

A full training took 8 to over 30 minutes under Verilator when every model was
compiled at ``-O0``, against seconds in the simulator. The models are now
compiled at ``-O2``, except the files that define a coroutine, which stay at
``-O0``. Those files hold the initial processes of the testbenches, which
Verilator cannot split, and they set the compile time. Verilator inlines a
task at every call, so the dispatch of ``mrw_tb`` calls each test task from
one place, and the eye search testbench runs every test through one search
loop and one grid loop. Before that change the fault-test process of
``mrw_tb`` was 117 MB of C++ and the model 356 MB, and the two largest files
took the last 20 minutes of an eight-job build. Now they are 64 MB and 226 MB.
The eye search testbench went from one 47 MB process to 24 MB. The build
options are listed in ``tools/README.rst``.

The figures below were taken with each command held to two cores
(``taskset -c 0,1`` or another pair) while seven other jobs shared the
eight-core machine, at a load average of 15 to 40, so the wall times are
pessimistic. Processor times are given where they were recorded.

================================================= ================================== ==================================
Measured                                          Figure                             Command or target
================================================= ================================== ==================================
``mrw_tb`` model, two cores                       533 s wall: Verilator 140 s, then  ``vlt-build`` of ``tools/flow.mk``,
                                                  the compile, 64 MB file done 202 s ``VLT_BUILD_JOBS=2``
                                                  after it started
``mrw_tb`` model, scheduler file at ``-O2``       826 s wall, 532 s processor        ``vlt-build``, ``VLT_BUILD_JOBS=2``
``mrw_secded_tb``, self-test models               31 s and 13 s processor            ``vlt-build``, ``VLT_BUILD_JOBS=2``
``mrw_eye_tb`` model, two cores                   339 s wall, of which its one       ``vlt-build``, ``VLT_BUILD_JOBS=2``
                                                  47 MB process file took the last
                                                  160 s alone
``mrw_eye_tb`` model, one search loop             169 s wall, 71 s processor,        ``vlt-build``, ``VLT_BUILD_JOBS=2``
                                                  largest file 24 MB
``train_time`` seed 1 (P = 1), Verilator          59 s processor, 267,618 cycles;    ``vlt-run``
                                                  54 s with the scheduler at ``-O2``
13 ``vlt`` lines of ``mrw_tb``, Verilator         1.4 to 24 s processor each, 4,700  ``vlt-run``
                                                  to 5,100 cycles a second
``rate_switch`` seed 1, Verilator                 225 s processor, 1,074,451 cycles  ``vlt-run``
``drift_residual`` seed 1, Verilator              148 s processor, 667,557 cycles    ``vlt-run``
``train_full`` seed 4 (7 passes), Verilator       70 s processor, 369,484 cycles     ``vlt-run``
24 ``mrw_eye_tb`` lines, Verilator                15 s processor together            ``vlt-run``
``train_full`` seed 1, simulator                  8.4 s processor, 242,885 cycles    ``sim-run``
A simulator run that stops at once                1.3 s processor                    ``sim-run``
Scheduler file at ``-O2`` instead of ``-O0``      33.5 and 39.5 s against 37.6 and   ``train_time`` seed 1, 150,000
                                                  41.0 s processor                   cycles, one core, two pairs
================================================= ================================== ==================================

A Verilator run of the top level takes about 1 s of processor time per 4,500
to 5,200 DFI cycles, the simulator about 1 s per 34,000 after its 1.3 s start,
so a top-level line costs six to seven times as much under Verilator. The
profile of ``train_time`` is spread over the design's combinational functions,
which Verilator evaluates in the active region after every wake-up of a
testbench process as well as after the clock edge. Note that the two
simulators draw different channels from the same seed, so the cycle counts of
a line differ between them (``train_time`` seed 1 at P = 1, its settings
before it took the slowest of the specification's table, trained for 215,113
DFI cycles in the simulator and 266,537 under Verilator).

The models are built with coverage on because one build then serves both
targets. The cost of the coverage counters to the run time was not measured
against a model without them.

Results
-------

The figures below come from the ``make coverage`` of a full ``.ci/run`` on a
clean clone of commit ``c46ca12``, over every list, macro-build lines included.
243 of its 244 runs passed under Verilator, and 242 were merged: the model
self-test holds no point, and ``gate_job_hold`` seed 2, a line without
``vlt``, failed under Verilator and was left out, which the earlier rule
allowed. It passed in the simulator. The failure came from two testbench
faults, corrected since (see the test plan, Gate steps during a job). Under
the rule above such a failure fails the target.

==================== ======== ==========
Unit                 Lines %  Branches %
==================== ======== ==========
``mrw_ram_sp``       100.00    81.82
``mrw_cfg_tables``    96.31    96.97
``mrw_fsp_regs``      86.55    95.24
``mrw_apb_regs``     100.00    98.68
``mrw_trim_store``    99.54    98.86
``mrw_trim_driver``  100.00    99.19
``mrw_recovery``      99.36   100.00
``mrw_dfi_ctrl``      95.42    98.46
``mrw_rsp_filter``    99.14   100.00
``mrw_ls_resync``     90.32    87.50
``mrw_pattern``       99.46    96.00
``mrw_eye_ctrl``      95.77    95.65
``mrw_eye_units``     99.58    98.94
``mrw_vref_search``   98.41    95.81
``mrw_seq_issue``     91.62    96.23
``mrw_seq_osc_fix``   97.96   100.00
``mrw_seq_ctrl``      98.89    98.86
``mrw_train_seq``    100.00    96.00
``mrw_drift_track``   99.21   100.00
**Total**             97.89    97.43
==================== ======== ==========

Every other unit of ``rtl/mrw.f`` with points is at 100% of both. The total is
3896 of 3980 lines and 2997 of 3076 branches.

All 54 cover points were hit, and the waiver file holds none.

The annotated files mark excluded lines ``%000000`` like any other, because
``verilator_coverage`` does not read the exclusion file.

Gaps and the tests that would close them
----------------------------------------

Line numbers below are source line numbers, as in ``uncovered.txt``.

* ``mrw_safe_state`` (63 to 71): the default and MR-table causes reported
  by the register file are never captured. A missing test should flip two
  bits of a default-table word and of an MR-table entry, then read each by
  APB and, for the MR table, through an engine.
* ``mrw_cfg_tables`` (149 to 176, 277 to 282, 324 to 375): scrub write-back
  and UE reports need single- and double-bit flips in an MR-table entry and
  a default-table word (the planned *Uncorrectable default word* case).
* ``mrw_dfi_ctrl`` (307 to 426): job abort in the default-load, job, mirror
  and timeout-load states, the step timeout and the late bulk load. A
  responder that stops taking commands during CBT (step timeout) and upsets
  timed into each handshake state would reach them. The PHY update request
  (532 to 547) is never raised in the merged runs. The planned *phyupd
  withheld* test (no ``dfi_ctrlupd_req``, ``dfi_phyupd_ack`` held low past
  the limit, then granted) would cover it and the counter in
  ``mrw_apb_regs`` (502 to 504).
* ``mrw_recovery`` (144 to 293): a recovery command not taken within
  ``STEP_LIMIT`` needs a responder that holds ``cmd_req_ready`` low during
  recovery, the orphaned hold (156 to 157) an abort while a command is held,
  and the Vref fallback (144 to 145) an uncorrectable CA or write Vref entry.
* ``mrw_trim_store`` (253 to 254, 402 to 407): an APB access to a bank while
  a mirror write to it is pending, and a double-bit flip in a shadow word
  that an APB read then reads.
* ``mrw_trim_driver`` (154 to 167, 370 to 373, 468 to 478): no delay step is
  negative or carries across a UI, no write DQ delta from the oscillator
  tracker reaches the driver, and the trim bus never holds its value for an
  uncorrectable word. A drift test that moves the oscillator count both
  ways, on words trained near ``{0, 0}`` and ``{255, T-1}`` (the planned
  *Drift residual* case), and a double-bit flip in an active word would
  cover them.
* ``mrw_train_seq`` (369 to 394): ``OP_TWR`` is never executed, and the
  probe write with no lane left needs a probe with one lane in the mask. The
  default arms (280, 383 to 394, 522) are reachable only from an illegal
  state value, which an upset test forcing an unused encoding would reach.
* ``mrw_eye_search`` (241 to 246): a coarse or left scan that runs out of
  positions needs a window at the top of the delay range in ``mrw_eye_tb``.
  Lines 292, 312 to 314 and 683 are default arms, as in the sequencer. We
  did not analyse the other zero lines of this unit (222 to 417).
* ``mrw_pattern`` (116): a response with more beats than ``BEATS_PER_RSP``
  before its last beat needs a responder mode that sends extra beats.

Known issues
------------

* ``gate_job_hold`` seed 2 fails under Verilator. It is not flagged
  ``xfail-vlt``, because its cause has not been traced, so ``make coverage``
  fails. No full ``make coverage`` has been run under the current rule.
* The seven macro-build lines and ``train_stall`` seed 16 failed under
  Verilator in the run of the Results and are left out of its figures. Under
  Verilator the error branches of the old shadow backdoor, which waited on
  named events, ran at time 0 in the macro build. The backdoor now reaches a
  bank on the SRAM model through the model's own access functions. ``train_stall`` seed 16 drew a different stall point in
  Verilator, because the two simulators draw different random numbers from
  one seed, and the test expected channel 0 where the specification reports
  channel 1. The test now takes the channel from the command left on offer.
  Each of the eight lines, and the four backdoor lines added to the default
  macro build, passed under Verilator on its own afterwards. No full ``make
  coverage`` has been run since.
* Verilator skips an unchanged model only when its command line is the same.
  Its thread count follows the cores the run may use, so a second run held
  to a different number of cores rebuilds every model.
* The top-level coverage model is large. Its largest C++ file was 111 MB
  when measured with every file in one group, and an earlier attempt with the
  testbench points still on (167 MB) was stopped by the kernel when the
  machine ran out of memory. With one call site per test task the largest is
  64 MB. A build runs as many compiler processes as there are jobs, and each
  of the largest takes 1 to 2 GB.
* The fault-injection lines and the ``randinit`` lines of the default build
  carry ``vlt`` and count towards coverage. Their lines at other parameter
  sets stay simulator-only, because each parameter set is one more model
  build.
* The parameter sets without a ``vlt`` line (for example
  ``-GNUM_CH=4 -GLANES_PER_CH=4``) are not measured, and neither are the
  macro-build lines at those sets. ``--all-builds`` builds them too, at about
  one more model build each.
* Every Verilator model is built with coverage counting on. Its cost to the
  run time of ``make test`` was not measured against a model without it.
