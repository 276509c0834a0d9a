Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan. They worked concrete cases through
the plan and reported each fault with its failing case. A second review of
the amended plan added DR-16 to DR-21. The plan and the specification carry
every fix below. The last column names the test or run that shows the fix,
or says that none does yet.

========= ======== ====================================================== ====================================================== ==========================================
ID        Severity Failing case                                           Fix                                                    Covered by
========= ======== ====================================================== ====================================================== ==========================================
DR-01     high     Engines start from random datapath state, so the       Every engine and delay-line flop is reset.             COVERAGE_DR01
                   signature differs and the comparator trips at boot.
DR-02     high     A new set point trains on top of the previous set      Training starts from the target's defaults with        COVERAGE_DR02
                   point's words and drift offsets.                       offsets zero and mirrors every word at the end.
DR-03     high     A switch back to a trained set point leaves the DRAM   The bulk-load handshake sends the CA and write Vref    COVERAGE_DR03
                   at another set point's Vrefs.                          MRWs before it completes.
DR-04     medium   The gate vote keeps counting while a step waits for    One pending gate step per lane, votes held cleared     COVERAGE_DR04
                   a window, so several taps queue for one tap of drift.  until the step is applied and has settled.
DR-05     medium   The tracker runs through handshakes, times out and     Tracking only with a valid set point, no handshake     COVERAGE_DR05
                   lands a pending step on the next set point.            and no fault; requests withdrawn silently at
                                                                          ``dfi_init_start``.
DR-06     high     A queued scrub write-back restores a word's old value  Corrections are written in place in the same cycle,   COVERAGE_DR06
                   after a delta has changed it.                          other writes win, modifying writes start from the
                                                                          corrected value.
DR-07     high     An eye narrower than the coarse step gets its default. F counts taps, a bit with no qualifying run is         COVERAGE_DR07
                                                                          rescanned at half the step, fine windows are
                                                                          S + F - 1 long.
DR-08     high     A frequency change under a latched fault keeps the     Under a fault every handshake loads the target's       COVERAGE_DR08
                   old set point's defaults, and a bad delta stays valid. defaults, and entry clears the active valid bit.
DR-09     high     Tracking starts from a default baseline after a clear  Baseline valid flag per channel and set point, and a   COVERAGE_DR09
                   and walks the delays to saturation.                    plausibility window on the count.
DR-10     medium   A delta cut short by the controller lands partly on    Per-lane applied offset updated with the lane's        COVERAGE_DR10
                   the next set point.                                    delta, pending lane steps dropped at a handshake.
DR-11     high     The shadow copy as one array is too large for flops.   One shadow bank per channel, mapped to a macro.        COVERAGE_DR11
DR-12     high     Channels trained one after another drift apart         Baseline after the final write eye and a closing pass  COVERAGE_DR12
                   before the first window.                               on every channel before ``dfi_init_complete``.
DR-13     medium   A valid 20-tap eye can miss the coarse-run rule.       As DR-07.                                              COVERAGE_DR13
DR-14     medium   Oscillator quantization grows with taps per UI.        Per-set-point run time and K of 24 bits or more.       COVERAGE_DR14
DR-15     medium   The top-level statistics may not fit the CI time.      Simulator speed measured first, runs split across      COVERAGE_DR15
                                                                          parallel jobs.
DR-16     high     A job aborted by the safe state or a step limit        A recovery sequencer outside the engines sends the     COVERAGE_DR16
                   leaves the DRAM in a training mode or at a trial       training-mode exits and the default Vref MRWs before
                   Vref, and traffic resumes.                             ``dfi_init_complete``.
DR-17     high     A frequency change trains or restores before the       The block drops ``dfi_init_complete``, waits for       COVERAGE_DR17
                   controller has changed the clock, and may complete     ``dfi_init_start`` to fall, and only then acts.
                   while ``dfi_init_start`` is still high.
DR-18     high     A set point restored after a long absence starts       The restore runs the closing pass (gate re-centre,     COVERAGE_DR18
                   with all the drift of its time away.                   oscillator correction) before it completes.
DR-19     high     An uncorrectable default or shadow word cannot be      The safe state overwrites the failing word with the    COVERAGE_DR19
                   repaired, so only a reset recovers the block.          encoded reset value of its kind and clears the owning
                                                                          set point's valid bit.
DR-20     high     A bulk load overtakes pending mirror writes, leaving   Pending mirror writes are drained before a bulk load   COVERAGE_DR20
                   delays and their drift offset inconsistent.            or a change of the active set point.
DR-21     high     A mismatch seen just after a set-point switch clears   Entry clears the valid bit of every set point active   COVERAGE_DR21
                   the new set point's valid bit and leaves the faulty    within the comparator's detection latency.
                   one valid.
========= ======== ====================================================== ====================================================== ==========================================

Two points were decided rather than found. Safe-state entry loads the
defaults at once, outside any window, because a safe state outranks glitch-free
updates; the window property states this exception. The lockstep covers the
training engines only, and the driver, DFI unit and register file are
protected by SECDED on their stored state rather than by duplication.
