Pattern unit
============

``mrw_pattern`` holds the read DQ calibration pattern and checks every
response beat of the channel under training against it. It reports, one
cycle after the last beat of a response, which DQ and which lanes received
all 16 transfers correctly. The data rules are those of *Morwong-PHY
interface specification*, sections Command-response port and Read gate step.

Only the calibration pattern is built. The PRBS7 and PRBS15 generators, the
aggressor-victim patterns and the FIFO write data are not part of this
version. The expected beat is formed in one block from the stored pattern
and the beat index, so those sources can be added there as further inputs to
the same compare.

Ports
-----

The port list is the one in *Morwong-PHY units and internal interfaces*,
section Inside the engine, with ``BEAT_W = 64 * L``.

=========================== =================================================================
Port                        Behaviour
=========================== =================================================================
``seq_pat_load``            Stores ``seq_pat_lo``, ``seq_pat_hi`` and ``seq_pat_inv``. Beats
                            from the next cycle on are checked against them.
``seq_pat_clear``           Returns every register to its reset value, the pattern included.
                            A beat in the same cycle is dropped.
``seq_pat_rsp_valid``       One response beat. ``seq_pat_rsp_last`` marks the final one.
``pat_seq_result_valid``    One-cycle pulse in the cycle after every beat with
                            ``seq_pat_rsp_last``.
``pat_seq_dq_pass``         Per-DQ result of that response, held until the next result.
``pat_seq_lane_pass``       AND of the lane's eight ``pat_seq_dq_pass`` bits.
``pat_seq_signature``       XOR fold of the registers, below.
=========================== =================================================================

Expected data
-------------

The stored pattern is ``pattern = {hi, lo}`` and ``inv`` (8 bits, one per DQ
bit within a lane). A beat holds eight transfers of every DQ, with bit
``dq * 8 + t`` carrying transfer ``t`` of DQ ``dq``. Beat 0 of a response
carries transfers 0 to 7 and beat 1 transfers 8 to 15, so the expected byte of
DQ ``dq`` is

* ``lo ^ {8{inv[dq % 8]}}`` in beat 0,
* ``hi ^ {8{inv[dq % 8]}}`` in beat 1.

The DQ index within the lane is taken from the loop structure, so no modulo
is formed in logic.

Response tracking
-----------------

The unit keeps a 2-bit beat index and one accumulated match bit per DQ.

* On a beat that is not the last, each DQ's match bit is ANDed with the
  compare of its byte, and the beat index counts up to 2 and stays there.
* On the last beat the result is formed as ``match & compare`` when the beat
  index is 1, so exactly two beats were received. Every DQ fails when the
  response had one beat or more than two. The match bits return to 1 and the
  beat index to 0.
* The result registers take this value and ``pat_seq_result_valid`` is high
  in the next cycle.

Responses may arrive with gaps between beats, since only beats with
``seq_pat_rsp_valid`` advance the index. A pattern load in the middle of a
response changes the expected data of the remaining beats. The sequencer is
expected to load the pattern before it issues the first probe.

Cycle view
----------

========= ========================= ==============================================
Cycle     Input                     Registered effect
========= ========================= ==============================================
``t``     beat 0, ``last`` low      match bits from beat 0, beat index 1
``t+k``   beat 1, ``last`` high     result = match bits AND beat 1 compare
``t+k+1``                           ``pat_seq_result_valid`` high, results shown
========= ========================= ==============================================

The compare is an 8-bit equality per DQ on the incoming beat, so the path
from the response port to the result registers is short.

Signature
---------

``pat_seq_signature`` is the XOR of the 16-bit words of ``{pattern, beat
index, match bits, result bits, result valid}``, padded with zeros. It is
combinational from the registers.
