Pattern unit
============

``mrw_pattern`` makes the data of every FIFO_WR beat and judges every
response beat of the channel under training. It holds the read DQ
calibration pattern, one PRBS generator per DQ for the writes and a second
one per DQ for the checks. The data rules are those of *Morwong-PHY
interface specification*, sections Steps, FIFO data and Read gate step.

Ports
-----

The port list is the one in *Morwong-PHY units and internal interfaces*,
section Inside the engine, with ``BEAT_W = 64 * L``.

=========================== =================================================================
Port                        Behaviour
=========================== =================================================================
``seq_pat_load``            Stores ``seq_pat_lo``, ``seq_pat_hi`` and ``seq_pat_inv``. Beats
                            from the next cycle on are checked against them.
``seq_pat_clear``           Returns every register to its reset value. A beat, seed or
                            ``seq_pat_wr_next`` in the same cycle is dropped.
``seq_pat_mode``            Selects the compare and the result mapping (table below). It is
                            read in every cycle, so it must be stable from the first command of
                            a probe to its last response.
``seq_pat_pattern``         FIFO data generator. It is taken at ``seq_pat_seed``.
``seq_pat_seed``            Seeds the write and check generators, loads beat 0 of pass 0 into
                            ``pat_seq_wr_data`` and restarts the pass count.
``seq_pat_wr_next``         Loads the next beat of the sequence into ``pat_seq_wr_data``.
``pat_seq_wr_data``         Data of the next FIFO_WR beat, from a flop. It is valid from the
                            cycle after ``seq_pat_seed`` or ``seq_pat_wr_next``.
``seq_pat_rsp_valid``       One response beat. ``seq_pat_rsp_last`` marks the final one.
``pat_seq_result_valid``    One-cycle pulse in the cycle after every beat with
                            ``seq_pat_rsp_last``.
``pat_seq_unit_pass``       Per-unit result of that response, held until the next result.
``pat_seq_dq_pass``         Per-DQ match of that response before the mode's mapping. It and
                            ``pat_seq_lane_pass`` remain for the engine of the gate step only.
``pat_seq_lane_pass``       AND of the lane's eight ``pat_seq_dq_pass`` bits.
``pat_seq_signature``       XOR fold of the registers, below.
=========================== =================================================================

Modes
-----

Every mode is one per-DQ compare of the 8-bit byte of each DQ in the beat
against an expected byte, and a mapping of the per-DQ results to units.

============ ===== ================================================== ==================================
Mode         Beats Expected byte of DQ ``d``, with ``b = d % 8``      ``pat_seq_unit_pass``
============ ===== ================================================== ==================================
PM_CAL_DQ    2     ``lo ^ {8{inv[b]}}`` in beat 0,                    bit ``d``: DQ ``d``
                   ``hi ^ {8{inv[b]}}`` in beat 1
PM_CAL_LANE  2     as PM_CAL_DQ                                       bit ``l``: every DQ of lane ``l``
PM_FIFO      2     the written bits of DQ ``d`` (below)               bit ``d``: DQ ``d``
PM_CBT       1     ``0x5A`` in an even pass, ``0xA5`` in an odd one   bit 0: DQ 0 (bits 7:0 of the beat)
PM_WL        1     ``0xFF``                                           bit ``l``: every DQ of lane ``l``
============ ===== ================================================== ==================================

Bits of ``pat_seq_unit_pass`` beyond the mode's units are 0. A response
with a beat count other than the mode's fails every unit. The pass number
used by PM_CBT and by the aggressor pattern counts responses since the last
seed, so both restart at ``seq_pat_seed``.

FIFO data
---------

Each DQ has a 15-bit generator register. PRBS15 uses all of it and PRBS7
the low 7 bits. One beat holds eight transfers of every DQ, so both
generator banks advance eight steps per beat. The eight steps are unrolled
into one XOR network per DQ, at most two XOR levels deep for either
polynomial, and transfer ``t`` of the beat is the bit made in step ``t``.

* Seeds are the ones of the specification, ``7'h7F ^ (d << 2)`` and
  ``15'h7FFF ^ (d << 4)``, truncated. None of them is zero, so no generator
  locks up.
* In the aggressor pattern every DQ of lane ``l`` is seeded with the PRBS7
  seed of DQ ``8l``, so the lane runs one sequence. The victim, DQ bit
  ``k % 8`` of pass ``k``, is inverted as the beat is formed. The writer
  takes ``k`` from its beat count, the checker from its pass count.
* A pattern value of 3 runs PRBS7.

The writer keeps the next beat in ``wr_data_q`` and its generators one beat
ahead in ``wr_state_q``. ``seq_pat_seed`` loads beat 0 from the seeds, and
each ``seq_pat_wr_next`` loads the following beat, so pass ``k`` writes
transfers ``16k`` to ``16k + 15``.

Both candidate beats are formed without the strobes: the step from
``wr_state_q`` and beat 0 from the seeds. ``seq_pat_seed`` and
``seq_pat_wr_next`` only select between them and enable the flops, because
they come late in the cycle from the sequencer.

The checker does not store written data. Its generators are seeded at the
same ``seq_pat_seed`` and advance on every response beat in PM_FIFO, so they
replay the written sequence beat by beat, as the FIFO_RD of each pass
returns the FIFO_WR before it. The expected beat is formed from the check
registers in the cycle of the beat.

Response tracking
-----------------

The unit keeps a 2-bit beat index and one accumulated match bit per DQ.

* On a beat that is not the last, each DQ's match bit is ANDed with the
  compare of its byte, and the beat index counts up to 2 and stays there.
* On the last beat the per-DQ result is ``match & compare`` when the beat
  index equals the mode's beat count less one, and 0 otherwise. The match
  bits return to 1, the beat index to 0, and the pass count goes up.
* The result registers and the mode they were made in are loaded, and
  ``pat_seq_result_valid`` is high in the next cycle. The unit mapping is
  formed from these registers.

Beats may arrive with gaps, since only beats with ``seq_pat_rsp_valid``
advance the index.

Signature
---------

``pat_seq_signature`` is the XOR of the 16-bit words of every register:
the calibration pattern, the generator selection, both generator banks,
the write beat and its index, the pass count, the beat index, the match
and result bits, the result mode and the result pulse, padded with zeros.
It is combinational from the registers.
