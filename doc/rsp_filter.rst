Response filter
===============

``mrw_rsp_filter`` keeps, per channel, the count of responses owed to the
engines and the count of stale responses, consumes the stale ones, drains a
channel whose stale responses were given up, holds back commands of a
channel while it has stale responses or drains, and asks for the second
beat of a FIFO_WR that a stop left open. The rules are those of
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
that response, made at its first beat. A draining channel comes first and
overrides any judgement:

========================================= ============ ===========================================
State at the beat                         Judgement    Beats
========================================= ============ ===========================================
channel draining                          none         consumed, ``filt_regs_rsp_err`` pulses
stale count above 0 (first beat)          stale        consumed, last beat takes one off stale
stale 0, owed above 0 (first beat)        pass         registered and given to the side's engine
both 0, or a channel at or above NUM_CH   drop         discarded, ``filt_regs_rsp_err`` pulses
========================================= ============ ===========================================

A stop in the middle of a passing response turns its judgement to stale,
because that response was owed at the stop. Its remaining beats are
consumed, so an idle or aborted engine never sees half a response.

The filtered beat is registered, so engine A sees every response one cycle
later than the port and engine B three cycles later. Responses have no
ready and the probes count them as they come, so the extra cycle changes no
result. ``filt_regs_rsp_err`` pulses in the cycle after the beat.

Command hold
------------

A channel with a stale count above 0, or one that drains, is held. A
command of a held channel is kept off the port (``cmd_req_valid`` low) and
its source sees ready low (``filt_rec_cmd_ready``). The hold applies only
to a command that is not yet on the port: ``offer_on_port_q`` records that
the port showed an offer that was not taken, and such an offer is never
withdrawn, so the valid-ready rule holds even when a stop makes its channel
stale or a drain begins. The drain of a give-up or a resynchronisation
holds from its first cycle, since the hold looks at the drain request of
the cycle as well as the drain flags.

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
stale response or drains.

These four flops are kept twice in each filter (the second copy is
``finish_twin_q``), and ``filt_rec_fin_valid`` and ``filt_rec_fin_open``
are driven only while both copies agree. The safe-state abort is itself a
stop and arms the finish, so an upset that fakes an open burst in copy A
would otherwise send a lone beat 1 to the port after the fault. The twin
needs no lag, so the finish leaves in the same cycle as before.

Give-up
-------

A 24-bit down-counter (``drain_left_q``) is loaded with ``STEP_LIMIT``
(0 acts as 1) whenever a response turns stale, and counts down while any
channel has a stale count. When it would reach 0 with stale responses left,
the stale counts are given up, and in the next cycle
``filt_regs_drain_timeout`` pulses with ``filt_regs_drain_ch``, the lowest
channel that still had one. The register file sets ``TRAIN_STATUS.timeout``
and the channel field from it. For a last stale event in cycle ``t`` the
give-up cycle is ``t + STEP_LIMIT``. The timer is held at 0 while nothing is
stale, and a stale count found with the timer at 0 is given up at once.
Only an upset makes a count stale without loading the timer, and such a
count would otherwise hold its channel's commands for ever, a recovery MRW
under the fault included.

One counter serves every channel, because all stale responses come from the
same stops, and the register has one channel field.

Drain
-----

Every channel with a stale count in the give-up cycle enters the drain in
that cycle (``drain_q``). Its owed and stale counts are cleared and its
response in progress is forgotten. While a channel drains, each of its
beats is consumed and pulses ``filt_regs_rsp_err``, its commands are held,
and a command of it that was already on the port is not counted when it is
taken.

A second 24-bit down-counter (``quiet_left_q``) measures the quiet time.
It is loaded with ``STEP_LIMIT`` (0 acts as 1) in a cycle in which a
channel enters the drain, or a draining channel has a beat or a command
taken. Otherwise it counts down while a channel drains and is held at 0
when none does. In a cycle with no such event and the counter at 1 or
below, every draining channel leaves the drain. After an event in cycle
``e`` the channels therefore drain through cycle ``e + STEP_LIMIT`` and
take commands and responses again from the next cycle. By the latency
bound of the command-response port (*Morwong-PHY interface
specification*, section Owed responses), a channel that has been quiet for
``STEP_LIMIT`` cycles owes nothing, so a response of a command taken before
the drain is never passed to a later command of a port that keeps the
bound.

A beat or a taken command reloads the quiet counter only while a second
counter of such cycles (``drain_events_q``, wide enough for
``20 * NUM_CH``) is below ``20 * NUM_CH``. It is cleared in every cycle in
which a channel enters the drain and while nothing drains. A port that keeps the latency bound never reaches the limit, and a
port that sends beats without end can then no longer hold the drain, and
with it the commands of the handshake, open.

The counter is shared because channels enter the drain together, at a
give-up or at a resynchronisation. A later give-up during a drain adds its
channels and reloads the counter, so a channel may drain longer than its
own traffic needs, never shorter.

Resynchronisation
-----------------

Two inputs from the side's resynchronisation controller (*Lockstep
wrapper*) bring the two copies back to one state after a fault clear.
``ls_filt_drain_all`` puts every channel in the drain in its cycle, as a
give-up would, but without the time-out pulse. ``ls_filt_clear`` returns
every flop of the filter to its reset value at the end of its cycle. Copy
B receives both two cycles after copy A from controller B, which runs on
the wrapper's delayed copy of controller A's inputs. ``filt_ls_idle``
tells the wrapper that no channel drains, no stale count is left and no
FIFO_WR waits for the finishing beat (``filt_rec_fin_open`` low). The
wrapper times the reset by copy A's flag alone. Copy B's flag goes only to
the comparator.

A command that a stop leaves on offer is remembered in ``after_stop_q``
until it is taken, and its response is then counted as stale. Neither a
fault clear nor a drain clears the flag. The reset of a resynchronisation
does, but it is given only with no offer on the port.

Ports
-----

The port table is in *Morwong-PHY units and internal interfaces*, section
Around the engines. Each copy drives ``filt_ls_signature[63:0]``,
the XOR of its state flops taken 64 bits at a time, so a single flipped bit
always changes the signature. The drain flags, the quiet counter and
``drain_events_q`` are part of it.

Limits
------

* A beat that breaks the latency bound after the drain has ended, while a
  later command of its channel is owed, is passed on as that command's
  response. The channel is then one response ahead, and
  ``filt_regs_rsp_err`` pulses when the surplus response meets a channel
  that owes nothing or drains.
* The filtered beat data is not compared as an output. A flipped data bit
  shows in the signature, and a beat passed on with wrong data also makes
  the engines disagree.
* An upset that clears the open-burst state of a burst that is really open
  leaves that burst unfinished, because the finish then needs both copies
  of the state.
* Registers that carry no information at the time are kept at their reset
  value, so an upset of them heals and the copies agree again before a
  fault clear: the beat register during an abort, the stale timer while
  nothing is stale, the quiet counter and ``drain_events_q`` while
  nothing drains, the drain channel outside its pulse, the judgement of a
  channel with no response in progress and the FIFO_WR channel while no
  burst is open.
  ``abort_q``, ``offer_on_port_q``, ``rsp_valid_q``, ``rsp_err_q`` and
  ``drain_timeout_q`` are rewritten every cycle. An upset of any other flop
  keeps the copies apart until the resynchronisation of a fault clear.
* The resynchronisation trusts the port's latency bound, like the drain.
* A drain that meets more than ``20 * NUM_CH`` beats and taken commands
  ends ``STEP_LIMIT`` cycles after the last counted one, even if beats keep
  coming. Such a port breaks the latency bound, and the beats after the
  drain are dropped with ``filt_regs_rsp_err``.
