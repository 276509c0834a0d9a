Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan. They worked concrete cases through
the plan and reported each fault with its failing case. A second review of
the amended plan added DR-16 to DR-21, and reviews of the landed RTL and
testbench added DR-22 to DR-28. The plan and the specification carry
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
     - ``train_switch`` (a switch to an untrained set point with a step disabled, after tracking under drift with ``+TRACK=1``; every word against the reference model)
   * - DR-03
     - high
     - A switch back to a trained set point leaves the DRAM at another set point's Vrefs.
     - The bulk-load handshake sends the CA and write Vref MRWs before it completes.
     - ``train_restore`` (switches among four trained set points, restore MRWs and the device's Vrefs checked), ``freq_change``
   * - DR-04
     - medium
     - The gate vote keeps counting while a step waits for a window, so several taps queue for one tap of drift.
     - One pending gate step per lane, votes held cleared until the step is applied and has settled.
     - ``track_gate_burst`` (votes, pending steps and the settle time against the reference model, with samples at the threshold and during the settle), ``track_drift_run`` (gate drift with random phyupd grants and ctrlupd windows, every gate step predicted); ``drift_follow`` keeps every gate word within 2 taps
   * - DR-05
     - medium
     - The tracker runs through handshakes, times out and lands a pending step on the next set point.
     - Tracking only with a valid set point, no handshake and no fault; requests withdrawn silently at ``dfi_init_start``.
     - ``drift_boot_flag`` (time-out flag clear through a boot and a switch), ``drift_switch_pending``
   * - DR-06
     - high
     - A queued scrub write-back restores a word's old value after a delta has changed it.
     - Corrections are written in place in the same cycle, other writes win, modifying writes start from the corrected value.
     - ``sbe_on_write``, ``fault_store_single``
   * - DR-07
     - high
     - An eye narrower than the coarse step gets its default.
     - F counts taps, a bit with no qualifying run is rescanned at half the step, fine windows are S + F - 1 long.
     - ``eye_rescan_narrow``, ``eye_rescan_mixed`` (narrow eyes at every alignment against the coarse grid, against the reference model), ``train_narrow``
   * - DR-08
     - high
     - A frequency change under a latched fault keeps the old set point's defaults, and a bad delta stays valid.
     - Under a fault every handshake loads the target's defaults, and entry clears the active valid bit.
     - ``fault_then_switch``
   * - DR-09
     - high
     - Tracking starts from a default baseline after a clear and walks the delays to saturation.
     - Baseline valid flag per channel and set point, and a plausibility window on the count.
     - ``drift_clear`` (a clear without retraining moves no write DQ word)
   * - DR-10
     - medium
     - A delta cut short by the controller lands partly on the next set point.
     - Per-lane applied offset updated with the lane's delta, pending lane steps dropped at a handshake.
     - ``drift_cut_window`` (window ended after one lane), ``drift_switch_pending``
   * - DR-11
     - high
     - The shadow copy as one array is too large for flops.
     - One shadow bank per channel, mapped to a macro.
     - ``make synth`` maps the two banks to SRAM macros
   * - DR-12
     - high
     - Channels trained one after another drift apart before the first window.
     - Baseline after the final write eye and a closing pass on every channel before ``dfi_init_complete``.
     - ``drift_residual`` (drift from before the first init, every write DQ and gate trim against the true centre from ``dfi_init_complete`` on): met in the default build, missed at NUM_CH 4 and at TAPS_PER_UI 256 because the closing pass serves the channels one after another (listed in the README)
   * - DR-13
     - medium
     - A valid 20-tap eye can miss the coarse-run rule.
     - As DR-07.
     - ``make centering``: 199 of 200 seeded channels within 2 taps
   * - DR-14
     - medium
     - Oscillator quantization grows with taps per UI.
     - Per-set-point run time and K of 24 bits or more.
     - oscillator runs of the channels overlap (``track_drift_run`` at NUM_CH 4, every step against the reference model); ``drift_residual`` and ``drift_follow`` at TAPS_PER_UI 256 at 4266 and 533 MT/s, where the closing pass, not the quantization, sets the residual
   * - DR-15
     - medium
     - The top-level statistics may not fit the CI time.
     - Simulator speed measured first, runs split across parallel jobs.
     - the simulator's speed was measured first; the statistic runs under its own target, ``make centering``, which CI runs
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
     - ``train_restore`` with ``+DRIFT=1`` (the restore's closing pass moves the gate and write DQ words by the drift of the absence)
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
   * - DR-22
     - high
     - A probe's responses arrive after a step limit or an abort, and the next job on that channel takes them as its own, so a trim is trained from another probe's data.
     - A response filter on the shared input path counts owed responses per channel, consumes the stale ones and holds the channel's commands until they are gone or ``STEP_LIMIT`` has passed; a beat owed nothing sets ``RSP_ERR``.
     - ``owed_stale``, ``owed_give_up``, ``rsp_unowed``; the command checker models the counts in every top-level run
   * - DR-23
     - high
     - An abort between the two beats of a FIFO write leaves a burst unfinished on the command port.
     - The block offers the second beat, with zero data and ``cmd_req_last``, before any other command.
     - ``fifo_wr_abort``; an assertion in the command checker
   * - DR-24
     - high
     - A delta lands on an active word that holds an uncorrectable codeword, re-encodes the bad data and shows it on the trim bus before the default load.
     - A poisoned word is never rewritten by a delta, a training write or a correction, the bus holds its last value, and only a load replaces it.
     - ``poison_delta``; an assertion in the trim-driver checker and the decode proof of ``make formal``
   * - DR-25
     - low
     - Several single-bit corrections in one cycle count once in ``SBE_COUNT``.
     - Each field adds the number of words corrected in the cycle, saturating.
     - ``sbe_three``
   * - DR-26
     - medium
     - The fault-injection and random-start runs do not run under Verilator, so the safe-state paths reach the coverage figure only through exclusions.
     - Both run under Verilator, the random start through its randomized reset with the line's seed.
     - ``vlt`` flags on the ``fault_*`` and ``boot_random`` lines; ``make coverage``
   * - DR-27
     - high
     - An upset in the counters of the single response filter on the shared path is not seen by the comparator, and both engines take the same wrong responses.
     - One filter copy a side inside the lockstep, its outputs compared and its state folded into the signature; an owed count found with no drain time left is given up at once, so an upset cannot hold the handshake.
     - ``fault_filter_a``, ``fault_filter_b`` (every filter flop upset on each side, safe state within 64 cycles, handshake completes); the lockstep proof of ``make formal`` with the responses free
   * - DR-28
     - high
     - The closing pass re-centres the gate one UI either side, so for a window up to 2T wide the far edge leaves the scan as soon as the gate drifts, and the gate keeps up to 11 taps of the drift during training.
     - The closing re-centre, in training and restore, scans two UI either side.
     - ``drift_residual`` (gate at ``dfi_init_complete`` from 11.5 to 3.5 taps at NUM_CH 4), ``train_restore`` with ``+DRIFT=1``
   * - DR-31
     - high
     - At TAPS_PER_UI 256 and 4266 MT/s the device model's jitter reaches T/32, which is 8 taps against the 2-tap figure. Within about the jitter of an edge a position passes or fails its majority vote by chance, and the edge rule takes the first window of F passing votes wherever it falls in that band, so each edge can be several taps off. A centre takes half of the two edge errors, and a write-leveling result, which is one edge, takes all of it. The fine scans add to this, because when the coarse point below the chosen run lies inside the eye but fails its vote, the left scan starts inside the band. ``train_full`` seed 28 (channel jitter 8, P = 3) leaves write DQ 2 of channel 0 4 taps from its true centre, and ``rate_switch`` seed 2 (jitter 8, P = 5) three read DQ 3 taps.
     - Not fixed. No setting within the specification meets the figure: P is at most 7, and with P = 7 ``make centering`` at TAPS_PER_UI 256 gave 117 of 200 channels within 2 taps (58.5%), and each miss was 3 to 6 taps, with the worst word in write leveling on 34 channels, write DQ on 24, read DQ on 21 and CA on 4. A larger F only moves each edge to the end of the band, which is as uncertain, and S only sets where the fine scans start. We propose a rule change in the specification and the reference model, with each edge taken from the passes counted over its fine scan rather than from the first window of majority votes.
     - ``rate_switch`` seed 2 (expected failure), the centring line of ``train_full`` seed 28, ``make centering`` with ``CENTERING_FLAGS="--plusargs='-GTAPS_PER_UI=256 +PASSES=7'"``

Two points were decided rather than found. Safe-state entry loads the
defaults at once, outside any window, because a safe state outranks glitch-free
updates; the window property states this exception. The lockstep covers the
training engines only, and the driver, DFI unit and register file are
protected by SECDED on their stored state rather than by duplication.
