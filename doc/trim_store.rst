Trim store
==========

The trim store holds the shadow copy of every trim word. Each channel has its
own bank, a single-port RAM of ``NUM_FSP * 32 * L`` words of 22 bits (one
SECDED codeword each), so the channels are served in parallel. The word of set
point ``f`` and slot ``s`` sits at address ``f * 32 * L + s``. The bank wrapper
decides whether the array is made of flops or of SRAM macros.

Four clients share a bank: the init sweep, the bulk load, mirror writes from
the trim driver and APB accesses through the shadow window. A fixed-priority
arbiter in front of each bank serves one of them per cycle, in this order:

#. init sweep
#. bulk load
#. mirror write
#. APB access

A background scrubber will sit between the mirror writes and APB. It is not
built yet, and nothing in the arbiter needs to move to add it.

Ports
-----

The port list is the one in *Morwong-PHY units and internal interfaces*,
section "Around the engines". The parameters are ``NUM_CH``, ``LANES_PER_CH``,
``TAPS_PER_UI`` (unused here) and ``NUM_FSP``.

Init sweep
----------

The sweep starts in the first cycle after reset. In sweep cycle ``k`` (counted
from 0) every bank writes address ``k``, which is set point ``k / (32 * L)``
and slot ``k mod 32 * L`` (two counters, no divider). The data is the encoded
reset value of the slot's kind, or the encoded zero for an undefined slot. The
sweep takes ``NUM_FSP * 32 * L`` cycles, and ``store_init_done`` is high from
the cycle after the last write onwards. It only falls at reset.

While the sweep runs it owns every bank, so every other client waits. One
encoder is shared by the sweep and APB writes, because they can never be
served in the same cycle.

Bulk load
---------

A pulse on ``drv_store_bulk_req`` starts a stream for set point
``drv_store_bulk_fsp``, captured with the pulse. A request that arrives while
a stream runs is ignored. The stream reads slot 0 to ``32 * L - 1`` of that set
point, one slot per cycle and in all banks at once, so a stream holds every
bank for ``32 * L`` cycles. If the sweep is still running, the stream waits for
it to end.

With the request in cycle ``q`` and the banks free, the timing is:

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

Undefined slots are read and decoded like the others but are not presented,
so ``store_drv_bulk_valid`` has gaps and the slots it shows are strictly
increasing. ``store_drv_bulk_done`` comes in the cycle where slot
``32 * L - 1`` would have been presented. That slot is never defined, so the
done pulse always follows the last valid slot.

Every word the stream reads is checked. A single-bit error raises
``store_regs_sbe``, and the corrected codeword is passed on. The shadow word is
not rewritten. An uncorrectable word raises ``store_safe_ue`` with the stream's
set point, the bank's channel and the slot, and its uncorrected codeword is
passed on like any other (the safe state replaces it in the active bank).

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

Mirror writes outrank APB, but new dirty words must not hold an APB access off
for ever. While an APB access waits, the store counts the mirror writes taken
by its bank. Once that count reaches the number of defined words of a channel
(``21 * L + 4``), which is the most mirror writes that can be pending when
the access arrives, the access goes ahead of further mirror writes. An access
therefore waits at most for the rest of the sweep, one bulk stream and
``21 * L + 4`` mirror writes.

Error reports
-------------

All reports come from registers, one cycle after the decode.

===================== ===============================================================
Output                Meaning
===================== ===============================================================
``store_regs_sbe``    one-cycle pulse, at least one bank read this cycle had a
                      corrected single-bit error
``store_safe_ue``     ``valid`` for one cycle per failing read, with ``fsp``, ``ch``
                      and ``index`` (the slot); when several banks fail in one
                      cycle, the lowest channel is reported
===================== ===============================================================

Several single-bit errors in one cycle (one per bank in a stream) give one
pulse, because the port is a single bit.

Checks
------

The bound checker asserts that a bank serves at most one client a cycle, that
an APB request and its fields are held until the ack, that every request is
acked within the bound above, that bulk slots are strictly increasing and
defined within a stream, and that ``store_init_done`` never falls.
