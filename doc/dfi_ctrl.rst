DFI control unit
================

The DFI control unit (``mrw_dfi_ctrl``) owns the active set point, runs the
init and frequency-change handshake, picks the job for each handshake and
opens the per-channel update windows. Every output is a flop or a decode of
the handshake state register, except the window grant, which is the AND of a
registered request or acknowledge with the controller's input in the same
cycle. Cycle numbers below count rising clock edges, and "cycle t" is the
cycle in which an input is sampled high.

Ports
-----

The port names follow *Morwong-PHY units and internal interfaces*. Two ports
are added to that list because the window timers need them.

=========================== === ============ ==================================================
Port                        Dir Width        Meaning
=========================== === ============ ==================================================
``regs_dfi_tphyupd_resp``   in  12           ``UPD_CFG.TPHYUPD_RESP`` of the active set point
``regs_dfi_tctrlupd_max``   in  12           ``UPD_CFG.TCTRLUPD_MAX`` of the active set point
=========================== === ============ ==================================================

The top level drives both from ``regs_eng_cfg``.

Handshake
---------

The handshake is one state machine. Register outputs change at the edge
that ends the cycle named in the table, so they are seen one cycle later.

================ ============================================ ==========================================
State            Leaves when                                  Action on leaving
================ ============================================ ==========================================
``BOOT``         ``dfi_init_start`` high                      sample ``dfi_frequency``, go to ``SWEEP``
``SWEEP``        ``store_init_done`` high                     go to ``SELECT``
``IDLE``         ``dfi_init_start`` high and a low start seen sample ``dfi_frequency``, drop
                 since the previous handshake                 ``dfi_init_complete``, go to ``WAIT_FALL``
``WAIT_FALL``    ``dfi_init_start`` low                       go to ``SELECT``
``SELECT``       always                                       index ``>= NUM_FSP``: pulse
                                                              ``dfi_regs_freq_err``, go to ``FINISH``;
                                                              else go to ``DRAIN``
``DRAIN``        ``drv_dfi_mirror_idle`` high                 active set point := index, go to ``SETTLE``
``SETTLE``       second cycle in the state                    pick the job (below)
``LOAD_DFLT``    ``drv_dfi_load_done``                        TRAIN chosen: pulse ``dfi_eng_job_start``,
                                                              go to ``JOB``; else go to ``FINISH``
``LOAD_BULK``    ``drv_dfi_load_done``                        pulse ``dfi_eng_job_start`` (RESTORE), go
                                                              to ``JOB``
``JOB``          ``eng_dfi_job_done``                         end of job (below)
``MIRROR``       third cycle in the state or later, with      pulse ``dfi_regs_valid_set[f]``, go to
                 ``drv_dfi_mirror_idle`` high                 ``FINISH``
``LOAD_TIMEOUT`` ``drv_dfi_load_done``                        pulse ``dfi_regs_valid_clr[f]``, go to
                                                              ``FINISH``
``ABORT_BULK``   ``drv_dfi_load_done``                        pulse ``dfi_drv_load_dflt``, go to
                                                              ``LOAD_DFLT`` as under the fault
``FINISH``       first init, or ``dfi_init_start`` low        raise ``dfi_init_complete``, go to
                                                              ``IDLE``
================ ============================================ ==========================================

The sampled index is 5 bits wide and ``f`` is its low three bits once it is
known to be in range.

Job choice in ``SETTLE``. The active set point changes at the end of
``DRAIN``, and the register file takes two cycles to present the new
configuration and default row, so the choice is made in the second
``SETTLE`` cycle. All load pulses below name every channel in
``dfi_drv_load_ch_mask``.

* With ``safe_fault`` high, we pulse ``dfi_drv_load_dflt`` and go to
  ``LOAD_DFLT`` with no job. This handshake is marked as taken under the
  fault.
* With ``regs_dfi_sp_valid[f]`` set, we pulse ``dfi_drv_load_bulk`` and go to
  ``LOAD_BULK`` with the RESTORE job.
* Otherwise we pulse ``dfi_drv_load_dflt`` and go to ``LOAD_DFLT`` with the
  TRAIN job.

End of a job. A RESTORE job goes straight to ``FINISH``. A TRAIN job
registers ``eng_dfi_job_status``, ``eng_dfi_step_err`` and
``eng_dfi_timeout_ch`` onto the ``dfi_regs_*`` outputs with a
``dfi_regs_job_end`` pulse in the next cycle, and then:

* on ``JOB_OK`` or ``JOB_STEP_ERR`` pulses ``dfi_drv_mirror_all`` and goes to
  ``MIRROR``. The first two ``MIRROR`` cycles ignore
  ``drv_dfi_mirror_idle``, because the dirty bits set by the pulse may reach
  that flag up to two cycles late;
* on ``JOB_TIMEOUT`` pulses ``dfi_drv_load_dflt`` with only the timed-out
  channel in ``dfi_drv_load_ch_mask`` and goes to ``LOAD_TIMEOUT``.

Abort by the safe state. When ``safe_fault`` is high in ``LOAD_DFLT``,
``LOAD_BULK``, ``JOB``, ``MIRROR`` or ``LOAD_TIMEOUT`` of a handshake that was
not taken under the fault, the next state is ``FINISH`` at once, except in
``LOAD_BULK``, where it is ``ABORT_BULK``. No
``dfi_regs_job_end``, valid set or valid clear is pulsed for an aborted job.
The safe state loads the active set point's defaults itself. A bulk load
is not stopped by that load, and its remaining words would land on top of
the defaults, so ``ABORT_BULK`` waits for the end of the bulk load and then
loads the defaults of every channel once more before the handshake
completes. Between the safe-state load and that second load the trim bus
may show shadow words again. A fault that
rises in ``SELECT``, ``DRAIN`` or ``SETTLE`` is seen by the job choice, so the
target still becomes active and its defaults are loaded.

Completion. ``dfi_init_complete`` rises in the cycle after ``FINISH``. For a
frequency change ``FINISH`` waits for a cycle with ``dfi_init_start`` low, so
the rise always follows a low start. The first init completes as soon as its
job ends, whatever ``dfi_init_start`` is doing, because a controller may hold
start until complete. After any handshake a new one needs a cycle with
``dfi_init_start`` low followed by a high one, seen in ``IDLE``.

Busy and training flags. ``dfi_eng_hs_busy`` and ``dfi_regs_hs_busy`` are high
in every state other than ``BOOT`` and ``IDLE``, that is from the cycle after
start is seen until the cycle ``dfi_init_complete`` rises.
``dfi_drv_train_open`` and ``dfi_regs_training`` are high from the cycle of
the TRAIN ``dfi_eng_job_start`` pulse to the cycle of ``eng_dfi_job_done`` or
the abort.

Reset values: state ``BOOT``, active set point 0, every pulse and flag low,
``dfi_eng_job`` JOB_NONE.

Update windows
--------------

A window may be requested or acknowledged on a channel only while it is
allowed:

.. code-block:: text

   allowed = (state == IDLE) and not dfi_init_start and not safe_fault
             and SP_VALID[active set point]

The window of a channel is

.. code-block:: text

   grant[ch] = (dfi_phyupd_req[ch] and dfi_phyupd_ack[ch])
            or (dfi_ctrlupd_req[ch] and dfi_ctrlupd_ack[ch])

and drives both ``dfi_eng_win_grant`` and ``dfi_drv_win_open``. Because the
request and acknowledge flops fall one cycle after ``allowed`` does, a
``dfi_init_start`` seen in cycle t leaves the window open in cycle t and
closes it from t + 1. ``dfi_phyupd_type`` is always 0.

PHY update, per channel. ``dfi_phyupd_req`` rises in the cycle after
``eng_dfi_phyupd_req`` is seen high while allowed, unless the channel is
blocked. Once raised it falls in the cycle after any of these:

* ``allowed`` is low or ``eng_dfi_phyupd_req`` is low (the normal end after
  the step, or a silent withdrawal at a handshake or fault);
* the request has been high without ``dfi_phyupd_ack`` for
  ``max(TPHYUPD_RESP, 1)`` cycles. A cycle with ack high restarts the count.

On that timeout the unit pulses ``dfi_regs_phyupd_timeout`` in the cycle the
request is low and blocks the channel until ``eng_dfi_phyupd_req`` is seen
low, so the tracker retries by dropping and raising its request.
Simultaneous timeouts on several channels give one pulse.

Controller update, per channel. ``dfi_ctrlupd_ack`` rises in the cycle after
``dfi_ctrlupd_req`` and ``eng_dfi_step_pending`` are both seen high while
allowed, unless the channel has already taken this request. Once raised it
falls in the cycle after ``dfi_ctrlupd_req``, ``eng_dfi_step_pending`` or
``allowed`` is seen low, or after it has been high for
``max(TCTRLUPD_MAX, 1)`` cycles. Every fall marks the request as taken, and
the mark clears when ``dfi_ctrlupd_req`` is seen low. The controller must
hold its request while the acknowledge is high. If it drops it early the
window closes at once and the acknowledge follows one cycle later.

Decisions not fixed by the specification
----------------------------------------

* The first init completes when its job ends even with ``dfi_init_start``
  high. A frequency change completes only after a cycle with start low.
* A RESTORE job ends without a mirror or valid update and without
  ``dfi_regs_job_end``, which marks the end of a training job only.
* A fault that rises before the first load pulse of a handshake is handled
  as a latched fault (defaults of the target). From the first load pulse on
  it aborts the job.
* A bulk load cut short by the safe state is followed by a second default
  load of every channel.
* ``dfi_regs_hs_fsp`` shows the low three bits of the sampled index, also for
  an out-of-range index.
* After a phyupd timeout the channel waits for the tracker to drop its
  request. A tracker that keeps its request high gets no further window.
* The timers count ``max(value, 1)`` cycles, so a zero setting means one
  cycle.
* A ctrlupd request is served at most once.
