Test plan
=========

Tests are self-checking and run on fixed seeds from ``dv/tests/tests.txt``.
Expected values come from the C reference model in ``dv/model`` or from
testbench computations written from *Morwong-PHY interface specification*.
Every top-level run also carries the bound checkers of ``dv/checkers``.

Top level
---------

===================== ============================================================
Test                  What it shows
===================== ============================================================
reg_access            Reset value, access type, PSLVERR cases and wait states of
                      every register, table entry and window address.
reset_traffic         Reset in mid APB traffic and mid training, the in-reset port
                      behaviour, an APB access and a DFI init request in the first
                      cycle after reset.
boot_random           Boot and training from a random state of every flop, with the
                      comparator quiet throughout (DR-01).
gate_train            Read-gate training of every lane through both engines, every
                      trim write against the model, random backpressure, windows
                      straddling a UI, narrow windows, a lane without a window.
freq_change           Frequency change to an untrained and back to a trained set
                      point: nothing moves before ``dfi_init_start`` falls (DR-17),
                      restore MRWs (DR-03), an out-of-range index.
fault_engine_a, _b    Single-flop upsets in engine A or B at random times in boot,
                      training, handshakes and update windows: the whole safe-state
                      sequence, recovery MRWs, clear and retrain, and the latency
                      from the first differing output to defaults on the trim bus.
fault_store_single    Single-bit flips in every store: corrected, counted, no fault,
                      no trim-bus change.
fault_store_double    Double-bit flips in every store, found by each reader: cause,
                      location, repair of the word.
ls_mid_freq           Mismatch in the middle of a frequency change.
ls_in_window          Mismatch inside a ctrlupd window and during training.
clear_and_fault       A new fault in the cycle the clear takes effect.
sbe_on_write          Single-bit flip in the cycle a write, delta or default load
                      lands on the word (DR-06).
fault_then_switch     Frequency change while the fault is latched, then clear and
                      retrain (DR-08).
switch_then_mismatch  Upset next to a set-point switch clears both valid bits
                      (DR-21).
mirror_drain          Gate delta just before a bulk load of the same set point
                      (DR-20).
bad_default           Uncorrectable default and shadow words: clear and retrain
                      recover without a reset (DR-19).
abort_recovery        Training-mode exits and default Vref MRWs before
                      ``dfi_init_complete`` after an abort (DR-16).
dfi_start_hold        ``dfi_init_start`` held high long after complete drops and
                      raised again during the job: complete never rises under it.
recovery_timeout      Recovery commands stalled past ``STEP_LIMIT``: the command
                      stays on offer, the handshake completes, timeout reported.
gate_track_step       Gate tracking steps of one tap inside ctrlupd windows, with
                      the gate offset word, across a UI boundary.
shadow_to_bus         Distinct shadow values reach the right trim-bus outputs
                      through a bulk load.
shadow_sweep          Every shadow word after the init sweep, undefined slots
                      included.
phyupd_window         A phyupd window and a withheld acknowledge; an expected
                      failure until oscillator tracking raises requests.
===================== ============================================================

Eye search unit
---------------

The eye search has a testbench of its own (``mrw_eye_tb``), driven through
the unit's ports and checked probe by probe against the model: basic
windows, windows straddling a UI boundary, noisy edges, twin windows for the
tie rule, windows at the scan edges, clear and reset in mid search, and
``TAPS_PER_UI`` of 32, 64, 100 and 256.

Other checks
------------

============================ ==========================================================
Target                       What it runs
============================ ==========================================================
``make formal``              Lockstep, window, decode, delta and drift-step invariants
                             (see the formal note).
``make coverage``            Line and branch coverage of the RTL under Verilator.
``make mutants``             The deliberate test bugs of ``dv/mutants/mutants.tsv``.
``make synth``               Synthesis and timing of the default build.
============================ ==========================================================

Planned
-------

These cases are written down so the tests land with the features they
need.

================================== ==============================================================
Case                               Check
================================== ==============================================================
Restore after absence (DR-18)      Train set point 0, run 400,000 cycles on set point 1 with drift,
                                   return: residual within 3 taps from ``dfi_init_complete`` on.
Step timeout during CBT            The command port stalls in CA training: the set point stays
                                   invalid, its channel loads defaults, recovery MRWs follow.
Centring statistic                 200 seeded channels, 95% within 2 taps of the true centre.
Drift residual                     1 tap per 20,000 cycles, residual within 3 taps, at the default
                                   build, NUM_CH = 4 and TAPS_PER_UI = 256 at 533 and 4266 MT/s.
Switch after drift (DR-02)         Train set point 0, drift, switch to untrained set point 1 with
                                   a step disabled: every word of set point 1 against the model.
Gate overshoot (DR-04)             Gate drift with windows granted late: residual within 3 taps.
================================== ==============================================================
