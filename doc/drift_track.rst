Drift tracker
=============

The drift tracker (``mrw_drift_track``) sits in each training engine and
runs two loops on the active set point between handshakes. Oscillator
tracking asks the DFI unit for a phyupd window per channel, has the
sequencer start and later read the DQS oscillator inside it, converts the
count to a write DQ offset and applies whole-lane steps of at most four
taps in the same window. The measurements of different channels overlap.
Gate tracking counts the PHY's early and late gate samples, queues one-tap
gate steps for any open window, and asks for a phyupd window of its own when
a step has waited ``GATE_WAIT`` cycles. During a job it also follows the
gate of every channel that the closing pass has re-centred, and applies its
steps as training-time deltas. The rules seen at the ports
are in *Morwong-PHY interface specification*, sections "Update windows" and
"Drift tracking". This note covers how the unit implements them.

The tracker is inside the lockstep, so every flop has a reset value, is
returned to it by ``safe_eng_abort``, and is folded into the 16-bit
signature (``drift_eng_signature``, the low slice of ``eng_ls_signature``).
Both engines see the same grants two cycles apart, so they make the same
choices.

Ports
-----

Parameters are ``NUM_CH`` and ``LANES_PER_CH``. The engine-level ports keep
the names of *Morwong-PHY units and internal interfaces*, and the
sequencer ports are those of its section "Inside the engine".

========================= === ================= ===================================================
Port                      Dir Type              Meaning
========================= === ================= ===================================================
``safe_eng_abort``        in  logic             returns every flop to its reset value
``dfi_eng_hs_busy``       in  logic             a handshake is in progress
``dfi_eng_win_grant``     in  [NUM_CH-1:0]      window open on the channel, this cycle
``regs_eng_cfg``          in  fsp_cfg_t         enables, interval, runtime, K, window, gate wait, TPHYUPD_RESP
``phy_gate_early``        in  [NUM_CH*L-1:0]    gate monitor pulses
``phy_gate_late``         in  [NUM_CH*L-1:0]
``drift_seq_osc_req``     out logic             run the oscillator job below on ``drift_seq_osc_ch``
``drift_seq_osc_ch``      out [1:0]             stable while requested
``drift_seq_osc_read``    out logic             1 for a read job, 0 for a start job
``seq_drift_osc_done``    in  logic             pulse, the job ended; after a read the values below
``seq_drift_osc_count``   in  [14:0]            count
``seq_drift_osc_base``    in  trim_data_t       OSC_BASE word of the channel
``seq_drift_osc_ofs``     in  trim_data_t [L]   WR_OFS word of every lane
``seq_drift_track_on``    in  logic             pulse, the closing pass hands a channel to gate tracking
``seq_drift_track_ch``    in  [1:0]             the sequencer's channel, for the pulse and for the busy flag
``seq_drift_cmd_busy``    in  logic             a command of that channel is loaded, on offer or awaiting its response
``eng_drv_delta``         out trim_delta_t      lane operation, combinational from flops and grant
``eng_dfi_step_pending``  out [NUM_CH-1:0]      a gate or write step waits on the channel
``eng_dfi_phyupd_req``    out [NUM_CH-1:0]      a measurement in progress or the gate request flop
``drift_eng_osc_reject``  out logic             pulse, a count was rejected
``drift_eng_signature``   out [15:0]
========================= === ================= ===================================================

A start job issues OSC_START. A read job reads the OSC_BASE and WR_OFS
words and issues the OSC_LSB and OSC_MSB MRRs. ``drift_seq_osc_req``
falling, or its channel or kind changing, before ``seq_drift_osc_done``
cancels the job. The sequencer finishes a command already on offer, issues
nothing more for it and consumes the response of an MRR already taken.

Oscillator tracking
-------------------

Tracking runs (``osc_run``) while ``TRACK_EN`` is set, ``dfi_eng_hs_busy``
is low and ``safe_eng_abort`` is low. Whenever it does not run, the
oscillator state returns to its idle value, in which every channel is due,
and the two dividers are cleared. So a run always starts by measuring every
channel, and the interval timer restarts at the end of each handshake
without an edge detector.

The interval timer counts run cycles and sets every channel's due bit each
``max(INTERVAL, 1)`` cycles. Each channel then runs its own measurement
through the phases below, held in ``meas_q``. The phases of different
channels are independent, so the oscillators of all channels run at the
same time. ``dfi_phyupd_req`` of a channel is high in every phase but
``IDLE``.

============ ===================================================== ====================================
Phase        Leaves when                                           Action on leaving
============ ===================================================== ====================================
``IDLE``     the channel is due                                    clear its due bit, raise its request
``REQ``      the channel's grant is high                           drop its pending write steps
``START``    the done pulse of its start job                       load ``OSC_RUNTIME`` into the run
                                                                   counter
``RUN``      the run counter is 0                                  none, it counts down otherwise
``READ``     the done pulse of its read job                        reject (pulse, back to ``IDLE``) or
                                                                   hand the count to the converter
``CONVERT``  the converter reaches ``STEP``                        per lane, ``desired - WR_OFS``
                                                                   clamped to -4..+4, pending when not 0
``APPLY``    no write step of the channel pending                  drop the request
============ ===================================================== ====================================

The start job is done two cycles after its OSC_START is taken, so the
channel enters ``READ`` ``OSC_RUNTIME + 4`` cycles after the take, and its
first MRR follows the trim reads and the MR table read of the read job.
The MRRs therefore never come earlier than ``OSC_RUNTIME`` cycles after the
OSC_START.

Jobs
~~~~

The sequencer runs one job at a time. The tracker holds one request for
it, for a channel in ``START``, or in ``READ`` while the converter is idle,
and only while that channel's grant is high. The channel is picked in
round-robin order, starting after the channel of the last job. Since a read
is asked only with the converter idle and nothing else starts the
converter, the count of a finished read always goes straight into it, and
no count is ever held for a later conversion. A request ends with the done
pulse or when its channel gives up.

The window is checked again at the command port. The sequencer decodes a
command of the job only while the grant is high, and the issue unit puts
it on offer only in a cycle in which the grant is high, so a window that
closes between the decode and the port keeps the command inside the engine
(*Training engine design note*, Oscillator jobs). The grant is low from the
cycle after ``dfi_init_start`` is seen and in the cycle of a give-up, and
the request falls in the cycle after either, which withdraws a command that
is not yet on offer. A command that is already on offer is finished.

The engine sees only ``cmd_req_ready`` of its offer, so it cannot tell a
command that waits for the controller from one that the response filter
holds back (its channel has a stale response or drains) or one that waits
behind a recovery offer on the port. It counts both as on offer, and such a
command reaches the port when the hold ends, whether the window is still
open or not. By *Morwong-PHY interface specification*, section Owed
responses, a channel is held back outside a handshake only after a recovery
command was left on offer by its own time-out. No test covers this case.

Conversion
~~~~~~~~~~

One converter serves every channel. It starts both dividers with the
done pulse of a read whose count passes the plausibility test, registers
the WR_OFS words and the channel, and steps through ``DIVIDE`` (until the
dividers finish, 32 cycles), ``ROUND`` and ``STEP``.

The arithmetic is split so that every stage holds one add: a 33-bit
subtract when the dividers finish, the rounding add in ``ROUND``, and a
26-bit subtract with its clamp compare in ``STEP``. The plausibility test
is a 15-bit subtract and compare on the sequencer's values in the cycle of
the done pulse. The request of a channel without steps falls about 41
cycles after the response beat of its OSC_MSB MRR, well inside the
``48 * NUM_CH`` of the specification.

Estimates
~~~~~~~~~

``mrw_osc_div`` is a restoring divider with a 32-bit work register that
holds the dividend ``{K, 8'h00}`` at the top and collects quotient bits at
the bottom, a 15-bit remainder and a bit counter. Each cycle shifts one
dividend bit into the remainder, tries the subtract of the divisor, and
keeps the difference when it does not borrow. It is a 17-bit subtract per
cycle, well inside the clock. Two instances run side by side, one for the
count and one for the baseline, so both estimates are ready after 32 cycles
and no estimate is kept between measurements. A zero divisor never reaches
a divider, because a zero count or baseline is rejected first.

``E(x) = floor(K * 256 / x)`` is at most ``(2^24 - 1) * 256``, so the
33-bit signed difference plus the rounding constant 128 cannot overflow, and
the 25-bit desired offset holds every result.

Give-up rule
~~~~~~~~~~~~

The tracker cannot see the DFI unit's time-out. Instead each channel counts
the cycles in which it holds a request (a measurement phase other than
``IDLE``, or the gate request) and its grant is low, restarting on every
granted cycle and on every cycle without a request, and gives up once that
count reaches ``max(TPHYUPD_RESP, 1) + 1`` in a cycle that is still closed.
The DFI unit withdraws its request after ``max(TPHYUPD_RESP, 1)`` registered
cycles without ``dfi_phyupd_ack``, and its count starts a cycle later and
never restarts on a ctrlupd grant, so the DFI unit has always timed out and
blocked the channel first. The channel then drops its request, the
measurement and the gate request together, for at least one cycle, which
unblocks it for its next due time or its next gate request. The gate wait
counter starts again from 0 in the cycle after a give-up. The count
saturates at its limit and is checked in every phase. A give-up in
``CONVERT`` also returns the converter to idle, and no step is computed. A
job of that channel is withdrawn, and the other channels go on. Gate steps
stay pending through a give-up.

Lane operations
---------------

A lane has a gate step and a write step, each with its own pending flag.
The candidates are ordered lane by lane over the channels, the gate step of
a lane before its write step, and the lowest candidate whose channel's
grant is high goes out on ``eng_drv_delta`` in the same cycle. The step
leaves pending at that clock edge. The delta is a decode of flops and the
grant, so a grant that falls in a cycle stops the operation of that cycle.
A write step of 0 is never pending, and a gate step is always ±1.

Pending write steps are dropped when the loop stops, when a new
measurement of their channel sees its window (``REQ`` to ``START``) and when
they are applied. A window cut short therefore leaves the rest pending for a
ctrlupd window or until the next measurement, which recomputes them from
the WR_OFS words.

Gate tracking
-------------

Each lane has a signed 5-bit vote, a pending flag, the step direction and a
7-bit settle counter. The vote moves by late minus early samples, a step is
queued at ±8, and the vote stays cleared from the request until 64 cycles
after the step is applied.

The loop runs per channel (``gate_run``) and only while ``GATE_TRACK_EN``
is set. Outside a handshake it runs on every channel. During a handshake it
runs on a channel whose ``tracked`` bit is set. The bit is set by
``seq_drift_track_on`` for ``seq_drift_track_ch``, which the closing pass
issues with the instruction after the writeback of the channel's re-centred
gate words, and it is cleared in every cycle without a handshake. The pulse
comes in the cycle in which the last of those words is on the trim write
port, so votes count from the next cycle. A channel whose bit is clear
returns its lanes to the idle value at the start of every handshake, and a
tracked channel keeps its votes and steps across the end of the handshake.

During a job the DFI unit reports every channel's window as open
(``dfi_eng_win_grant``) while training writes are allowed, so the pending
gate steps of tracked channels go out as lane operations without a window.
Write steps and measurements do not run during a handshake, and untracked
channels hold no gate step, so nothing else uses that grant.

A tracked channel's gate steps are held (``gate_go`` low) while
``seq_drift_cmd_busy`` is high for it. The sequencer raises that flag in
the cycle in which it loads a single command into the issue unit, while the
command is on offer, and in ``SEQ_RSP`` up to the cycle in which it sees
the last response beat. Responses reach the engines a cycle after the port,
so the flag covers exactly the cycles in which the channel has a command on
offer in that cycle or the next, or owes a response in that cycle or the
one before. A step applied in cycle ``a`` shows on the trim bus in
``a + 2``, which is then never inside an MRR burst of the channel. The
closing pass sends a handed-over channel only single commands (OSC_START
and the two MRRs of the oscillator read), so probe commands need no such
hold.

Gate request
~~~~~~~~~~~~

Each channel has a 16-bit wait counter and a request flop. The counter runs
while the channel has a pending gate step on any lane, no handshake is in
progress and the request is low, and it is cleared otherwise. The request is
set at the clock edge at which the counter reaches ``max(GATE_WAIT, 1)``, and
cleared one cycle after the channel's last gate step is applied, on a
give-up, and whenever the loop stops on the channel. ``eng_dfi_phyupd_req``
is the OR of the request and the measurement phase, so the DFI unit applies
its own time-out, counter and block to both alike.

============================== ===== =============================================
Local parameter                Value Use
============================== ===== =============================================
``GATE_VOTE_LIMIT``            8     net samples for one step
``GATE_SETTLE_CYCLES``         64    cycles after a step before votes count again
``OSC_FRAC_W`` (package)       8     fraction bits of an estimate
``DRIFT_STEP_MAX`` (package)   4     largest step of one lane operation
============================== ===== =============================================

Residual error
--------------

The residual after a measurement is the drift since that read, plus half a
tap of rounding, plus the quantization of one count, ``E(n) - E(n + 1)``,
which is about ``E / n`` taps. With a 4,096-cycle interval and a drift of
1 tap per 20,000 cycles the first term is 0.2 taps. ``K`` is chosen so
that ``K / n`` is the delay ``E`` in taps, that is the product of the delay
and the count, so a longer ``OSC_RUNTIME`` needs a larger K. The
quantization stays below half a tap while ``n >= 2E``, so ``K >= 2E^2``.
24 bits of K allow that for delays up to about 2,900 taps, which covers
``TAPS_PER_UI = 256`` at 4266 MT/s. The 8 fraction bits add at most 1/256
tap. A step is limited to four taps, so a drift faster than four
taps per interval is not followed in one measurement.

Tracking also covers the end of training. The closing pass hands each
channel to gate tracking as soon as its gate is re-centred, so a gate moves
with the drift while the later channels are re-centred, and the write DQ
corrections of all channels come from one overlapped oscillator run at the
end of the job. At ``dfi_init_complete`` a write DQ correction is therefore
at most ``OSC_RUNTIME`` plus the reads of the other channels old (140
cycles a channel in the default build of ``drift_residual``).

The residual is measured by the ``drift_residual`` lines of the training
list (``make test``) against a limit of 3 taps. Their figures are in *Test
plan*, section Training.

Checks
------

The bound DFI checker asserts that every lane operation lands in an open
window of its channel with a step of -4 to +4 (±1 for the gate, never 0),
that a lane operation during a handshake is a gate step inside the
training-write window whose channel has no command on offer in that cycle or
the next and owes no response in that cycle or the one before, that
``dfi_phyupd_req`` is high only two cycles after ``TRACK_EN`` or
``GATE_TRACK_EN`` was, that every command first offered outside a handshake
finds its channel's window open, and that each phyupd time-out is reported
once. The proof ``drift_step`` (SymbiYosys, unbounded by PDR) shows on the
tracker alone, at ``NUM_CH = 1`` and ``LANES_PER_CH = 1``, that every lane
operation has a step of -4 to +4, not 0, and an open window, that the
phyupd request is raised only after a cycle in which tracking ran, and that
the sequencer is asked only for a channel with a measurement in progress.
Its wrapper connects every input of the tracker but ``seq_drift_cmd_busy``
to a free input of its own, ``seq_drift_track_on`` and
``seq_drift_track_ch`` included, with reset asserted in the first step and
free after it. ``seq_drift_cmd_busy`` is left unconnected, and SymbiYosys
makes an undriven wire a free value in every step, so it is free as well.
No property of the proof concerns the hold of gate steps while a command of
the channel is out. In the last run, ``make formal JOBS=2`` on a list of
the two drift-step tasks at a load average of up to 25, the proof passed
in 4 s, and the cover task, at depth 50, reached gate steps of both signs
in 9 cycles and write steps of +4 and -4 in 43, in 232 s. The bound checker
carries the same step, window and enable rules as concurrent assertions for
simulation. The last rule (sequencer request only for a measured channel)
is proved only, because the checker sits outside the engines. The proof
runs at one channel, so the overlap of measurements is covered by the two-
and four-channel drift tests only.

Decisions not fixed by the specification
----------------------------------------

* Jobs are granted round robin among the channels whose window is open.
  A job whose window closes after it was granted holds the sequencer, with
  its command held back in the engine, until the window opens again or its
  channel gives up, so the other channels' jobs wait for at most
  ``max(TPHYUPD_RESP, 1) + 2`` cycles. Withdrawing it instead could leave an
  MRR of a half-done read on the port.
* A read waits until the converter is idle, which delays it by at most one
  conversion (about 36 cycles) and removes any count buffer.
* The window is held from the request through the start, the run, the
  read, the divide and the steps, so a measurement costs the controller one
  window of about ``OSC_RUNTIME`` plus 60 cycles plus the command round
  trips and any wait for the other channels' jobs.
* A gate request shares the channel's phyupd request with the
  measurement, so a give-up ends both. Keeping them apart would need a
  second request line per channel at the DFI.
* During a job the grant of every channel follows the training-write
  window of the DFI unit, and the tracker limits the steps to tracked
  channels. The DFI unit does not know which channels the closing pass has
  handed over.
* The hold of a tracked channel's gate steps comes from the sequencer's own
  command state, not from the response filter's owed counts, because the
  filter sits outside the engines. The two agree during a job because the
  closing pass is the only source of commands for a tracked channel.
* Clearing ``TRACK_EN`` drops pending write steps, like a handshake does.
