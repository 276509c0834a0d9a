Response filter
===============

``mrw_rsp_filter`` sits in ``mrw_top`` between the command-response port
and the lockstep unit. It keeps, per channel, the count of responses owed to
the engines and the count of stale responses, consumes the stale ones, and
holds back commands of a channel while it has stale responses. Both engines
get the filtered beats, engine B two cycles later through the lockstep
input delay as before, so they never disagree about a beat the filter
removed. The rules are those of *Morwong-PHY interface specification*,
section Owed responses.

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

* engine A's job end with status JOB_TIMEOUT (a step limit);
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
stale 0, owed above 0                     pass         registered and given to the engines
both 0, or a channel at or above NUM_CH   drop         discarded, ``filt_regs_rsp_err`` pulses
========================================= ============ ===========================================

A stop in the middle of a passing response turns its judgement to stale,
because that response was owed at the stop. Its remaining beats are
consumed, so an idle or aborted engine never sees half a response.

The filtered beat is registered, so the engines see every response one
cycle later than the port. Responses have no ready and the probes count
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

Drain time-out
--------------

A 24-bit down-counter is loaded with ``STEP_LIMIT`` (0 acts as 1) whenever a
response turns stale, and counts down while any channel has a stale count.
When it would reach 0 with stale responses left, every stale count is
cleared, and in the next cycle ``filt_regs_drain_timeout`` pulses with
``filt_regs_drain_ch``, the lowest channel that still had one. The register
file sets ``TRAIN_STATUS.timeout`` and the channel field from it. A stale
response must therefore begin within ``STEP_LIMIT`` cycles of the last time
a response turned stale. A later beat is judged afresh.

One counter serves every channel, because all stale responses come from the
same stops, and the register has one channel field.

Ports
-----

The port table is in *Morwong-PHY units and internal interfaces*, section
Around the engines.

Limits
------

* The filter is outside the lockstep, so an upset in one of its flops
  reaches both engines the same way and is not detected by the
  comparator. It holds no trim or configuration, only counts that a later
  response or the drain time-out corrects.
* After a drain time-out the block cannot tell a late stale response from
  a response of a later command of the same channel. A late beat is
  then passed on or dropped by the counts, as the specification states.
