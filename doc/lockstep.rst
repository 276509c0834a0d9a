Lockstep wrapper
================

The lockstep wrapper (``mrw_lockstep``) holds two copies of the training
engine. Engine A (``u_engine_a``) takes its inputs directly and its
outputs drive the rest of the block. Engine B (``u_engine_b``) runs the same
work two cycles later, and a registered comparator checks that both engines
produce the same outputs. Every flop of the wrapper is reset by the block
reset.

Engine B's timing
-----------------

Every engine input except the clock is packed into one vector and shifted
through two reset flops, and engine B takes the second stage. Engine B's
reset is the block reset passed through the reset synchronizer wrapper, so
it asserts with the block reset and releases two clock edges later. Engine B
therefore sees, two cycles late, exactly the inputs and reset release that
engine A saw. ``safe_eng_abort`` is one of the delayed inputs, and so are
the response beats, which come from the response filter (*Response
filter*), so both engines see the same filtered stream.

Comparator
----------

Engine A's outputs are packed in the same order and delayed by two reset
flops. In cycle t the delayed copy holds engine A's outputs of cycle t - 2,
which are compared with engine B's outputs of cycle t.

The outputs are compared in five groups:

===== ====================================================================
Group Outputs
===== ====================================================================
1     ``eng_cmd_valid``, ``eng_cmd_req``, ``eng_cmd_data``
2     ``eng_drv_trim_wr``, ``eng_drv_trim_rd``, ``eng_drv_delta``
3     ``eng_regs_mrt_rd_valid``, ``eng_regs_mrt_rd_idx``
4     ``eng_dfi_phyupd_req``, ``eng_dfi_step_pending``, ``eng_dfi_job_done``,
      ``eng_dfi_job_status``, ``eng_dfi_timeout_ch``, ``eng_dfi_step_err``,
      ``eng_regs_osc_reject``
5     ``eng_ls_signature``
===== ====================================================================

Each group's bitwise XOR is OR-reduced, so a difference in any number of
bits is seen, and the five results are registered. The OR of that register
is registered again and leaves the wrapper as ``ls_safe_mismatch``. A
difference in cycle t therefore shows on ``ls_safe_mismatch`` in cycle t + 2.

Priming
-------

After reset the delayed copies hold zeros rather than engine outputs. A
two-bit counter counts the first two cycles after reset and then stays at 2.
The group register takes zeros until the counter reaches 2, so the first
comparison is made in the third cycle after reset, when both delay lines
hold values from after reset. ``ls_safe_mismatch`` can first rise in the
fifth cycle after reset.

Decisions not fixed by the specification
----------------------------------------

* Engine B's reset delay uses the reset synchronizer wrapper, which is two
  flops with asynchronous assertion.
* The comparator has two register stages, so the detection latency from the
  first differing output is four cycles, as counted in the safe-state
  unit's design note.
