Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan. They worked concrete cases through
the plan and reported each fault with its failing case. A second review of
the amended plan added DR-16 to DR-21. The plan and the specification carry
every fix below. The last column names the test or run that shows the fix,
or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 7 8 33 33 30

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - high
     - Engines start from random datapath state, so the signature differs and the comparator trips at boot.
     - Every engine and delay-line flop is reset.
     - ``boot_random`` (random start state, comparator quiet); the bounded lockstep proof of ``make formal``
   * - DR-02
     - high
     - A new set point trains on top of the previous set point's words and drift offsets.
     - Training starts from the target's defaults with offsets zero and mirrors every word at the end.
     - partly: ``freq_change`` trains set point 1 from its defaults after set point 0; a switch after drift is not yet covered
   * - DR-03
     - high
     - A switch back to a trained set point leaves the DRAM at another set point's Vrefs.
     - The bulk-load handshake sends the CA and write Vref MRWs before it completes.
     - ``freq_change`` (restore MRWs checked)
   * - DR-04
     - medium
     - The gate vote keeps counting while a step waits for a window, so several taps queue for one tap of drift.
     - One pending gate step per lane, votes held cleared until the step is applied and has settled.
     - not yet covered (the gate tracker holds one pending step; no residual test)
   * - DR-05
     - medium
     - The tracker runs through handshakes, times out and lands a pending step on the next set point.
     - Tracking only with a valid set point, no handshake and no fault; requests withdrawn silently at ``dfi_init_start``.
     - not yet covered (oscillator tracking not built)
   * - DR-06
     - high
     - A queued scrub write-back restores a word's old value after a delta has changed it.
     - Corrections are written in place in the same cycle,   C other writes win, modifying writes start from the corrected value.
     - ``sbe_on_write``, ``fault_store_single``
   * - DR-07
     - high
     - An eye narrower than the coarse step gets its default.
     - F counts taps, a bit with no qualifying run is rescanned at half the step, fine windows are S + F - 1 long.
     - partly: run length and fine windows in the ``eye_*`` unit tests; rescans not built
   * - DR-08
     - high
     - A frequency change under a latched fault keeps the old set point's defaults, and a bad delta stays valid.
     - Under a fault every handshake loads the target's defaults, and entry clears the active valid bit.
     - ``fault_then_switch``
   * - DR-09
     - high
     - Tracking starts from a default baseline after a clear and walks the delays to saturation.
     - Baseline valid flag per channel and set point, and a plausibility window on the count.
     - not yet covered (oscillator tracking not built)
   * - DR-10
     - medium
     - A delta cut short by the controller lands partly on the next set point.
     - Per-lane applied offset updated with the lane's delta, pending lane steps dropped at a handshake.
     - not yet covered (oscillator tracking not built)
   * - DR-11
     - high
     - The shadow copy as one array is too large for flops.
     - One shadow bank per channel, mapped to a macro.
     - ``make synth`` maps the two banks to SRAM macros
   * - DR-12
     - high
     - Channels trained one after another drift apart before the first window.
     - Baseline after the final write eye and a closing pass on every channel before ``dfi_init_complete``.
     - not yet covered (closing pass not built)
   * - DR-13
     - medium
     - A valid 20-tap eye can miss the coarse-run rule.
     - As DR-07.
     - not yet covered (rescans not built)
   * - DR-14
     - medium
     - Oscillator quantization grows with taps per UI.
     - Per-set-point run time and K of 24 bits or more.
     - not yet covered (oscillator tracking not built)
   * - DR-15
     - medium
     - The top-level statistics may not fit the CI time.
     - Simulator speed measured first, runs split across parallel jobs.
     - partly: simulator speed measured by ``make test``; the centring statistic is not built
   * - DR-16
     - high
     - A job aborted by the safe state or a step limit leaves the DRAM in a training mode or at a trial Vref, and traffic resumes.
     - A recovery sequencer outside the engines sends the training-mode exits and the default Vref MRWs before ``dfi_init_complete``.
     - ``abort_recovery``, ``fault_engine_a``, ``fault_engine_b``
   * - DR-17
     - high
     - A frequency change trains or restores before the controller has changed the clock, and may complete while ``dfi_init_start`` is still high.
     - The block drops ``dfi_init_complete``, waits for ``dfi_init_start`` to fall, and only then acts.
     - ``freq_change``; an assertion in the DFI checker
   * - DR-18
     - high
     - A set point restored after a long absence starts with all the drift of its time away.
     - The restore runs the closing pass (gate re-centre, oscillator correction) before it completes.
     - not yet covered (closing pass not built)
   * - DR-19
     - high
     - An uncorrectable default or shadow word cannot be repaired, so only a reset recovers the block.
     - The safe state overwrites the failing word with the encoded reset value of its kind and clears the owning set point's valid bit.
     - ``bad_default``, ``fault_store_double``
   * - DR-20
     - high
     - A bulk load overtakes pending mirror writes, leaving delays and their drift offset inconsistent.
     - Pending mirror writes are drained before a bulk load or a change of the active set point.
     - assertions in the DFI checker in every top-level run; ``mirror_drain``
   * - DR-21
     - high
     - A mismatch seen just after a set-point switch clears the new set point's valid bit and leaves the faulty one valid.
     - Entry clears the valid bit of every set point active within the comparator's detection latency.
     - ``switch_then_mismatch``

Two points were decided rather than found. Safe-state entry loads the
defaults at once, outside any window, because a safe state outranks glitch-free
updates; the window property states this exception. The lockstep covers the
training engines only, and the driver, DFI unit and register file are
protected by SECDED on their stored state rather than by duplication.
