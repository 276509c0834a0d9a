Lockstep wrapper
================

The lockstep wrapper (``mrw_lockstep``) holds two sides, each with a
training engine, a response filter (*Response filter*) and the controller
that resynchronises the filter after a fault clear (``mrw_ls_resync``). Side A
(``u_engine_a``, ``u_filter_a`` and ``u_resync_a``) takes its inputs directly
and its outputs drive the rest of the block. Side B (``u_engine_b``,
``u_filter_b`` and ``u_resync_b``) runs the same work two cycles later, and a registered
comparator checks that both sides produce the same outputs. Every flop of
the wrapper is reset by the block reset.

Side B's timing
---------------

Every engine input except the clock is packed into one vector and shifted
through two reset flops, and engine B takes the second stage. The filter
inputs from outside the wrapper (the raw response beats, ``cmd_req_ready``
of the port, the offer after the recovery multiplexer and the recovery
unit's hold flag) form a second vector with its own two reset flops, and
filter B takes its second stage. The inputs of the resynchronisation
controller (the clear pulse, ``ls_safe_mismatch`` and filter A's idle flag and
offer) form a third, and controller B takes its second stage with engine
B's abort. Engine B's reset, also used by filter B and controller B,
is the block reset passed through the reset synchronizer wrapper, so it
asserts with the block reset and releases two clock edges later. Side B
therefore sees, two cycles late, exactly the inputs and reset release that
side A saw.

Inside a side, the filter's beats go to the side's engine, and the engine's
job end and command offer go to the side's filter. Filter A's port-side
outputs (``filt_cmd_valid``, ``filt_rec_cmd_ready``, ``filt_rec_block``,
the FIFO_WR finish request and the register-file pulses) leave the wrapper.

Comparator
----------

Side A's outputs are packed in the same order and delayed by two reset
flops. In cycle t the delayed copy holds side A's outputs of cycle t - 2,
which are compared with side B's outputs of cycle t.

The outputs are compared in seven groups:

===== ====================================================================
Group Outputs
===== ====================================================================
1     ``eng_cmd_valid``, ``eng_cmd_req``, ``eng_cmd_data``
2     ``eng_drv_trim_wr``, ``eng_drv_trim_rd``, ``eng_drv_delta``
3     ``eng_regs_mrt_rd_valid``, ``eng_regs_mrt_rd_idx``
4     ``eng_dfi_phyupd_req``, ``eng_dfi_step_pending``, ``eng_dfi_job_done``,
      ``eng_dfi_job_status``, ``eng_dfi_timeout_ch``, ``eng_dfi_step_err``,
      ``eng_regs_osc_reject``
5     side signature, the engine's ``eng_ls_signature`` XOR the filter's
      ``filt_ls_signature``
6     filter outputs: command valid, ready and hold, FIFO_WR finish request,
      its channel and open flag, the filtered beat's valid, channel and last
      flag, ``filt_regs_rsp_err``, ``filt_regs_drain_timeout``,
      ``filt_regs_drain_ch`` and ``filt_ls_idle``
7     resynchronisation controller: state, flush counter, drain and reset
      pulses to the filter, clear passed on
===== ====================================================================

Each group's bitwise XOR is OR-reduced, so a difference in any number of
bits is seen, and the seven results are registered. The OR of that register
is registered again and leaves the wrapper as ``ls_safe_mismatch``. A
difference in cycle t therefore shows on ``ls_safe_mismatch`` in cycle t + 2.
The wrapper's ``eng_ls_signature`` output is side A's signature.

The filtered beat data is left out of group 6. The filter's data register
is part of its signature, so a flipped data bit is still seen.

Priming
-------

After reset the delayed copies hold zeros rather than engine outputs. A
two-bit counter counts the first two cycles after reset and then stays at 2.
The group register takes zeros until the counter reaches 2, so the first
comparison is made in the third cycle after reset, when both delay lines
hold values from after reset. ``ls_safe_mismatch`` can first rise in the
fifth cycle after reset.

Fault clear
-----------

The fault-clear pulse of the register file (``regs_ls_clear``) passes
through the wrapper to the safe-state unit (``ls_safe_clear``). A pulse in
a cycle with the fault latched (``safe_eng_abort`` high) and
``ls_safe_mismatch`` high would only latch the fault again, because the
filters disagree and nothing but traffic would bring them together. The
wrapper keeps such a pulse and resynchronises the filters instead. Each
side has its own controller (``mrw_ls_resync``) with these states, and
each drives its own filter's drain and reset pulses. Controller A acts on the
cycles below, controller B two cycles later on the same inputs:

===== ========================= ===============================================================
State Leaves when               Action
===== ========================= ===============================================================
IDLE  clear as above (cycle w)  ``ls_filt_drain_all`` to filter A in cycle w, to filter B in
                                w + 2
DRAIN ``filt_ls_idle`` of       ``ls_filt_clear`` to filter A in cycle r, to filter B in r + 2
      filter A high in r and
      the two cycles before,
      no offer on the port (r)
FLUSH five cycles after r       ``ls_safe_clear`` in cycle r + 5
===== ========================= ===============================================================

Any other clear pulse passes straight through in its own cycle. A pulse
in DRAIN with the fault latched and ``ls_safe_mismatch`` high starts the
drain of every channel again and restarts the idle count, and any other
pulse outside IDLE is dropped. Only controller A's clear reaches the
safe-state unit. The flush counter counts filter A's idle cycles in
DRAIN, so r is at least three cycles after filter A's last draining cycle.
Only filter A is looked at, by both controllers. Filter A drives the
port, and an upset of filter B (an open FIFO_WR or a stale count that
filter A does not have) would otherwise keep B busy with nothing on the
port to end it, and the clear would wait for ever. The reset waits for a
cycle with no offer, because both copies would forget a command taken in r. A beat in r
needs no wait, because filter A owes nothing under the fault once it is
idle, and such a beat is dropped before the reset or after it alike.

Filter B is reset two cycles after filter A on inputs two cycles late, so
the copies hold the same state from then on. The comparison of cycle
r + 2 still sees filter A's outputs from before its reset, and its result
reaches ``ls_safe_mismatch`` in cycle r + 4. The clear in cycle r + 5 is
therefore the first that the comparator cannot undo. The engines are held
in reset by the abort throughout and need nothing.

Decisions not fixed by the specification
----------------------------------------

* Engine B's reset delay uses the reset synchronizer wrapper, which is two
  flops with asynchronous assertion.
* The comparator has two register stages, so the detection latency from the
  first differing output is four cycles, as counted in the safe-state
  unit's design note.
* The resynchronisation controller is kept once a side and compared like
  the rest of the side, so an upset of either copy shows on
  ``ls_safe_mismatch`` four cycles later. Without the fault latched it
  latches it. An upset of controller A alone can still reset filter A
  before the comparator sees it (a flip to DRAIN while filter A is idle
  resets it after three cycles, owed counts included), and the fault then
  follows from the controllers' difference as for an engine upset. Under a kept clear, the release of an upset controller meets
  ``ls_safe_mismatch`` high and the safe-state unit keeps the fault. The
  clear is then lost and software writes FAULT_CLEAR again, which is
  resynchronised or passed through as usual.
* A clear that finds a controller in DRAIN starts the drain again rather
  than being dropped. An upset that leaves one controller in DRAIN during a
  job would otherwise hold every later clear until filter A's stale counts
  were given up, which takes ``STEP_LIMIT`` cycles.
* An upset that shortens filter A's drain is not covered by filter B. The
  drain then ends early, as in a single filter.
* A clear is resynchronised only when ``ls_safe_mismatch`` is high in its
  cycle. An engine upset is gone once the abort holds both engines in
  reset, so it keeps the immediate clear.
* The filter is duplicated rather than protected by a code on its counts,
  because a copy also checks the hold, consume and finish decisions made
  from the counts, and the filter is small next to an engine.
