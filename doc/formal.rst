Formal proofs
=============

We prove the four invariants of the block at ``NUM_CH = 1``,
``LANES_PER_CH = 1`` and ``TAPS_PER_UI = 32`` with SymbiYosys, reading the
RTL through Yosys' built-in slang front end. Each proof has its own wrapper
module in ``dv/formal``. The wrapper instantiates one unit, drives every input
port freely, asserts reset in the first step, and states the invariant
over the unit's documented ports as an immediate assertion. Assumptions are
added only where an input must be legal, and each one is listed below.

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
     - bounded, depth 14 (13 cycles after reset)
     - pass
     - 83
     - ``make formal``
   * - Trim bus changes only two cycles after a granted cause
     - ``mrw_trim_driver``
     - T = 32
     - smtbmc bitwuzla
     - k-induction, k = 3, unbounded
     - pass
     - 15
     - ``make formal``
   * - Uncorrectable active word reported within 4 cycles and held off the
       trim bus
     - ``mrw_trim_driver``
     - T = 32
     - smtbmc bitwuzla
     - bounded, depth 10
     - pass
     - 78
     - ``make formal``
   * - Every single flip corrected, every double flip flagged
     - ``mrw_secded_enc``, ``mrw_secded_dec``
     - none
     - smtbmc bitwuzla
     - exhaustive, combinational
     - pass
     - 13
     - ``make formal``
   * - Gate step within -4 to +4 taps
     - ``mrw_drift_track``
     - none besides the above
     - abc pdr
     - unbounded
     - pass
     - 4
     - ``make formal``
   * - Engine delta step within -4 to +4 taps
     - ``mrw_train_engine``
     - T = 32
     - abc pdr
     - unbounded
     - pass
     - 24
     - ``make formal``
   * - A delta moves a delay by at most 4 taps
     - ``mrw_trim_driver``
     - T = 32
     - smtbmc bitwuzla
     - bounded, depth 7
     - pass
     - 37
     - ``make formal``

The times come from one run of ``make formal JOBS=2`` on a shared machine
with a load average near 20 on 8 cores, so they are upper figures, and every
cover task reached its covers. The lockstep bound is 14 steps. At 24 steps,
the bound before the engine grew its Vref search and per-bit steps, the task
did not finish within the 540 s limit of one task (no failure in steps 0 to
16); at 14 steps it passes in 83 s on its own.

Properties
----------

Lockstep
  ``ls_safe_mismatch`` is never 1 after reset, with every input of the
  lockstep wrapper free: the engines' inputs and the raw command responses,
  which reach the two response filter copies (one a side) as they reach the
  engines. The proof is bounded at 14 steps. Within them the engines issue commands
  (covered at step 8), but no training trim write is reached, so the later steps of a
  training job are checked only by simulation.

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

Drift step
  Every valid ``eng_drv_delta`` of the drift tracker and of a whole training
  engine has a step of -4 to +4. At the trim driver, a delta that is the only
  cause in its cycle moves each write DQ delay and each gate delay on the bus by
  at most 4 taps, measured as linear position ``ui * T + tap``.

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

Known issues
------------

* The decode wrapper first failed because it counted a bulk word as landed
  while the safe state held the driver frozen, and the driver drops bulk words
  then. With that case taken out of the wrapper the bounded proof passes. The
  4-cycle bound is our own choice, well inside the 64-cycle safe-state budget.
* A delta applied to a word that held an uncorrectable codeword moved that
  delay on the bus by 19 taps, with a step of 0, in a counterexample of the
  delta wrapper, because the delta re-encoded the uncorrected data. The
  driver now poisons such a word and drops a delta on its lane, and the delta
  proof runs without the correctable-data assumption it needed before.
* PDR ran for more than 15 minutes without a result on the window, decode and
  delta wrappers, and the window was then proved by k-induction instead.
  k-induction with k = 4 failed in the induction step for the decode and delta
  wrappers, so those two stay bounded.

Simulation
----------

The bound checker runs in every test of the ``mrw_tb`` testbench. Its four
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
``a_step_range``,            every delta step is -4 to +4, and a delta moves
``a_delta_size``             each delay by at most 4 taps
============================ ==================================================

The simulation forms differ from the wrappers in one detail. A simulation
cannot choose one slot for the whole run, so the decode check follows the
latest uncorrectable bulk word of each channel. The bus side of the poisoned
word is checked in simulation by the trim driver's own checker, for every
word.

We ran the 44 ``mrw_tb`` lines of the test list, with the checker compiled
in, through the simulator, and all 44 passed with no assertion of the checker
firing. A copy of the checker with the window latency set one cycle short
fired in ``gate_train``, so the assertions are evaluated.
