APB register file
=================

The register file is the APB4 completer of Morwong-PHY. It holds the control
and status registers, the per-set-point configuration, the MR table and the
default table, and it forwards active-window reads to the trim driver and
shadow-window accesses to the trim store. It is split into three modules:

* ``mrw_apb_regs`` decodes and sequences APB transfers and holds the control
  and status registers;
* ``mrw_fsp_regs`` holds both per-set-point blocks and builds the engine
  configuration of the active set point (``OSC_CFG`` carries the
  plausibility window in bits 14:0 and the gate wait in bits 31:16);
* ``mrw_cfg_tables`` holds the two SECDED-protected tables with their
  encoder, decoders and scrubber.

The ports of ``mrw_apb_regs`` are those of *Morwong-PHY units and internal
interfaces*, section Around the engines, plus the APB4 ports named as at the
top level and the ports below. The two single-bit error pulses of that
section are replaced by counts.

============================= === ========== =====================================================
Port                          Dir Width      Meaning
============================= === ========== =====================================================
``drv_regs_sbe_count``        in  8          active words corrected in one cycle
``store_regs_sbe_count``      in  8          shadow words corrected in one cycle
``drv_regs_delta_sat``        in  1          pulse, sets ``IRQ_STATUS.DELTA_SAT``
``eng_regs_osc_reject``       in  1          pulse, sets ``IRQ_STATUS.OSC_REJECT``
``filt_regs_rsp_err``         in  1          pulse, sets ``IRQ_STATUS.RSP_ERR``
``filt_regs_drain_timeout``   in  1          pulse, sets ``TRAIN_STATUS.timeout``
``filt_regs_drain_ch``        in  CH_W       channel of the drain time-out, with the pulse
``regs_store_scrub_interval`` out 16         ``SCRUB_CFG.INTERVAL``
============================= === ========== =====================================================
 The register map itself is in *Morwong-PHY interface
specification*, section Register map. This note describes how the unit
meets it and the rules we chose where that section leaves a choice.

Access pipeline
---------------

A transfer moves through three stages. We call the setup cycle S, the first
access-phase cycle A1 and the cycle in which ``apb_pready`` is high D.

1. In S the address is decoded into a region (register, set-point block, MR
   table, default table, active window, shadow window or none) with its set
   point, channel and index, and the result is registered.
2. In A1 every PSLVERR check of the transfer is made from the registered
   decode and the live ``apb_pwrite``, ``apb_pwdata`` and ``apb_pstrb``. A
   read samples its data in A1 and a write is committed at the end of A1, so
   its effect is visible from D on.
3. D drives the registered response. ``apb_prdata`` is zero outside D.

A register, set-point, table or active-window access therefore has exactly
one wait state (A1), whatever its outcome. Decoding in S keeps the address
comparators off the table read path.

=========================================== =========================================
Access                                      ``apb_pready`` high in
=========================================== =========================================
register, set-point block, MR table,        A1 + 1
default table, active window, unmapped
address outside 0x4000 to 0x7FFF
shadow window, accepted                     the later of A1 + 3 and the cycle after
                                            ``store_regs_ack``
address in 0x4000 to 0x7FFF, refused in A1  A1 + 3
=========================================== =========================================

Every address in the shadow range takes the slow path, including one that
is refused in A1. Software then sees a single latency rule for the window,
and the testbench can check the three-cycle minimum on the address alone.

The completer does not track a requester that drops ``apb_psel`` in the
middle of a transfer. The bound checker flags such a requester.

Shadow window
~~~~~~~~~~~~~

An accepted shadow access raises ``regs_store_req`` from A1 + 1 and holds
it, with ``regs_store_we``, ``regs_store_ch``, ``regs_store_fsp``,
``regs_store_slot`` and ``regs_store_wdata`` unchanged, until the cycle of
``store_regs_ack``. The request drops in the next cycle. The write data is
registered in A1 and the address fields come from the decode register, so
every request output is a flop output. ``store_regs_rdata`` and
``store_regs_ue`` are taken with the acknowledge. An uncorrectable read
answers with PSLVERR and the data the store returned, and the store reports
the word to the safe state itself.

The transfer spends at least two cycles waiting for the bank, so an
acknowledge in the first request cycle still completes in A1 + 3. The store
serves the init sweep, bulk loads and mirror writes ahead of APB, so the
wait has no fixed upper bound here.

Active window
~~~~~~~~~~~~~

``regs_drv_rd_ch`` and ``regs_drv_rd_slot`` are driven from the decode
register, so they hold the address of the transfer from A1 on. The driver
answers one cycle later, which is D, and ``apb_prdata`` takes
``drv_regs_rd_data`` directly in that cycle. This is the only combinational
path from an input to ``apb_prdata``. Active-window reads never return
PSLVERR for a data error, because the driver corrects or reports active
words itself.

Address decode and PSLVERR
--------------------------

An address decodes to no region, and is refused with PSLVERR, when it is
not word aligned, falls in a hole (0x034 to 0x03C, the set-point blocks
of both kinds beyond ``NUM_FSP``, the default-table rows beyond ``NUM_FSP``, kinds 11 to
15 of every row, everything else outside the tables and windows), or names a
channel, set point, lane or slot that this build does not have. A slot is
defined when its kind in the slot map is defined and its lane is below
``LANES_PER_CH``.

The checks in A1 are:

===================== =========================================================
Region                Refused when
===================== =========================================================
none                  always
register              write with ``apb_pstrb != 4'hF``, or write to ID, PARAM,
                      STATUS, FAULT_INFO or TRAIN_STATUS
set-point block       write with a partial strobe, or TRAIN_CFG write with
                      ``PASSES[0] == 0`` (even or zero)
second set-point      write with a partial strobe
block
MR table              write with a partial strobe, or read of an uncorrectable
                      word
default table         write with a partial strobe or while ``CTRL.LOCK`` is 1,
                      or read of an uncorrectable word
active window         any write
shadow window         write with a partial strobe, or write while
                      ``dfi_regs_hs_fsp_valid`` is high and
                      ``dfi_regs_hs_fsp`` equals the target set point, or
                      read that the store answers with ``store_regs_ue``
===================== =========================================================

The handshake check uses ``dfi_regs_hs_fsp_valid`` and ``dfi_regs_hs_fsp``
as they stand in A1. A handshake that starts after A1 does not refuse the
write. The flag is low during a handshake to an index of ``NUM_FSP`` or
more, which trains and loads nothing, so such a handshake refuses no shadow
write although ``STATUS.HS_BUSY`` reads 1. ``apb_pstrb`` is ignored on reads
and ``apb_pprot`` is ignored.

Tables
------

The MR table (``mrt_cw_q``, 32 entries) and the default table
(``dflt_cw_q``, ``NUM_FSP`` rows of 11 kinds) are flop arrays of 22-bit
codewords in ``mrw_cfg_tables``, instance ``u_cfg_tables`` of the register
file. A testbench injects faults by depositing into these arrays. No storage
exists for kinds 11 to 15. At
reset every MR entry holds the code of zero (the all-zero word) and every
default word holds the code of its kind's reset value. These reset codewords
are computed at elaboration by a constant function that follows the code
definition of *Morwong-PHY interface specification*, section SECDED code.

The register file drives the tables through the ports below. The engine,
driver and safe-state ports of the tables are those of ``mrw_apb_regs`` with
the same names, and ``safe_regs_fault`` enables the repair described below.

========================= === ===== ====================================
Port                      Dir Width Meaning
========================= === ===== ====================================
``regs_tbl_sel_dflt``     in  1     0 MR table, 1 default table
``regs_tbl_fsp``          in  3     default-table row
``regs_tbl_index``        in  7     MR entry or kind
``regs_tbl_rd``           in  1     APB read in A1
``regs_tbl_wr``           in  1     APB write in A1
``regs_tbl_wdata``        in  16    write data
``regs_tbl_scrub_interval`` in 16   ``SCRUB_CFG.INTERVAL``
``tbl_regs_rd_data``      out 16    decoded read data
``tbl_regs_rd_ue``        out 1     read word uncorrectable
``tbl_regs_dflt_sbe_inc`` out 4     default words corrected in the last cycle
``tbl_regs_mrt_sbe_inc``  out 4     MR words corrected in the last cycle
========================= === ===== ====================================

One encoder serves APB writes of both tables. There are 3 + 11 decoders:

* the APB decoder reads the entry named by the decode register in A1, and
  its corrected codeword, flags and entry are registered for the write-back
  in A1 + 1;
* the engine decoder reads ``mrt_cw_q[eng_regs_mrt_rd_idx]`` in the cycle
  of ``eng_regs_mrt_rd_valid``, and ``regs_eng_mrt_rd_data`` is its output
  registered in that cycle, so it holds the entry from the next cycle on;
* eleven row decoders read the row of ``dfi_regs_active_fsp`` every cycle.
  Their data and uncorrectable flags are registered, so ``regs_drv_dflt``
  and ``regs_drv_dflt_ue`` follow the active set point and any table write
  one cycle later. They reset to the kinds' reset values with clear flags;
* the scrub decoder reads the codeword that the scrubber registered one
  cycle earlier.

Scrubber
~~~~~~~~

The scrubber walks MR entries 0 to 31 and then the default table, row by row
and kind 0 to 10 in each row, and wraps. A step is due ``max(N, 3)`` cycles
after the last one started, where N is ``SCRUB_CFG.INTERVAL`` and 0 stops the
walk. A due step waits for a cycle without ``regs_tbl_rd``, ``regs_tbl_wr``
and ``eng_regs_mrt_rd_valid``. The minimum gap is the one of the shadow
scrubber, so one register sets both with the same meaning.

A step runs in three stages, because selecting one of the table's
codewords, decoding it and steering the result back into the table did not
fit one cycle at the slow corner of ``make synth``:

#. in the step cycle g the multiplexer selects the entry at the walk
   position, and the codeword and the position are registered;
#. in g + 1 the scrub decoder decodes the registered codeword, and the
   corrected codeword with its error flags is registered;
#. in g + 2 the write-back is made at the lowest priority of the entry, and
   an uncorrectable word is reported.

Each stage carries a drop flag. It is set when the entry is loaded by any
other source at the end of g, g + 1 or g + 2: an APB write, the write-back
of an APB read, an engine or row correction, or a repair of a default word
by the active row. A dropped step neither writes nor counts, so the newer value is
kept and a word corrected by another decoder is counted once. The flag is
built from each source's own condition and index compared with the stage's
position, so it does not wait for the table's priority logic. The steps
are at least three cycles apart, so the three stages never hold two steps
at once.

A testbench that deposits a fault into the scrubbed entry between g and
g + 2 sees it overwritten by the write-back, because a deposit is not a
write that the drop flag can see.

APB read write-back
~~~~~~~~~~~~~~~~~~~

The APB read path selects one codeword of either table, decodes it and
returns the data in A1. Steering the corrected codeword back into
the table in the same cycle was the longest path of ``make synth``, so the
write-back takes one more stage:

#. in A1 the corrected codeword, the single-bit and uncorrectable flags and
   the entry are registered, with a drop flag set when any other source
   writes the entry at the end of A1 (engine or row correction, row repair,
   scrub write-back, or the write-back of an earlier read);
#. in A1 + 1 the write-back is made unless the drop flag is set. It carries
   the corrected codeword, or the kind's reset value for an uncorrectable
   default word. An uncorrectable MR entry is not written.

The write-back counts in SBE_COUNT only when it lands, that is when it is
not dropped and no APB write, engine correction or row correction or repair
loads the entry in A1 + 1. The read data, PSLVERR, the wait state and the
report of an uncorrectable word stay in A1.

Single-bit errors
~~~~~~~~~~~~~~~~~

The engine and row decoders that find a single-bit error write the corrected
codeword back at the end of that cycle, the APB decoder one cycle later and
the scrubber two cycles after its read. Without the write-back, the row
decoders would count one error in every cycle. Per entry the priority is:
APB write, then engine or row correction or repair, then the APB read
write-back, then the scrubber's write-back. Two corrections of one word in a
cycle carry the same codeword.

SBE_COUNT counts corrected words, not decoder hits. In one cycle the default
field adds the number of row decoders that corrected a word, plus one for a
landed APB read write-back of a corrected word, plus one for a scrub
write-back of a corrected word. A word in the active row is corrected by its
row decoder, so an APB read or a scrub of it is dropped. The MR field adds
one for an engine correction, one for a landed APB read write-back and one
for a scrub write-back, and an engine correction drops the other two for its
entry. Both increments are registered in the tables before they reach the
counter, so a correction shows in SBE_COUNT and sets ``IRQ_STATUS.SBE`` one
cycle after its write-back. That is A1 + 3 for an APB read and four cycles
after the step for a scrub. Without
the register, the row decoders, the count of their hits and the saturating
add formed the longest path of ``make synth``, with about 1 ps to spare in
its layout estimate.
Any correction sets ``IRQ_STATUS.SBE``. A word held wrong by a testbench
``force`` will be counted every cycle until the count saturates, because the
write-back cannot land.

Uncorrectable words
~~~~~~~~~~~~~~~~~~~

An uncorrectable word is reported in the cycle it is decoded, as a
combinational ``ue_report_t`` with ``ch`` zero:

* ``regs_safe_mrt_ue`` for an engine read (``fsp`` zero, ``index`` the
  entry) or an APB read of the MR table, where the engine read wins if both
  occur in one cycle;
* ``regs_safe_dflt_ue`` for an APB read or a scrub step of the default
  table (``fsp`` the row, ``index`` the kind).

A scrub step reports from its third stage on the same outputs, at the
lowest priority. An APB or engine read in that cycle that finds an
uncorrectable word of the same table takes the output, and the safe state
is entered by that report instead.

The APB read answers with PSLVERR and the data bits as stored, since the
decoder leaves an uncorrectable word unchanged. An uncorrectable word seen by
a row decoder is not reported here. It reaches the driver through
``regs_drv_dflt_ue`` and enters the safe state when a load uses it.

A default word found uncorrectable is rewritten with the code of its kind's
reset value, also while ``CTRL.LOCK`` is 1:

* at the end of A1 + 1 of the APB read that found it, unless its write-back
  is dropped or overridden;
* in the third stage of the scrub step that found it, unless the step is
  dropped;
* for the active row, in every cycle that ``safe_regs_fault`` is high and a
  row decoder flags it.

Otherwise the active row is not repaired before the fault is latched,
because a default load must still see the error to enter the safe state. A
scrub step reports the error itself, so its repair may come first. MR table
words are not repaired, and software must rewrite them.

Registers
---------

Hardware events arrive as one-cycle pulses and change a register at the end
of the cycle they are high, so the change is visible one cycle later.

=============== ================================================================
Register        Implementation
=============== ================================================================
CTRL            LOCK is set by a write with bit 0 high and cleared only by
                reset. TRACK_EN and GATE_TRACK_EN are plain RW bits.
STATUS          read straight from ``store_init_done``, ``safe_regs_fault``,
                ``dfi_regs_hs_busy``, ``dfi_regs_training``,
                ``dfi_regs_active_fsp`` and ``dfi_regs_complete`` in A1.
IRQ_STATUS      set by ``safe_regs_fault_set`` (FAULT), ``dfi_regs_job_end``
                (TRAIN_DONE, and TRAIN_ERR when ``dfi_regs_job_status`` is not
                JOB_OK), ``dfi_regs_freq_err``, ``dfi_regs_phyupd_timeout``,
                any corrected error (SBE), ``filt_regs_rsp_err`` (RSP_ERR),
                ``drv_regs_delta_sat`` (DELTA_SAT) and ``eng_regs_osc_reject``
                (OSC_REJECT). The next value is ``(q & ~w1c) | set``.
COMMAND         a write with bit 0 high pulses ``regs_safe_clear`` in D.
FAULT_INFO      read straight from ``safe_regs_fault_info``, which the safe
                state holds.
SP_VALID        the next value is ``((q & ~w1c) | dfi_regs_valid_set) &
                ~(dfi_regs_valid_clr | safe_regs_valid_clr)``.
TRAIN_STATUS    loaded on ``dfi_regs_job_end`` with ``dfi_regs_step_err``, the
                timeout flag (status JOB_TIMEOUT), ``dfi_regs_timeout_ch`` (zero
                without a timeout) and ``dfi_regs_active_fsp``.
                ``filt_regs_drain_timeout`` sets the timeout flag and writes
                ``filt_regs_drain_ch`` to the channel field, over a job end in
                the same cycle.
SBE_COUNT       four 8-bit saturating fields, each adding its count in one
                step. Shadow adds ``store_regs_sbe_count``, active adds
                ``drv_regs_sbe_count``, default and MR add as described under
                Tables.
PHYUPD_TIMEOUTS 16-bit saturating count of ``dfi_regs_phyupd_timeout``.
SCRUB_CFG       16-bit INTERVAL, reset 0x0100, driven to the store and the
                tables.
=============== ================================================================

``regs_irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, decoded from flops
without a further register.

A write to SBE_COUNT or PHYUPD_TIMEOUTS clears the register, but a field
that counts in the same cycle takes its incremented value and keeps it.
This is our reading of the rule that a hardware update wins for the bits it
changes.

``regs_eng_cfg`` is registered every cycle in ``mrw_fsp_regs`` from both
blocks of ``dfi_regs_active_fsp`` and from CTRL, so a configuration write
reaches the engines two cycles after A1 and a set-point change one cycle
after ``dfi_regs_active_fsp`` moves. RATE is not part of it, and a PATTERN of
3 reaches the engines as PRBS7 while it reads back as 3. After reset it holds
the reset configuration with both tracking enables clear.

``mrw_fsp_regs`` takes the write in A1 from the register file
(``regs_fsp_wr``, ``regs_fsp_second`` for the block at 0x140,
``regs_fsp_sel`` and ``regs_fsp_word``) and returns the read value of the
same address combinationally on ``fsp_regs_rd_data``.

Checker
-------

``mrw_apb_chk`` is bound to every ``mrw_apb_regs`` instance. It asserts
that the requester holds ``apb_paddr``, ``apb_pwrite`` and ``apb_pwdata``
while ``apb_psel`` is high without ``apb_pready``, and raises
``apb_penable`` only after a setup cycle. On the completer side it asserts
that PSLVERR comes only with PREADY, PREADY only in an access phase and
never in reset, exactly one wait state outside the shadow range, at least
three cycles in it, and a shadow request held unchanged until its
acknowledge and dropped after it.

Decisions
---------

These rules are not fixed by the interface specification:

* writes commit at the end of A1 and reads sample in A1;
* refused accesses in the shadow range complete in A1 + 3, other refused
  accesses with one wait state;
* single-bit errors in the tables are scrubbed and counted once per word;
* a clearing write and an increment of one counter field in the same cycle
  leave the incremented value;
* default words are repaired at the APB read that finds them and, for the
  active row, while the fault is latched; MR words are not repaired;
* TRAIN_STATUS records the active set point at the end of the job and a zero
  timeout channel when there is no timeout;
* an engine MR read error wins over an APB MR read error in the same cycle.
