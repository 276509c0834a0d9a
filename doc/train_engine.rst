Training engine design note
===========================

The training engine is a micro-programmed sequencer with four datapath units:
the eye search, the Vref search, the pattern unit and the drift tracker. Two
copies run in lockstep, so every engine register, datapath included, is reset
by ``rst_n`` and held at its reset value while ``safe_eng_abort`` is high.
Each unit folds its registers into a 16-bit signature (XOR of the state
vector taken in 16-bit slices, zero-padded at the top), and the engine drives
``eng_ls_signature`` as the concatenation below.

=================== ======================================= =====================================
Signature bits      Unit                                    Holds
=================== ======================================= =====================================
63:48               ``mrw_train_seq``                       program counter, job and step state,
                    (``mrw_seq_ctrl`` and the units)        issue unit, unit defaults
47:32               ``mrw_eye_search`` XOR                  search state, votes, edges, grid
                    ``mrw_vref_search``                     points and scores
31:16               ``mrw_pattern``                         pattern, generators, beat checks
15:0                ``mrw_drift_track``                     votes, measurements, pending steps
=================== ======================================= =====================================

The engine ports are those of the *Engine boundary* section of *Morwong-PHY
units and internal interfaces*. The drift tracker is described in its own
note, *Drift tracker*. This note covers the sequencer and how it drives the
other units.

Sequencer
---------

The sequencer is split in five modules:

* ``mrw_train_seq`` connects the four units below and forms the settings of
  each eye search, the Vref grid, the pattern mode and the outputs gated by
  ``safe_eng_abort``;
* ``mrw_seq_ctrl`` holds the control register and the calibration pattern
  bytes, fetches and decodes instructions, and runs the step timer, the trim
  reads, the MR table requests, the write-back walks and the control of the
  eye and Vref searches;
* ``mrw_seq_issue`` owns the command register, the FIFO write-data register
  and the trim-write register, and runs every probe (trim writes, settle,
  passes, results);
* ``mrw_seq_units`` holds the word read at the step start for every unit,
  the Vref word of every group, a scratch word and the oscillator count, and
  selects the slot and word of every write-back;
* ``mrw_seq_osc_fix`` checks and converts the count of the closing pass and
  writes each lane's moved write DQ words and cleared WR_OFS word.

The sequencer fetches one instruction a cycle from a constant ROM in
``mrw_ucode_pkg``, indexed by the program counter. Instructions that need
more than one cycle move the sequencer into a sub-state, and it returns to
decode when they finish. We count cycles by the registered outputs: an
instruction decoded in cycle ``d`` shows its first request in cycle ``d+1``.
Every command, trim, MR table and job output comes from a flop, gated only by
``safe_eng_abort``.

Instruction format
~~~~~~~~~~~~~~~~~~

========= ===== =====================================================================
Field     Width Meaning
========= ===== =====================================================================
op        5     opcode, table below
step      3     step number (``step_e``) of OP_STEP_BEGIN
offset    5     slot offset inside a lane block
units     2     units of a read, search, probe or write-back: one (lane 0), lanes, bits
entry     5     MR table index of OP_MRW and OP_MRR
cmd       4     command of OP_PROBE and OP_CMD; CMD_FIFO_WR stands for a FIFO pass
mode      2     trim write mode of OP_TWR (``trim_wr_mode_e``)
pat       2     pattern byte kept from an MRW (LO, HI, INV), or the count byte of an MRR
vref      1     MRW opcode is ``{entry.opcode[7], scratch[6:0]}``
left_edge 1     OP_EYE_WB writes the left edge instead of the centre
wait_for  1     OP_WAIT counts ``SETTLE`` or ``OSC_RUNTIME``
target    8     branch address
========= ===== =====================================================================

The slot of unit ``u`` is ``offset`` in lane 0 for one unit, ``32 * u +
offset`` for lanes, and ``32 * (u / 8) + offset + u % 8`` for bits.

================ ==== ====================================================================
Opcode           Code Action
================ ==== ====================================================================
OP_JOB_END       0    job done pulse with the status, or the oscillator job's done pulse
OP_STEP_BEGIN    1    if ``STEP_EN[step]`` start the step timer, else branch to target
OP_STEP_END      2    stop the step timer
OP_CH_LOOP       3    if the channel is not the last, next channel and branch to target
OP_JMP           4    branch to target
OP_TRD_UNITS     5    read the word of every unit into the unit defaults
OP_TRD_WORD      6    read the lane-0 word at the offset into the scratch word
OP_MRW           7    read the MR table entry, then issue an MRW with its address and opcode
OP_PAT_LOAD      8    load the kept LO, HI and INV bytes into the pattern unit
OP_EYE_START     9    start the eye search over the units with the step's settings
OP_EYE_WAIT      10   branch to target once the search is done, or go on at the next probe
OP_PROBE         11   trim writes, settle, P passes, P results
OP_EYE_WB        12   write each unit's centre (or left edge), or its default and the error bit
OP_WAIT          13   ``SETTLE`` or ``OSC_RUNTIME`` idle cycles
OP_TWR           14   write the scratch word at the offset with the given mode
OP_TRD_VREF      15   read the word of every group into the group words (Vref, or WR_OFS)
OP_VREF_START    16   start the Vref grid of the step
OP_VREF_WAIT     17   branch to target once the grid is done, or go on at the next point
OP_VREF_TWR      18   write the receiver Vref codes of the point
OP_VREF_CODE     19   group 0 code of the point into the scratch word
OP_VREF_ACK      20   acknowledge the point and start its eye search
OP_VREF_WB       21   write each group's chosen code, or its default code and the error bit
OP_CMD           22   issue a command without MR table entry (OSC_START)
OP_MRR           23   read the MR table entry, issue an MRR, keep bits 7:0 of the response
OP_OSC_WORD      24   ``{1, count}`` into the scratch word
OP_CH_FIRST      25   back to channel 0
OP_FIX_START     26   oscillator correction of the closing pass, with its writes
OP_EYE_RECENTER  28   start the eye search with fine scans around the unit defaults
OP_TRACK_ON      29   hand the channel to gate tracking for the rest of the job
OP_STEP_FIXED    30   start the step timer whatever ``STEP_EN`` holds (restore MRWs)
================ ==== ====================================================================

Routines
~~~~~~~~

The ROM has 256 entries, and an address without an entry holds OP_JOB_END.
A training job starts at ``L_TRAIN`` with channel 0, runs the step routines
in step order and loops over the channels at ``L_CH_NEXT``. Every step
routine starts with OP_STEP_BEGIN, which skips the routine when its
``STEP_EN`` bit is clear, and reads the words it writes before its first
command.

========= ================= ===================================================================
Address   Label             Routine
========= ================= ===================================================================
0-11      ``L_TRAIN``       CA: read slot 21, MRW CBT_ENTER, read CA_VREF, MRW CA_VREF with the
                            code, search of unit 0 with CBT_PAT probes, centre to slot 21,
                            MRW CBT_EXIT
12-21     ``L_WL``          WL: read slot 16 of every lane, MRW WL_ENTER, search of the lanes
                            with WL_PULSE probes, left edges to slot 16, MRW WL_EXIT
22-33     ``L_GATE``        GATE: read slot 17 of every lane, MRWs RDQCAL_LO, HI and INV,
                            pattern load, search with GATE_PROBE probes, centres to slot 17
34-45     ``L_RD_DQ``       RD_DQ: read slots 0-7 of every lane, the three RDQCAL MRWs, pattern
                            load, search of the bits with RDQ_CAL probes, centres written
46-66     ``L_RD_2D``       RD_2D: read the RD_DQ and RD_VREF words, the three RDQCAL MRWs,
                            pattern load, Vref grid (per point: RD_VREF writes, point ack and
                            search), chosen codes to slot 18, final search, centres written
67-74     ``L_WR_DQ``       WR_DQ: read slots 8-15 of every lane, search with FIFO passes,
                            centres written
75-95     ``L_WR_2D``       WR_2D: read the WR_DQ words and slot 23, Vref grid (per point: MRW
                            WR_VREF with the code, SETTLE wait, point ack and search), chosen
                            code to slot 23, MRW WR_VREF, SETTLE wait, final search, centres
96-103    ``L_OSC``         OSC: OSC_START, OSC_RUNTIME wait, MRR OSC_LSB, MRR OSC_MSB,
                            ``{1, count}`` to slot 24
104       ``L_CH_NEXT``     next channel, or on to the closing pass
105-120   ``L_CLOSE``       closing pass when OSC is on, per channel: read slot 17 of every lane,
                            the three RDQCAL MRWs, pattern load, re-centre search with
                            GATE_PROBE probes, centres to slot 17, hand-over to gate tracking
121-138   ``L_CLOSE_OSC``   OSC_START to every channel, OSC_RUNTIME wait, then per channel:
                            read slot 24, the WR_DQ words and slot 19 of every lane, the two
                            MRRs, correction with its writes, ``{1, count}`` to slot 24; then
                            job end
140-148   ``L_RESTORE``     a step begun whatever STEP_EN holds (STEP_FIXED), per channel MRW
                            CA_VREF and MRW WR_VREF with the active codes, a SETTLE wait, step
                            end, then the closing pass from ``L_CLOSE``
150-151   ``L_DRIFT_START`` OSC_START, done pulse
152-156   ``L_DRIFT_READ``  read slot 24 and slot 19 of every lane, MRR OSC_LSB, MRR OSC_MSB,
                            done pulse
========= ================= ===================================================================

Search settings
~~~~~~~~~~~~~~~

The eye search samples its settings with ``seq_eye_start``. OP_EYE_START
takes them from the step, and OP_VREF_ACK from the grid point.

============== ================== =============== ================= ======== =========================
Started by     R0                 S               N                 Rescan   Units
============== ================== =============== ================= ======== =========================
GATE step      ``GATE_START``     ``T``           ``GATE_POINTS``   off      lanes
other steps    0                  ``COARSE_STEP`` ``SCAN_POINTS``   on       step's units
grid point     0                  S or S'         N or N'           off      ``vref_seq_unit_en``
re-centre      gate words         ``2T``          unused            off      lanes
============== ================== =============== ================= ======== =========================

A re-centre start raises ``seq_eye_recenter`` and gives each lane's gate
word, read at the start of the closing pass of the channel, on
``seq_eye_center``. The eye search then skips the coarse scan. S is two UI
because a gate window can be 2T wide, so ``seq_eye_coarse_step`` is 10 bits
wide to carry 512 at ``T = 256``.

In the WL step ``seq_eye_first_run`` is high, and the eye search takes the
first qualifying run after a failing coarse point instead of the longest one
(*Morwong-PHY interface specification*, Steps).

A grid point uses ``S' = max(1, S >> 1)`` and ``N' = min(2N - 1, 255)`` when
``vref_seq_halve`` is high. F is ``MIN_RUN`` and P is ``PASSES`` everywhere.
The pattern unit's mode follows the step: PM_CBT for CA, PM_WL for WL,
PM_CAL_LANE for GATE and the re-centre, PM_CAL_DQ for the read steps and
PM_FIFO for the write steps. ``seq_pat_pattern`` is ``SCAN_CFG.PATTERN``.

Instruction timing
~~~~~~~~~~~~~~~~~~

* Single-cycle instructions (STEP_BEGIN, STEP_FIXED, STEP_END, CH_LOOP, JMP, PAT_LOAD,
  EYE_START, TWR, VREF_START, VREF_CODE, VREF_ACK, OSC_WORD, and VREF_TWR
  of a uniform point) take their decode cycle only. Pulses and writes they
  raise appear in cycle ``d+1``.
* A trim read of ``n`` units issues one read a cycle from ``d+1``. Data
  returns in the cycle after each request, and the next decode is in
  ``d+n+2``.
* OP_MRW and OP_MRR drive the MR table request in ``d+1``, take the entry in
  ``d+2`` and offer the command from ``d+3``. After an MRW the next decode is
  in the cycle after the command is taken. After an MRR it is in the cycle
  after the response beat of the channel, whose bits 7:0 are kept.
* OP_CMD offers its command from ``d+1`` and decodes again in the cycle after
  it is taken.
* A write-back walk (EYE_WB, VREF_WB, VREF_TWR of a non-uniform point) writes
  one word a cycle from ``d+2`` in ascending unit order, and the next decode
  follows the last write.
* OP_FIX_START starts the correction in ``d``. Lane 0 starts in ``d+34``,
  and each lane takes 11 cycles plus one per write, its writes reaching the
  trim write port one a cycle from the lane's 13th cycle. The next decode
  is two cycles after the last cycle of the last lane.
* WAIT decodes in ``d`` and the next decode is in ``d+W+2``, with ``W`` the
  ``SETTLE`` or ``OSC_RUNTIME`` field. After a Vref MRW that gives ``SETTLE``
  idle cycles before the point's search can probe.
* EYE_WAIT and VREF_WAIT hold until the search or grid is done (latched,
  because done is a pulse) or until a probe or point is offered.

Probe timing
~~~~~~~~~~~~

A probe decoded in cycle ``d`` runs in the issue unit.

1. Seed. ``seq_pat_seed`` pulses in ``d``, so the first FIFO write data is in
   the pattern unit's flop from ``d+1``.
2. Trim writes. A CA probe writes slot 21 with ``probe_pos[0]`` in ``d+1``.
   A uniform probe of any other step makes one TWR_CHANNEL write of the
   kind's lane-0 slot in ``d+1``. Otherwise one TWR_WORD per masked unit,
   lowest first, in cycles ``d+2``, ``d+3`` and on. Let ``w`` be the cycle of
   the last write.
3. Settle. No command and no write in cycles ``w+1`` to ``w+SETTLE``.
4. Passes. ``seq_eye_probe_ack`` pulses and the first command is offered in
   cycle ``w+SETTLE+1``. After each transfer the next beat is offered in the
   next cycle, so each beat waits only for ``cmd_req_ready``. A pass is one
   CBT_PAT (opcode 0x5A in an even pass, 0xA5 in an odd one), WL_PULSE,
   RDQ_CAL or GATE_PROBE, or in the write steps FIFO_WR beat 0
   (``cmd_req_last`` low), FIFO_WR beat 1 and FIFO_RD.
5. Results. Response beats of the channel go to the pattern unit, and each of
   its result pulses goes on as ``seq_eye_pass_valid`` with
   ``pat_seq_unit_pass``. Results past the P-th are not forwarded.
6. The P-th result in cycle ``r`` ends the probe, and the next decode is in
   ``r+2``, so no trim is written while a response of the probe is
   outstanding.

The FIFO write data is copied from ``pat_seq_wr_data`` into the issue unit's
data register when a FIFO_WR beat is loaded, and ``seq_pat_wr_next`` pulses
in that cycle. ``eng_cmd_data`` is that register, so it is zero on every
other command and never changes while a beat waits.

Two-dimensional steps
~~~~~~~~~~~~~~~~~~~~~

OP_VREF_START starts ``mrw_vref_search`` with the step's grid register, a
group per lane for RD_2D (one group for WR_2D) and the codes read by
OP_TRD_VREF. For every point the routine sets the Vrefs, then OP_VREF_ACK
pulses ``seq_vref_point_ack`` and ``seq_eye_start`` together, and the
point's search runs like any other. RD_2D writes the point's codes as one
TWR_CHANNEL write of slot 18 when ``vref_seq_uniform`` is high, and
otherwise one word write per lane of ``vref_seq_group_mask``. WR_2D sends the
code by MRW and waits ``SETTLE`` cycles. After ``vref_seq_done``,
OP_VREF_WB writes ``vref_seq_found ? vref_seq_code : default code`` per
group (zero-extended) and sets the step error bit for a group not found.
WR_2D keeps that word in the scratch word for the MRW that follows.

Closing pass
~~~~~~~~~~~~

The closing pass runs as OSC steps, one for the re-centre of each channel,
one for the OSC_START commands and their wait, and one for the read and
correction of each channel, so the step timer and bit 7 of the step error
cover it. OP_TRACK_ON follows the write-back of each channel's re-centred
gate words and pulses ``seq_drift_track_on`` with the channel in the cycle
in which the last of those words is on the trim write port. From the cycle
in which a single command is loaded into the issue unit until the sequencer
sees the last beat of its response, ``seq_drift_cmd_busy`` holds the gate
steps of the sequencer's channel (*Drift tracker*, Gate tracking). It sends the three RDQCAL MRWs again
before the re-centre, because a restore job or a training without the read
steps has not set the calibration pattern in the DRAM. ``mrw_seq_osc_fix`` starts two
restoring dividers (``mrw_osc_div``) on ``K * 256 / n`` and ``K * 256 / b``
and checks the count against the baseline word in the same cycle. The two
quotients finish together after 32 cycles, and the rounded difference
``desired`` is registered.

The correction then works through the lanes in ascending order. The routine
has read the channel's WR_DQ words into the unit words and each lane's WR_OFS
word (``a[l]``) into the group words, with OP_TRD_VREF at offset 19. For
each lane:

* ``a[l]`` is selected and registered;
* the move ``desired - a[l]`` is formed in 26 bits, which holds any
  ``desired`` less any 16-bit offset, and registered;
* its sign, whether it is 0, whether it reaches ``256 * T`` either way
  (every word saturates) and its magnitude are registered. Below ``256 * T``
  a negative move's magnitude is the negation of its low 17 bits alone;
* the magnitude is split into whole UI and taps by eight restoring steps
  against ``T << k``, one a cycle, so no divide operator is needed;
* when the count is not rejected and the move is not 0, the lane's eight
  WR_DQ words are written in unit order, one a cycle, each moved in split
  form with one carry or borrow at ``T`` and saturating at ``{0, 0}`` and
  ``{255, T - 1}``;
* when ``a[l]`` is not 0, the lane's WR_OFS word is written with 0, also
  after a rejected count.

Each of these is registered before the next uses it because the block is
already short of time at the slow corner. With the lane select in front of
the subtraction in one cycle, ``make synth`` at seed 2 found that path 40 ps
short. The correction drives the trim-write request itself while the
sequencer waits in its correction state, so the closing pass needs no
write-back walk.

We take the offset off because drift tracking moves the WR_DQ words and
WR_OFS together. On a restore the bulk-loaded WR_DQ words already hold
``a[l]``, the part of ``E(n) - E(b)`` that tracking applied before the set
point was left. A move by the whole ``desired`` applied that part twice (a
lane tracked by +5 taps ended 5 taps past its centre, with WR_OFS still 5,
and the next measurements stepped it back). Clearing WR_OFS makes words,
offsets and baseline agree again. In a training WR_OFS holds its default,
and with a default of 0 the writes are those of a move by ``desired``.

Oscillator jobs
~~~~~~~~~~~~~~~

The drift tracker waits out each channel's oscillator run itself and asks
the sequencer only for short jobs. With no job running and no start
pending, a ``drift_seq_osc_req`` starts ``L_DRIFT_START`` (OSC_START) or,
with ``drift_seq_osc_read`` high, ``L_DRIFT_READ`` (OSC_BASE and WR_OFS
reads, MRR OSC_LSB, MRR OSC_MSB) on ``drift_seq_osc_ch``. The sequencer
keeps the channel and the kind of the job it took. A job runs to its end
before another starts, so the two MRRs of a read have no command of another
channel between them.

The routine issues its commands only while that channel's
``dfi_eng_win_grant`` is high, which is checked when the instruction is
decoded. A command once offered stays on offer until it is taken. The job
is given up, with no done pulse, when the request falls, names another
channel or kind, or a job start arrives before a command. An MRR already
taken has its response consumed first. ``seq_drift_osc_done`` pulses only
while the request still names the job, two cycles after a start job's
OSC_START is taken and two cycles after the response beat of a read job's
OSC_MSB MRR reaches the engine. The count, the OSC_BASE word and the WR_OFS
words stay valid after the pulse until the next read job.

Step timer
~~~~~~~~~~

STEP_BEGIN in cycle ``b`` (or STEP_FIXED, which starts the step even when
its STEP_EN bit is clear) starts a 25-bit counter that reads ``k`` in cycle
``b+k``. If the step has not decoded STEP_END by cycle ``b+STEP_LIMIT``, then
in cycle ``b+STEP_LIMIT+1`` the job ends:

* ``eng_dfi_job_done`` pulses in the next cycle with JOB_TIMEOUT and
  ``eng_dfi_timeout_ch`` set to the channel;
* the eye search, the Vref search, the pattern unit and the correction
  get a clear pulse;
* pending trim and MR table requests are dropped and no new one is made;
* a command already offered stays offered until it is taken. A FIFO_WR whose
  beat 0 is taken in that cycle gets its beat 1 with zero data. A start that
  arrives meanwhile waits until the command is taken.

Responses still owed at the stop are discarded by the response filter
outside the engines (*Response filter*), so the engines never see them.

Jobs and results
~~~~~~~~~~~~~~~~

* ``dfi_eng_job_start`` is taken in the idle state. A start that comes while a
  job or an oscillator job runs, or while a command drains, is kept and
  starts the job when the sequencer is free. A start of JOB_NONE ends at once
  with JOB_OK.
* OP_JOB_END reports JOB_STEP_ERR when any bit of the step error is set and
  JOB_OK otherwise. The restore job runs the closing pass when OSC is
  enabled, whose re-centre always finds every lane, so it reports JOB_OK
  unless its step limit stops it.
* ``eng_dfi_step_err``, ``eng_dfi_job_status`` and ``eng_dfi_timeout_ch``
  hold their values after the pulse, until the next job changes them. The
  step error is cleared when a job starts.

Response routing
~~~~~~~~~~~~~~~~

Response beats reach the pattern unit only while a probe of the channel in
training waits for its results (``cmd_rsp_ch`` equal to that channel). An MRR
takes the next beat of its channel. Beats of any other channel, and every
beat outside a probe or an MRR, are dropped.

Abort
~~~~~

While ``safe_eng_abort`` is high every register of the sequencer is cleared
in each cycle, and the eye search, Vref search and pattern unit get a clear.
Every valid, pulse and pending output is low from the first cycle of the
abort, including ``eng_cmd_valid`` when a command was on offer, because the
safe state stops the engines. Payload outputs hold their reset value from the
second cycle.

Training time
~~~~~~~~~~~~~

A coarse probe costs one write, ``SETTLE`` cycles, P commands, the response
delay and the few cycles the eye search takes to offer the next probe. A
fine probe of the bit steps adds one write per unit. The target is 600,000
DFI cycles for the training of one set point in the default build.
``make test`` with the ``train_time`` line of the training list measures it
against the device model.

========================================== ============================ ================
Training list line                         Setting                      DFI cycles
========================================== ============================ ================
``train_time mrw_tb 1``                    every step, P = 1            214,844
``train_full mrw_tb 3 +PASSES=3``          every step, P = 3, S = 8     278,903
``train_full mrw_tb 6`` (4 channels x 4)   every step                   694,536
========================================== ============================ ================

The figures are from ``dfi_init_start`` to ``dfi_init_complete``, closing
pass included, with ``cmd_req_ready`` high 60% of the cycles. The two
``train_full`` figures were measured before the closing pass measured the
oscillators of all channels together, and have not been measured since.
