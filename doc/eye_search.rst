Eye search
==========

``mrw_eye_search`` finds the centre of the passing window of up to
``NUM_UNITS`` units in parallel. It owns the pass counters, the majority
vote, the coarse scan with its run tracking, the two fine edge scans and the
centring arithmetic. The sequencer writes the trims and issues the commands
of each probe, and the eye search only names positions and takes results.
The rules it implements are those of *Morwong-PHY interface specification*,
sections Probes and One-dimensional eye search. This note fixes the timing
and the cases those sections leave open.

We keep every position in split form ``{ui, tap}`` with ``tap < T``. No
divider is used anywhere. Each cycle does at most one add of two 10-bit
fields and a compare, so the search spends cycles rather than logic, which is
acceptable because it is far from throughput-critical.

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
``eye_seq_probe_valid``     High from the cycle a probe is offered until the cycle of
                            ``seq_eye_probe_ack``, inclusive. Mask and positions are stable
                            meanwhile.
``eye_seq_probe_uniform``   High for the whole coarse phase, low otherwise.
``eye_seq_probe_mask``      Coarse: the captured ``unit_en``. Fine: found units whose position
                            is 0 or above.
``eye_seq_probe_pos``       Coarse: every entry holds ``c_k``, masked or not. Fine: each masked
                            unit's own position, 0 for units outside the mask.
``seq_eye_probe_ack``       Taken only while ``probe_valid`` is high.
``seq_eye_pass_valid``      Counted only from the cycle after the ack until the P-th pulse.
                            Pulses at other times are ignored.
``eye_seq_done``            One-cycle pulse at the end of every started search.
``eye_seq_found``           Set per unit at the end of the coarse phase, held until the next
                            start or clear. It is guaranteed only from ``done`` on.
``eye_seq_center``          Written in the cycle before ``done`` and held until the next start
                            or clear. It is 0 for a unit that was not found.
=========================== ===================================================================

Settings captured at start
--------------------------

=================== ======= =========================================
Register            Width   Source
=================== ======= =========================================
``unit_en_q``       N       ``seq_eye_unit_en``
``coarse_step_q``   9       S
``min_run_q``       8       F
``points_q``        8       N (coarse points)
``passes_q``        3       P
``scan_len_q``      10      S + F, one more than the fine probes
``coarse_pos_q``    2 x 10  R0, widened
=================== ======= =========================================

The settings of the search are these registers. The ``seq_eye_*`` inputs may
change freely after the start cycle.

Phases
------

The control is a phase register and a step register.

============ ================================================================
Phase        Work
============ ================================================================
IDLE         waits for a start
SETUP        computes the minimum run length and splits S and F
COARSE       one uniform probe per coarse point, run tracking
LEFT         fine scan around ``c_k1``, left edge filter
RIGHT        fine scan around ``c_k2``, right edge filter
CENTRE       split-form midpoint of the edges
DONE         one cycle, ``eye_seq_done`` high
============ ================================================================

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
TRACK       Run tracking (coarse) or the edge filter (fine) on the votes.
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
left probe there are four extra cycles of fine preparation (LOAD, BUMP, SUB,
BORROW), and the same holds between the last left probe and the first right
probe.

Coarse scan and run tracking
----------------------------

Point ``k`` is probed at ``c_k = R0 + k * S`` with every enabled unit. The
position register holds ``{ui, tap}`` in two 10-bit fields. ADVANCE adds the
split S field by field, and the following MASK subtracts T from the tap when
the sum is T or more, adding 1 to ui. Both S and the tap are below T after the
split, so one subtraction always suffices.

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
``k1`` on a tie. No coarse result is stored, and there is no second pass.
At the last point a unit is found when its best length is non-zero.

Fine scans and edge filters
---------------------------

The fine phases use one signed work position per unit, with 10-bit two's
complement ui and tap fields. A negative ui marks a position below 0.

Preparation takes four steps:

=========== ======================================================================
Step        Work
=========== ======================================================================
LOAD        work = best start (LEFT) or best end (RIGHT). Current runs and the
            left-edge flag are cleared.
BUMP        work = work + 1 tap, with carry at T.
SUB         work.ui -= D.ui and work.tap -= D.tap, with D the split S (LEFT) or
            the split F (RIGHT).
BORROW      a negative tap gets T added and ui loses 1.
=========== ======================================================================

This gives the first scan position ``c_k1 + 1 - S`` on the left and
``c_k2 + 1 - F`` on the right. A scan has ``S + F - 1`` positions. When that
is 0 or less, BORROW moves straight on to the next phase. After each probe
ADVANCE adds one tap, so positions ascend by one.

The edge filter uses a window ``W = max(F, 1)`` and only counts found units.
In TRACK each such unit updates a run of consecutive passing positions, as in
the coarse scan but with the length held at 255:

* LEFT: the first time a run reaches ``W``, its start becomes the left edge
  and a per-unit flag blocks later updates. Positions ascend, so this is the
  lowest ``x`` with ``x`` to ``x + W - 1`` all passing.
* RIGHT: every time a run is ``W`` or longer, the current position becomes the
  right edge. The last one written is the highest ``x`` with ``x - W + 1`` to
  ``x`` all passing.

The edge registers are loaded with ``c_k1`` and ``c_k2`` by the coarse phase,
so a unit whose filter never fires keeps them. A window is only judged on
scanned positions. For the left scan the last candidate start is therefore
``c_k1 + F - W``, and for the right scan the first candidate end is
``c_k2 - F + W``.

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

HALVE writes ``eye_seq_center`` (0 for units not found), and the next cycle is
DONE.

Cases the specification leaves open
-----------------------------------

* F = 0: the run qualification uses ``max(1, ceil(0 / S)) = 1``, each scan
  still has ``S + F - 1 = S - 1`` positions, and the edge filters use a
  window of one position.
* A fine position where every found unit is below 0 is not offered as a probe
  and counts as a fail.
* N = 0 or an empty ``unit_en`` offers no probe and ends with nothing found.
* P = 0 expects no pass pulse, so every unit fails every probe. An even P
  uses the same ``count > P / 2`` rule.
* S is not limited to 1 to T by this unit. The setup split handles any S up
  to 511, and S = 0 finds nothing unless F = 0.
* The centre of a unit that was not found is 0.

Signature
---------

``eye_seq_signature`` is the XOR of the 16-bit words of the concatenation of
every register of the unit, padded with zeros to a whole number of words. It
is combinational from the registers.

Checks
------

``mrw_eye_search_chk`` is bound into every instance. It checks the
following.

* Exactly P pass pulses arrive between an ack and the next ``probe_valid`` or
  ``done``, and no pulse arrives outside that interval.
* ``probe_valid`` is never high while results are outstanding.
* ``probe_valid`` holds with a stable mask and positions until the ack, and
  drops after it.
* The probe mask is non-empty and within ``unit_en``. A uniform probe has one
  position for all units, and every masked tap is below T.
* ``done`` is a one-cycle pulse, and ``found`` is within ``unit_en``.
* At ``done``, for each found unit, the left edge lies within ``c_k1 - S + 1``
  to ``c_k1``, the right edge within ``c_k2`` to ``c_k2 + S - 1``, and the
  centre equals the linear ``floor((left + right) / 2)``. Units not found
  show a centre of 0.
