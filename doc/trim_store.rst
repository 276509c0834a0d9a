Trim store
==========

The trim store holds the shadow copy of every trim word. Each channel has its
own bank, a single-port RAM of ``NUM_FSP * 32 * L`` words of 22 bits (one
SECDED codeword each), so the channels are served in parallel. The word of set
point ``f`` and slot ``s`` sits at address ``f * 32 * L + s``. The bank wrapper
decides whether the array is made of flops or of SRAM macros.

Six clients share a bank: the init sweep, repairs of uncorrectable words,
the bulk load, mirror writes from the trim driver, the scrubber and APB
accesses through the shadow window. A fixed-priority arbiter in front of each
bank serves one of them per cycle, in this order:

#. init sweep
#. repair
#. bulk load
#. mirror write
#. scrubber
#. APB access

The repair ranks directly below the sweep so that it is taken in the cycle
it arrives. Mirror writes can come back to back while drift tracking runs and
an APB access can be held for a long time, so a repair placed below either
could wait without bound. Placing it above the bulk load costs a stalled
stream cycle per repair, and the stream then needs no queue in front of the
repair (see Repair).

The scrubber's read and its write-back are granted as one locked pair,
because a write granted between the two would be overwritten by the
write-back of the old word. The scrubber starts a step only when no repair
can arrive in the write-back cycle, so the repair still needs no holding
register (see Scrubber).

Ports
-----

The port list is the one in *Morwong-PHY units and internal interfaces*,
section "Around the engines", plus the ports below, with
``store_regs_sbe_count`` in place of ``store_regs_sbe``. The parameters are
``NUM_CH``, ``LANES_PER_CH``, ``TAPS_PER_UI`` (unused here) and ``NUM_FSP``.

============================= === =========== ==================================================
Port                          Dir Type        Meaning
============================= === =========== ==================================================
``safe_store_repair``         in  ue_report_t one-cycle ``valid`` per word to rewrite, with
                                              ``fsp``, ``ch`` and ``index`` (the slot), from
                                              ``mrw_safe_state``
``regs_store_scrub_interval`` in  [15:0]      ``SCRUB_CFG.INTERVAL``, 0 stops the scrubber
``store_regs_sbe_count``      out [7:0]       banks whose read had a corrected single-bit
                                              error, registered
============================= === =========== ==================================================

Init sweep
----------

The sweep starts in the first cycle after reset. In sweep cycle ``k`` (counted
from 0) every bank writes address ``k``, which is set point ``k / (32 * L)``
and slot ``k mod 32 * L`` (two counters, no divider). The data is the encoded
reset value of the slot's kind, or the encoded zero for an undefined slot. The
sweep takes ``NUM_FSP * 32 * L`` cycles, and ``store_init_done`` is high from
the cycle after the last write onwards. It only falls at reset.

While the sweep runs it owns every bank, so every other client waits. The
sweep and repairs share one encoder of reset values, because no word has been
read before the sweep ends and so no repair can arrive during it. APB writes
have an encoder of their own, since a repair in one bank and an APB write in
another can be served in the same cycle.

Bulk load
---------

A pulse on ``drv_store_bulk_req`` starts a stream for set point
``drv_store_bulk_fsp``, captured with the pulse. A request that arrives while
a stream runs is ignored. The stream reads slot 0 to ``32 * L - 1`` of that set
point, one slot per cycle and in all banks at once, so a stream holds every
bank for ``32 * L`` cycles. If the sweep is still running, the stream waits for
it to end.

With the request in cycle ``q``, the banks free and no repair, the timing is:

================= ==============================================================
Cycle             Action
================= ==============================================================
``q``             ``drv_store_bulk_req`` seen, set point captured
``q + 1 + s``     every bank reads slot ``s``
``q + 2 + s``     RAM data of slot ``s`` decoded
``q + 3 + s``     ``store_drv_bulk_valid`` (defined slots only), ``store_drv_bulk_slot = s``,
                  ``store_drv_bulk_cw`` holds the corrected codeword of every bank
``q + 2 + 32 L``  ``store_drv_bulk_done`` pulses
================= ==============================================================

A repair in any bank stalls the whole stream for one cycle, because the
stream reads every bank in step. Each stall delays the rest of the table
above by one cycle. The other banks are free in a stall cycle and can serve a
mirror write or an APB access.

Undefined slots are read and decoded like the others but are not presented,
so ``store_drv_bulk_valid`` has gaps and the slots it shows are strictly
increasing. ``store_drv_bulk_done`` comes in the cycle where slot
``32 * L - 1`` would have been presented. That slot is never defined, so the
done pulse always follows the last valid slot.

Every word the stream reads is checked. A single-bit error raises
``store_regs_sbe``, and the corrected codeword is passed on. The shadow word is
not rewritten. An uncorrectable word raises ``store_safe_ue`` with the stream's
set point, the bank's channel and the slot, and its uncorrected codeword is
passed on like any other (the safe state replaces it in the active bank). The
word itself is rewritten later by a repair.

Mirror writes
-------------

A bank takes the driver's mirror write in any cycle where
``drv_store_mir_valid[ch]`` is high and neither the sweep nor a stream holds
the bank. ``store_drv_mir_ready[ch]`` is high in that cycle, and
``drv_store_mir_cw[ch]`` is written as it is, without a new encode, at set
point ``drv_store_mir_fsp`` and slot ``drv_store_mir_slot[ch]``. The ready
depends on the valid in the same cycle.

APB access
----------

``regs_store_req`` and its fields are held until ``store_regs_ack``. The
request is served in the first cycle where its bank has no other client, and
the bank is read or written in that cycle (``g``). A write stores the data
with fresh check bits. In cycle ``g + 1`` the read data is decoded, and in
cycle ``g + 2`` ``store_regs_ack`` pulses with the corrected data in
``store_regs_rdata`` and ``store_regs_ue`` set if the word was uncorrectable.
A write is acked in cycle ``g + 2`` as well, with zero data. With an idle bank a request
that rises in cycle ``r`` is acked in cycle ``r + 2``.

The request is ignored from the grant up to and including the ack cycle, so
a held request is served once. A read with a single-bit error also raises
``store_regs_sbe``, and an uncorrectable read also raises ``store_safe_ue``.
An access to a channel beyond ``NUM_CH`` is acked with no bank access (the
register file refuses such addresses first).

Mirror writes and the scrubber outrank APB, but neither may hold an APB
access off for ever. The scrubber gets at most one step while an access
waits, and then skips steps until the access is served. While an APB access waits, the store counts the mirror writes taken
by its bank. Once that count reaches the number of defined words of a channel
(``21 * L + 4``), which is the most mirror writes that can be pending when
the access arrives, the access goes ahead of further mirror writes. An access
therefore waits at most for the rest of the sweep, one bulk stream with up to
``32 * L`` repair stalls, the repairs of the stream's last two reads,
``21 * L + 4`` mirror writes, the write-back of a scrub step already in
progress when it arrived, and one further scrub step with its repair and the
stream stall it can cause.

Repair
------

Every uncorrectable word that a client reads is reported on
``store_safe_ue``, and the safe state sends each report back one cycle later
on ``safe_store_repair``. In that cycle the store writes the word at set point
``fsp`` and slot ``index`` of bank ``ch`` with the encoded reset value of the
slot's kind, or the encoded zero for an undefined slot. This is a single RAM
write, with no read before it.

================= ================================================================
Cycle             Action
================= ================================================================
``d``             read data of the failing word decoded, uncorrectable
``d + 1``         ``store_safe_ue`` valid
``d + 2``         ``safe_store_repair`` valid, the bank writes the reset code
``d + 3``         the word reads back clean
================= ================================================================

No repair is ever queued, and none can be lost. Reports leave the store at
most one per cycle, the safe state passes each one on in its own cycle, and
the store takes it in the cycle it arrives because only the sweep ranks
higher and the sweep has ended before the first read.

A stream read that fails in several banks at once reports only the lowest
channel. The store keeps the mask of failing banks of the report it sent
last, and when the repair that matches that report (same ``fsp``, ``ch`` and
``index``) comes back, it writes the reset code into every bank of the mask.
The address and the code are the same in every bank, because the banks were
read at one slot. A repair that does not match is written to its own bank
only.

A repair is not cancelled by a later write to the same word. A mirror or APB
write can land between the failing read and the repair, and its value is then
replaced by the reset code. We accept this because the report has already
cleared the valid bit of the set point that owns the word, so the word is not
loaded again before a retrain mirrors every defined word of that set point.

Scrubber
--------

The scrubber walks every address of the banks, undefined slots included,
with a set point and a slot counter like the sweep. All banks are scrubbed at
the same address in the same cycle, as the bulk stream reads them, so one
step checks ``NUM_CH`` words and a full walk takes ``NUM_FSP * 32 * L``
steps.

A step is due when ``regs_store_scrub_interval`` (N) is not zero and
``max(N, 3)`` cycles have passed since the last step started. A due step
starts in cycle ``g`` when:

* the sweep has ended and no bulk stream is active;
* no repair is taken in ``g`` and no report is on ``store_safe_ue`` in ``g``;
* no bank has a mirror write offered;
* the previous step is not in its write-back cycle;
* it has not already had its one step ahead of a waiting APB access.

================= ===============================================================
Cycle             Action
================= ===============================================================
``g``             every bank reads the scrub address, the walk advances
``g + 1``         read data decoded; every bank with a single-bit error writes the
                  corrected codeword back to the same address; no other client is
                  served in any bank
``g + 2``         ``store_regs_sbe_count`` and ``store_safe_ue`` as for any read
================= ===============================================================

A repair follows its report by exactly one cycle, so a step that starts in a
cycle without a report cannot meet a repair in its write-back cycle. The
write-back is skipped for a bank that is repaired in that cycle anyway, and
the checker flags it, because it means the safe state's timing has changed.
An uncorrectable word is reported and repaired like any failing read. Bulk
streams and mirror writes wait one cycle for a write-back cycle, and a
stream that is asked for in cycle ``g`` starts a cycle later.

The minimum gap of three cycles leaves a free cycle after every write-back,
so with N of 1 or 2 the scrubber cannot take every cycle from APB.

The write-back runs from the RAM's read data through the bank's decoder to
the RAM's write port in one cycle. This is the one path in the store that
starts and ends at the macro. ``make synth`` times it through the macro's
timing model at the slow corner and lists no failing endpoint at the macro
pins, so the write-back stays in the cycle after the read. The table
scrubber, whose words are flops, needed three stages instead (see *APB
register file*, section Scrubber).

Error reports
-------------

All reports come from registers, one cycle after the decode.

======================== ===============================================================
Output                   Meaning
======================== ===============================================================
``store_regs_sbe_count`` the number of banks whose read decoded in the cycle before
                         had a corrected single-bit error, 0 to ``NUM_CH``
``store_safe_ue``        ``valid`` for one cycle per failing read, with ``fsp``, ``ch``
                         and ``index`` (the slot); when several banks fail in one
                         cycle, the lowest channel is reported
======================== ===============================================================

A word read by a bulk stream is counted every time it is read, because the
stream does not write it back. The scrubber writes it back when it passes.

Checks
------

The bound checker asserts that a bank serves at most one client a cycle, that
an APB request and its fields are held until the ack, that every request is
acked within the bound above, that bulk slots are strictly increasing and
defined within a stream, and that ``store_init_done`` never falls.

For the scrubber it asserts that a step reads every bank, that in the next
cycle a bank does nothing but write the scrubbed address, that the data
written back is the corrected codeword of a word with a single-bit error and
that a word without one is not written, and that no repair arrives in a
write-back cycle. The checker corrects the read data itself from the code
definition.

For repairs it asserts that no repair arrives during the sweep, that every
repair wins its bank in the cycle it arrives, and that every uncorrectable
word read from a bank is written with the code of its kind's reset value at
most two cycles after its read data is decoded. The checker decodes the RAM
read data and encodes the reset values itself, from the code definition in
*Morwong-PHY interface specification*, section SECDED code.
