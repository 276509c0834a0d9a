Response filter
===============

``mrw_rsp_filter`` keeps, per channel, the count of responses owed to the
engines and the count of stale responses, consumes the stale ones, holds
back commands of a channel while it has stale responses, and asks for the
second beat of a FIFO_WR that a stop left open. The rules are those of
*Morwong-PHY interface specification*, section Owed responses.

We place one copy on each side of the lockstep wrapper (*Lockstep
wrapper*). Copy A (``u_filter_a``) takes the command-response port and the
command port after the recovery multiplexer as they are, feeds engine A and
drives the port-side outputs of the block. Copy B (``u_filter_b``) takes the
same inputs two cycles late, feeds engine B and drives nothing outside the
wrapper. Its outputs are compared with copy A's, and each copy's state is
folded into its side's signature, so an upset in either copy's counts is
caught like an engine upset instead of feeding both engines the same wrong
data.

Counting
--------

A command is counted when it is taken on the port (``cmd_req_valid`` and
``cmd_req_ready`` after the filter's own gating) and its operation has
response beats: MRR, FIFO_RD, RDQ_CAL, CBT_PAT, WL_PULSE and GATE_PROBE.
Every beat with ``cmd_rsp_last`` takes one off the count it was judged
against. The counts are 4 bits wide. A channel is owed at most P (7)
responses by a probe, and one more can turn stale from a command left on
offer.

A stop is one of:

* the job end of the side's own engine with status JOB_TIMEOUT (a step
  limit);
* the first cycle of ``safe_eng_abort``.

In a stop cycle, and in every cycle of the abort, the owed count of every
channel is added to its stale count and cleared. A command taken in those
cycles is counted as stale at once, and so is the command that a step-limit
stop leaves on offer. That command is no longer awaited by the engines,
and the same holds for an engine command held on the port by
``mrw_recovery`` after an abort.

Judging a beat
--------------

Each channel has a flag for a response in progress and the judgement of
that response, made at its first beat:

========================================= ============ ===========================================
Counts at the first beat                  Judgement    Beats
========================================= ============ ===========================================
stale count above 0                       stale        consumed, last beat takes one off stale
stale 0, owed above 0                     pass         registered and given to the side's engine
both 0, or a channel at or above NUM_CH   drop         discarded, ``filt_regs_rsp_err`` pulses
========================================= ============ ===========================================

A stop in the middle of a passing response turns its judgement to stale,
because that response was owed at the stop. Its remaining beats are
consumed, so an idle or aborted engine never sees half a response.

The filtered beat is registered, so engine A sees every response one cycle
later than the port and engine B three cycles later. Responses have no ready and the probes count
them as they come, so the extra cycle changes no result.

Command hold
------------

A channel with a stale count above 0 is held. A command of a held channel
is kept off the port (``cmd_req_valid`` low) and its source sees ready low
(``filt_rec_cmd_ready``). The hold applies only to a command that is not
yet on the port: ``offer_on_port_q`` records that the port showed an offer
that was not taken, and such an offer is never withdrawn, so the
valid-ready rule holds even when a stop makes its channel stale. Stale
responses exist only after a stop, so the only offers that can meet a new
hold are the ones the stop left behind.

``mrw_recovery`` is told with ``filt_rec_block`` when its offer, or engine
A's, is held back. It then does not load its hold register and does not run
its offer timer, since nothing is on the port.

FIFO_WR finish
--------------

After a stop the engines never send beat 1 of a FIFO_WR whose beat 0 was
taken, unless it is already on offer. The filter records every FIFO_WR beat
taken on the port (``fifo_open_q`` and ``fifo_ch_q``). A stop arms
``stop_armed_q``, which stays set until no burst is open and nothing the
engines left is on offer or held. While it is set, a burst is open, and
neither engine A nor the recovery unit's hold has an offer,
``filt_rec_fin_valid`` rises and the recovery unit offers beat 1 with zero
data and ``cmd_req_last`` set, ahead of its own MRWs. The request falls
after that beat is taken. ``filt_rec_fin_open`` tells the recovery unit
that a stopped burst may still need its beat, so it waits before its first
MRW. Like any command, the finishing beat waits while its channel has a
stale response.

These four flops are kept twice in each filter (the second copy is
``finish_twin_q``), and ``filt_rec_fin_valid`` and ``filt_rec_fin_open``
are driven only while both copies agree. The safe-state abort is itself a
stop and arms the finish, so an upset that fakes an open burst in copy A
would otherwise send a lone beat 1 to the port after the fault. The twin
needs no lag, so the finish leaves in the same cycle as before.

Drain time-out
--------------

A 24-bit down-counter is loaded with ``STEP_LIMIT`` (0 acts as 1) whenever a
response turns stale, and counts down while any channel has a stale count.
When it would reach 0 with stale responses left, every stale count is
cleared, and in the next cycle ``filt_regs_drain_timeout`` pulses with
``filt_regs_drain_ch``, the lowest channel that still had one. The timer
is held at 0 while nothing drains, and a stale count found with the timer
at 0 is given up at once. Only an upset makes a count stale without
loading the timer, and such a count would otherwise hold its channel's
commands for ever, a recovery MRW under the fault included. The register
file sets ``TRAIN_STATUS.timeout`` and the channel field from it. A stale
response must therefore begin within ``STEP_LIMIT`` cycles of the last time
a response turned stale. A later beat is judged afresh.

One counter serves every channel, because all stale responses come from the
same stops, and the register has one channel field.

Ports
-----

The port table is in *Morwong-PHY units and internal interfaces*, section
Around the engines. Besides those ports each copy drives
``filt_ls_signature[63:0]``, the XOR of its state flops taken 64 bits at a
time. A single flipped bit therefore always changes the signature.

Limits
------

* After a drain time-out the block cannot tell a late stale response from
  a response of a later command of the same channel. A late beat is
  then passed on or dropped by the counts, as the specification states.
* The filtered beat data is not compared as an output. A flipped data bit
  shows in the signature, and a beat passed on with wrong data also makes
  the engines disagree.
* An upset that clears the open-burst state of a burst that is really open
  leaves that burst unfinished, because the finish then needs both copies
  of the state.
* After an upset the two copies must agree again before a fault clear can
  hold. Registers that carry no information at the time are kept at their
  reset value for that reason: the beat register during an abort (nothing
  passes then), the drain timer while nothing drains, the drain channel
  outside its pulse, the judgement of a channel with no response in
  progress and the FIFO_WR channel while no burst is open. The other flops
  agree again only through traffic. The counts do so when the stale
  responses are consumed or given up, ``after_stop_q`` when the next
  command is taken, ``in_rsp_q`` at the channel's next last beat, and
  ``fifo_open_q``, ``fifo_ch_q`` and ``finish_twin_q`` when the next FIFO_WR
  beat is taken. A fault clear before then latches the fault again, as for
  any cause still present. While the fault is latched no command with a
  response and no FIFO_WR beat 0 is issued, so an upset that sets
  ``in_rsp_q`` of a channel with nothing outstanding, or an open-burst flag,
  is cleared only by a reset.
