DFI control unit
================

The DFI control unit (``mrw_dfi_ctrl``) owns the active set point, runs the
init and frequency-change handshake, picks the job for each handshake and
opens the per-channel update windows. Every DFI output comes straight from
a flop (``dfi_phyupd_type`` is tied to 0). The other outputs are flops or
decodes of the handshake state register, except the window grant, which is
the AND of a registered request or acknowledge with the controller's input
in the same cycle. Cycle numbers below count rising clock edges, and
"cycle t" is the cycle in which an input is sampled high.

Ports
-----

The port names follow *Morwong-PHY units and internal interfaces*. The ports
below are added to that list, two for the window timers and four for the
recovery unit (see Recovery commands).

=========================== === ============ ==================================================
Port                        Dir Width        Meaning
=========================== === ============ ==================================================
``regs_dfi_tphyupd_resp``   in  12           ``UPD_CFG.TPHYUPD_RESP`` of the active set point
``regs_dfi_tctrlupd_max``   in  12           ``UPD_CFG.TCTRLUPD_MAX`` of the active set point
``dfi_rec_start``           out 1            pulse, send the recovery MRWs
``rec_dfi_done``            in  1            pulse, the recovery sequence has ended
``rec_dfi_timeout``         in  1            with the done pulse, a command was not taken
``rec_dfi_timeout_ch``      in  2            with the done pulse, channel of that command
=========================== === ============ ==================================================

The top level drives the timer inputs from ``regs_eng_cfg``.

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
``DRAIN``        ``drv_dfi_mirror_idle`` high, no bulk        active set point := index, go to ``SETTLE``
                 stream open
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
``FINISH``       see Completion                               pulse ``dfi_rec_start`` and go to
                                                              ``RECOVER``, or raise
                                                              ``dfi_init_complete`` and go to ``IDLE``
``RECOVER``      ``rec_dfi_done``                             report a timeout (below), go to
                                                              ``FINISH``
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
  fault and as needing recovery.
* With ``regs_dfi_sp_valid[f]`` set, we pulse ``dfi_drv_load_bulk`` and go to
  ``LOAD_BULK`` with the RESTORE job.
* Otherwise we pulse ``dfi_drv_load_dflt`` and go to ``LOAD_DFLT`` with the
  TRAIN job.

End of a job. A RESTORE job that ends with ``JOB_OK`` goes straight to
``FINISH``. A TRAIN job, and a RESTORE job that ends with ``JOB_TIMEOUT``,
registers ``eng_dfi_job_status``, ``eng_dfi_step_err`` and
``eng_dfi_timeout_ch`` onto the ``dfi_regs_*`` outputs with a
``dfi_regs_job_end`` pulse in the next cycle, and then:

* on ``JOB_OK`` or ``JOB_STEP_ERR`` of a TRAIN job pulses
  ``dfi_drv_mirror_all`` and goes to ``MIRROR``. The first two ``MIRROR`` cycles ignore
  ``drv_dfi_mirror_idle``, because the dirty bits set by the pulse may reach
  that flag up to two cycles late;
* on ``JOB_TIMEOUT`` of either job pulses ``dfi_drv_load_dflt`` with only
  the timed-out channel in ``dfi_drv_load_ch_mask``, marks the handshake as
  needing recovery and goes to ``LOAD_TIMEOUT``, which clears the target's
  valid bit once the load is done.

Abort by the safe state. When ``safe_fault`` is high in ``LOAD_DFLT``,
``LOAD_BULK``, ``JOB``, ``MIRROR`` or ``LOAD_TIMEOUT`` of a handshake that was
not taken under the fault, the handshake is marked as needing recovery and
the next state is ``FINISH`` at once. No ``dfi_regs_job_end``, valid set or
valid clear is pulsed for an aborted job. The safe state loads the active
set point's defaults itself. A fault that rises in ``SELECT``, ``DRAIN`` or
``SETTLE`` is seen by the job choice, so the target still becomes active and
its defaults are loaded.

A bulk load cut short by the safe state keeps streaming from the store, but
the trim driver drops bulk words while ``safe_drv_freeze`` is high, so the
safe-state load alone leaves the defaults on the trim bus. We keep a flag
from the ``dfi_drv_load_bulk`` pulse to its ``drv_dfi_load_done``. ``FINISH``
and ``DRAIN`` wait while it is set, so the stream never overlaps the next
handshake and no bulk word lands after ``dfi_init_complete``. If the fault
is cleared in any cycle of the cut stream, the words from then on land, so
``FINISH`` loads the defaults of every channel once more (through
``LOAD_DFLT`` with no job) before it goes on. This holds even when the fault
latches again later in the stream.

Completion. ``FINISH`` checks, in this order: a bulk stream still open
(wait), a cut stream after a clear (reload, above), recovery wanted and not
yet sent in this handshake (pulse ``dfi_rec_start``, go to ``RECOVER``), and
then completion. Recovery is wanted when the handshake was marked as needing
it, or when ``safe_fault`` is high in ``FINISH`` and the index is in range.
An out-of-range index sends no recovery MRWs, because that handshake loads
nothing and the DRAM has not been touched.

``dfi_init_complete`` rises in the cycle after the completing ``FINISH``
cycle. For a frequency change ``FINISH`` waits for a cycle with
``dfi_init_start`` low, so the rise always follows a low start. The first
init completes as soon as its job ends, whatever ``dfi_init_start`` is doing,
because a controller may hold start until complete. After any handshake a new one needs a cycle with
``dfi_init_start`` low followed by a high one, seen in ``IDLE``.

Busy and training flags. ``dfi_eng_hs_busy`` and ``dfi_regs_hs_busy`` are high
in every state other than ``BOOT`` and ``IDLE``, that is from the cycle after
start is seen until the cycle ``dfi_init_complete`` rises.
``dfi_regs_hs_fsp_valid`` is high in the same cycles when the sampled index
is below ``NUM_FSP``, and then ``dfi_regs_hs_fsp`` names the set point the
handshake trains or loads. The register file refuses shadow writes to that
set point only while the flag is high, because a handshake to an out-of-range
index touches no set point.
``dfi_drv_train_open`` is high from the cycle of the TRAIN or RESTORE
``dfi_eng_job_start`` pulse to the cycle of ``eng_dfi_job_done`` or the abort,
because the closing pass of a restore writes trims too. ``dfi_regs_training``
is the same flag for TRAIN jobs only.

Recovery timeout. When ``rec_dfi_done`` comes with ``rec_dfi_timeout``, and
no ``dfi_regs_job_end`` was pulsed earlier in the handshake, we pulse
``dfi_regs_job_end`` with ``JOB_TIMEOUT``, a zero step-error mask and
``rec_dfi_timeout_ch``. The register file then sets ``TRAIN_STATUS.timeout``
with the active set point, and also ``IRQ_STATUS.TRAIN_DONE`` and
``TRAIN_ERR``. After a step-limit timeout the job's own report stands, so
its timeout channel is kept.

Reset values: state ``BOOT``, active set point 0, every pulse and flag low,
``dfi_eng_job`` JOB_NONE.

Recovery commands
-----------------

The recovery unit (``mrw_recovery``) sits between engine A's command outputs
and the command-request port. It holds an offer that has not been taken and
sends the recovery MRWs. Its ports are:

=========================== === ============ ==================================================
Port                        Dir Width        Meaning
=========================== === ============ ==================================================
``dfi_rec_start``           in  1            pulse from the DFI unit
``rec_dfi_done``            out 1            pulse, sequence ended
``rec_dfi_timeout``         out 1            with done
``rec_dfi_timeout_ch``      out 2            with done
``regs_rec_step_limit``     in  24           ``STEP_LIMIT`` of the active set point
``regs_rec_ca_vref``        in  7            bits 6:0 of the active CA_VREF default
``regs_rec_ca_vref_ue``     in  1            that default word is uncorrectable
``regs_rec_wr_vref``        in  7            bits 6:0 of the active WR_VREF default
``regs_rec_wr_vref_ue``     in  1            that default word is uncorrectable
``rec_regs_mrt_rd_valid``   out 1            MR table read
``rec_regs_mrt_rd_idx``     out 5
``regs_rec_mrt_rd_data``    in  16           entry, cycle after the read
``eng_cmd_valid``           in  1            engine A's offer
``eng_cmd_req``             in  23
``eng_cmd_data``            in  BEAT_W
``rec_eng_cmd_ready``       out 1            ``cmd_req_ready`` as the engines see it
``filt_rec_cmd_ready``      in  1            ready of the port gated by the response filter's hold
``filt_rec_stop``           in  1            pulse, the engines were stopped
``filt_rec_block``          in  1            the offer is held back this cycle
``rec_cmd_sel``             out 1            the port shows the unit's command
``rec_cmd_valid``           out 1
``rec_cmd_req``             out 23
``rec_cmd_data``            out BEAT_W
=========================== === ============ ==================================================

The top level muxes the port from ``rec_cmd_*`` while ``rec_cmd_sel`` is high
and from ``eng_cmd_*`` otherwise (``mux_cmd_*``). The MR table read port of
the register file takes ``eng_regs_mrt_rd_valid OR rec_regs_mrt_rd_valid``,
with the recovery index while its read is valid (``mux_regs_mrt_rd_*``). The
engines are held at reset or idle in ``SEQ_IDLE`` while the unit reads, so
the two never read in the same cycle.

Offer hold. When the port offers engine A's command and ``cmd_req_ready`` is
low, the command and its data are copied into a hold register, and from the
next cycle the port shows the copy until it is taken. A healthy engine holds
its offer, so the copy is the same value. At an abort, engine A drops
``eng_cmd_valid`` in the first abort cycle and may have shown a corrupt
payload before that, and the copy keeps the port within the valid/ready rule.
Once engine A's offer is gone while the copy waits, the copy is marked as
orphaned. While an orphaned copy or a recovery MRW is on the port,
``rec_eng_cmd_ready`` is held low, so an engine that starts a new job after a
fault clear never takes the transfer of a command that is not its own.

Offer priority on the port is the held copy, then the FIFO_WR finish, then
a recovery MRW. FIFO_WR finish: after a stop, if beat 0 of a FIFO_WR was
taken and beat 1 is neither held nor offered by engine A, the unit offers
beat 1 itself (FIFO_WR, same channel, ``cmd_req_last`` set, zero data) ahead
of every other command, and the recovery MRWs wait for it. An offer that
the response filter holds back is not on the port, so it does not load the
hold register and does not run the offer timer.

Sequence. After ``dfi_rec_start`` the unit reads the CBT_EXIT, WL_EXIT,
CA_VREF and WR_VREF entries into four entry registers (four reads on
consecutive cycles, the last entry in place two cycles after its read). It
then waits until the port has no earlier offer, neither a held copy nor
``eng_cmd_valid``, so after a step-limit timeout the engine's own command is
taken first. It then offers, for channel 0 to ``NUM_CH - 1``:

===== ======================= =====================================================
Order Address                 Opcode
===== ======================= =====================================================
1     CBT_EXIT ``addr``       CBT_EXIT ``opcode``
2     WL_EXIT ``addr``        WL_EXIT ``opcode``
3     CA_VREF ``addr``        ``{opcode[7], code[6:0]}``, CA Vref default code
4     WR_VREF ``addr``        ``{opcode[7], code[6:0]}``, write Vref default code
===== ======================= =====================================================

Each is an MRW with ``cmd_req_last`` set and zero data. The next command is
loaded in the cycle of a transfer, so with ``cmd_req_ready`` high the MRWs go
back to back. The default code is that of the active set point, which is the
target of the handshake, or the kind's reset value when
``regs_drv_dflt_ue`` marks the default word as uncorrectable. ``rec_dfi_done``
pulses in the cycle after the last transfer.

Timeout. A timer counts the cycles in which the port is valid and not ready,
from the start pulse, and restarts at every transfer. When a command has
waited ``max(STEP_LIMIT, 1)`` cycles, the unit skips the remaining MRWs and
pulses ``rec_dfi_done`` with ``rec_dfi_timeout`` and the channel of the
waiting command. The waiting command stays on offer until it is taken, also
after the handshake completes. A start that arrives while such an MRW is
still on offer treats it as an earlier offer and sends the full sequence
after it.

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

Both ``dfi_eng_win_grant`` and ``dfi_drv_win_open`` carry ``grant[ch] or
dfi_drv_train_open``. During a job every channel thus takes lane operations
as training-time deltas, and the tracker sends only the gate steps of the
channels that the closing pass has handed over (*Drift tracker*, Gate
tracking). Because the request and acknowledge flops fall one cycle after
``allowed`` does, a ``dfi_init_start`` seen in cycle t leaves the window
open in cycle t and closes it from t + 1. ``dfi_phyupd_type`` is always 0.

PHY update, per channel. ``dfi_phyupd_req`` rises in the cycle after
``eng_dfi_phyupd_req`` is seen high while allowed, unless the channel is
blocked. The tracker raises that request for an oscillator measurement or
for a gate step that has waited ``GATE_WAIT`` cycles, and the unit treats
both alike. Once raised it falls in the cycle after any of these:

* ``allowed`` is low or ``eng_dfi_phyupd_req`` is low (the normal end after
  the step, or a silent withdrawal at a handshake or fault);
* the request has been high without ``dfi_phyupd_ack`` for
  ``max(TPHYUPD_RESP, 1)`` cycles. A cycle with ack high restarts the count.

On that timeout the unit blocks the channel until ``eng_dfi_phyupd_req`` is
seen low, so the tracker retries by dropping and raising its request. The
tracker drops it once the window has been closed for
``max(TPHYUPD_RESP, 1) + 2`` cycles of its service (*Drift tracker*, Give-up
rule), which is always after the time-out here.

Every timeout sets the channel's bit in a register of unreported
timeouts. In each cycle the lowest set bit, counting the timeouts of the
current cycle, is cleared and ``dfi_regs_phyupd_timeout`` pulses in the next
cycle. A single timeout is therefore reported in the cycle the request is
low, and timeouts of several channels in one cycle are reported one per
cycle, so ``PHYUPD_TIMEOUTS`` counts each of them.

Controller update, per channel. ``dfi_ctrlupd_ack`` rises in the cycle after
``dfi_ctrlupd_req`` and ``eng_dfi_step_pending`` are both seen high while
allowed, unless the channel has already taken this request. Once raised it
falls in the cycle after ``dfi_ctrlupd_req``, ``eng_dfi_step_pending`` or
``allowed`` is seen low, or after it has been high for
``max(TCTRLUPD_MAX, 1)`` cycles. Every fall marks the request as taken, and
the mark clears when ``dfi_ctrlupd_req`` is seen low. The port is the
acknowledge flop itself, so a controller that drops its request early sees
the acknowledge for one more cycle. The window closes at once, because the
grant needs the request as well, so no lane operation happens in that
cycle.

Checks
------

The bound DFI checker asserts, besides the handshake and window rules and
the drift-tracking rules listed in *Drift tracker* (section Checks), that
``dfi_drv_load_bulk`` is pulsed only while ``drv_dfi_mirror_idle`` is high and
that the active set point changes only at the edge after a cycle with
``drv_dfi_mirror_idle`` high. For the controller update it asserts that
``dfi_ctrlupd_ack`` is high only in a cycle after one with
``dfi_ctrlupd_req`` high, and that it rises at most once while the request
stays high. The command checker asserts the valid/ready
rule of the port, which now also holds across an abort, and that every
command other than FIFO_WR carries ``cmd_req_last``.

Decisions not fixed by the specification
----------------------------------------

* The first init completes when its job ends even with ``dfi_init_start``
  high. A frequency change completes only after a cycle with start low.
* A RESTORE job that completes ends without a mirror or valid update and
  without ``dfi_regs_job_end``. One stopped by a step limit is reported and
  reloaded as a stopped TRAIN job is, so software sees the same status and
  interrupts for both.
* A fault that rises before the first load pulse of a handshake is handled
  as a latched fault (defaults of the target). From the first load pulse on
  it aborts the job.
* A bulk load cut short by the safe state is not followed by a second
  default load, because the driver drops its late words while frozen. The
  handshake waits for the stream to end, and reloads the defaults only if
  the fault was cleared before that.
* Recovery is sent for every in-range handshake that ends with the fault
  latched, also one whose fault rose after the job had ended (in
  ``FINISH``), and never for an out-of-range index.
* A recovery timeout is reported through ``dfi_regs_job_end`` with
  ``JOB_TIMEOUT``, so it also sets ``IRQ_STATUS.TRAIN_DONE`` and
  ``TRAIN_ERR``. It is not reported again after a step-limit timeout.
* The recovery timer also covers the wait for an earlier offer, and counts
  from the start pulse.
* ``dfi_regs_hs_fsp`` shows the low three bits of the sampled index, also for
  an out-of-range index, and ``dfi_regs_hs_fsp_valid`` is low for such an
  index.
* After a phyupd timeout the channel waits for the tracker to drop its
  request. A tracker that keeps its request high gets no further window.
* A window opened by ``dfi_ctrlupd_req`` also carries the commands of an
  oscillator read, because the engines see one grant per channel.
* The grant is forced open on every channel during a job rather than on the
  handed-over channels only, because the unit does not know which channels
  those are. A tracker step during a job is checked to be a gate step.
* The timers count ``max(value, 1)`` cycles, so a zero setting means one
  cycle.
* A ctrlupd request is served at most once.
