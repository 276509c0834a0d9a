Test plan
=========

Tests are self-checking and run on fixed seeds from ``dv/tests/tests.txt``.
Expected values come from the C reference model in ``dv/model`` or from
testbench computations written from *Morwong-PHY interface specification*.
The status column says whether the test exists in the suite today.

Top level
---------

================== ============================================================ ==========
Test               What it shows                                                Status
================== ============================================================ ==========
reg_access         Reset value, access type, PSLVERR cases and wait states of   STATUS_reg_access
                   every register, table entry and window address.
reset_traffic      Reset in mid APB traffic and mid training, the in-reset      STATUS_reset_traffic
                   port behaviour, an APB access and a DFI init request in
                   the first cycle after reset.
boot_random        Boot and training from a random state of every flop, with    STATUS_boot_random
                   the comparator quiet throughout (DR-01).
gate_train         Read-gate training of every lane through both engines,       STATUS_gate_train
                   every trim write against the model, random backpressure,
                   windows straddling a UI, narrow windows, a lane without a
                   window.
freq_change        Frequency change to an untrained and back to a trained set   STATUS_freq_change
                   point: nothing moves before ``dfi_init_start`` falls
                   (DR-17), restore MRWs (DR-03), an out-of-range index.
================== ============================================================ ==========

Eye search unit
---------------

The eye search has a testbench of its own (``mrw_eye_tb``), driven through
the unit's ports and checked probe by probe against the model: basic
windows, windows straddling a UI boundary, noisy edges, and
``TAPS_PER_UI`` of 64, 100 and 256.

Planned
-------

These cases are written down so the tests land with the features they
need.

================================== ==============================================================
Case                               Check
================================== ==============================================================
Fault injection                    Single-flop upsets forced in engine A and in engine B at random
                                   times, single- and double-bit flips in every store; safe state
                                   every time, latency to defaults at most 64 cycles.
Abort recovery (DR-16)             An upset during a write 2D sweep and a step timeout during CBT:
                                   the command port shows CBT_EXIT, WL_EXIT and the default Vref
                                   MRWs before ``dfi_init_complete`` rises.
Restore after absence (DR-18)      Train set point 0, run 400,000 cycles on set point 1 with drift,
                                   return: residual within 3 taps from ``dfi_init_complete`` on.
Uncorrectable default word (DR-19) Double-bit flip in a locked default word, clear, retrain: the
                                   block recovers without a reset.
Mirror drain (DR-20)               A drift step in flight when a handshake starts: no bulk load
                                   while a mirror write is pending (assertion), words and offsets
                                   consistent afterwards.
Switch then mismatch (DR-21)       Upset in engine A one cycle before ``dfi_init_start``: both set
                                   points lose their valid bit.
Mismatch mid frequency change      Safe state follows, the handshake completes, the target's
                                   defaults are on the trim bus.
Single-bit error in a window       A flip in an active word in the cycle its delta lands.
phyupd withheld                    Timeout, retry, counter and interrupt.
Centring statistic                 200 seeded channels, 95% within 2 taps of the true centre.
Drift residual                     1 tap per 20,000 cycles, residual within 3 taps.
================================== ==============================================================
