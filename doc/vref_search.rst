Vref search
===========

``mrw_vref_search`` runs the Vref grid of the two 2D steps. It names each
grid point (a code per group, the groups taking part and the settings of the
point's search), reads the edges of the eye search once the point's search is
done, scores every group taking part and keeps each group's best code. The
sequencer sets the Vrefs, starts the eye search of every point and, after the
grid, the final search with rescans. The rules are those of *Morwong-PHY
interface specification*, section Two-dimensional search. This note fixes the
timing and the cases that section leaves open.

A group is a lane in RD_2D (``seq_vref_per_lane`` high, groups 0 to L-1,
unit ``u`` in group ``u / 8``) and the whole channel in WR_2D (group 0 holds
every unit). Widths are kept in split form, so no multiply by T and no divide
is needed anywhere.

Ports
-----

The port list is the one in *Morwong-PHY units and internal interfaces*,
section Inside the engine. Their behaviour in this unit:

========================= =====================================================================
Port                      Behaviour
========================= =====================================================================
``seq_vref_start``        Captures the grid, the group mode and the default codes and starts
                          the grid. A start during a grid abandons it.
``seq_vref_clear``        Returns every register to its reset value. It wins over a start.
``vref_seq_point_valid``  High from the cycle a point is offered until the cycle of
                          ``seq_vref_point_ack``, inclusive. Codes, masks, ``unit_en`` and
                          ``halve`` are stable meanwhile and until the next point.
``vref_seq_code``         During a point: the code of every group taking part. A group not
                          taking part shows the code of the lowest group taking part, so
                          ``vref_seq_code[0]`` is the common code of a uniform point. After
                          ``done``: the chosen code of every group (best code, or the default
                          at score 0). In WR_2D every entry holds group 0's code.
``vref_seq_uniform``      Every group taking part is at one code.
``vref_seq_unit_en``      The units of the groups taking part.
``vref_seq_halve``        The point's search uses ``S' = max(1, floor(S / 2))`` and
                          ``N' = min(2N - 1, 255)``. High from the repeat on.
``seq_vref_point_ack``    The Vrefs are set and the point's search has started. Taken only
                          while ``point_valid`` is high.
``eye_seq_done``          Ends the wait for the point's search. Seen only after the ack.
``eye_seq_found``,        Read one unit a cycle after ``eye_seq_done``. The eye search holds
``eye_seq_left``,         them until its next start, and the sequencer starts the next search
``eye_seq_right``         only with the next point's ack.
``vref_seq_done``         One-cycle pulse when the grid is finished.
``vref_seq_found``        Group has a score above 0. Final from ``done`` on, held until the
                          next start or clear.
========================= =====================================================================

Registers
---------

==================== ========== ============================================================
Register             Width      Meaning
==================== ========== ============================================================
``per_lane_q``       1          group mode
``grid_q``           18         START, STEP and POINTS of the grid
``quarter_q``        5          ``q = max(1, floor(STEP / 4))``
``point_q``          4          point index inside the phase
``grid_code_q``      11         ``START + j * STEP``, unclamped (at most 127 + 14 * 127)
``offset_q``         8          ``i * q`` of the fine grid, two's complement
``halve_q``          1          the repeat has started
``group_mask_q``     L          groups of the point
``code_q``           L x 7      codes of the point, then the chosen codes
``base_q``           L x 7      ``b`` of each group, taken when the fine grid starts
``best_score_q``     L x 17     best score, ``{ui[8:0], tap[7:0]}``
``best_code_q``      L x 7      code of the best score, the default until a score above 0
``score_q``          L x 17     running minimum width of the point
walk and stages      about 60   unit index, two pipeline stages of the width
==================== ========== ============================================================

Phases
------

============ =================================================================
Phase        Points
============ =================================================================
IDLE         none, waits for a start
COARSE       ``START + j * STEP`` for ``j = 0 .. POINTS - 1``, every group
REPEAT       the same codes again, with ``halve``, groups at score 0 only
FINE         ``b + i * q`` for ``i = -3, -2, -1, 1, 2, 3``, groups above 0 only
DONE         one cycle, ``vref_seq_done`` high
============ =================================================================

Every point runs the same steps:

=========== ==============================================================================
Step        Work
=========== ==============================================================================
PREP        Computes the point's codes, mask and flags into registers, or, after the last
            point of a phase, chooses the next phase.
OFFER       ``vref_seq_point_valid`` is high until the ack.
WAIT        Waits for ``eye_seq_done``. Every group's running minimum is set to its
            largest value.
SCORE       Walks the units, one a cycle, ``NUM_UNITS`` cycles.
DRAIN       Lets the two width stages empty, three cycles.
UPDATE      Every group taking part whose score is strictly above its best takes the
            point's code and score.
NEXT        Advances the point index, the coarse code and the fine offset.
=========== ==============================================================================

The next ``vref_seq_point_valid`` (or ``vref_seq_done``) rises
``NUM_UNITS + 7`` cycles after ``eye_seq_done``, 23 cycles in the default
build, and one cycle later when the point starts a new phase. This is small next to a point's search, which takes thousands of
cycles.

The phase after COARSE is REPEAT when some group has score 0, otherwise FINE
when some group has a score above 0, otherwise DONE. After REPEAT it is FINE
or DONE by the same rule. The groups of the repeat and of the fine grid are
registered when the phase begins and do not change during it.

Codes
-----

Coarse and repeat codes come from ``grid_code_q``, which starts at START and
adds STEP at every point. The code offered is the accumulator clamped to 127.

Fine codes are ``clamp(base[g] + offset)`` with the sum in 9-bit two's
complement (``-93`` to ``220``), clamped to 0 to 127. The offset starts at
``-3q`` (``0 - q - 2q``, a shift and two subtractions), and NEXT adds ``q``,
or ``2q`` when moving from ``i = -1`` to ``i = 1``. No multiply is used.

Scores
------

A group's score at a point is the smallest width of its units, with width 0
for a unit that was not found. The walk reads unit ``u`` in cycle ``u`` of
SCORE and computes ``right - left + 1`` in two registered stages:

1. ``ui = right.ui - left.ui`` and ``tap = right.tap + 1 - left.tap``, each
   in 10 bits;
2. a negative tap gets T added and ui loses 1, a tap equal to T becomes 0 and
   ui gains 1, and a unit not found gives 0; the result replaces the running
   minimum of the unit's group when it is smaller.

Widths are compared as 17-bit numbers ``{ui, tap}``. Since ``tap < T <= 256``
this order is the order of the linear widths. The widest width,
``256 * T`` taps, is ``{256, 0}``, so ui needs 9 bits. Each stage is a 10-bit
add and, in the second, a 17-bit compare, well inside the 533 MHz cycle. In
WR_2D all units fold into group 0, so one walk serves both modes.

Cases the specification leaves open
-----------------------------------

We decided the following, and the reference model follows the same reading.

* ``b`` is the group's best code when the fine grid starts. It does not move
  while the fine grid runs, even though fine points can replace the best
  code.
* The groups of the repeat are those at score 0 after the coarse grid, and
  they take part in every repeat point, even after one of its points gives
  them a score. The groups of the fine grid are those above 0 when it starts.
  With no such group the fine grid is skipped.
* Clamped codes are measured as ordinary points, duplicates included. A
  duplicate can only replace the best point with a strictly higher score.
* POINTS = 0 gives no coarse point and no repeat point. Every group keeps its
  default, and ``vref_seq_found`` is 0.
* The repeat sets ``halve`` for its own points and for every fine point.
* In WR_2D only group 0 exists. ``vref_seq_group_mask`` is 1, every entry of
  ``vref_seq_code`` carries group 0's code, and ``vref_seq_found`` has only
  bit 0. The default of group 0 is ``seq_vref_dflt[0]``.

Signature
---------

``vref_seq_signature`` is the XOR of the 16-bit words of the concatenation of
every register of the unit, padded with zeros to a whole number of words. The
engine folds it into the eye search's slice of the engine signature.

Checks
------

``mrw_vref_search_chk`` is bound into every instance. It checks:

* ``point_valid`` holds, with stable codes, masks, ``unit_en``, ``halve`` and
  ``uniform``, until the ack, and drops after it; an ack comes only with
  ``point_valid``.
* The codes and masks of a point are known, the group mask is non-empty and
  within the groups of the mode, ``unit_en`` is the units of the masked
  groups, and ``uniform`` is high exactly when every masked group is at
  ``vref_seq_code[0]``.
* ``done`` is a one-cycle pulse, never with a point on offer or a search
  outstanding, and ``found`` is within the groups of the mode.
* At ``done``, the chosen code of a group with a score above 0 is a code that
  was offered for that group in an acknowledged point, and the code of a
  group at score 0 is its default.

Tests
-----

The unit testbench ``mrw_eye_tb`` instantiates this unit next to the eye
search and plays the sequencer: it sets the lane codes of each point (one
code for every lane on a uniform point), runs the point's search on a channel
whose eye width shrinks with the distance from each lane's best code, feeds
the reference model the model's own edges, and compares every point, the
chosen codes and ``found`` with the model. After the grid it runs the final
search with rescans at the chosen codes. The tests are ``vref_grid``,
``vref_repeat`` (eyes between two coarse points at S, and lanes without any
eye), ``vref_fine``, ``vref_ties`` (flat lanes and optima halfway between
coarse codes), ``vref_clamp``, ``vref_one_group`` and ``vref_clear`` (both
units cleared at a random point). Each fails when its stimulus does not reach
a repeat, a point with several codes or a point at code 0 or 127, as the test
needs.
