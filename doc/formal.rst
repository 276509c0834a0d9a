Formal proofs
=============

We prove the four invariants of the block at ``NUM_CH = 1``,
``LANES_PER_CH = 1`` and ``TAPS_PER_UI = 32`` with SymbiYosys, reading the
RTL through Yosys' built-in slang front end. Each proof has its own wrapper
module in ``dv/formal``. The wrapper instantiates one unit, drives every input
port freely, asserts reset in the first step, and states the invariant
over the unit's documented ports as an immediate assertion. Assumptions are
added only where an input must be legal, and each one is listed below.

Where an invariant over the ports is not inductive, the wrapper adds the
internal invariants that make it so, and these are proved in the same task.
The lockstep wrapper compares the whole state of the two sides, and the decode
wrapper reads the driver's bad-word flags.

The same invariants are written as concurrent assertions in
``mrw_formal_props_chk``, which is bound into ``mrw_top`` and reads the wires
that connect those units. It is compiled into every top-level simulation.

Every sequential proof task has a cover task next to it. The cover shows that the
assertion's trigger is reachable within the stated depth, so that a pass is not
a pass of an unreachable condition.

Results
-------

``make formal`` runs every task of ``dv/formal/proofs.txt`` in parallel and
prints one line per task. A task that fails, is undecided or runs out of time
fails the target. A task marked as a known failure must keep failing with a
trace.

All proofs run at ``NUM_CH = 1`` and ``LANES_PER_CH = 1``. ``T`` is
``TAPS_PER_UI``, which the drift tracker does not take.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Parameters
     - Engine
     - Kind
     - Result
     - Time (s)
     - Target
   * - Lockstep copies match with no injected fault
     - ``mrw_lockstep``
     - T = 32
     - smtbmc bitwuzla
     - k-induction, k = 4, unbounded
     - pass
     - 282
     - ``make formal``
   * - Trim bus changes only two cycles after a granted cause
     - ``mrw_trim_driver``
     - T = 32
     - smtbmc bitwuzla
     - k-induction, k = 3, unbounded
     - pass
     - 16
     - ``make formal``
   * - Uncorrectable active word reported within 4 cycles and held off the
       trim bus
     - ``mrw_trim_driver``
     - T = 32
     - smtbmc bitwuzla
     - k-induction, k = 2, unbounded
     - pass
     - 14
     - ``make formal``
   * - Every single flip corrected, every double flip flagged
     - ``mrw_secded_enc``, ``mrw_secded_dec``
     - none
     - smtbmc bitwuzla
     - exhaustive, combinational
     - pass
     - 24
     - ``make formal``
   * - Gate step within -4 to +4 taps
     - ``mrw_drift_track``
     - none besides the above
     - abc pdr
     - unbounded
     - pass
     - 3
     - ``make formal``
   * - Engine delta step within -4 to +4 taps
     - ``mrw_train_engine``
     - T = 32
     - abc pdr
     - unbounded
     - pass
     - 26
     - ``make formal``
   * - A delta moves a delay by at most 4 taps
     - ``mrw_trim_driver`` with ``mrw_trim_delta``
     - T = 32
     - smtbmc bitwuzla
     - k-induction, k = 2, unbounded
     - pass
     - 11
     - ``make formal``

The times come from one run of ``make formal JOBS=2`` on a shared machine
with a load average between 30 and 50 on 8 cores, so they are upper figures,
and every cover task reached its covers (lockstep 175 s, window 16 s, decode
7 s, delta 10 s, drift step 234 s, engine step 78 s). The lockstep, drift-step
and engine-step rows were measured again after the per-side resynchronisation
controllers, the index bounds and the restore step, with undefined values
free, by ``make formal JOBS=2`` on a list of those six tasks, and every cover
task reached its covers (lockstep 120 s, engine step 83 s, drift step
112 s). An earlier run of the
target, at a load average near 60 with the machine's memory used up and
before the last change to the lockstep wrapper, ran past the 540 s limit in
the lockstep proof and in the drift-step cover task. In a full CI run, beside
the test and coverage targets, the lockstep proof again ran past 540 s and the
drift-step cover task took 539 s, so the limit of one task is now 2,400 s.

Properties
----------

Lockstep
  ``ls_safe_mismatch`` is never 1 after reset, with every input of the
  lockstep wrapper free, reset included: the engines' inputs and the raw
  command responses, which reach the two response filter copies (one a side)
  as they reach the engines. The proof is unbounded, so it covers a training
  job at any distance from reset, which the former bounded proof (14 steps)
  did not reach.

  The invariant that carries it is that side B's whole state equals side A's
  state of two cycles before, from the cycle in which side B leaves reset.
  Side A is engine A, filter copy A and resynchronisation controller A, side
  B their copies, and the state is every flop in them. The wrapper keeps a two-deep history of side A's state
  and asserts the equality in every cycle. Reset loads the history with side
  A's flops, which hold their reset values then, and the RTL's synchronizer
  keeps side B in reset for two cycles after the release, so the equality
  needs no guard. Both sides are the same logic on the same inputs two cycles
  apart, so the equality is inductive. Together with the comparator's own
  delay line it closes at k = 4.

  The wrapper does not list the flops. ``dv/formal/side_state.py`` runs inside
  the proof script on the flattened design, pairs every flop under engine A,
  filter A and resynchronisation controller A with the flop of the same name
  under engine B, filter B and controller B, and
  writes the Yosys commands that connect the wrapper's ``state_a`` and
  ``state_b`` to them in the same order. It stops with an error when a flop
  has no twin of the same type and parameters, when a memory sits in a side,
  or when no flops are found, so added or renamed flops are taken up on the
  next run and never left out silently.

Update windows
  A change of any trim-bus output between two cycles must have, two cycles
  before, a training write accepted (``dfi_drv_train_open`` high, no freeze,
  the channel in range), a delta accepted in an open window of the channel, a
  default load of the channel, any bulk data, or ``safe_drv_load_dflt``. A
  cause lands in the active word at the next edge and on the bus one edge
  later. The safe-state default load is the one change allowed outside a
  window. Reset is applied in the first step only.

Decode or safe state
  The wrapper watches one defined slot, chosen freely and held for the whole
  trace. When a bulk load writes that slot with a codeword that the wrapper's
  own decoder, written from the SECDED code definition, finds uncorrectable,
  ``drv_safe_active_ue.valid`` must be raised within 4 cycles of the word
  landing, unless a load overwrites it first. In the cycle after each cycle in
  which the word holds the bad codeword, the watched word's trim-bus output
  must not move. Training writes and deltas are left free and do not end the
  tracking, because a poisoned word takes neither. The bound of 4 cycles is
  our choice within the 64-cycle safe-state budget, not a figure of the
  specification. The SECDED proof covers the decoder itself for every data
  value and every pair of flipped bits.

  Two invariants make the proof inductive. While the word is tracked, the
  driver's ``word_bad`` flag of that word is set (a double error, or the
  poison flag that follows it), and from the second tracked cycle on the
  registered report ``drv_safe_active_ue.valid`` is high. The wrapper finds
  the word from the slot with the driver's numbering (lane 0 holds its lane
  words and the channel words).

Drift step
  Every valid ``eng_drv_delta`` of the drift tracker and of a whole training
  engine has a step of -4 to +4. At the trim driver, a delta that is the only
  cause in its cycle moves each write DQ delay and each gate delay on the bus by
  at most 4 taps, measured as linear position ``ui * T + tap``. The delta
  wrapper needs no added invariant. Since the driver poisons an uncorrectable
  word and drops a delta on its lane, the bus value and the word it came from
  agree whenever a delta can land, and k-induction closes at k = 2.

Assumptions
-----------

* Reset is asserted in the first step. The window, decode and delta proofs
  keep it released afterwards, and the lockstep, drift and engine proofs leave
  it free.
* Decode proof: bulk data arrives only after ``drv_store_bulk_req``, for
  defined slots, and ``store_drv_bulk_done`` comes in a later cycle than the
  last slot. A bulk load that meets a default load is not tracked, because the
  default load may cancel it.
* Delta proof: engine steps are within -4 to +4. Delay words whose tap field
  is not below ``T`` are not checked, because only an illegal write makes
  them. Bulk codewords are free, uncorrectable ones included.
* Lockstep proof: every undefined value of the netlist is free
  (``setundef -undriven -anyseq``), drawn anew in every cycle and apart in each
  side. No undefined value is tied.

Index ranges
------------

A read past the end of an array is undefined in the RTL, so every index that
can pass its array's range at some parameter setting is held in range. We
linted the default build and the four corners (min, max, odd, wide) in the
flop and the macro build with Verilator ``-Wall`` and slang. Neither warns,
because every index is exactly as wide as its array needs, and the overrun
only appears where the array size is not a power of two or is 1. We then
listed with ``dv/scripts/index_ranges.py``, from slang's AST of each of the
ten builds, every element select whose index is a signal with more values
than the array has entries, and read by hand the index expressions that it
lists as computed from loop variables.

==================================== ===================== =====================================
Index                                Passes the end        Held in range by
==================================== ===================== =====================================
``grant_lost[job_idx]``,             channel field past    ``grant_lost`` has an entry for every
``grant_lost[conv_idx]`` (drift      ``NUM_CH - 1`` at     index value, those past ``NUM_CH - 1``
tracker)                             ``NUM_CH`` 1 and 3    never set
``eye_seq_found[walk_q]`` and the    count past the last   ``walk_unit``, the count held at the
edges (Vref search)                  unit at 24 units      last unit
``mem[ram_addr]`` (RAM wrapper,      address past          an address past the end drops its
flop array)                          ``DEPTH - 1`` at 480  write and reads zero
                                     words
==================================== ===================== =====================================

Only an upset or a state no legal sequence reaches makes the first two pass
their range, so none of the three changes the behaviour of a reachable
state. The listing still names the held Vref and RAM selects, since it
looks at widths only. The remaining selects that it names take their index from
a priority search over the array's own entries (``job_pick`` in the drift
tracker, ``pick_lane`` of its lane operations, ``walk_unit`` of the
sequencer's unit walk and ``write_unit`` of its issue unit), so the value
is always in range. Indexed part selects (``+:``) all take a loop variable
inside a constant bound.

Known issues
------------

* The decode wrapper first failed because it counted a bulk word as landed
  while the safe state held the driver frozen, and the driver drops bulk words
  then. With that case taken out of the wrapper the proof passes. The
  4-cycle bound is our own choice, well inside the 64-cycle safe-state budget.
* A delta applied to a word that held an uncorrectable codeword moved that
  delay on the bus by 19 taps, with a step of 0, in a counterexample of the
  delta wrapper, because the delta re-encoded the uncorrected data. The
  driver now poisons such a word and drops a delta on its lane, and the delta
  proof runs without the correctable-data assumption it needed before.
* PDR ran for more than 15 minutes without a result on the window, decode and
  delta wrappers, and the window was then proved by k-induction instead.
  Before the poison flags, k-induction with k = 4 failed in the induction
  step for the decode and delta wrappers. On the current driver both close at
  k = 2, the decode wrapper with the two invariants above.
* The lockstep proof once tied undefined values to zero. With them free,
  the induction found a state in which a channel index past ``NUM_CH``
  (``grant_lost[job_idx]`` in the drift tracker) read past the end of its
  array and the two sides drew different values. Every index that can pass
  its array's range at some parameter setting is now held in range in the
  RTL (see Index ranges), and the proof closes with undefined values free.
  On the tracker as it was, with undefined values free, the induction still
  fails, so the free values are seen by the solver.
* The whole-state equality of the lockstep proof has no simulation twin. The
  checker would need the list of every flop of both sides, which only the
  proof script builds. Simulation checks the comparator output
  (``a_lockstep_match``), which also compares the state signatures that each
  side folds into its outputs.
* The pairing script finds a side's flops by the instance path in the flop's
  cell name, which the slang front end gives every flop it creates. A flop
  named any other way would be left out of the equality without an error. On
  the current RTL every flop of the flattened wrapper carries such a name.
* The lockstep proof is the slowest task. Its two Yosys passes (one to list
  the flops, one to build the model) and its induction step each take minutes
  on a loaded machine, so it needs more than the 540 s that the other tasks
  fit in. The limit of one task is 2,400 s.

Simulation
----------

The bound checker runs in every test of the ``mrw_tb`` testbench. Its
assertions, with the same conditions as the wrappers, are:

============================ ==================================================
Assertion                    Checks
============================ ==================================================
``a_lockstep_match``         no comparator mismatch unless a test injected a
                             fault
``a_trim_window``            every trim-bus change has a granted cause two
                             cycles earlier
``a_active_ue_reported``     an uncorrectable bulk word is reported within 4
                             cycles
``a_ue_word_bad``,           the tracked word reads as bad in the driver, and
``a_ue_report_next``         the report is up from the cycle after it landed
``a_step_range``,            every delta step is -4 to +4, and a delta moves
``a_delta_size``             each delay by at most 4 taps
============================ ==================================================

The simulation forms differ from the wrappers in one detail. A simulation
cannot choose one slot for the whole run, so the decode checks follow the
latest uncorrectable bulk word of each channel. The bus side of the poisoned
word is checked in simulation by the trim driver's own checker, for every
word.

We ran the 44 ``mrw_tb`` lines of the test list, with the checker compiled
in, through the simulator, and all 44 passed with no assertion of the checker
firing. A copy of the checker with the window latency set one cycle short
fired in ``gate_train``, so the assertions are evaluated.

The two decode invariants were added later. We ran ``fault_store_double``
(seed 1), ``poison_delta`` (seed 3, one channel and one lane),
``scrub_double`` (seed 2) and ``fault_engine_a`` (seed 1) with them in the
simulator, and none fired. A copy of the checker with both conditions
negated fired in ``fault_store_double``. They were not run under Verilator.
The rest of the test list was not rerun for them.
