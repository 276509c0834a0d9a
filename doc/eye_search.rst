Eye search
==========

``mrw_eye_search`` finds the passing window of up to ``NUM_UNITS`` units in
parallel and returns its edges and centre. It owns the pass counters, the
majority vote, the coarse scan with its run tracking, the two fine scans
with their edge counts, the rescan passes and the centring arithmetic. The
sequencer writes the trims and issues the commands of each probe, and the
eye search only names positions and takes results. The rules it implements are those of
*Morwong-PHY interface specification*, sections Probes and One-dimensional
eye search. This note fixes the timing and the cases those sections leave
open.

We keep every position in split form ``{ui, tap}`` with ``tap < T``. No
divider and no multiplier is used. Each cycle does at most one add of two
10-bit fields and a compare, so the search spends cycles rather than logic,
which is acceptable because it is far from throughput-critical.

Structure
---------

The unit is split in two, with a thin wrapper that connects them and forms
the outputs.

===================== ==============================================================
Module                Holds
===================== ==============================================================
``mrw_eye_search``    the two parts below, probe positions, edge outputs, signature
``mrw_eye_ctrl``      phase and step control, settings, pass bookkeeping, setup
                      loops, coarse position, probe and pass counters
``mrw_eye_units``     per-unit pass counts, votes, runs, edges, work positions and
                      centres, as arrays over all units
===================== ==============================================================

The controller drives one operation a cycle into the unit datapath
(``ctrl_unit_op``, type ``eye_op_e`` in ``mrw_pkg``), together with the
coarse position, the split distance of the fine scan start, the minimum run
length, the first-run mode with a flag for point 0, and the vote threshold.
Every unit register is written only under an operation, so an idle
controller leaves every result unchanged. The datapath returns the found flags, whether any unit has a
qualifying run in the current pass, and whether the next fine probe would be
empty. Both parts are instantiated once, with the per-unit state held in
arrays, so the flop names are the same at every build.

Ports
-----

The port list is the one in *Morwong-PHY units and internal interfaces*,
section Inside the engine. Their behaviour in this unit:

=========================== ===================================================================
Port                        Behaviour
=========================== ===================================================================
``seq_eye_start``           Captures every ``seq_eye_*`` setting and starts a search. A start
                            during a search abandons it and starts again.
``seq_eye_clear``           Returns every register to its reset value. It wins over a start in
                            the same cycle.
``seq_eye_rescan``          Captured at the start. Low gives exactly one pass, as in the gate
                            step.
``seq_eye_recenter``,       Captured at the start. A re-centre start skips the coarse scan, see
``seq_eye_center``          Re-centre start.
``seq_eye_first_run``       Captured at the start. High in the WL step, where the chosen run is
                            the first qualifying run after a failing coarse point.
``eye_seq_probe_valid``     High from the cycle a probe is offered until the cycle of
                            ``seq_eye_probe_ack``, inclusive. Mask and positions are stable
                            meanwhile.
``eye_seq_probe_uniform``   High for every coarse probe of every pass, low for every fine probe,
                            even when all units of a fine probe happen to share a position.
``eye_seq_probe_mask``      Coarse: the units of the pass. Fine: units found in this pass whose
                            position is 0 or above.
``eye_seq_probe_pos``       Coarse: every entry holds ``c_k``, masked or not. Fine: each masked
                            unit's own position, 0 for units outside the mask.
``seq_eye_probe_ack``       Taken only while ``probe_valid`` is high.
``seq_eye_pass_valid``      Counted only from the cycle after the ack until the P-th pulse.
                            Pulses at other times are ignored.
``eye_seq_done``            One-cycle pulse at the end of every started search.
``eye_seq_found``           Set per unit at the end of the coarse scan of the pass that finds
                            it, held until the next start or clear. In a first-run search a
                            flat unit drops it in the cycle before ``done``. It is guaranteed
                            only from ``done`` on.
``eye_seq_center``          Written in the cycle before ``done`` and held until the next start
                            or clear. It is 0 for a unit that was not found. During the search
                            it shows the split points of the fine scans and is not a result.
``eye_seq_left``,           The edges of the pass that found the unit, held from ``done`` until
``eye_seq_right``           the next start or clear, 0 for a unit that was not found.
=========================== ===================================================================

Settings captured at start
--------------------------

=================== ======= ========================================================
Register            Width   Source
=================== ======= ========================================================
``unit_en_q``       N       ``seq_eye_unit_en``
``pass_units_q``    N       ``seq_eye_unit_en``, then the units still missing
``coarse_step_q``   10      S, halved at each rescan pass
``min_run_q``       8       F
``points_q``        8       N (coarse points), grown at each rescan pass
``passes_q``        3       P
``rescan_q``        1       ``seq_eye_rescan``
``recenter_q``      1       ``seq_eye_recenter``
``first_run_q``     1       ``seq_eye_first_run``
``range_start_q``   16      R0, for the rescan passes
``scan_len_q``      10      S + 2F of the pass, one more than the fine probes
``coarse_pos_q``    2 x 10  R0, widened
=================== ======= ========================================================

The settings of the search are these registers. The ``seq_eye_*`` inputs may
change freely after the start cycle.

Phases
------

The controller has a phase register and a step register.

============ ================================================================
Phase        Work
============ ================================================================
IDLE         waits for a start
SETUP        computes the minimum run length and splits S and F
COARSE       one uniform probe per coarse point, run tracking
LEFT         split point ``m``, fine scan around ``c_k1``, left edge count
RIGHT        fine scan around ``c_k2``, right edge count
RESCAN       one cycle, sets up the next pass
CENTRE       split-form midpoint of the edges of every found unit
DONE         one cycle, ``eye_seq_done`` high
============ ================================================================

A pass is SETUP, COARSE and, when some unit of the pass has a qualifying
run, LEFT and RIGHT. At the end of a pass the controller goes to RESCAN when
the search has rescans, S is 2 or more and some enabled unit is still not
found, and to CENTRE otherwise. Without rescans the phase sequence, and the
cycle timing of every probe, are those of the single-pass search.

Setup
~~~~~

Three small loops run side by side, one iteration per cycle:

* ``min_len`` counts while it is 0, or while the running sum of S is below F.
  It ends at ``max(1, ceil(F / S))`` and stops at 256, which no run can reach
  because N is at most 255. So S = 0 with F > 0 finds nothing.
* S is split into ``{ui, tap}`` by subtracting T from the tap field while it
  is T or more, counting the subtractions in the ui field.
* F is split the same way.

SETUP lasts ``max(min_len, floor(S / T), floor(F / T)) + 1`` cycles. When it
ends, a search with N = 0 or no enabled unit goes straight to CENTRE, finds
nothing and offers no probe. Otherwise the coarse phase begins.

Probe loop
~~~~~~~~~~

Every probe, coarse or fine, runs the same steps.

=========== ===========================================================================
Step        Work
=========== ===========================================================================
MASK        Builds the probe mask and clears the pass counts. In the coarse phase it
            also finishes the add of S to the coarse position (tap carry).
OFFER       ``eye_seq_probe_valid`` is high. Leaves on the ack, to COLLECT, or to VOTE
            when P = 0.
COLLECT     Each ``seq_eye_pass_valid`` adds ``seq_eye_pass & mask`` to the per-unit
            3-bit counts. The P-th pulse moves on to VOTE.
VOTE        ``vote[u] = mask[u] && count[u] >= floor(P / 2) + 1``, registered.
TRACK       Run tracking (coarse) or the edge count (fine) on the votes.
ADVANCE     Coarse: adds the split S to the position (raw field sums) and counts the
            point. Fine: adds 1 tap to every unit's position. Then either the next MASK
            or the next phase.
=========== ===========================================================================

A fine MASK that finds no unit at or above 0 goes to VOTE without offering the
probe, so that position counts as a fail for every unit and costs four
cycles.

The probe-to-probe timing is fixed. If the P-th pass pulse is in cycle ``t``,
VOTE is ``t+1``, TRACK ``t+2``, ADVANCE ``t+3``, MASK ``t+4`` and the next
``probe_valid`` rises in ``t+5``. Between the last coarse probe and the first
left probe there are nine extra cycles (SUM, CARRY, HALVE, LOAD, SUB, BORROW,
SUB, BORROW, BUMP), and between the last left probe and the first right probe
there are four (LOAD, SUB, BORROW, BUMP).

Unit operations
~~~~~~~~~~~~~~~

=================== =============================================================
Operation           Unit datapath work
=================== =============================================================
``EOP_RESTART``     every unit register to 0 (start or clear)
``EOP_PASS``        run lengths, run starts, best lengths, run locks, votes,
                    counts and the probe mask cleared; found flags and edges kept
``EOP_COARSE_MASK`` probe mask from the pass's units, counts cleared
``EOP_FINE_MASK``   probe mask from the units found in this pass at or above 0
``EOP_COUNT``       one pass result counted
``EOP_VOTE``        majority vote
``EOP_COARSE_RUN``  coarse run tracking
``EOP_COARSE_END``  units with a qualifying run become found
``EOP_LEFT_LOAD``   work position from ``c_k1``
``EOP_RIGHT_LOAD``  work position from ``c_k2``
``EOP_SUB``         work position minus the split distance, raw fields
``EOP_BORROW``      negative tap fixed
``EOP_LEFT_START``  work position plus one tap, left edge at the new position
``EOP_RIGHT_START`` work position plus one tap, right edge at the old position
``EOP_STEP``        work position plus one tap
``EOP_LEFT_EDGE``   left edge count, flat flag cleared on a failing probe
``EOP_RIGHT_EDGE``  right edge count
``EOP_SUM``,        field sums and carry of the edges, for the split point and the
``EOP_CARRY``       centre
``EOP_SPLIT``       split point from the sum
``EOP_HALVE``       centre from the sum, flat units dropped from the found set
=================== =============================================================

Coarse scan and run tracking
----------------------------

Point ``k`` is probed at ``c_k = R0 + k * S`` with every unit of the pass.
The position register holds ``{ui, tap}`` in two 10-bit fields. ADVANCE adds
the split S field by field, and the following MASK subtracts T from the tap
when the sum is T or more, adding 1 to ui. Both S and the tap are below T
after the split, so one subtraction always suffices.

Each unit keeps its current run (start position and length) and its best run
(start, end and length). TRACK updates them with the vote of point ``k``:

* A fail sets the current length to 0.
* A pass adds 1 to the length. When the old length was 0 the run starts at
  ``c_k``.
* After a pass, if the new length is at least ``min_len`` and strictly greater
  than the best length, the current run becomes the best run, with its end at
  ``c_k``.

The best run is thus replaced while a longer run is still growing, and a later
run of the same length never replaces an earlier one, which gives the lowest
``k1`` on a tie. No coarse result is stored. At the last point a unit of the
pass becomes found when its best length is non-zero. A non-zero best length
also marks the unit as found in the current pass, which is what the fine
scans use.

A first-run search (the WL step) adds a lock bit per unit. A pass at point 0
sets it, so the run that holds ``R0`` is never chosen. A fail clears it while
no run has been chosen and sets it once one has. While the lock is set the
best run is not replaced, so the chosen run is the first qualifying run that
starts after a failing point, and it still grows to its full length.

Fine scans and edge counts
--------------------------

The fine phases use one signed work position per unit, with 10-bit two's
complement ui and tap fields. A negative ui marks a position below 0.

The left phase first computes the split point ``m = floor((c_k1 + c_k2) / 2)``
of every unit found in this pass with the centre arithmetic (SUM, CARRY and
HALVE, see Centre) and keeps it in the unit's centre register, which is not
needed before CENTRE. Each scan then takes four preparation steps:

=========== ======================================================================
Step        Work
=========== ======================================================================
LOAD        work = best start (LEFT) or best end (RIGHT)
SUB         work.ui -= D.ui and work.tap -= D.tap, with D the split F
BORROW      a negative tap gets T added and ui loses 1
SUB         LEFT only, the same with D the split S
BORROW      LEFT only, as above
BUMP        work = work + 1 tap, with carry at T, and the edge register of every
            unit found in this pass is loaded
=========== ======================================================================

This gives the first scan position ``c_k1 + 1 - S - F`` on the left and
``c_k2 + 1 - F`` on the right, with S the step of the pass. Both scans have
``S + 2F - 1`` positions. When that is 0 or less, BUMP moves straight on to
the next phase. After each probe ADVANCE adds one tap, so positions ascend by
one. We subtract F and S one after the other rather than keep a split
``S + F``, because the second subtract costs two cycles and no register.

We do not form ``a_L``, ``a_R`` or the pass counts. Every left position is at
or below ``c_k1 + F - 1``, so it is counted exactly when it is at or below
``m``, and every right position is at or above ``c_k2 - F + 1``, so it is
counted exactly when it is above ``m``. In TRACK each unit compares its work
position with its split point and moves its edge register up by one tap:

* LEFT: the edge starts at the first scan position and moves up on every
  failing probe at or below ``m``. It ends at the first position plus the
  number of counted fails, which is ``a_L + 1 - n_L``.
* RIGHT: the edge starts one below the first scan position and moves up on
  every probe at or below ``m`` and on every passing probe above it. The
  uncounted positions take it to ``a_R - 1``, and each counted pass adds one.

A position below 0 is outside the probe mask, so its vote is 0 and it counts
as a fail. The left edge can start up to ``S + F - 1`` taps below 0. It is
held modulo 256 UI, which is exact because it ends at 0 or above. No unit
needs a pass counter or an extra register, and TRACK does one 10-bit compare
and one increment with carry at T.

No transition in the WL step
----------------------------

In a first-run search a unit that passes every probe of its left scan has
shown no rising transition, and the step must leave it at its default. Each
unit has a flat flag for this. BUMP of the left scan sets it for the units
found in the pass, and TRACK clears it on a failing vote at a probed
position. A position below 0 is not probed, so it counts as a fail for the
edge but leaves the flag alone.

A flat unit stays found until the end of the search. It takes the right scan
like any other unit found in the pass, and it does not start a rescan pass.
HALVE then clears its found flag and writes a centre of 0, and the outputs
show it as a unit that was not found, with edges of 0. The sequencer gives it
its default word and sets the step's error bit on its usual not-found path.

Rescan passes
-------------

The RESCAN cycle prepares the next pass from registered values only:

* ``coarse_step_q`` becomes ``floor(S / 2)`` (a shift),
* ``points_q`` becomes ``min(2N - 1, 255)`` (a shift and a decrement, 255
  when N is 128 or more),
* ``pass_units_q`` becomes the enabled units that are not found,
* the coarse position returns to R0 and the point and scan counters to 0,
* the setup loops restart with the new S, and ``scan_len_q`` becomes
  ``S' + 2F``,
* the unit datapath gets ``EOP_PASS``.

The next pass then runs SETUP, COARSE, LEFT and RIGHT exactly like the first.
Every coarse point of the new grid is probed again, including those of the
earlier grids, and nothing of an earlier pass is reused except the found flags
and the edges of the units it found. Those units are outside the probe mask
of every later probe. Their votes are 0 and their best length stays 0, so
neither run tracking nor the edge counts touch their edges again. The
decision to rescan uses the found flags after the last fine scan of the pass,
or after its coarse scan when that found nothing.

A pass costs the setup, about ``N * (P + 5)`` cycles of coarse probes and
``2 * (S + 2F - 1) * (P + 5) + 13`` cycles of fine probes when it finds a unit,
plus the sequencer's trim writes and settle time per probe. The worst search
(S = T = 256, F small, some unit never found) runs nine passes, the last ones
at 255 points.

Re-centre start
---------------

The closing pass of a training job re-centres the gate of every lane with
the two fine scans only, around the trained gate word and with S = 2T
(*Morwong-PHY interface specification*, Steps, Closing pass). A start with
``seq_eye_recenter`` high does this. In the start cycle the controller sends
``EOP_RECENTER`` instead of ``EOP_RESTART``, which clears the unit datapath
like a restart but marks every enabled unit as found in this pass, with
``c_k1 = c_k2 = seq_eye_center[u]``. SETUP then splits S and F as usual and
goes to LEFT instead of COARSE, and the search ends after the right scan:

* the fine scans are exactly steps 3 and 4 with the given S and F, and the
  split point is the given centre;
* ``seq_eye_points`` is not used, and ``seq_eye_rescan`` is ignored, because
  every enabled unit is found;
* ``eye_seq_found`` equals ``seq_eye_unit_en`` at ``done``.

No extra per-unit register is needed, since the centres go straight into the
edge registers and the split point comes from them as in a coarse pass.

Centre
------

CENTRE runs three steps on the work register of every unit:

=========== =====================================================================
Step        Work
=========== =====================================================================
SUM         ``ui = left.ui + right.ui``, ``tap = left.tap + right.tap``
CARRY       if ``tap >= T``: ``tap -= T``, ``ui += 1``
HALVE       ``centre.ui = ui >> 1``,
            ``centre.tap = (tap + (ui[0] ? T : 0)) >> 1``
=========== =====================================================================

The halving is exact. For even ``ui`` the linear value ``ui * T + tap``
halves to ``(ui / 2) * T + floor(tap / 2)``. For odd ``ui`` we move one UI
into the tap, ``(ui - 1) * T + (T + tap)``, whose first term is even, so the
result is ``((ui - 1) / 2) * T + floor((T + tap) / 2)``. Since ``tap < T``,
``T + tap < 2T`` and the new tap is below T, so no carry fix is needed after
the shift. This holds for odd T as well. The sum ui is at most 511, so the
centre ui fits 8 bits.

In CENTRE, HALVE writes ``eye_seq_center`` (0 for units not found), and the
next cycle is DONE. The centre is computed once, after the last pass, for
every found unit. In LEFT, SPLIT writes the same half into the centre
register of the units found in the pass, as their split point.

Timing
------

Every stage is one 10-bit add or subtract with a compare or a mux behind it,
well inside one 1.875 ns cycle at the slow corner. The widest logic is the
probe mask reduction (an OR over ``NUM_UNITS`` bits) that the controller reads
in the fine MASK step, the 3-bit pass counters of every unit, and the
split-point compare that feeds the edge increment in TRACK.

Cases the specification leaves open
-----------------------------------

* F = 0: the run qualification uses ``max(1, ceil(0 / S)) = 1``, and each
  scan has ``S + 2F - 1 = S - 1`` positions. The counts follow the same rule,
  with ``a_L = c_k1 - 1`` and ``a_R = c_k2 + 1``.
* A fine position where every found unit is below 0 is not offered as a probe
  and counts as a fail.
* N = 0 or an empty ``unit_en`` offers no probe and ends with nothing found,
  with or without rescans (a rescan of N = 0 would have ``N' = 0`` as well).
* P = 0 expects no pass pulse, so every unit fails every probe. An even P
  uses the same ``count > P / 2`` rule.
* S is not limited to 1 to T by this unit. The setup split handles any S up
  to 511 and the scan length ``S + 2F`` must stay below 1024, which holds up
  to the re-centre's ``S = 512``. S = 0 finds nothing unless F = 0. A search with rescans and S
  of 0 or 1 runs one pass. With S = 0 and F = 0 both scans are empty and
  the left edge comes out at ``c_k1 + 1``, one tap above the count rule.
* A re-centre start with ``seq_eye_unit_en`` empty offers no probe and ends
  with nothing found.
* ``eye_seq_probe_uniform`` marks the coarse probes only. A fine probe is
  never uniform, even when all of its units sit at one position.
* The centre and the edges of a unit that was not found are 0.
* A first-run unit whose left scan has no probed position (every position
  below 0, or an empty scan) has passed every probe it took and is dropped
  as flat.

Signature
---------

``eye_seq_signature`` is the XOR of the controller's and the datapath's
16-bit folds. Each fold is the XOR of the 16-bit words of the concatenation
of every register of that part, padded with zeros to a whole number of
words. It is combinational from the registers.

Checks
------

``mrw_eye_search_chk`` is bound into every instance. It keeps its own copy
of P, ``unit_en``, N, F, ``R0``, the rescan and first-run flags and the step
of the current pass, and checks the following.

* Exactly P pass pulses arrive between an ack and the next ``probe_valid`` or
  ``done``, and no pulse arrives outside that interval.
* ``probe_valid`` is never high while results are outstanding.
* ``probe_valid`` holds with a stable mask and positions until the ack, and
  drops after it.
* The probe mask is non-empty and within ``unit_en``. A uniform probe has one
  position for all units and covers exactly the enabled units not found in an
  earlier pass. A fine probe covers only units found in the current pass.
  Every masked tap is below T.
* A rescan pass starts only in a search with rescans and no re-centre, with
  S of 2 or more and some enabled unit not found. A re-centre search offers
  no coarse probe and ends with every enabled unit found. A search with
  rescans and some coarse point ends with every enabled unit found before
  HALVE, or with S below 2.
* ``done`` is a one-cycle pulse, and ``found`` is within ``unit_en``.
* At ``done``, for each found unit, with S the step of the pass that found
  it, the left edge lies within ``c_k1 - S - F + 1`` to ``a_L + 1``, the right
  edge within ``a_R - 1`` to ``c_k2 + S + F - 1``, the left edge is at most one
  above the right edge, both taps are below T, and the centre equals the
  linear ``floor((left + right) / 2)``. Units not found show a centre and
  edges of 0.
* In a first-run search, the chosen run of every found unit starts above
  ``R0``.
* At ``done``, the found set is the one before HALVE less, in a first-run
  search, the units that passed every left probe. The checker takes its own
  majority vote of each offered left probe from ``seq_eye_pass`` for this.

The checks are sampled at probe offers and at ``done`` rather than in every
cycle, so a register upset injected by the fault tests, which aborts the
engines within a few cycles, does not fire them in between.

Tests
-----

The unit testbench ``mrw_eye_tb`` drives the eye search and the Vref search
together and takes every expected probe, edge, centre, grid point and chosen
code from the C reference model. The rescan tests are ``eye_rescan_narrow``
(S = 8, F = 2 and a 6-tap eye at each of the eight alignments against the
coarse grid), ``eye_rescan_mixed`` (bits with no eye next to narrow ones),
``eye_rescan_straddle`` (eyes narrower than S across a UI boundary),
``eye_rescan_noise`` (random passes near the edges) and ``eye_rescan_random``
(with clears and resets), run at T = 32, 64, 100 and 256 in the test list.
Each of them fails when its stimulus reaches no rescan probe.
``eye_recenter`` runs re-centre starts around centres that have moved by up
to S from the eye, some of them close to 0, with noise and clears.
``eye_counted`` runs the corners of the edge counts, and ``eye_wl`` runs
first-run searches on periodic feedback, including runs that start at point
0.
