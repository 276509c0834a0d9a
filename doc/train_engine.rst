Training engine design note
===========================

The training engine is a micro-programmed sequencer with three datapath units:
the eye search, the pattern checker and the drift tracker. Two copies run in
lockstep, so every engine register, datapath included, is reset by ``rst_n``
and held at its reset value while ``safe_eng_abort`` is high. Each unit folds
its registers into a 16-bit signature (XOR of the state vector taken in
16-bit slices, zero-padded at the top), and the engine drives
``eng_ls_signature`` as the concatenation below.

=================== ==================== =====================================
Signature bits      Unit                 Holds
=================== ==================== =====================================
63:48               ``mrw_train_seq``    program counter, job and step state,
                                         command, trim and MR table requests
47:32               ``mrw_eye_search``   search state, votes, edges
31:16               ``mrw_pattern``      calibration pattern, beat checks
15:0                ``mrw_drift_track``  gate votes, pending steps, settle
=================== ==================== =====================================

The engine ports are those of the *Engine boundary* section of *Morwong-PHY
units and internal interfaces*. ``eng_cmd_data`` is zero, because no write
step is built yet.

Sequencer
---------

The sequencer fetches one instruction a cycle from a constant ROM in
``mrw_ucode_pkg``, indexed by the program counter. Instructions that need
more than one cycle move the sequencer into a sub-state, and it returns to
decode when they finish. We count cycles by the registered outputs: an
instruction decoded in cycle ``d`` shows its first request in cycle ``d+1``.
Every command, trim, MR table and job output of the sequencer comes from a
flop, gated only by ``safe_eng_abort``.

Instruction format
~~~~~~~~~~~~~~~~~~

======== ===== ===================================================
Field    Width Meaning
======== ===== ===================================================
op       4     opcode, table below
step     3     step number (``step_e``) of OP_STEP_BEGIN
offset   5     slot offset inside a lane block
entry    5     MR table index of OP_MRW
cmd      4     command of OP_PROBE (``cmd_op_e``)
mode     2     trim write mode of OP_TWR (``trim_wr_mode_e``)
pat      2     pattern byte kept from the MRW opcode: none, LO, HI, INV
vref     1     MRW opcode is ``{entry.opcode[7], scratch[6:0]}``
target   6     branch address
======== ===== ===================================================

=============== ==== ===============================================================
Opcode          Code Action
=============== ==== ===============================================================
OP_JOB_END      0    job done pulse with the status, back to idle
OP_STEP_BEGIN   1    if ``STEP_EN[step]`` start the step timer, else branch to target
OP_STEP_END     2    stop the step timer
OP_CH_LOOP      3    if the channel is not the last, next channel and branch to target
OP_JMP          4    branch to target
OP_TRD_LANES    5    read the offset's word of every lane into the per-lane defaults
OP_TRD_WORD     6    read the channel word at the offset into the scratch word
OP_MRW          7    read MR table entry, then issue an MRW with its address and opcode
OP_PAT_LOAD     8    load the kept LO, HI and INV bytes into the pattern unit
OP_EYE_START    9    start the eye search with the gate configuration
OP_EYE_WAIT     10   branch to target once the search is done, or take the next probe
OP_PROBE        11   trim writes, settle, P commands, P results
OP_EYE_WB       12   write each lane's centre, or its default and the step error bit
OP_WAIT         13   ``SETTLE`` idle cycles
OP_TWR          14   write the scratch word at the offset with the given mode
=============== ==== ===============================================================

Every command carries ``cmd_req_last`` = 1 and zero data. OP_TWR is kept for
the steps that write whole lanes. No routine uses it yet.

Routines
~~~~~~~~

The ROM has 64 entries, and an address without an entry holds OP_JOB_END.

======= =========== =====================================================
Address Label       Instruction
======= =========== =====================================================
0       L_TRAIN     STEP_BEGIN CA, skip to 2
1                   STEP_END
2       L_WL        STEP_BEGIN WL, skip to 4
3                   STEP_END
4       L_GATE      STEP_BEGIN GATE, skip to 16
5                   TRD_LANES offset 17 (gate)
6                   MRW entry 6 (RDQCAL_LO), keep LO
7                   MRW entry 7 (RDQCAL_HI), keep HI
8                   MRW entry 8 (RDQCAL_INV), keep INV
9                   PAT_LOAD
10                  EYE_START
11      L_GATE_WAIT EYE_WAIT, done goes to 14
12                  PROBE offset 17, command GATE_PROBE
13                  JMP 11
14      L_GATE_WB   EYE_WB offset 17
15                  STEP_END
16..25  L_RD_DQ     STEP_BEGIN and STEP_END of steps 3 to 7
26      L_CH_NEXT   CH_LOOP to 0
27                  JOB_END
28      L_RESTORE   TRD_WORD offset 22 (CA_VREF)
29                  MRW entry 4 (CA_VREF), vref
30                  TRD_WORD offset 23 (WR_VREF)
31                  MRW entry 5 (WR_VREF), vref
32                  CH_LOOP to 28
33                  WAIT
34                  JOB_END
======= =========== =====================================================

A training job starts at ``L_TRAIN`` with channel 0, and a restore job at
``L_RESTORE`` with channel 0. Only the read gate step is built. An enabled
step that is not built runs STEP_BEGIN and STEP_END, takes two cycles and
touches nothing.

The eye search for the gate step gets units 0 to L-1, ``R0 = GATE_START``,
``S = TAPS_PER_UI``, ``N = GATE_POINTS``, ``F = MIN_RUN`` and
``P = PASSES``. These inputs follow the configuration directly, and the eye
search samples them with ``seq_eye_start``.

Instruction timing
~~~~~~~~~~~~~~~~~~

* Single-cycle instructions (STEP_BEGIN, STEP_END, CH_LOOP, JMP, PAT_LOAD,
  EYE_START, TWR) take their decode cycle only. Pulses they raise appear in
  cycle ``d+1``.
* TRD_LANES issues lane 0 in ``d+1`` and one lane a cycle after that. Data
  returns in the cycle after each request, and the next decode is in
  ``d+L+2``. TRD_WORD issues one read, and the next decode is in ``d+3``.
* OP_MRW drives the MR table request in ``d+1``, takes the entry in ``d+2``
  and offers the MRW from ``d+3``. The next decode is in the cycle after the
  command is taken.
* EYE_WAIT holds until ``eye_seq_done`` (latched, because it is a pulse) or
  ``eye_seq_probe_valid``. On a probe it copies ``eye_seq_probe_uniform``,
  the mask of units 0 to L-1 and their positions.
* EYE_WB writes lane ``l`` in cycle ``d+2+l`` and sets bit ``step`` of the
  step error for every lane without ``eye_seq_found``.
* WAIT decodes in ``d`` and the next decode is in ``d+SETTLE+2``. In the
  restore routine the job done pulse follows the last MRW transfer (cycle
  ``a``) in cycle ``a+SETTLE+5``.

Probe timing
~~~~~~~~~~~~

A probe decoded in cycle ``d`` runs as follows.

1. Trim writes. A uniform probe makes one TWR_CHANNEL write of slot 17 with
   ``probe_pos[0]`` in cycle ``d+1``. Otherwise the sequencer writes one
   TWR_WORD per masked lane, lowest lane first, to slot ``32*lane + 17`` in
   cycles ``d+2``, ``d+3`` and on. Let ``w`` be the cycle of the last write.
2. Settle. No command and no write in cycles ``w+1`` to ``w+SETTLE``.
3. Commands. ``seq_eye_probe_ack`` pulses and the first GATE_PROBE is offered
   in cycle ``w+SETTLE+1``. ``eng_cmd_valid`` stays high until the P-th
   command is taken, and the payload never changes in between, so each
   command waits only for ``cmd_req_ready``.
4. Results. Each two-beat response of the channel in training goes to the
   pattern unit, and its result pulse goes straight on as
   ``seq_eye_pass_valid`` with ``pat_seq_lane_pass`` in the low bits of
   ``seq_eye_pass``. Results past the P-th are not forwarded.
5. The next decode comes two cycles after the P-th result, so no trim of
   the step is written while a probe response is outstanding.

A non-uniform probe with an empty mask writes nothing and goes straight to
the settle count. The eye search never offers one.

Step timer
~~~~~~~~~~

STEP_BEGIN in cycle ``b`` starts a 25-bit counter that reads ``k`` in cycle
``b+k``. If the step has not decoded STEP_END by cycle ``b+STEP_LIMIT``, then
in cycle ``b+STEP_LIMIT+1`` the job ends:

* ``eng_dfi_job_done`` pulses in the next cycle with JOB_TIMEOUT and
  ``eng_dfi_timeout_ch`` set to the channel;
* the eye search and the pattern unit get a clear pulse;
* pending trim and MR table requests are dropped and no new one is made;
* a command already offered stays offered until it is taken, to keep the
  valid-ready rule. A start that arrives meanwhile waits until it is taken.

Note that the responses still on their way after a timeout are not
tracked. They are dropped while the sequencer is idle, but a new job that
probes the same channel before they arrive would take them as its own. The
engine does not guard against this, so a training job must not follow a
timeout before the memory controller side has returned every response.

Jobs and results
~~~~~~~~~~~~~~~~

* ``dfi_eng_job_start`` is taken in the idle state. A start that comes while
  a job runs or a command drains is kept and starts the job when the
  sequencer is free. A start of JOB_NONE ends at once with JOB_OK.
* OP_JOB_END reports JOB_STEP_ERR when any bit of the step error is set and
  JOB_OK otherwise. The restore job always reports JOB_OK.
* ``eng_dfi_step_err``, ``eng_dfi_job_status`` and ``eng_dfi_timeout_ch``
  hold their values after the pulse, until the next job changes them. The
  step error is cleared when a job starts.

Response routing
~~~~~~~~~~~~~~~~

Response beats reach the pattern unit only while a probe of the channel in
training waits for its results (``cmd_rsp_ch`` equal to that channel).
Beats of any other channel, and every beat outside a probe, are dropped.

Abort
~~~~~

While ``safe_eng_abort`` is high every register of the sequencer and the
drift tracker is cleared in each cycle, and the eye search and pattern unit
get a clear. Every valid, pulse and pending output is low from the first
cycle of the abort, including ``eng_cmd_valid`` when a command was on offer,
because the safe state stops the engines. Payload outputs hold their reset
value from the second cycle.

Drift tracker
-------------

Only read-gate tracking is built. It runs while ``GATE_TRACK_EN`` is set and
no handshake is in progress. Otherwise every vote, pending step and settle
count is held at zero.

Every lane of every channel has a signed vote counter. A
``phy_gate_late`` pulse adds one and a ``phy_gate_early`` pulse subtracts
one, so both in one cycle cancel. A late sample means the DQS burst came
later than the gate expected, so the gate must move later. When the counter
reaches the threshold the lane requests one step and the counter is cleared:

================ ======= ==================================================
Count            Step    Meaning
================ ======= ==================================================
``+8``           ``+1``  one tap later
``-8``           ``-1``  one tap earlier
================ ======= ==================================================

================================ ===== ===============================================
Local parameter                  Value Use
================================ ===== ===============================================
``GATE_VOTE_LIMIT``              8     net samples for one step
``GATE_SETTLE_CYCLES``           64    cycles after a step before votes count again
================================ ===== ===============================================

A lane holds at most one pending step. From the request until the step is
applied and ``GATE_SETTLE_CYCLES`` cycles have passed, its counter stays at
zero and samples are ignored. ``eng_dfi_step_pending[ch]`` is high while any
lane of the channel has a pending step.

While ``dfi_eng_win_grant[ch]`` is high, the lowest-numbered pending lane
over all granted channels goes out as ``eng_drv_delta`` in the same cycle,
with ``gate`` = 1 and ``step`` = +1 or -1. The step counts as applied in
that cycle, so the delta is combinational from the pending flags and the
grant. One lane goes out per cycle.

Oscillator drift tracking is not built. ``eng_dfi_phyupd_req`` is always 0
and the track configuration fields are not used.

Not built yet
-------------

* Steps CA, WL, RD_DQ, RD_2D, WR_DQ, WR_2D and OSC. Their STEP_EN bits only
  start and stop the step timer.
* Per-bit use of ``pat_seq_dq_pass``, FIFO write data and lane-wide trim
  writes from a routine.
* Oscillator tracking and phyupd requests.
