Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan. They worked concrete cases through
the plan and reported each fault with its failing case. A second review of
the amended plan added DR-16 to DR-21, and reviews of the landed RTL and
testbench added DR-22 to DR-28. A code review of the feature-complete RTL,
with a synthesis run at the slow corner, added DR-29 to DR-34, and a review
of the specification changes that fixed them, by a reviewer who had only the
requirements and the specification, added DR-35 to DR-41. A code review of
that state with a synthesis run added DR-42 to DR-48, and a review of the new
edge rule, again by a reviewer who had only the requirements and the
specification, added DR-49 to DR-53. The specification carries every fix
below. The last column names the test or run that shows the fix, or says
that none does yet.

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
     - ``boot_random`` (random start state, comparator quiet); the lockstep proof of ``make formal``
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
     - F counts taps and a bit with no qualifying run is rescanned at half the step. The fine scans are now S + 2F - 1 long (DR-49).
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
     - ``drift_residual`` (drift from before the first init, every write DQ and gate trim against the true centre from ``dfi_init_complete`` on): met in the default build, at NUM_CH 4 and at TAPS_PER_UI 256 at 533 and 4266 MT/s
   * - DR-13
     - medium
     - A valid 20-tap eye can miss the coarse-run rule.
     - As DR-07.
     - ``make centering``: 199 of 200 seeded channels within 2 taps in the default build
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
   * - DR-29
     - high
     - The table scrubber selects one codeword out of the whole MR and default table, decodes it and writes the correction back in one cycle. ``make synth`` at the slow corner found the path 59.8 ps short, at 22 endpoints in the default table.
     - The step selects and registers the codeword, decodes it in the next cycle and writes back in the one after. The write-back is dropped, and not counted, when an APB write, another decoder's correction or a repair writes the word in those cycles.
     - ``make synth`` (no failing endpoint in the tables); ``scrub_race`` with ``+HAZARD`` and ``+AT`` (a write, a read or an active-row repair in each cycle of the step), ``table_scrub``, ``sbe_three``. The hazard lines also pass on the one-cycle scrubber, so only the synthesis run fails on the parent of the fix.
   * - DR-30
     - high
     - A stale response that arrives after the give-up is taken as the response of the next command of its channel, so a probe result lands on the wrong probe and trains a wrong word.
     - The port's latency bound is the set point's ``STEP_LIMIT``. A given-up channel drains: every beat is consumed with ``RSP_ERR`` and its commands wait until it has been quiet for that bound.
     - ``rsp_late`` (late beats at the bound minus one, the bound and the bound plus one after a give-up, each followed by a training of that channel against the reference model), ``rsp_late_next_job``
   * - DR-31
     - high
     - After an upset of one response-filter copy the copies stay apart until traffic, so a fault clear latches the fault again, and an owed count on a quiet channel needs a block reset.
     - A clear that meets a lockstep difference drains every channel, resets both filter copies two cycles apart and only then clears the fault.
     - ``fault_filter_a``, ``fault_filter_b`` (a clear after every upset of every filter flop, the exact cycle the fault falls, no second fault, every channel retrained against the reference model, no block reset)
   * - DR-32
     - high
     - The closing pass serves the channels one after another, and a channel is not tracked between its own closing pass and ``dfi_init_complete``, so at NUM_CH 4 and at TAPS_PER_UI 256 the first channels start traffic 5 to 8 taps off.
     - The closing pass re-centres every gate first and hands each channel to gate tracking at once, whose steps land as training-time deltas until the job ends. The oscillators of all channels are then measured together and every write DQ correction is written just before the job ends.
     - ``drift_residual`` in the default, NUM_CH 4 and TAPS_PER_UI 256 builds at 533 MT/s (within 3 taps); at TAPS_PER_UI 256 and 4266 MT/s write DQ stays 5.0 taps off (expected failure, DR-34)
   * - DR-33
     - medium
     - Gate steps never raise a phyupd request, so with oscillator tracking off a pending gate step waits for a ctrlupd window that the controller may never open.
     - A gate step that has waited ``OSC_CFG.GATE_WAIT`` cycles raises the channel's phyupd request, under the time-out, retry and counter rules of the oscillator's request.
     - ``gate_phyupd`` (ctrlupd never raised, oscillator tracking off, every gate step applied within the bound plus the grant time), ``gate_phyupd_withhold`` (request withheld past its time-out)
   * - DR-34
     - high
     - At TAPS_PER_UI 256 and 4266 MT/s the device model's jitter reaches T/32, 8 taps against the 2-tap figure. Near an edge a position passes or fails its majority vote by chance, and the edge rule took the first window of F passing votes wherever it fell in that band, so each edge, and write leveling most, could be several taps off.
     - Each edge is placed from the number of passing votes counted over its fine scan, on the positions between the failing coarse point and the split point. With the jitter symmetric about the edge the count is unbiased, and a chance vote moves the edge by one tap. ``MIN_RUN`` must be at least the width of the jitter band, and the specification gives the settings of a TAPS_PER_UI 256 build.
     - ``make centering``: 199 of 200 channels in the default build, and 183 of 200 at TAPS_PER_UI 256 (was 117, still short of 95%, see the README); ``rate_switch`` seed 2 and ``drift_residual`` seeds 1 and 3 now pass
   * - DR-35
     - high
     - With the fault latched, an upset makes filter B alone hold a FIFO_WR open (or a stale count). A fault clear waits for both copies to be idle, but beat 1 is offered only when filter A asks, so B's state never clears, later clears are ignored and only a block reset recovers.
     - The filter reset of a clear is timed by filter A, which drives the port, alone: no drain, no stale count and no FIFO_WR waiting for beat 1 in that cycle and the two before, and no offer on the port. A beat no longer delays it.
     - ``fault_filter_b_open`` (filter B alone holds a FIFO_WR open, the clear completes and holds, every channel retrained), ``fault_filter_a``, ``fault_filter_b``
   * - DR-36
     - high
     - Safe-state entry leaves a command with response beats on offer with ready low. After the clear and the start of the next training the port takes it, it is counted as owed, and its response is passed to the engine's first probe, so every later probe result is one late and a wrong word is written with no error.
     - A command that a stop (a step limit or safe-state entry) leaves on offer is owed a stale response whenever it is taken, through a fault clear, a drain and the next job.
     - ``rsp_held_clear`` (a gate probe held across safe-state entry, the clear and the next training, every word against the reference model)
   * - DR-37
     - medium
     - A handed-over channel's gate step is applied during the job in the cycle it becomes pending, so a vote reaching +8 while an MRR of OSC_MSB is in flight moves the gate in the middle of the burst, and the corrupted count becomes the new baseline.
     - During a job a step of a handed-over channel is applied in cycle a only if no command of the channel is on offer in a or a+1 and the channel owes no response in a-1 or a.
     - ``gate_job_hold`` (gate votes driven to the threshold around the oscillator commands, every step in its first allowed cycle against the reference model); DFI checker assertions ``a_job_gate_step_quiet`` and ``a_job_gate_step_no_offer_next`` in every top-level run
   * - DR-38
     - medium
     - A step limit in the oscillator wait of the closing pass, with no command on offer, leaves the reported channel and the reloaded defaults undefined, and a limit with an OSC_START on offer could be read as owing it a stale response.
     - A limit in cycle t of the OSC_START commands and their wait reports channel min(n, NUM_CH-1), n being the OSC_START commands taken before t-1, and only that channel's defaults are loaded. Only a command with response beats is owed a stale response.
     - ``train_limit_osc_wait``
   * - DR-39
     - medium
     - The specification could be read either way on whether handed-over gate tracking needs ``CTRL.GATE_TRACK_EN``, so eight late samples during the closing pass at reset values moved the gate by one tap in one reading and not at all in the other.
     - The hand-over does not enable the loop. It runs only while ``GATE_TRACK_EN`` is 1.
     - ``gate_job_disabled`` (no move with the bit clear, one tap with it set)
   * - DR-40
     - low
     - The section Owed responses used ``L`` for ``STEP_LIMIT`` although ``L`` is ``LANES_PER_CH`` elsewhere in the specification.
     - The latency bound is named ``SL`` there.
     - wording only, no test
   * - DR-41
     - high
     - A stuck ``cmd_rsp_valid`` keeps a drain open for ever, and the recovery commands that wait for it do not count that wait towards their ``STEP_LIMIT``, so the handshake never completes.
     - Only the first ``20 * NUM_CH`` beats and taken commands of draining channels after the last entry extend the drain, so a drain ends at most ``(20 * NUM_CH + 1) * SL`` cycles after it was last entered.
     - ``rsp_stuck_valid`` (``cmd_rsp_valid`` held high through a give-up, the drain ends and the handshake completes)
   * - DR-42
     - high
     - ``make synth`` at the slow corner missed the 1.875 ns clock by 11.9 ps: the closing-pass correction took the difference of two 32-bit quotients, rounded it and took its magnitude in the cycle the dividers finished, and the sequencer's control register fed an active word of the trim driver through the training write's word select.
     - Partly fixed. The quotient difference and its decrement are kept in registers and updated by shifts and selection, one quotient bit a cycle, with both roundings prepared a cycle ahead, so the correction path has over 130 ps of slack. The trim driver's delta datapath is its own unit. The training write already leaves the sequencer from a register, and the path that remained ran from the program counter through the command decode. A flop that holds the decoded command and a separate eye-search abort were tried and not kept, because the synthesis result moves by up to about 250 ps with its random draw and the default draw got worse. On the final RTL the default draw misses by 26.4 ps in the eye units' operation fan-out (see the README).
     - ``make synth``; the correction checker's assertions (kept difference equal to the plain subtraction, rounded offset equal to the old formula) in the closing-pass, drift and track lines
   * - DR-43
     - medium
     - At NUM_CH 1 or 3 a channel index can reach past ``grant_lost`` in the drift tracker, and the Vref search's scoring walk at 24 units and the RAM wrapper's flop array at a depth of 480 words can read past their arrays. The read is undefined, the two lockstep copies resolve it differently, and the lockstep proof had to tie every undefined value to zero.
     - Every index is held in range in the RTL (extra always-zero entries, a count held at the last unit, an out-of-range address that drops its write and reads zero). The index listing script reads every select of the ten lint builds.
     - The lockstep proof with undefined values free (k-induction, k = 4); the same proof on the old drift tracker fails
   * - DR-44
     - high
     - The controller that drains and resets both response-filter copies on a fault clear was kept once and was in no signature, so an upset of it could reset both copies during a job and drop owed counts unseen.
     - One controller a side, copy B two cycles late on delayed inputs, compared by the comparator as a seventh group. A clear that finds a controller draining starts the drain again.
     - ``fault_filter_a`` seeds 5, 7 and 9 and ``fault_filter_b`` seeds 6 and 8 (controller flops upset, safe state within 7 cycles, clear held, retraining against the model); seed 7 is an expected failure for a separate cause (see the README)
   * - DR-45
     - medium
     - A restore stopped by its step limit set no ``TRAIN_STATUS``, loaded no defaults and sent no recovery commands, and its Vref MRWs ran under no step limit at all.
     - A stopped restore ends as a stopped training does: the reported channel's defaults, ``SP_VALID[f]`` cleared, ``TRAIN_STATUS`` with the timeout, and the recovery MRWs. The restore MRWs and their settle wait are one step under the limit whatever ``STEP_EN`` holds.
     - ``restore_limit`` seeds 1 to 4 (a stop in each part of a restore at NUM_CH 1 to 4, every word, status, interrupt and DRAM Vref against the model); the test fails on the old DFI unit
   * - DR-46
     - low
     - ``mrw_trim_driver.sv`` had 738 non-blank lines, above the 600-line guide for a module.
     - The delta datapath (lane check, shared delay and offset adders, saturation flags) is its own unit, ``mrw_trim_delta``.
     - ``make lint``, ``make elab``, the window, delta-size and decode proofs, mutants M08, M18, M24 and M36, the driver, delta, fault and tracking lines
   * - DR-47
     - medium
     - Four test gaps: no test trained a channel without a CA eye or a lane without a write-leveling transition (two cover points were waived), ``train_stall`` seed 16 read 0x300 under Verilator against 0x100 in the simulator, the seven macro-build lines stopped at time 0 under Verilator, and the tests of the previous round's fixes had not been run on the unfixed RTL.
     - ``train_no_ca_eye``, ``train_no_wl_edge`` and ``train_broken`` check status and words against the model, and the waivers are gone. ``train_stall`` expected channel 0 where the specification reports the channel of the command left on offer, which depends on the simulator's random draws; it now takes that channel. The shadow backdoor reaches the SRAM model through its own access functions in both simulators. Every fix test fails on the parent of its fix commit except ``rsp_held_clear``, whose finding changed no RTL.
     - the new lines and their Verilator runs; the parent runs are listed in the test plan
   * - DR-48
     - high
     - Write leveling took the largest run of high feedback. The feedback repeats every clock period, and jitter can give the next period's run one more coarse point, so 2 of 200 default-build channels locked one clock period late, a write timing error on a real device.
     - The WL step takes the first qualifying run after a failing coarse point, the first 0-to-1 transition of the sweep.
     - ``train_wl_period`` for channel seeds 100015 and 100088 (every lane within a UI of its true edge, in the run within 1 tap), ``make centering``
   * - DR-49
     - high
     - The left fine scan started at ``c_k1 - S + 1``. When the failing coarse point ``c_k1 - S`` lay in the jitter band and failed by chance, the passing positions below it were never probed and were counted as fails, so one vote moved the edge by up to ``2j - 1`` taps, and in rescans with ``S < 2j`` the band never fitted at all.
     - The left scan starts at ``c_k1 - S - F + 1`` and the right scan ends at ``c_k2 + S + F - 1``, so with ``F`` at least the band width the band around a chance-failed coarse point is inside the count.
     - ``eye_band`` seeds 91 to 94 (a chance fail at ``c_k1 - S`` against the reference model), ``make centering``
   * - DR-50
     - medium
     - With a chosen run of one coarse point, the split point is that point. When it lies in the jitter band of an edge, the chance votes across the split are counted for the other edge, so both edges move by about ``j / 4`` in the same direction (2 taps at TAPS_PER_UI 256) in an eye narrower than about ``2S``.
     - Not fixed. The specification states the limit. The eyes of the centring figure span several coarse points.
     - none
   * - DR-51
     - high
     - In write leveling, a coarse point at ``R0`` in the high phase that fails by chance makes the run after it look like a transition, and the left edge comes out at the start of the scan, half a clock period from any transition.
     - A lane that passes every probe of its left fine scan has shown no transition and gets its default with the step's error bit. ``R0`` must not lie within the jitter band of a rising transition.
     - ``eye_band`` seeds 91 to 94 (write-leveling lanes without a transition against the reference model)
   * - DR-52
     - medium
     - The closing pass splits the re-centre at the gate word, so a gate window that has drifted by more than half its width is seen on one side only, and its centre comes out half the window width from the gate word.
     - Not fixed. The specification states the limit. At 1 tap per 20,000 cycles a job drifts by far less than half a gate window.
     - none
   * - DR-53
     - medium
     - With ``PASSES`` 1 one noisy compare inside an eye fails a coarse point and splits the run, and the centre moves by several taps.
     - The settings table allows ``PASSES`` 3 to 7 in the default build, and the specification states what 1 does.
     - wording only, no test

Two points were decided rather than found. Safe-state entry loads the
defaults at once, outside any window, because a safe state outranks glitch-free
updates; the window property states this exception. The lockstep covers the
training engines only, and the driver, DFI unit and register file are
protected by SECDED on their stored state rather than by duplication.
