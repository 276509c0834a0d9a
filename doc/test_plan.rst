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
reset_x               Reset from unknown state: in-reset values, every output known
                      for 3,000 cycles after the release, active words at reset.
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
shadow_oor_handshake  Six shadow writes during each handshake to an index of
                      ``NUM_FSP`` or more, held with ``dfi_init_start`` high, for
                      one index per set point its low three bits name (the active
                      one twice) and one that names none: each write accepted and
                      read back, the active bank and trim bus unchanged,
                      ``FREQ_ERR`` set. Then writes to the set point of a restore
                      in progress end with PSLVERR and the restore loads the old
                      words, while a write to a third set point is stored. Every
                      trained set point is then restored through the job
                      scoreboard from the words written.
phyupd_window         A phyupd window and a withheld acknowledge; an expected
                      failure until oscillator tracking raises requests.
===================== ============================================================

Owed responses, poisoned words and the scrubber
-----------------------------------------------

These tests run on the full top level. Their expected values come from the
reference model (the training jobs after a stop) or directly from the rules
of *Morwong-PHY interface specification* (Owed responses, Stores, Scrubbing,
Ordering).

In the response tests the reference model also judges every beat on the
port, with the stops taken from the inputs of filter A: a beat the model
passes must reach engine A one or two cycles later, a dropped or drained
beat must pulse ``RSP_ERR`` within three cycles, a stale beat must do
neither, and the give-up must come in the cycle the model gives. No command
may be newly offered on a channel that the model has draining or holding a
stale response. A command on offer and not taken at a stop of either kind
is counted stale by the model whenever it is taken, also after a fault
clear, and only the first ``20 * NUM_CH`` cycles with traffic after the last
entry into a drain extend it.

===================== ============================================================
Test                  What it shows
===================== ============================================================
owed_stale            A step limit stops a training job while the device model
                      holds the probe responses, which arrive after the stop:
                      time-out with its channel and set point, defaults, recovery
                      MRWs, no command of the channel offered while it has stale
                      responses, no beat reaching an engine. Every held probe
                      passes and the next job starts below every window, so the
                      next job, compared with the model, fails if an engine
                      takes a stale beat.
owed_give_up          As ``owed_stale``, with the responses held past the give-up:
                      the late beats are drained or dropped with ``RSP_ERR``.
rsp_late              Responses of a stopped training held past the give-up in
                      cycle g, the first beat released in g + L - 1, g + L or
                      g + L + 1 (``+LATE``, L the ``STEP_LIMIT``): drained in the
                      first two, dropped in the third, ``RSP_ERR`` set, no command
                      of the channel offered during the drain, the handshake
                      complete only after it, then a training of the set point
                      against the model.
rsp_late_next_job     The held responses drained, then one more late beat with
                      the first command of the next job, which owes nothing:
                      dropped with ``RSP_ERR``, never passed to the engines, and
                      the training matches the model.
rsp_held_clear        Safe-state entry during a training with a GATE_PROBE on
                      offer and the port closed: the recovery times out behind the
                      probe (``TRAIN_STATUS.timeout``), the fault is cleared with
                      the copies in agreement, and the port opens when the next
                      training's engine offers its first command. The held probe
                      is taken first, its two beats are consumed as stale with no
                      ``RSP_ERR``, and the training matches the model, whose
                      scoreboard leaves the held probe out.
rsp_stuck_valid       ``cmd_rsp_valid`` held high on the given-up channel from the
                      give-up for longer than ``(20 * NUM_CH + 1) * SL``: the
                      drain ends ``SL`` cycles after the last of the first
                      ``20 * NUM_CH`` beat cycles (filter A idle from the next
                      cycle), every drained or dropped beat pulses ``RSP_ERR``,
                      the handshake completes with the beats still coming, and a
                      training of the set point then matches the model.
rsp_unowed            One- and two-beat responses of a channel owed nothing, with
                      the block idle and while the other channel trains:
                      ``RSP_ERR``, no trim change, the training as the model says.
fifo_wr_abort         An upset between the two beats of a FIFO_WR of the write DQ
                      step, with the port held closed: the first command after
                      the stop is beat 1 with ``cmd_req_last``, its data kept
                      from its offer. With ``+OFFER=1`` the stop finds beat 0
                      still on offer: beat 0 goes first, then the block's own
                      beat 1 with zero data.
poison_delta          A double-bit upset of an active gate word one cycle before
                      (``+LEAD=0``: in the cycle of) a granted gate delta on its
                      lane: no trim-bus change before the default load, defaults
                      within 64 cycles of the upset, cause 3 with its location.
poison_wr_delta       The same for an active write DQ word one cycle before the
                      write step of its lane that follows an oscillator read.
sbe_three             Single-bit flips in three active words in one cycle:
                      ``SBE_COUNT`` active field 3, words corrected in place.
scrub_sbe             A single-bit error in any shadow word found by the scrub,
                      written back corrected in the cycle after the read, counted
                      once.
scrub_race            APB writes to a word with a single-bit error landing from
                      8 cycles before to 6 cycles after its scrub read: the
                      written value is kept every time, and the trial log shows
                      writes before the read and after the write-back.
                      With ``+HAZARD`` the table scrub instead, one hazard cycle a
                      line, with the step cycle g placed from the previous step's
                      write-back (end of g + 2) and checked against ``irq``
                      (g + 4): an APB write of the entry in g + ``AT`` (0 to 3),
                      an APB read that corrects it in g + 1 or g + 2, or an
                      active-row default word first wrong in g. The other
                      access's value is kept and the word is counted once, or
                      not at all for a write before g + 3.
scrub_mirror_race     The same for the driver's mirror writes of gate deltas, with
                      the request raised from 16 cycles before to 8 cycles after
                      the predicted scrub read: the mirrored gate and offset
                      words are kept every time.
scrub_double          A double-bit error in a shadow word of a set point that is
                      not active: safe state with the active set point's defaults
                      within 64 cycles of the scrub read, cause 2, both valid bits
                      cleared, the word repaired.
===================== ============================================================

Drift tracking
--------------

The write steps are checked against the reference model's conversion of the
count the device model returned, and every step that lands in an open window
moves the expected words by the rules of Deltas. The tests start from a
training with the oscillator step, scored against the model where the test
needs its words.

===================== ============================================================
Test                  What it shows
===================== ============================================================
drift_sbe_window      Single-bit errors renewed after every edge in the write DQ
                      and offset words of every lane while oscillator tracking
                      applies its steps: every step as the model says, words and
                      offsets as expected, no fault.
drift_withhold        A controller that withholds ``dfi_phyupd_ack``: each request
                      high exactly ``TPHYUPD_RESP`` cycles, one per channel and
                      interval, ``PHYUPD_TIMEOUTS`` and the interrupt, no trim
                      change; tracking resumes once the controller grants.
drift_switch_pending  A gate step pending when the set point changes is not applied
                      to the new one (DR-05).
drift_cut_window      The controller ends a phyupd window after the first lane
                      operation, then switches to an untrained set point: one
                      lane moved, the rest dropped, the new set point as the
                      model says and the old one's shadow words and offsets as
                      expected (DR-10).
drift_clear           Tracking after a fault cleared without retraining requests
                      no window and moves nothing (DR-09).
drift_boot_flag       Tracking enabled before the first init and through a switch,
                      with a controller that grants only outside handshakes: no
                      request rises during a handshake and no time-out (DR-05).
===================== ============================================================

Drift and gate step prediction
------------------------------

A tracking scoreboard (``mrw_tb_track.svh``) runs beside every drift test
and the tests below. It feeds the reference model's tracking part with what
the ports and registers show: the two MRR responses of every oscillator read,
``TRACK_CFG``, ``OSC_K``, ``OSC_CFG.WINDOW`` and ``CTRL`` from the register
model, the open windows, the gate samples, ``dfi_init_start`` and the fault.
The model starts from the words the job model predicted at the end of the
training (``OSC_BASE``, ``WR_OFS``, ``GATE_OFS`` and the delays), or from the
defaults after a clear.

For every read the model gives the check, ``E(n)``, ``E(b)``, ``desired`` and
the step of every lane, and for every lane the gate votes cycle by cycle.
The scoreboard takes a lane operation from the trim bus (eight WR_DQ words
moved by one step, or the GATE word by one tap, two cycles after the cycle
it was applied) and checks, in order per lane:

* the step and the resulting words against the model's pending step;
* the window of its channel open, and its loop running, in that cycle;
* at most one operation per cycle, and none while a step of a lane of
  higher priority (lower channel, lower lane, gate before write) was surely
  pending in an open window;
* ``dfi_phyupd_req`` low from the third cycle after the last write step, from
  the fifth after the second MRR beat of a rejected count, and within
  ``48 * NUM_CH`` cycles when no step was computed, unless the request has
  risen again since the read (a new measurement or a gate request);
* the tracking commands of a channel in order, each first offered with its
  window open, the read at least ``OSC_RUNTIME`` after the start, and no
  command of another channel between the two MRRs. An MRR first offered
  before its measurement was cancelled (loop stopped or window given up)
  stays on offer, so it may be taken after the cancel. Its response is not
  converted and no further read of that measurement may follow.

The closing pass hands each channel to gate tracking after its re-centre.
The job model marks the hand-over in its event stream after the channel's
last re-centred GATE word, and the job scoreboard passes the cycle of that
write to the tracking scoreboard. From the next cycle the channel's gate
samples are counted (the few cycles before the scoreboard hears of it are
replayed from a history of the samples), every GATE word change of the
channel on the trim bus is a gate step, and it must land without a window
while the job runs (up to the third cycle after the job's last training
write), in priority order. A surely pending step must land within
``64 + 2 * NUM_CH * L`` cycles in which its channel's commands let it go,
that is cycles ``a`` with no command of the channel on offer in ``a`` or
``a + 1`` and no response owed in ``a - 1`` or ``a``. A cycle in which
every pending step is held back this way neither counts nor restarts the
count, and only a lane operation or the end of every pending step does.
Each such step also moves the job model's GATE and
GATE_OFS words, so the end-of-job checks and the tracking that follows
start from them, and the votes of a handed-over channel go on through the
end of the handshake.

Gate requests come from the model as well. Once every lane operation of a
cycle is known (two cycles later), the model takes that cycle's gate loop
state, handshake, window and ``dfi_phyupd_ack`` and gives the hold of the
gate request, the request it raises, its time-outs and the give-ups. With
oscillator tracking off for more than 16 cycles and no measurement or write
step on the channel, ``dfi_phyupd_req`` must equal that request in every
cycle, and a gate step must land within ``2 * NUM_CH * L`` cycles of the
later of its becoming pending and its window opening. With both loops
running the request is shared with the measurements, so only the
measurement checks above are relaxed while a gate step waits or the gate
request is held.

A gate step is taken as surely pending two cycles after the model makes it
pending, and a write step once a step of its read was applied or
``48 * NUM_CH`` cycles after the read, until the request rises again. A new
measurement drops the step in the cycle after its window is first seen open,
which the scoreboard learns only from the start it offers later. A window open for
``64 + 2 * NUM_CH * L`` cycles with a surely pending step and no operation
fails. At the end every lane's WR_DQ and GATE words on the trim bus, and
the WR_DQ, GATE, WR_OFS, GATE_OFS and OSC_BASE words in the active window,
are compared with the model, and so are ``IRQ_STATUS.OSC_REJECT`` and
``DELTA_SAT``.

Limits. A write step whose eight words are all at their limit does not show
on the trim bus, so the scoreboard fails such a read rather than guess, and
the tests keep the write DQ words about ten UI from zero. The scoreboard
also fails a window closed for ``max(TPHYUPD_RESP, 1) + 2`` cycles during a
conversion, which the specification lets end with or without steps.
A job stopped by a step limit after a hand-over loads the defaults of the
timed-out channel, which the scoreboard would take for a gate step of a
handed-over channel. The scoreboard does not see the stop, so
``train_limit_osc_wait``, the only test that stops a job there, runs with
``GATE_TRACK_EN`` at 0 and ends the hand-overs itself. A hand-over is followed
only in scored jobs, because the job scoreboard reports it.
``drift_boot_flag`` runs unscored jobs, so there only the rules are checked
(a write operation moves all eight words by one step of 1 to 4 taps, gate
steps and votes against the model). The register model sees a ``CTRL``
write up to a cycle away from the block, so the tests keep gate samples off
around the enables.

A request that timed out (high for ``max(TPHYUPD_RESP, 1)`` cycles with no
acknowledge) is not raised again for its measurement, which goes on in
ctrlupd windows, so a request dropped with steps pending is a failure only
when it did not time out. The give-up count runs from the window in which
the start was offered, also when the port takes the start later, and a start
left on offer by a give-up and taken afterwards begins no measurement. A gate
step applied in the cycle ``dfi_init_start`` is first seen still lands, so
the model keeps its pending gate steps one cycle into the handshake.

===================== ============================================================
Test                  What it shows
===================== ============================================================
track_window_edge     Counts forced at ``|n - b|`` equal to ``WINDOW`` and
                      ``WINDOW + 1`` on both sides, and a zero count: accepted,
                      rejected with ``OSC_REJECT``, and the offsets made up over
                      the next reads. Also at NUM_CH 4 and LANES_PER_CH 4.
track_k_runtime       Different ``OSC_K`` and ``OSC_RUNTIME`` on two set points,
                      each trained and tracked under drift.
track_large_drift     A drift of some 40 taps built while every window is
                      withheld, then caught up by many reads of 4-tap steps.
track_cut_window      The phyupd window opened for one cycle at a time after the
                      read until one lane moved, the rest left pending past the
                      request's time-out and taken by a ctrlupd window. Also at
                      NUM_CH 4 and LANES_PER_CH 4.
track_gate_burst      Gate samples at 7 and 8, an opposite sample and cancelling
                      pairs, and bursts over the 64-cycle settle ending 7 and 8
                      samples after it. A ctrlupd request after each burst must
                      be acknowledged exactly when the model has a step pending.
                      Also at NUM_CH 4 and LANES_PER_CH 4.
track_switch_pending  Write steps left by a cut window and a gate step pending
                      when the controller switches to another trained set point:
                      nothing reaches the new one, and the old one's shadow holds
                      what was applied.
track_drift_run       Both loops under drift with the device's gate monitor,
                      random phyupd grants and random ctrlupd windows, with
                      every channel's reads overlapping. With ``+CTRL_HOLD=1`` the
                      controller ends a ctrlupd request only after its
                      acknowledge. Also at NUM_CH 4 and LANES_PER_CH 4.
track_restore         Set point 1 tracked under drift, a restore of set point 0
                      and then of set point 1 through the job scoreboard, starting
                      from the tracked words the model expects in its shadow, and
                      tracking again from the restored words.
track_read_cancel     The window of channel 0 closed for good after its OSC_START,
                      and in a later measurement after its second MRR with the
                      responses held: no read follows the first, the held
                      responses are consumed without a step or ``RSP_ERR``, a
                      ctrlupd request finds nothing pending, and the next
                      measurements run as usual.
gate_phyupd           Gate drift with the device's gate monitor, oscillator
                      tracking off and no ctrlupd request, with ``GATE_WAIT``
                      and ``TPHYUPD_RESP`` drawn and a random grant: the gate
                      request cycle by cycle against the model, every gate step
                      landing in the first cycles of the window its request
                      opened, ``PHYUPD_TIMEOUTS`` and the interrupt equal to the
                      model's time-outs, and the words at the end. Also at
                      NUM_CH 4 and LANES_PER_CH 4.
gate_phyupd_withhold  A gate step on one lane of every channel in the same
                      cycles while every acknowledge is withheld: the first
                      request rises ``GATE_WAIT + 1`` cycles after the step
                      became pending, each stays high ``TPHYUPD_RESP`` cycles,
                      the next rises ``GATE_WAIT + TPHYUPD_RESP + 2`` cycles
                      after it, every time-out adds one to ``PHYUPD_TIMEOUTS``
                      (those of the channels in one cycle included), the
                      interrupt is set and no trim moves. Once granted, every
                      step lands, the requests fall and the counter stays.
upd_short_window      Both loops under drift with a controller that acknowledges
                      a phyupd request one to five cycles after it rises for one
                      to six cycles, again after a gap under the same request or
                      not at all, so requests time out and channels give up, and
                      raises ctrlupd requests of one to seven cycles at random.
                      Handshakes start during tracking, in a cycle with a window
                      open where one opens soon: out-of-range indices, and one
                      training of set point 1 scored against the model, from
                      which tracking goes on. A monitor checks every command at
                      its first offer: outside a job a drift-tracking command
                      whose channel's window is open in that cycle, and no
                      command from the cycle after ``dfi_init_start`` is seen
                      until it falls. Also at NUM_CH 4 and LANES_PER_CH 4.
===================== ============================================================

After the closing pass gained the hand-over and gate steps their own
request, ``make test`` with the tracking list (now with the gate request
tests), the drift list, the ``drift_residual`` and ``drift_follow`` lines,
``model_selftest``, ``train_osc``, ``train_full`` seed 1, ``train_restore``
seeds 1 and 2 and ``train_switch`` seed 2, all in the simulator, passed 50 of
53 runs. ``drift_residual`` at TAPS_PER_UI 256 and 4266 MT/s failed as
below, and ``gate_phyupd_withhold`` failed at both seeds: the request was
raised again every ``GATE_WAIT + TPHYUPD_RESP + 3`` cycles, one more than
the rule, and the per-cycle comparison of ``gate_phyupd_withhold`` flagged
every retry. The next revision of the tracker starts the new wait in the
cycle after the give-up. On that revision the same set without the
``drift_residual`` lines passed all 49 runs, and the ``drift_residual``
lines gave the figures below. Verilator was not run on these revisions. As a check of the new checks we ran a copy of the model
whose gate request starts one cycle late: ``gate_phyupd`` and
``gate_phyupd_withhold`` (seed 1 each) both failed on the first request.

Before that, with the earlier closing pass, ``make test`` with the tracking
list, the drift list and ``model_selftest`` (both simulators) passed all 36
lines. Outside the lists we also ran seeds 11
to 13 of every tracking test, ``track_drift_run`` at NUM_CH 1 and
LANES_PER_CH 1, ``track_window_edge`` at TAPS_PER_UI 256 and
``track_gate_burst`` at NUM_CH 3, LANES_PER_CH 3 and TAPS_PER_UI 100 (27
runs, all passed), and ``track_gate_burst`` under Verilator. As a check of
the checks we ran copies of the model with one deliberate test bug each.
The gate settle one cycle short failed ``track_gate_burst``, the
plausibility window taken as ``>=`` failed ``track_window_edge``, and
``desired`` without its rounding failed ``track_window_edge`` and
``track_drift_run`` but passed ``track_k_runtime``, whose steps are all
limited to 4 taps.

Gate steps during a job
-----------------------

These tests drive gate samples through the closing pass and score the
training job as the drift tests do. In ``gate_job_hold`` a second check
follows every cycle of the job. It keeps, per channel, whether a command is
on offer and whether a response is owed at the start of the cycle (counted
from the port), and asks the model for the lane whose gate step is applied
in cycle ``a``. That is the first pending step, by channel and then lane,
of a handed-over channel whose loop runs while the job runs and that has no
command on offer in ``a`` or ``a + 1`` and no response owed in ``a - 1`` or
``a``. The gate words of handed-over channels on the trim bus two cycles
later must show exactly that step, or none. The priority check of the
tracking scoreboard applies the same hold. The job ends three cycles after
the OSC_BASE write of the last channel's correction. Once
``dfi_init_complete`` rises the test writes ``CTRL`` to 0, so a step left
pending is dropped before its gate request could rise.

In ``train_limit_osc_wait`` the model takes the number of OSC_STARTs taken
before the stop and gives the reported channel, ``min(n, NUM_CH - 1)``,
whose words it reloads with the set point's defaults. The stop cycle is
known only to within the cycles between the hand-over and the first
OSC_START offer, so the test fails its own stimulus if an OSC_START is taken
within that range of the stop. The lower ``STEP_LIMIT`` is written during
the job, because every earlier step takes longer than 600 cycles. The
specification lets a job see either value of a configuration write made
during it, so a block that kept the old limit would fail this test without
breaking a rule. The tracking scoreboard does not see the stop, and absence
of a drain or give-up is shown only by the handshake ending before a
give-up could start and by ``RSP_ERR`` staying clear.

===================== ============================================================
Test                  What it shows
===================== ============================================================
gate_job_hold         With ``GATE_TRACK_EN`` at 1, lane 0 of each channel brought
                      to a vote of 7 after its hand-over and to 8 in the cycle
                      after its OSC_START is first offered, each OSC_START held
                      on offer for 24 cycles, and the last lane brought to -8 as
                      its OSC_LSB read is offered, so every step becomes pending
                      while a command or response of its channel is out. Every
                      cycle of the job against the model as above (a step in a
                      held cycle, a step not applied in its first allowed cycle
                      and a step of the wrong lane all fail), then every word,
                      SP_VALID and TRAIN_STATUS against the job model. The test
                      fails its stimulus when fewer than ``NUM_CH`` steps land
                      or no cycle holds a step back. Also at NUM_CH 4 and
                      LANES_PER_CH 4.
train_limit_osc_wait  The case of the design review at NUM_CH 2: OSC_RUNTIME 512,
                      ``STEP_LIMIT`` lowered to 600 at the first OSC_START offer
                      of the closing pass, and each OSC_START held on offer for
                      100 cycles, so the limit falls in the wait after both were
                      taken. ``TRAIN_STATUS`` (timeout, channel 1, set point,
                      step bits), every word on the trim bus and in the active
                      window (channel 1 at its defaults, channel 0 as trained),
                      ``SP_VALID`` clear, ``TRAIN_ERR`` set, no ``RSP_ERR``, the
                      recovery MRWs, and the handshake done before a give-up
                      could start. Then set point 1 with the OSC_START of
                      channel 0 held for 700 cycles, so the limit falls with it
                      on offer: channel 0 reported and reloaded, the OSC_START
                      taken after the stop and followed by the recovery MRWs,
                      with the same checks.
gate_job_disabled     Eight late samples on lane 0 of channel 0 during the
                      re-centre of channel 1. With ``GATE_TRACK_EN`` at 0 (set
                      point 0) no gate step, and GATE and GATE_OFS in the active
                      and shadow windows equal to the job model's re-centred
                      words with GATE_OFS 0. With it at 1 (set point 1) one step
                      of +1 tap during the job, GATE_OFS 1 in both windows.
restore_limit         Six restores of set points 0 and 1 (gate and OSC steps),
                      each stopped by the step limit in one of its steps: the
                      CA_VREF restore MRW of a random channel held on offer past
                      ``STEP_LIMIT`` (40,000), the limit (120) inside a SETTLE of
                      255 after MRWs taken at once, the first calibration MRW of
                      a channel's re-centre held, the OSC_START of a channel
                      held, the limit (40,000) inside an OSC_RUNTIME of 65,535,
                      and the OSC_LSB read of a channel held. Each restore runs
                      against the job model until the stop. The test counts the
                      WR_VREF MRWs or OSC_STARTs taken before the cycle ahead of
                      the stop (the engines' job end with JOB_TIMEOUT) and fails
                      its own stimulus if one is taken next to it, and the model
                      gives the reported channel from that count or from the
                      held channel. Checked against the model: every word on the
                      trim bus and in the active window, ``TRAIN_STATUS``, the
                      cleared ``SP_VALID`` bit, ``TRAIN_DONE`` and ``TRAIN_ERR``;
                      and no ``RSP_ERR``, the held command taken after the stop
                      and then the recovery MRWs of every channel with the
                      defaults' Vref codes, and the DRAM's Vrefs at those codes.
                      Every shadow word of the set point holds the value of the
                      job model's last write that changed it before the stop,
                      or its value from before the job when no write changed
                      it. A changing write of the reported channel within
                      ``RL_MIRROR_WINDOW`` (16) cycles of the stop may be
                      missing, because the default load drops a pending mirror,
                      and the test prints how many words took that allowance.
                      No word did in the four list lines, whose last changing
                      write of the reported channel is at least 40,000 cycles
                      before the stop, so that branch is not exercised by them.
                      The set point is then retrained in place, which needs its
                      ``SP_VALID`` clear. At NUM_CH 1, 2, 3 and 4.
===================== ============================================================

In the simulator, ``make test`` with the NUM_CH 2 lines above and the
``drift_residual``, ``train_time`` and ``gate_phyupd`` lines of seed 1
passed six of the seven, ``model_selftest`` passed, and ``make test`` with
the gate job list alone passed all five lines. Both
``gate_job_hold`` lines at NUM_CH 2 kept a step back in about 90 cycles of
the job and applied four steps, each in its first allowed cycle, and the
NUM_CH 4 line applied eight steps after 209 held cycles. ``drift_residual``
seed 1 failed with a write DQ residual of 4.0 taps (above 3) on channel 0,
14,166 cycles after ``dfi_init_complete``, and failed in the same way on a
copy of the tree from before these tests and model changes. Verilator was
not run. As a check of the new check we ran ``gate_job_hold`` seed 1 on a
copy of the model whose hold ignores the offer in ``a + 1`` and the owed
response in ``a - 1``. It failed on both oscillator reads, each step
expected one cycle before the block applied it.

``gate_job_hold`` seed 2 failed under Verilator, which draws other random
values than the simulator (``cmd_req_ready`` 48% against 83%). A trace of
that run showed two testbench faults and no design fault:

* The step of channel 1 lane 1 became pending in cycle 62,015, while the
  channel's OSC_LSB read was on offer (from cycle 62,014, taken in cycle
  62,058). The last beat of the read's response came in cycle 62,087, and the block
  applied the step in cycle 62,089, its first allowed cycle, which the
  cycle-by-cycle check against the model confirmed. The tracking
  scoreboard counted every cycle of the job towards its limit of
  ``64 + 2 * NUM_CH * L`` cycles without a lane operation, held cycles
  included, and failed after 72. It now counts only the cycles that the
  hold lets go, as described above.
* Verilator 5.052 shares the argument of ``gj_votes`` between the calls
  that ``gj_hold`` forks for each channel once nested processes read it,
  so both calls drove the samples of channel 1 and channel 0 had no step.
  A copy of the argument made in the nested fork was shared in the same
  way. ``gj_votes`` now waits for the OSC_START and then for the read in
  its own process and forks none.

As a check of the corrected count we ran ``gate_job_hold`` seed 1 in the
simulator on a copy of the RTL whose tracker moves no gate while a
handshake is in progress. The count failed 72 cycles after the first
allowed cycle of the step of channel 0 lane 0, beside the cycle-by-cycle
check.

Eye search unit
---------------

The eye search has a testbench of its own (``mrw_eye_tb``), driven through
the unit's ports and checked probe by probe against the model: basic
windows, windows straddling a UI boundary, noisy edges, twin windows for the
tie rule, windows at the scan edges, clear and reset in mid search, and
``TAPS_PER_UI`` of 32, 64, 100 and 256.

After every clear and every reset in mid search, ``eye_seq_signature`` must
equal the value taken just after the first reset. A clear returns every
register to its reset value (*Eye search*, section Ports) and the signature
folds every register, so a register whose reset value differs from its
cleared value shows there even when no probe or result depends on it.

``eye_band`` drives the fine scans below the failing coarse point. The first
probe at a chosen position fails every vote, which puts a failing coarse
point inside the jitter band below the chosen run and makes a write-leveling
lane that is high at ``R0`` fail its coarse probe there. The test also has
narrow eyes found only by a rescan with ``S'`` below ``2F`` and left scans
clipped at 0. It fails when no write-leveling lane without a transition is
reached.

Training
--------

Training tests run on the seeded device model. A job scoreboard pulls the
reference model's expected events one at a time and compares, in order,
every training trim write and every command beat (payload and FIFO data
included, and the least gap after a SETTLE or oscillator wait), handing the
model each result the device model recorded. At the end of the job every
active word (trim bus and active window), every shadow word, ``SP_VALID``,
``TRAIN_STATUS`` and ``IRQ_STATUS`` are compared with the model.

===================== ============================================================
Test                  What it shows
===================== ============================================================
dram_geometry         The device model's no-jitter windows against the C
                      routine's for 20 channel seeds, every unit and every Vref
                      code.
train_gate            Read gate through the job scoreboard, with the trained gate
                      words against the true window centres.
train_ca, _wl,        One step alone: CA, write leveling, read deskew, read 2D,
_rd_dq, _rd_2d,       write eye (PRBS7, PRBS15 and aggressor-victim data), write
_wr_dq, _wr_2d, _osc  2D and the oscillator baseline.
train_full            Every step, with P of 1, 3 and 7, at NUM_CH 1 and 4,
                      LANES_PER_CH 1 and 4, TAPS_PER_UI 32, 100 and 256, NUM_FSP
                      2 and 8.
train_skip            Every step but one: the disabled step's kinds keep their
                      defaults.
train_straddle        Every eye centred on a UI boundary.
train_narrow          Read and write eyes narrower than the coarse step, one DQ at
                      each alignment against the coarse grid (DR-07).
train_no_eye          A DQ with no read eye and one with no write eye: default
                      word, step error, the other bits trained.
train_no_ca_eye       A channel with no CA window at any Vref: every word and
                      ``TRAIN_STATUS`` against the model, the model's CA step error
                      and the channel's CA delay at its default, no fault.
train_no_wl_edge      A lane whose write-leveling feedback is 0 at every phase: as
                      above for the WL step and the lane's DQS word.
train_broken          Both at once, with every step but the oscillator step.
train_stall           The command port stalls past ``STEP_LIMIT``: time-out with
                      the channel of the first command left on offer, defaults on
                      the channel, recovery MRWs of every channel, the set point
                      left untrained. One line stalls in each step.
train_switch          Switch to an untrained set point after another was trained,
                      and tracked under drift, with a step disabled: every word of
                      the new set point against the model (DR-02).
train_restore         Switches among four trained set points: every restore MRW,
                      closing-pass command and write against the model, the
                      device's CA and write Vrefs, the restored words (DR-03);
                      with ``+DRIFT=1`` the delays drift between switches, so
                      the closing pass has to move the words.
restore_tracked       A write DQ drift of 1 tap per 20,000 cycles from the first
                      ``dfi_init_start``, both tracking loops on, every phyupd
                      request granted within 8 cycles and OSC_K for a count near
                      13,000. Set point 0 is trained with the oscillator step
                      alone, on a device whose write DQ centres and gate windows
                      sit at the default words, tracked for 110,000 cycles until
                      every lane has a write offset, left for 40,000 cycles on
                      set point 1 and restored. The restore's writes and commands
                      (each lane moved by ``desired`` less its WR_OFS, non-zero
                      WR_OFS words cleared), the words at ``dfi_init_complete``
                      and the WR_OFS and OSC_BASE words after it are checked
                      against the model, and the left shadow against the trained
                      words plus each lane's offsets. While set point 0 is active,
                      after its training and after its restore, every write DQ
                      bit must stay within 3 taps of the device model's centre in
                      every cycle. With ``+LANE_SKEW=1`` each lane's WR_DQ and
                      WR_OFS shadow words are moved together by a step of their
                      own before the restore, because the device model drifts
                      every lane alike. Also at NUM_CH 4 with LANES_PER_CH 4 and
                      at TAPS_PER_UI 256 with P = 7.
drift_residual        A drift of 1 tap per 20,000 cycles of the write DQS-to-DQ
                      delay and of the gate window, started before
                      ``dfi_init_start``, through the training (checked against
                      the model) and 400,000 cycles of oscillator and gate
                      tracking, with phyupd windows granted and ctrlupd windows
                      offered: in every cycle from the rise of
                      ``dfi_init_complete``, every write DQ and gate trim on the
                      bus within 3 taps of the C routine's true centre plus the
                      device's drift in that cycle. The tracking scoreboard
                      follows the gate steps of the channels handed over during
                      the job and every lane operation of the run. It runs at
                      the default build, NUM_CH 4, and TAPS_PER_UI 256 at 4266
                      and 533 MT/s. At 533 MT/s the C routine gets the channel
                      in taps of that rate, and the scan step follows the rate.
drift_follow          Tracking alone: the same drift started when training ends,
                      every write DQ and gate word within 3 taps of its trained
                      value plus the drift, sampled every 4,096 cycles for
                      200,000 cycles, at the same builds.
train_time            Initial training of one set point in the default build
                      within 600,000 DFI cycles, counted from the rise of
                      ``dfi_init_start`` to the rise of ``dfi_init_complete``,
                      at the slowest settings of the specification's table
                      (P 7, ``COARSE_STEP`` 8, ``MIN_RUN`` 4) with every step.
                      ``SETTLE`` and the device model are drawn as in
                      ``train_full``. The second line holds ``cmd_req_ready``
                      at 40%, the bottom of that draw.
===================== ============================================================

The centring statistic runs under ``make centering``: 200 seeded channels
(100 runs of the default build, in parallel) are trained with every step,
and each channel's trained words are read through the active window and
compared with the true centres of the C channel routine. A channel counts
as a hit when every trained delay is within 2 taps, and the target is 95%.
Misses are listed by channel seed in ``centering.txt``. It is kept out of
``make test`` because the runs do not fit in that target's time: one
training of the default build simulates about 180,000 to 390,000 cycles in
15 s or more of processor time, so the 100 runs alone take about 25 minutes of
processor time.

``make centering`` with every step gave 199 of 200 channels within 2 taps
(99.5%, target 95%). The one miss, channel seed 100041, has its lane 0 write
leveling result 128 taps late, at the next clock period's transition. The
model, given the same results, chose the same word, so the search followed
the specification's rule for runs. The feedback is periodic, and with P = 1
jitter at the run edges can give the second high run more coarse points than
the first. An earlier run, before the closing pass scanned the gate two UI
either side, missed channel seed 100009 in the same way and hit 100041; we
did not trace why the two channels changed places. Worst errors of the
other channels were 2 taps on 45 channels, 1 tap or less on the rest. The
100 runs took 190,637 to 422,878 DFI cycles per training (median 292,150)
against the limit of 600,000. ``train_time`` (``make test``) measured 379,608
DFI cycles at seed 1 (``SETTLE`` 15, ``cmd_req_ready`` 91%) and 435,306 at
seed 2 (``SETTLE`` 11, ``cmd_req_ready`` 40%), both with P 7, ``COARSE_STEP``
8 and ``MIN_RUN`` 4. Seed 1 with ``cmd_req_ready`` held at 40% took 460,379.
Under Verilator, which draws other values from a seed, the two lines took
463,498 (``SETTLE`` 16, the top of the draw, and ``cmd_req_ready`` 40%) and
412,234 cycles.
Before, the line ran at the testbench's draw for seed 1, which is P 1, and
measured 215,113. Training at P 1 is still checked against the model by
``train_full`` seed 2, but its time is no longer measured, since P 1 takes
no vote and is outside the table.

``drift_residual`` meets its target of 3 taps in all four builds of the
training list. The figures of ``make test`` (list ``dv/tests/train.txt``,
seeds 1, 2, 3 and 5, one run each) are below, in taps, as the worst over the
run, at ``dfi_init_complete`` and, after the second slash, over the second
half of the run.

========================== ================= ================= ====== ==========
Build                      Write DQ          Gate              Result Job steps
========================== ================= ================= ====== ==========
default                    2.0 / 1.0 / 2.0   2.5 / 1.0 / 2.5   met    0
NUM_CH 4                   2.0 / 1.0 / 2.0   2.5 / 1.5 / 2.5   met    9
TAPS_PER_UI 256, 4266 MT/s 2.0 / 1.0 / 2.0   2.5 / 1.5 / 2.5   met    12
TAPS_PER_UI 256, 533 MT/s  1.0 / 0.0 / 1.0   2.5 / 1.5 / 2.5   met    12
========================== ================= ================= ====== ==========

The last column counts the gate steps that landed during the job on
channels already handed to gate tracking, each checked against the model.
The trainings took 278,664, 848,523, 1,066,933 and 443,231 DFI cycles. Each
build is one seed, so these figures do not bound the residual. At
TAPS_PER_UI 256 the seeded runs of ``make drift-residual`` below miss the
target.

Before the eye search counted its edges over the fine scans, the line at
TAPS_PER_UI 256 and 4266 MT/s missed for write DQ (5.0 / 4.0 / 5.0) and was
an expected failure.

With the earlier closing pass, which re-centred the gate and corrected the
write DQ words one channel after another, the same lines missed the target
in three builds, every worst figure at ``dfi_init_complete``: write DQ and
gate 5.0 and 3.5 taps at NUM_CH 4, 8.0 and 5.5 at TAPS_PER_UI 256 and 4266
MT/s, 3.0 and 5.0 at 533 MT/s, because the first channels lagged by the
drift during the rest of the pass.

The main cases also run without the oscillator step (``+STEPS=7f``) and
with the 1D steps only (``+STEPS=2f``), so a failure can be placed in a step.

``make drift-residual`` measures the residual at TAPS_PER_UI 256 over
seeded runs, outside CI. Each run is ``drift_residual`` on the largest build
(NUM_CH 4, LANES_PER_CH 4, TAPS_PER_UI 256, NUM_FSP 8) at 4266 MT/s, with the
settings of the specification's table for TAPS_PER_UI 256 (P 7,
``COARSE_STEP`` 32, ``MIN_RUN`` 16) and only the write DQ and oscillator
steps enabled (``+STEPS=a0``). The run seeds are 7001 to 7032. The target
fails when any write DQ or gate residual is above 3 taps, or when a run
fails on another check or prints no figures, and ``drift_residual.txt``
lists every run and miss. One run simulates about 800,000 cycles.

The 32 runs gave the figures below, as the number of runs with each worst
residual in taps. The target was missed.

======================== ==================================== ====================================
Residual                 Write DQ                             Gate
======================== ==================================== ====================================
At ``dfi_init_complete`` 1.0: 1, 2.0: 18, 3.0: 12, 4.0: 1     1.5: 14, 5.0 to 135.0: 18
Worst over the run       2.0: 1, 3.0: 21, 4.0: 9, 5.0: 1      2.5: 14, 5.0 to 135.0: 18
Second half of the run   2.0: 1, 3.0: 21, 4.0: 9, 5.0: 1      2.5: 32
======================== ==================================== ====================================

Write DQ missed the target in 10 of the 32 runs, worst 5.0 taps (seed 7030,
4.0 at ``dfi_init_complete``). In each of them the worst over the run was
one tap above the figure at ``dfi_init_complete``. We did not trace where
that tap comes from. The gate missed in 18 runs, always on channel 3 and
always at ``dfi_init_complete``. With the gate step off, the closing pass
starts every gate word at its reset value of 4 UI. Where that lies outside
the drifted window, the re-centre finds one edge only and lands about half a
window from the gate word, as the specification states. Each of the 20 lanes
that missed had its reset word outside its window as drifted at
``dfi_init_complete``, and the block agreed with the reference model
throughout. Channels 0 to 2 are handed to gate tracking about 70,000 cycles
or more before ``dfi_init_complete`` and were within 1.5 taps by then in
every run, but channel 3 is handed over only a few thousand cycles before
it. Over the second half of every run the gate was within 2.5 taps. The
trainings took 342,223 to 453,210 DFI cycles. Seed 7002, whose gate missed by
128 taps, met the target for both kinds with the gate step enabled as well
(``+STEPS=a4``): write DQ 3.0 and gate 2.5 taps over the run, 2.0 and 1.5 at
``dfi_init_complete``.

With every step enabled the write DQ miss is general. Eight runs of the same
build, seeds 7001 to 7008, all missed for write DQ at 4.0 taps over the run,
3.0 at ``dfi_init_complete`` in seven of them and 4.0 in one, while the gate
stayed within 1.5 taps at ``dfi_init_complete`` and 2.5 over the run. These
trainings took 2,080,172 to 2,639,980 DFI cycles, with 104 to 131 taps of
drift before ``dfi_init_complete``. With the 400,000-cycle run after them
they come close to the testbench's watchdog of 3,000,000 cycles, so the
watchdog was raised. The command was:

::

    make drift-residual BUILD=build/steps_ff JOBS=2 DRIFT_RUNS=8 \
      DRIFT_PLUSARGS="+STEPS=ff +PASSES=7 +COARSE_STEP=32 +MIN_RUN=16 +MAX_CYCLES=6000000"

The worst run, seed 7030, stays in the training list as an expected failure
and gave the same figures there. It takes about 3 minutes of processor time
in the simulator, against seconds for most lines, so the other seeds run
only under ``make drift-residual``.

Device and channel model
------------------------

The device model (``mrw_tb_dram``) answers the command-request port from the
trim bus and from what the DRAM has learnt by MRW. Every channel has its own
geometry, drawn from one seed per channel, so a channel is repeated exactly
by its seed. The seed of channel ``c`` is ``16 * SEED + c`` unless a test
sets it. The same values are handed to the C model, which computes the true
eye centres from them and from nothing else.

Positions ``x`` are linear taps (``ui * T + tap``) of the word under test. A
unit has, at a Vref code ``v``, the window ``[C - H(v), C + H(v)]`` with

.. code-block:: none

   H(v) = max(0, H0 - floor(|v - VOPT| * SLOPE / 16))

and no window when ``H(v)`` is 0. Its true centre is ``C`` at every Vref, and
its width at ``v`` is ``2 * H(v) + 1``.

================ ========== ============================ =========================================
Parameter (id)   Per        Drawn from                   Use
================ ========== ============================ =========================================
CA_C (0)         channel    T to 3T - 1                  CA eye centre, CA delay
CA_H0 (1)        channel    T/2 to 3T/4
CA_VOPT (2)      channel    24 to 56                     against the CA Vref of the last CA_VREF MRW
CA_SLOPE (3)     channel    T/8 to T/4
WL_E (4)         lane       T to 3T/2                    0-to-1 transition of the WL feedback
G_LO, G_HI (5,6) lane       G_LO 2T to 4T, width         read gate window (the test may set its own)
                            5T/4 to 2T
RD_C (7)         DQ         lane base T to 2T - 1, plus  read eye centre, read DQ delay
                            a skew of 0 to T
RD_H0 (8)        DQ         T/4 to T/3
RD_VOPT (9)      lane       44 to 60                     against the lane's receiver Vref trim
RD_SLOPE (10)    lane       T/8 to T/4
WR_C (11)        DQ         as RD_C                      write eye centre, write DQ delay
WR_H0 (12)       DQ         T/4 to T/3
WR_VOPT (13)     channel    28 to 44                     against the write Vref of the last
                                                         WR_VREF MRW
WR_SLOPE (14)    channel    T/8 to T/4
JITTER (15)      channel    0 to T/32 (0 to 1 below      J
                            T = 64)
TDQS2DQ (16)     channel    3T to 6T                     write DQS-to-DQ delay ``d0`` in taps
                                                         at 4266 MT/s
================ ========== ============================ =========================================

The draws are integers, uniform and inclusive, from a counter-based
generator of the channel seed (a 32-bit Weyl sequence through the
MurmurHash3 finalizer). The C model is given the drawn values by parameter
id, never the seed.

Answers of the model:

* Every command draws, for every unit, a jitter ``j`` uniform in ``-J`` to
  ``J``. A unit passes when ``x + j`` is inside its window.
* CBT_PAT returns the opcode in bits 7:0 when the CA delay passes, and the
  opcode XOR a non-zero random byte otherwise.
* WL_PULSE returns all 64 bits of a lane as 1 when
  ``(x + j - WL_E) mod 2T`` is below ``T`` (the DQS delay in the high half of
  the clock period after the transition), and as 0 otherwise. The true result
  is ``WL_E``. A lane can be set to answer 0 at every phase, so that it has
  no transition.
* GATE_PROBE returns the calibration pattern of the lane when the gate delay
  is inside the lane's gate window, whose edges each move by one tap with the
  test's edge-jitter probability, and corrupted data otherwise.
* RDQ_CAL returns the calibration pattern of the MRWs per DQ, with at least
  one of the 16 transfers flipped on every DQ outside its read eye at the
  lane's receiver Vref trim.
* FIFO_WR data is stored per DQ, with at least one transfer flipped on every
  DQ outside its write eye at the channel's write Vref. FIFO_RD returns the
  stored burst.
* OSC_START latches ``round(K / (d + drift))``, saturated to 15 bits, with
  ``K`` the active set point's ``OSC_K`` and ``d`` the delay ``d0`` in taps at
  the data rate the test sets (see below). MRRs at the OSC_LSB and
  OSC_MSB entries' addresses return its two bytes, and any other MRR returns
  the last opcode written to that address.
* When a test turns on the gate monitor, each lane reports, on about one
  cycle in eight, ``phy_gate_late`` while its gate delay is more than a tap
  before the drifted window centre and ``phy_gate_early`` while it is more
  than a tap after it.
* Responses come back in order, 16 to 32 cycles after the command, with
  random gaps between beats. ``cmd_req_ready`` follows a random duty cycle
  with occasional stalls of 10 to 60 cycles.

The drawn values are taps at 4266 MT/s. The model holds skews, eye widths,
slopes, jitter and ``d0`` in picoseconds, so at the rate ``R`` of the active
set point (set by the test when it changes the clock) each of CA_C, CA_H0,
CA_SLOPE, WL_E, RD_C, RD_H0, RD_SLOPE, WR_C, WR_H0, WR_SLOPE, JITTER and
TDQS2DQ counts ``round(x * R / 4266)`` taps, halves away from zero. At 4266
MT/s every value is the drawn one. The gate window keeps its taps at every
rate, because the read latency and preamble it follows are counted in clock
periods. Drift is given in taps and is not scaled.

Drift starts when a test asks for it and adds ``drift`` taps, one every
given number of cycles, to every ``WR_C`` of the channel, to ``d`` and to
the gate window.

For every accepted command with a response the model records the per-unit
pass mask it answered with (CA: bit 0, WL and GATE_PROBE: bit per lane,
RDQ_CAL and FIFO_RD: bit per DQ of the channel) and, for an MRR, the byte.
The scoreboard hands exactly these records to the C model, which predicts
every training trim write and every command from them.

A test can hold every response for a number of cycles, at once or after a
count of further commands, so that responses outlive a step limit and
arrive during the next job, and it can hold ``cmd_req_ready`` low for a
number of cycles.

The model also checks the port: payload held until the transfer, the last
flag of FIFO_WR beats, zero data outside FIFO_WR, no CBT_PAT outside command
bus training and no WL_PULSE outside write leveling, and that no trim of a
probe changes while a response of that probe is owed.

Parameter range and data rate
-----------------------------

The shadow banks are simulated on the SRAM model (``macros`` flag of the test
list) at every bank size of the lint corners. Each bank holds
``NUM_FSP * 32 * L`` words of 22 bits, so the wrapper builds it as follows.

======= ===================== ============ ===================================
Build   NUM_CH, L, T, NUM_FSP Bank         Array
======= ===================== ============ ===================================
default 2, 2, 64, 4           256 x 22     one macro
min     1, 1, 32, 2           64 x 22      flops, below the macro threshold
max     4, 4, 256, 8          1,024 x 22   four macro rows
odd     3, 3, 100, 5          480 x 22     two macro rows, the second partly used
wide    1, 4, 256, 2          256 x 22     one macro
======= ===================== ============ ===================================

The expected values of these tests come from the rules of *Morwong-PHY
interface specification* (Reset, Stores, Scrubbing, Safe state, APB
transfers) and, for the trainings and restores, from the reference model.

===================== ============================================================
Test                  What it shows
===================== ============================================================
shadow_fill           Every defined shadow word of every set point after the init
                      sweep, every undefined slot and set point beyond the build
                      refused, a gate training of every set point with its mirror,
                      a refused shadow write during each handshake, every defined
                      word written with its own value and read back in random
                      order, a bulk load of every set point showing the written
                      words on the trim bus and in the active window with the
                      restore MRWs and the DRAM's Vrefs, and a second fill. The
                      scrubber runs every 3 cycles throughout. Then a double-bit
                      error is written into a shadow word of a set point that is
                      not active, by forcing the RAM wrapper's write data for one
                      write, and the scrubber must find it: safe state with the
                      active defaults, cause 2 and its location, both valid bits
                      cleared, the word repaired, and a clear. ``SBE_COUNT`` stays
                      0.
rate_switch           Set points 0, 1 and 2 at 4266, 533 and 1600 MT/s trained in
                      one run with every step, then six switches among them (each
                      pair both ways). Scan step, ``MIN_RUN`` and ``OSC_K`` follow
                      the rate as firmware would set them. The device model's
                      windows at each rate are compared with the reference
                      model's, every training and restore event and every word
                      with the reference model, the DRAM's Vrefs after every
                      restore, and every trained delay with the true centre at
                      its rate (within 2 taps), after training and after every
                      switch.
===================== ============================================================

``rate_switch`` seeds 1 to 3 were run again with the closing pass that hands
each channel to gate tracking: seeds 1 and 3 passed, and seed 2 passed every
reference-model check and missed the centring target with 3 read DQ words of
its 4266 MT/s set point at 3 taps, as before.

``make test`` on ``dv/tests/range.txt`` passed 20 lines with one expected
failure. ``rate_switch`` at TAPS_PER_UI 256 (seed 2) passes every
reference-model check but leaves words of its 4266 MT/s set point more than 2
taps from the true centre (3 words at 3 taps in the last run, 11 words at up
to 4 taps on an earlier revision of the RTL), while its 533 and 1600 MT/s set
points stay within 2 taps. ``train_full`` at TAPS_PER_UI 256 (seed 28) misses
by 4 taps at 4266 MT/s as well, so the 2-tap target is not met at that build
and rate. In ``shadow_fill`` the scrubber found the double-bit error 10 to
1,822 cycles after the write. ``shadow_to_bus``, ``train_switch``,
``freq_change`` and ``reg_access`` also run in the macro build. The tests that
flip or read shadow words by backdoor reach a bank on the SRAM model through
the model's own access functions, in both simulators. ``scrub_sbe``,
``shadow_sweep``, ``scrub_double``, ``fault_store_single`` and ``bad_default``
run in the macro build at one macro, four rows, two rows and a flop bank.

Outside the list, ``rate_switch`` at the default build with seeds 11 to 16 (on
an earlier revision of the RTL) kept every word of the 533 and 1600 MT/s set
points within 2 taps. Seed 13 left one write leveling word at 4266 MT/s a
clock period late, the write leveling case of the known issues. Seeds 21 and
22 at TAPS_PER_UI 256 missed by 3 to 4 taps at 4266 MT/s, and seed 22 by 3
taps on one write DQ word at 1600 MT/s. Seeds 31 to 36 at the default build
(``PASSES`` of 1 and 7 on two of them) kept every word of all three set points
within 2 taps on the current RTL.

Tests for surviving mutants
---------------------------

These tests were written for rows of ``dv/mutants/mutants.tsv`` that every
earlier test let through. ``table_scrub`` runs from ``dv/tests/scrub.txt``
and ``track_abort`` from ``dv/tests/track.txt``. Their expected
values come from the rules of *Morwong-PHY interface specification*
(Stores, Scrubbing, Safe state, Drift tracking) and, for the retraining and
the write steps, from the reference model. The signature check of
``track_abort`` compares each engine with itself in reset, because the
engines stop under the fault and start from reset at the clear (Safe state).
The eye testbench's signature check after a clear (see Eye search unit)
works the same way.

===================== ============================================================
Test                  What it shows
===================== ============================================================
table_scrub           Single-bit flips in MR and default-table entries outside
                      the active set point's row, seen on ``irq`` with only the
                      SBE interrupt enabled. At an INTERVAL of 40 to 100 the first
                      flip is corrected within one walk of ``32 + 11 * NUM_FSP``
                      steps, and every later one (the next entries, MR entry 31,
                      the first and last default words of a row, the last word of
                      the walk, random entries) within 4 cycles of the step the
                      walk order gives, counted from the previous correction.
                      Each writes back the clean codeword and adds one to its
                      ``SBE_COUNT`` field. INTERVAL 0 written between two steps:
                      nothing corrected for two walks, then the next entry of the
                      walk as soon as INTERVAL is written again. At INTERVAL 1 to
                      3, with every entry outside the active row flipped: at most
                      one correction per 3 cycles, all within one walk. Also at
                      NUM_FSP 2 and 8.
track_abort           Safe state between a channel's OSC_START and its MRRs
                      (``+CUT_READ``: just after its first MRR), then a fault
                      clear and a retrain of the set point scored against the
                      model, with ``TRACK_EN`` on throughout. Under the fault:
                      each engine's signature equal to its signature in reset.
                      Under the fault and until the retrain: no request, no
                      command beyond the one on offer, no interrupt, no trim
                      change. After the retrain, with the grant held back until
                      the end-of-job checks: every channel's request two cycles
                      after ``dfi_init_complete``, then OSC_START after its window
                      opens, the two MRRs back to back at least ``OSC_RUNTIME``
                      later, the write steps against the model and the request
                      dropped by the third cycle after the last step.
===================== ============================================================

``table_scrub`` does not check the first step after reset or the one-cycle
wait of a step that meets an APB table access or an engine MR read.

Response filter upsets
----------------------

``fault_filter_a`` and ``fault_filter_b`` run the flow of the engine fault
tests (boot, training, handshake and update-window phases), but every
injection flips one bit of one state flop of the response filter copy on
side A or B, taking the flops in turn from a random start. Each flip must
bring the fault and the active set point's defaults on the trim bus within
64 cycles of the flip itself, with cause 1 and the rest of the safe-state
sequence checked as for an engine upset.

After every flip the test lowers the active set point's ``STEP_LIMIT`` to
1500 cycles, writes ``FAULT_CLEAR`` and checks the cycle in which ``fault``
falls by Safe state, Fault clear: the cycle after the clear when the
lockstep comparator shows no mismatch in the clear's cycle, otherwise six
cycles after the reset cycle r. The test takes r as the first cycle with no
offer on the port once no channel has drained and no FIFO_WR has waited for
its second beat for three cycles, so a beat does not delay it. Only the
first ``20 * NUM_CH`` cycles with a beat or a taken command after the clear
extend the drain. A stale count of filter A after the drain is not followed,
because no command with response beats is taken around these clears.
``STATUS.FAULT`` and ``FAULT_INFO`` must then read 0, the fault must stay
clear for 200 cycles, and the set point is retrained against the model with
no block reset. A clear that fails is reported, and the block is then reset
so that the remaining injections still run. The beats consumed during the
drain are not judged by the model in these tests.

The upset table names the 22 state flops of the filter, ``drain_events_q``
included, and the two of the side's resynchronisation controller
(``state_q`` and ``flush_count_q``), 24 in all. The 22-injection lines of
``dv/tests/rsp.txt`` leave two flops out in each run and its 19-injection
lines five. ``+FILTER_FIRST`` and ``+FILTER_SPAN`` fix the first flop and
the number taken in turn, and the controller lines take only the two
controller flops. A controller flip outside a kept clear must bring the
fault like any other. With ``+RESYNC_UPSET`` a clear that is kept also
meets a flip of one bit of controller A or B, 1 to 40 cycles after the
clear. Its fall cycle is then not predicted, and ``FAULT_CLEAR`` is written
again every 30,000 cycles while the fault stays latched, up to four writes.
The fault must then fall, hold for 200 cycles and the set point must
retrain against the model. The second copy of the
FIFO_WR finish state (``finish_twin_q``) is not in the table, so no
single-bit upset of it is run. An upset of
a stale count (for example bit 7 of ``stale_q``) before a handshake under
the fault holds that handshake's recovery commands until the count is given
up and drained, about twice the ``STEP_LIMIT`` of 200,000 cycles, which the
specification allows. ``fault_filter_a`` seed 7 meets this with bit 0 of
``live_q`` in a handshake: the recovery MRWs leave 400,014 cycles after the
upset, past the testbench's 400,000-cycle handshake wait, and the line is an
expected failure.

Cover points
------------

The cover properties of ``dv/checkers/mrw_cover_chk.sv`` mark the corner
cases of the test plan. They are written on unit ports and status outputs,
and on a few flops of the drift tracker, the response filter and the two
scrubbers where no port shows the case. ``make coverage`` counts every point
and fails on one that is never hit, unless it is listed with its reason in
``dv/coverage/cover_waivers``. In the names below ``<step>`` is one of
``ca``, ``wl``, ``gate``, ``rd_dq``, ``rd_2d``, ``wr_dq``, ``wr_2d`` and
``osc``.

A step's outcome is taken when a training job ends. The step a step-limit
stop falls in is the highest step that a command, a Vref or mode-entry MRW
or a training write of the stopped channel has named, so a stop before the
first such event of a step is counted against the step before it. The OSC step
searches nothing and its re-centre finds every lane, so it has no no-eye
point.

============================= ============================================== ==========================
Label                         What it shows                                  Test line
============================= ============================================== ==========================
``c_<step>_centred``          the job ends with the step enabled, no error   ``train_ca``, ``train_wl``,
                              bit and no time-out                            ``gate_train``,
                                                                             ``train_rd_dq``,
                                                                             ``train_rd_2d``,
                                                                             ``train_wr_dq``,
                                                                             ``train_wr_2d``,
                                                                             ``train_osc``
``c_<step>_no_eye``           the job ends with the step's error bit set     ``train_no_eye`` (RD and
                                                                             WR steps),
                                                                             ``sbe_three`` (gate),
                                                                             ``train_no_ca_eye`` (CA),
                                                                             ``train_no_wl_edge`` (WL)
``c_<step>_step_limit``       a step limit stops the job in the step         ``train_stall`` (one line
                                                                             per step)
``c_<step>_disabled``         the job ends with the step's ``STEP_EN`` clear ``train_ca`` and the other
                                                                             single-step lines
``c_eye_rescan_half``         the second coarse probe of a rescan pass lies  ``eye_rescan_noise``
                              half the coarse step above the range start
``c_eye_straddle``            a unit found with its edges in different UI    ``eye_straddle``
``c_eye_narrow``              a unit found with a window narrower than the   ``eye_rescan_narrow``
                              coarse step
``c_eye_vote_split``          the passes of one probe disagree on a unit     ``eye_noise``
``c_vref_tie``                a later Vref point scores exactly the group's  ``vref_ties``
                              best so far
``c_phyupd_granted``          a phyupd window is open                        ``phyupd_window``
``c_phyupd_timeout``          a phyupd request times out                     ``drift_withhold``
``c_phyupd_cut``              the controller drops its acknowledge under a   ``drift_cut_window``
                              raised request
``c_sbe_in_window``           an active word is corrected while an update    ``drift_sbe_window``
                              window is open
``c_mismatch_in_freq_change`` a lockstep mismatch between a rise of          ``ls_mid_freq``
                              ``dfi_init_start`` under complete and the next
                              complete
``c_cause_lockstep``          safe-state entry with cause 1                  ``fault_engine_a``
``c_cause_shadow``            safe-state entry with cause 2                  ``scrub_double``
``c_cause_active``            safe-state entry with cause 3                  ``poison_delta``
``c_cause_default``           safe-state entry with cause 4                  ``bad_default``
``c_cause_mrt``               safe-state entry with cause 5                  ``make coverage`` (hit)
``c_drift_step_clamped``      a write step of 4 taps from a read whose       ``track_large_drift``
                              offset error was larger
``c_gate_step_phyupd``        a gate step lands in a phyupd window that the  ``gate_phyupd``,
                              gate request raised                            ``track_gate_burst``
``c_late_beat_in_drain``      a response beat on a channel draining after a  ``rsp_late``
                              give-up
``c_shadow_scrub_apb_race``   an APB write to a shadow word within 8 cycles  ``scrub_race``
                              before or 6 after its scrub correction
``c_table_scrub_apb_race``    a table-scrub correction dropped after an APB  ``scrub_race``
                              table write
============================= ============================================== ==========================

In the last ``make coverage`` run every point was hit except ``c_ca_no_eye``
and ``c_wl_no_eye``, which no test reached then. ``train_no_ca_eye`` and
``train_no_wl_edge`` reach them now, and their waivers are removed.

On the current RTL the lines of ``rsp_held_clear``,
``rsp_stuck_valid`` and ``fault_filter_b_open``, the 22-injection lines of
``fault_filter_a`` and ``fault_filter_b``, and the ``rsp_late``,
``rsp_late_next_job``, ``owed_stale``, ``owed_give_up``, ``fifo_wr_abort``
and ``model_selftest`` lines all passed in the simulator, run by
``make test`` on a list of those lines. The lines flagged ``vlt`` were not
run under Verilator. Two scratch copies of the testbench were also run as a
check of the new tests: with the model never marking a command left on
offer, ``rsp_held_clear`` seed 1 fails on the judged beats, and with the
model's drain bound removed, ``rsp_stuck_valid`` seed 1 fails on the drain
end.

Review tests on the RTL before their fixes
------------------------------------------

Each review test's list lines were run in the simulator on the RTL of the
parent of its fix commit. The testbench reaches flops and checker signals that
later commits added, so it does not build on a parent with the parent's file
list alone. Each run therefore took the parent's checkers, its engine upset
table and, where the test lives in another file, its fault-injection tests,
and it left out the cover checker, which holds covers only. Where the
testbench still named a signal the parent lacks, in code the run does not
reach or in a table entry, a scratch copy replaced it: the filter-idle probe of
``rsp_stuck_valid`` in the ``rsp_late`` and gate runs, ``drain_events_q`` in the
filter upset table of the ``fault_filter_b_open`` run, and ``drain_q``,
``quiet_left_q`` and ``drain_events_q`` in that table of the ``fault_filter_a``
and ``fault_filter_b`` runs, each pointed at ``fin_valid_q``. The scratch copies
are not kept.

======================== =============== ======= ======= ============================================
Test                     Fix             Parent  Seeds   On the parent
======================== =============== ======= ======= ============================================
``rsp_late``             ad04cbf (DR-30) c9afbd3 1, 2, 3 fails: commands offered while the channel
                                                         drains, handshake complete before the drain
                                                         ends
``rsp_late_next_job``    ad04cbf (DR-30) c9afbd3 1, 2    fails, as ``rsp_late``
``fault_filter_a``,      ad04cbf (DR-31) c9afbd3 1, 2    fails: fault still latched 30,000 cycles
``fault_filter_b`` (19                                   after the clear, upsets of ``in_rsp_q``,
injections)                                              ``fifo_open_q``, ``after_stop_q`` and
                                                         ``live_q``
``rsp_stuck_valid``      5546373 (DR-41) a5a55e4 1, 2    fails: handshake not complete after 60,000
                                                         cycles
``fault_filter_b_open``  5546373 (DR-35) a5a55e4 1, 2    fails: fault still latched 30,000 cycles
                                                         after the clear
``rsp_held_clear``       none (DR-36)    a5a55e4 1, 2    passes; the finding changed the
                                                         specification and left the RTL as it was
``gate_phyupd``          ffff5e9 (DR-33) 94abbd6 1, 2, 3 fails: ``dfi_phyupd_req`` low where the gate
                                                         request rule raises it
``gate_phyupd_withhold`` ffff5e9 (DR-33) 94abbd6 1, 2    fails, as ``gate_phyupd``
``gate_job_hold``        aaa4c2a (DR-37) 4a017d6 1, 2, 3 fails: gate step applied with a command on
                                                         offer or a response owed
``shadow_oor_handshake`` c813e1a         918198c 1 to 5  fails: every shadow write to the set point
                                                         that the index's low three bits name ends
                                                         with PSLVERR and is not stored (30, 30, 30,
                                                         18 and 54 writes, the first in cycles
                                                         63690, 62449, 59702, 19745 and 59570)
``upd_short_window``     b18640b         918198c 1 to 4  fails: 93, 67, 78 and 131 drift commands
                                                         first offered with their window closed, the
                                                         first in cycles 53244, 54304, 58649 and
                                                         114072, and one or two oscillator reads per
                                                         seed first offered two cycles after
                                                         ``dfi_init_start`` was seen, before it fell
                                                         (first in cycles 137427, 60586, 60496 and
                                                         119377)
``restore_tracked``      c13afe3         918198c 1, 3,   fails: every lane left with WR_OFS 5 (6 at
                                                 4, 5    seed 3, whose lane steps made them 3 to 7),
                                                         and at ``dfi_init_complete`` every write DQ
                                                         word beyond the true centre by its lane's
                                                         WR_OFS, which the restore kept, above 3
                                                         taps for 722 to 1,033 cycles
``track_restore``        c13afe3         918198c 1, 2    fails: the restore's first write DQ word
                                                         moved by ``desired`` (0x043f against the
                                                         model's 0x0518 at seed 1)
======================== =============== ======= ======= ============================================

The gate runs also differ from the model in the commands of the closing pass,
which the same fix commit reordered. In the ``fault_filter_a`` and
``fault_filter_b`` runs some upsets fell on the stand-in entries, and the
22-injection lines were not run there.

The same 23 list lines, the 22-injection lines included, passed in the
simulator on the current RTL.

The ``shadow_oor_handshake`` and ``upd_short_window`` lines ran on 918198c,
the parent of both fixes, with the testbench of the commit that added each
test, so no stand-in was needed, and all nine lines passed after the merge of
their fix. Seed 1 of each also passed under Verilator on the fixed RTL; the
other lines were not run there. With the tracking scoreboard's changes for
these tests, the tracking, drift and gate-job lists, ``drift_residual`` and
``drift_follow`` seeds 1 and 2, ``rate_switch`` seeds 1 and 3,
``shadow_to_bus``, ``freq_change``, ``dfi_start_hold`` and ``phyupd_window``
seed 1 passed in the simulator (62 runs). On the parent the window assertion of the DFI checker fired with
every closed-window offer of ``upd_short_window``, but not with the reads
offered during a handshake, which its antecedent leaves out. The design
note of the tracker names one case that no line reaches: a tracking command
held back by the response filter (its channel stale or draining, which
outside a handshake follows only a recovery command left on offer by its
own time-out) reaches the port when the hold ends, whether its window is
still open or not.

``restore_tracked`` and ``track_restore`` check the closing-pass rule that
takes each lane's WR_OFS off its correction. Both ran on the RTL of 918198c
with the testbench and model of the commits that brought the rule to them, so
no stand-in was needed. ``track_restore`` had passed there with the earlier
model. On the fixed RTL, at c13afe3 and again at caf59aa, ``make test`` with
their lines and the other lines that run a closing pass (``train_osc``,
``freq_change``, ``gate_train``, ``train_time``, ``drift_residual``,
``rate_switch``, ``train_restore``, ``restore_limit`` and ``model_selftest``,
46 lines and 50 runs with the Verilator ones) passed every run both times. The runs also held seed 2 of
``restore_tracked``, which is not in the list because its default-build lines
also run under Verilator in ``make coverage``, where one takes about 6 minutes.
Every ``restore_tracked`` run then had its write DQ words at the true centre
at ``dfi_init_complete`` and within 1 tap over the whole run, after the
training and after the restore. Seeds 1 and 3 also passed under Verilator at
c13afe3.

Other checks
------------

============================ ==========================================================
Target                       What it runs
============================ ==========================================================
``make formal``              Lockstep, window, decode, delta and drift-step invariants
                             (see the formal note).
``make coverage``            Line and branch coverage of the RTL under Verilator.
``make mutants``             The deliberate test bugs of ``dv/mutants/mutants.tsv``,
                             and the eqy proof of every survivor listed as
                             equivalent in ``dv/mutants/dispositions.tsv``.
``make drift-residual``      Seeded drift residual runs of the largest build at
                             TAPS_PER_UI 256 (see Training).
``make synth``               Synthesis and timing of the default build.
``make gatelevel``           Synthesis, then the gate-level tests below on its netlist.
============================ ==========================================================

Gate-level tests
----------------

``make gatelevel`` runs two tests on the netlist of ``make synth``, with the
ASAP7 cell models and the SRAM model and without delays. The simulation is
four-state, and every flop and RAM word starts unknown. The netlist is clocked
one time unit after the testbench, which samples its outputs at the same edge.

* ``gate_train`` seed 1 on ``mrw_tb``, built from ``dv/mrw_gl_tb.f`` with
  ``MRW_GATE_LEVEL`` defined. The MRW and gate-probe commands, the gate trim of
  every lane at each probe, the final words on the trim bus and in the active
  and shadow windows, ``SP_VALID``, ``TRAIN_STATUS``, ``STATUS`` and the
  interrupt are checked against the reference model as in the RTL run.
* ``reset_x`` on ``mrw_reset_x_tb``. Reset is held for eight cycles from time
  0 and released, then ``STATUS`` is polled until ``INIT_DONE`` and every
  active word and its PSLVERR is read against the register model. In reset the
  outputs must show the values of the specification's Reset section, with the
  trim bus at the model's reset words. For 3,000 cycles after the release every
  output must be known. The specification leaves no output undefined after
  reset, so the data outputs (``apb_prdata``, the command payload and the trim
  bus) are held to this as well as the control outputs. The same test runs on
  the RTL in ``make test``.

The netlist has no internal nets, so the gate-level build leaves out the bound
checkers and every feature file that reaches into the design. This costs the
following checks, which only the RTL run makes:

* the trim writes of the training (slot, mode, data, order, and the settle time
  before the first probe command); their effect is still seen in the gate trims
  at every probe and in the final words;
* the lockstep mismatch flag, which is seen only through ``fault``;
* every test of ``dv/tests/train.txt``, whose job scoreboard needs the
  trim-write stream and the tracking scoreboard. ``gate_train`` is therefore
  the training that runs on the netlist.

Planned
-------

These cases are written down so the tests land with the features they
need.

================================== ==============================================================
Case                               Check
================================== ==============================================================
Restore after absence (DR-18)      Train set point 0, run 400,000 cycles on set point 1 with drift,
                                   return: residual within 3 taps from ``dfi_init_complete`` on.
Gate overshoot (DR-04)             Gate drift with windows granted late: residual within 3 taps.
================================== ==============================================================
