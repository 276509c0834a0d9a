Morwong-PHY units and internal interfaces
=========================================

The block is split into the units below. Shared types, the slot map, the
command encoding and the register addresses are in ``mrw_pkg``. Every unit
takes ``clk`` and the synchronized active-low ``rst_n``. Internal signals are
named ``source_destination_meaning``; a registered signal ends in ``_q``.

==================== =============================================================================
Module               Holds
==================== =============================================================================
``mrw_top``          the units and their wiring, the reset synchronizer
``mrw_rst_sync``     reset synchronizer wrapper
``mrw_secded_enc``   SECDED encoder, combinational
``mrw_secded_dec``   SECDED decoder, combinational
``mrw_ram_sp``       single-port RAM wrapper (flops or macro)
``mrw_apb_regs``     APB4 completer, registers, interrupts
``mrw_fsp_regs``     per-set-point configuration registers, inside ``mrw_apb_regs``
``mrw_cfg_tables``   MR table and default table with SECDED and scrubbing, inside ``mrw_apb_regs``
``mrw_trim_store``   shadow banks, per-bank arbiter, init sweep, scrubber
``mrw_trim_driver``  active bank, decoders, trim bus, gating, loads, mirror
``mrw_trim_delta``   delta datapath of the driver, combinational, inside ``mrw_trim_driver``
``mrw_dfi_ctrl``     DFI handshake, job selection, update windows
``mrw_safe_state``   fault latch, cause capture, freeze, default load
``mrw_recovery``     training-mode exits and default Vref MRWs after an abort, FIFO_WR finish offer
``mrw_rsp_filter``   owed and stale counts, give-up and drain, command hold, open FIFO_WR, one a side
``mrw_lockstep``     engines A and B, response filters A and B, delay lines, comparator
``mrw_ls_resync``    fault-clear resynchronisation of one side's filter, one a side
``mrw_train_engine`` one training engine
``mrw_train_seq``    micro-sequencer, wiring of its control unit and datapath units
``mrw_seq_ctrl``     control register, instruction fetch and decode, sequencer state machine
``mrw_ucode_pkg``    micro-instruction format and program ROM
``mrw_seq_issue``    probe and command issue of the sequencer
``mrw_seq_units``    per-unit defaults, Vref defaults and oscillator count of the sequencer
``mrw_seq_osc_fix``  oscillator correction of the closing pass, its lane moves and writes
``mrw_eye_search``   pass counts, votes, coarse and fine search, rescans, centring
``mrw_vref_search``  Vref grid of the 2D steps, scores and choice
``mrw_pattern``      FIFO data generators, expected data and per-unit checker
``mrw_drift_track``  oscillator tracking and gate tracking
``mrw_osc_div``      restoring divider of the oscillator delay estimate
==================== =============================================================================

Primitives
----------

``mrw_secded_enc``: ``enc_data_in[15:0]`` to ``enc_codeword_out[21:0]``.

``mrw_secded_dec``: ``dec_codeword_in[21:0]`` to ``dec_data_out[15:0]``
(corrected), ``dec_codeword_out[21:0]`` (corrected codeword),
``dec_err_single`` and ``dec_err_double`` (uncorrectable, including a
syndrome above 21). Code in *Morwong-PHY interface specification*, SECDED
code.

``mrw_rst_sync``: ``rst_n_async`` in, ``rst_n_sync`` out. Asserts at once,
releases on the second clock edge.

``mrw_ram_sp #(DEPTH, WIDTH)``: ``ram_en``, ``ram_we``,
``ram_addr[$clog2(DEPTH)-1:0]``, ``ram_wdata[WIDTH-1:0]``,
``ram_rdata[WIDTH-1:0]``. A read returns data in the next cycle; the output
is undefined in other cycles. Arrays of up to 4,096 bits are flops. Larger
arrays map to fakeram macros when ``MRW_MACROS`` is defined, and otherwise to
a behavioural array.

Engine boundary
---------------

``mrw_lockstep`` delays every engine and filter input by two cycles for
side B and compares side A's outputs, delayed two cycles, with side B's
(see *Lockstep wrapper*). It also takes the fault-clear pulse of the
register file (``regs_ls_clear``) and passes it to the safe-state unit
(``ls_safe_clear``), at once or after resynchronising the two filters. The
engine ports are:

========================= === ============== ==============================================
Port                      Dir Type           Meaning
========================= === ============== ==============================================
``safe_eng_abort``        in  logic          holds every engine register at its reset value
``dfi_eng_job_start``     in  logic          one-cycle pulse, start ``dfi_eng_job``
``dfi_eng_job``           in  job_e          TRAIN or RESTORE
``dfi_eng_hs_busy``       in  logic          a handshake is in progress
``dfi_eng_win_grant``     in  [NUM_CH-1:0]   window open on the channel, or training writes allowed
``regs_eng_cfg``          in  fsp_cfg_t      configuration of the active set point
``regs_eng_mrt_rd_data``  in  mrt_entry_t    MR table entry, cycle after the request
``drv_eng_trim_rd_data``  in  trim_data_t    active word, cycle after the request
``cmd_req_ready``         in  logic
``cmd_rsp_valid``         in  logic
``cmd_rsp_ch``            in  [1:0]
``cmd_rsp_last``          in  logic
``cmd_rsp_data``          in  [BEAT_W-1:0]
``phy_gate_early``        in  [NUM_CH*L-1:0]
``phy_gate_late``         in  [NUM_CH*L-1:0]
``eng_cmd_valid``         out logic
``eng_cmd_req``           out cmd_req_t
``eng_cmd_data``          out [BEAT_W-1:0]
``eng_drv_trim_wr``       out trim_wr_t
``eng_drv_trim_rd``       out trim_rd_t
``eng_drv_delta``         out trim_delta_t
``eng_regs_mrt_rd_valid`` out logic
``eng_regs_mrt_rd_idx``   out [4:0]
``eng_dfi_phyupd_req``    out [NUM_CH-1:0]   tracker asks for a window
``eng_dfi_step_pending``  out [NUM_CH-1:0]   a drift or gate step waits for a window
``eng_dfi_job_done``      out logic          one-cycle pulse
``eng_dfi_job_status``    out job_status_e   with the pulse
``eng_dfi_timeout_ch``    out [1:0]          with JOB_TIMEOUT
``eng_dfi_step_err``      out [7:0]          per step, with the pulse
``eng_ls_signature``      out [63:0]         XOR fold of every engine state register
========================= === ============== ==============================================

Everything listed as an engine output is compared. The signature is the
concatenation of the sequencer's, eye search's, pattern unit's and drift
tracker's 16-bit folds (in that order, sequencer in the top bits). The
wrapper XORs the side's filter signature into it before the comparison.
Inside the wrapper the engine's response inputs come from its side's
filter, and the wrapper takes the raw response port instead.

Inside the engine
~~~~~~~~~~~~~~~~~

``mrw_eye_search #(NUM_UNITS, TAPS_PER_UI)`` searches for up to
``NUM_UNITS = 8 * L`` units in parallel. The gate and WL steps use units 0
to L-1 and the CA step unit 0.

========================= === ======================= ============================================
Port                      Dir Type                    Meaning
========================= === ======================= ============================================
``seq_eye_clear``         in  logic                   synchronous clear (abort)
``seq_eye_start``         in  logic                   pulse, starts a search with the values below
``seq_eye_unit_en``       in  [NUM_UNITS-1:0]         units searched
``seq_eye_range_start``   in  delay_t                 R0
``seq_eye_coarse_step``   in  [9:0]                   S in taps, 1 to 2 * TAPS_PER_UI
``seq_eye_min_run``       in  [7:0]                   F in taps
``seq_eye_points``        in  [7:0]                   N
``seq_eye_passes``        in  [2:0]                   P
``seq_eye_rescan``        in  logic                   run rescan passes (interface spec, step 5)
``seq_eye_recenter``      in  logic                   re-centre start, no coarse scan
``seq_eye_first_run``     in  logic                   WL step, first run after a failing point
``seq_eye_center``        in  delay_t [NUM_UNITS-1:0] ``c_k1 = c_k2`` per unit, re-centre start
``eye_seq_probe_valid``   out logic                   a probe position is ready
``eye_seq_probe_uniform`` out logic                   every unit in the mask is at probe_pos[0]
``eye_seq_probe_mask``    out [NUM_UNITS-1:0]         units taking part in this probe
``eye_seq_probe_pos``     out delay_t [NUM_UNITS-1:0] position per unit
``seq_eye_probe_ack``     in  logic                   pulse, trims written, commands follow
``seq_eye_pass_valid``    in  logic                   pulse, one pass's result
``seq_eye_pass``          in  [NUM_UNITS-1:0]         units that passed that pass
``eye_seq_done``          out logic                   pulse, search finished
``eye_seq_found``         out [NUM_UNITS-1:0]         unit found in some pass, valid with done and after
``eye_seq_center``        out delay_t [NUM_UNITS-1:0] centre, valid with done and after, 0 if not found
``eye_seq_left``          out delay_t [NUM_UNITS-1:0] left edge, valid with done and after, 0 if not found
``eye_seq_right``         out delay_t [NUM_UNITS-1:0] right edge, valid with done and after, 0 if not found
``eye_seq_signature``     out [15:0]
========================= === ======================= ============================================

After ``seq_eye_probe_ack`` the eye search expects exactly P
``seq_eye_pass_valid`` pulses, votes, and then offers the next probe or
finishes. The start of a search of a 2D grid point is given
``seq_eye_rescan`` low.

``mrw_vref_search #(NUM_UNITS, LANES_PER_CH, TAPS_PER_UI)`` runs the grid of
a 2D step (interface spec, Two-dimensional search). It names grid points and
scores them from the eye search's edges. The sequencer sets the Vrefs and
runs the eye search of every point.

========================= === ======================= ===========================================================
Port                      Dir Type                    Meaning
========================= === ======================= ===========================================================
``seq_vref_clear``        in  logic                   synchronous clear (abort)
``seq_vref_start``        in  logic                   pulse, starts a grid with the values below
``seq_vref_grid``         in  vref_grid_t             coarse grid of the step
``seq_vref_per_lane``     in  logic                   1: a group per lane (RD_2D); 0: one group (WR_2D)
``seq_vref_dflt``         in  [L-1:0][6:0]            code per group read at the step start (group 0 only when 0)
``vref_seq_point_valid``  out logic                   a grid point is ready, held until the ack
``vref_seq_code``         out [L-1:0][6:0]            code per group of the point; after done, the chosen codes
``vref_seq_group_mask``   out [L-1:0]                 groups taking part in the point
``vref_seq_uniform``      out logic                   every group taking part is at ``vref_seq_code[0]``
``vref_seq_unit_en``      out [NUM_UNITS-1:0]         units of the point's search
``vref_seq_halve``        out logic                   the point's search uses ``S'`` and ``N'``
``seq_vref_point_ack``    in  logic                   pulse, Vrefs set and the point's search started
``eye_seq_done``          in  logic                   the point's search ended; the unit reads the edges
``eye_seq_found``         in  [NUM_UNITS-1:0]
``eye_seq_left``          in  delay_t [NUM_UNITS-1:0]
``eye_seq_right``         in  delay_t [NUM_UNITS-1:0]
``vref_seq_done``         out logic                   pulse, the grid is finished and ``vref_seq_code`` is chosen
``vref_seq_found``        out [L-1:0]                 group has a score above 0, with done and after
``vref_seq_signature``    out [15:0]
========================= === ======================= ===========================================================

The engine folds ``vref_seq_signature`` into the eye search's slice of
``eng_ls_signature`` (XOR).

``mrw_pattern #(LANES_PER_CH)`` checks responses and makes FIFO write data.

======================== === ============ ===================================================
Port                     Dir Type         Meaning
======================== === ============ ===================================================
``seq_pat_clear``        in  logic        synchronous clear
``seq_pat_load``         in  logic        pulse, take the calibration pattern below
``seq_pat_lo``           in  [7:0]        pattern, transfers 0 to 7
``seq_pat_hi``           in  [7:0]        pattern, transfers 8 to 15
``seq_pat_inv``          in  [7:0]        invert mask for DQ bit 0 to 7
``seq_pat_mode``         in  pat_mode_e   how responses are judged, below
``seq_pat_pattern``      in  pattern_e    FIFO data generator
``seq_pat_seed``         in  logic        pulse at a probe's start: seed the writer and checker
``seq_pat_wr_next``      in  logic        pulse, a FIFO_WR beat was taken: next beat's data
``pat_seq_wr_data``      out [BEAT_W-1:0] data of the next FIFO_WR beat, from a flop
``seq_pat_rsp_valid``    in  logic        response beat of the channel under training
``seq_pat_rsp_last``     in  logic
``seq_pat_rsp_data``     in  [BEAT_W-1:0]
``pat_seq_result_valid`` out logic        pulse, cycle after the last beat of a response
``pat_seq_unit_pass``    out [8*L-1:0]    per-unit pass of that response, by mode
``pat_seq_signature``    out [15:0]
======================== === ============ ===================================================

============ ============================== ================================================
Mode         Responses                      ``pat_seq_unit_pass``
============ ============================== ================================================
PM_CAL_DQ    RDQ_CAL, two beats             bit ``u``: DQ ``u`` matched all 16 transfers
PM_CAL_LANE  GATE_PROBE, two beats          bit ``l``: every DQ of lane ``l`` matched
PM_FIFO      FIFO_RD, two beats             bit ``u``: DQ ``u`` read back what was written
PM_CBT       CBT_PAT, one beat              bit 0: bits 7:0 equal 0x5A (even pass) or 0xA5
PM_WL        WL_PULSE, one beat             bit ``l``: all 64 bits of lane ``l`` are 1
============ ============================== ================================================

Bits of ``pat_seq_unit_pass`` beyond the mode's units are 0. The pass
counts of PM_CBT and PM_FIFO restart at ``seq_pat_seed``.

``mrw_drift_track #(NUM_CH, LANES_PER_CH)`` asks the sequencer for short
oscillator jobs of one channel while tracking: a start job (OSC_START) and,
``OSC_RUNTIME`` cycles or more later, a read job (the channel's OSC_BASE and
WR_OFS words, then the two MRRs). The sequencer takes a request only while
no job runs, and issues each command only while ``dfi_eng_win_grant`` of
that channel is high. In the other direction, the closing pass of a job
hands each channel to gate tracking once its gate is re-centred, with a
pulse in the cycle in which the channel's last GATE word write is on the
trim write port.

========================= === ===================== ================================================
Port                      Dir Type                  Meaning
========================= === ===================== ================================================
``drift_seq_osc_req``     out logic                 job wanted, held until done
``drift_seq_osc_read``    out logic                 1 for a read job, 0 for a start job
``drift_seq_osc_ch``      out [1:0]                 its channel, stable while requested
``seq_drift_osc_done``    in  logic                 pulse, the job ended; after a read job the values below are valid
``seq_drift_osc_count``   in  [14:0]                count, ``{MSB[6:0], LSB[7:0]}``
``seq_drift_osc_base``    in  trim_data_t           the channel's OSC_BASE word
``seq_drift_osc_ofs``     in  trim_data_t [L-1:0]   the lanes' WR_OFS words
``seq_drift_track_on``    in  logic                 pulse, the closing pass hands a channel to gate tracking
``seq_drift_track_ch``    in  [1:0]                 the sequencer's channel
``seq_drift_cmd_busy``    in  logic                 a command of that channel is loaded, on offer or awaiting its response
========================= === ===================== ================================================

Around the engines
------------------

``mrw_trim_driver`` owns the active bank. Its ports, besides the engine
ports above and the trim bus:

======================== === =========================== ==================================================
Port                     Dir Type                        Meaning
======================== === =========================== ==================================================
``dfi_drv_active_fsp``   in  [2:0]                       set point whose shadow words are mirrored
``dfi_drv_train_open``   in  logic                       training writes accepted
``dfi_drv_win_open``     in  [NUM_CH-1:0]                deltas accepted on the channel
``dfi_drv_load_dflt``    in  logic                       pulse, load defaults into the channels in the mask
``dfi_drv_load_bulk``    in  logic                       pulse, bulk load the active set point
``dfi_drv_load_ch_mask`` in  [NUM_CH-1:0]                channels for a default load
``drv_dfi_load_done``    out logic                       pulse, the load has landed
``dfi_drv_mirror_all``   in  logic                       pulse, mark every defined word dirty
``drv_dfi_mirror_idle``  out logic                       no dirty word
``regs_drv_dflt``        in  trim_data_t [NUM_KINDS-1:0] decoded defaults of the active set point
``regs_drv_dflt_ue``     in  [NUM_KINDS-1:0]             that default word is uncorrectable
``safe_drv_freeze``      in  logic                       block training writes, deltas and bulk words
``safe_drv_load_dflt``   in  logic                       pulse, load defaults into every channel
``drv_safe_active_ue``   out ue_report_t                 active word uncorrectable
``drv_safe_dflt_ue``     out ue_report_t                 a default load used an uncorrectable word
``regs_drv_rd_ch``       in  [1:0]                       active-window read address
``regs_drv_rd_slot``     in  [6:0]
``drv_regs_rd_data``     out trim_data_t                 data, cycle after the address
``drv_regs_sbe_count``   out [7:0]                       active words corrected in one cycle, clamped at 255
``drv_regs_delta_sat``   out logic                       pulse, a delta saturated a word
``drv_store_bulk_req``   out logic                       pulse
``drv_store_bulk_fsp``   out [2:0]
``store_drv_bulk_valid`` in  logic                       one slot of every channel this cycle
``store_drv_bulk_slot``  in  [6:0]
``store_drv_bulk_cw``    in  trim_cw_t [NUM_CH-1:0]      corrected codewords
``store_drv_bulk_done``  in  logic                       pulse, after the last slot
``drv_store_mir_valid``  out [NUM_CH-1:0]
``drv_store_mir_fsp``    out [2:0]
``drv_store_mir_slot``   out [NUM_CH-1:0][6:0]
``drv_store_mir_cw``     out trim_cw_t [NUM_CH-1:0]
``store_drv_mir_ready``  in  [NUM_CH-1:0]                the mirror write is taken this cycle
======================== === =========================== ==================================================

The delta datapath is a unit of its own, ``mrw_trim_delta``, with no flops.
It takes the engine's delta, the freeze, the windows and the decoded data and
bad flags of every word, and it returns the words the delta writes with their
new codewords and the flags the word update and the dirty bits need (see
*Trim driver*, section "Delta").

A word is marked dirty by every training write and every delta that changes
it, and by ``dfi_drv_mirror_all``. The mirror walker writes the lowest dirty
word of each channel to shadow and clears its dirty bit when the bank takes
it. A default load (handshake or safe state) and a bulk load clear every
dirty bit they overwrite.

``mrw_trim_store`` serves, per bank and highest first, the init sweep, word
repairs, the bulk load, mirror writes, the scrubber and APB:

============================= === =========== =====================================================
Port                          Dir Type        Meaning
============================= === =========== =====================================================
``store_init_done``           out logic       the sweep has ended
``regs_store_req``            in  logic       APB shadow access, held until the ack
``regs_store_we``             in  logic
``regs_store_ch``             in  [1:0]
``regs_store_fsp``            in  [2:0]
``regs_store_slot``           in  [6:0]
``regs_store_wdata``          in  trim_data_t
``store_regs_ack``            out logic       pulse, the access is done
``store_regs_rdata``          out trim_data_t corrected read data, with the ack
``store_regs_ue``             out logic       the read word was uncorrectable, with the ack
``store_regs_sbe_count``      out [7:0]       banks whose read had a corrected single-bit error
``regs_store_scrub_interval`` in  [15:0]      SCRUB_CFG.INTERVAL
``store_safe_ue``             out ue_report_t uncorrectable word read by any client
``safe_store_repair``         in  ue_report_t rewrite this word with its kind's encoded reset value
============================= === =========== =====================================================

``mrw_apb_regs`` ports besides APB:

================================== ====== =========================== ====================================================
Port                               Dir    Type                        Meaning
================================== ====== =========================== ====================================================
``regs_eng_cfg``                   out    fsp_cfg_t                   active set point's configuration, registered
``eng_regs_mrt_rd_valid``          in     logic                       MR table read from engine A
``eng_regs_mrt_rd_idx``            in     [4:0]
``regs_eng_mrt_rd_data``           out    mrt_entry_t                 decoded entry, cycle after the request
``regs_drv_dflt``                  out    trim_data_t [NUM_KINDS-1:0] active row of the default table, decoded, registered
``regs_drv_dflt_ue``               out    [NUM_KINDS-1:0]
``regs_drv_rd_ch``                 out    [1:0]                       active-window read
``regs_drv_rd_slot``               out    [6:0]
``drv_regs_rd_data``               in     trim_data_t
``regs_store_*``, ``store_regs_*`` in/out see the store               shadow access, as in ``mrw_trim_store``
``store_init_done``                in     logic
``dfi_regs_active_fsp``            in     [2:0]
``dfi_regs_hs_busy``               in     logic                       a handshake is in progress
``dfi_regs_hs_fsp``                in     [2:0]                       its target set point
``dfi_regs_hs_fsp_valid``          in     logic                       busy with an index below ``NUM_FSP``
``dfi_regs_training``              in     logic                       a training job runs
``dfi_regs_complete``              in     logic                       ``dfi_init_complete``
``dfi_regs_job_end``               in     logic                       pulse, a training job ended
``dfi_regs_job_status``            in     job_status_e                with the pulse
``dfi_regs_step_err``              in     [7:0]                       with the pulse
``dfi_regs_timeout_ch``            in     [1:0]                       with the pulse
``dfi_regs_freq_err``              in     logic                       pulse
``dfi_regs_phyupd_timeout``        in     logic                       pulse
``dfi_regs_valid_set``             in     [NUM_FSP-1:0]               pulse mask
``dfi_regs_valid_clr``             in     [NUM_FSP-1:0]               pulse mask
``safe_regs_valid_clr``            in     [NUM_FSP-1:0]               pulse mask
``safe_regs_fault``                in     logic                       fault latched
``safe_regs_fault_set``            in     logic                       pulse at entry
``safe_regs_fault_info``           in     fault_info_t                held while latched
``store_regs_sbe_count``           in     [7:0]
``drv_regs_sbe_count``             in     [7:0]
``drv_regs_delta_sat``             in     logic                       pulse
``regs_store_scrub_interval``      out    [15:0]
``eng_regs_osc_reject``            in     logic                       pulse, from engine A
``filt_regs_rsp_err``              in     logic                       pulse, sets IRQ_STATUS.RSP_ERR
``filt_regs_drain_timeout``        in     logic                       pulse, sets TRAIN_STATUS.timeout
``filt_regs_drain_ch``             in     [1:0]                       TRAIN_STATUS channel, with the pulse
``regs_dfi_sp_valid``              out    [NUM_FSP-1:0]
``regs_safe_clear``                out    logic                       pulse, COMMAND.FAULT_CLEAR written
``regs_safe_mrt_ue``               out    ue_report_t                 MR table entry uncorrectable (engine or APB read)
``regs_safe_dflt_ue``              out    ue_report_t                 default word uncorrectable on an APB read
``regs_irq``                       out    logic
================================== ====== =========================== ====================================================

``mrw_safe_state #(NUM_FSP)`` takes ``ls_safe_mismatch`` (registered
comparator output), ``store_safe_ue``, ``drv_safe_active_ue``,
``drv_safe_dflt_ue``, ``regs_safe_mrt_ue``, ``regs_safe_dflt_ue``,
``regs_safe_clear`` and ``dfi_safe_active_fsp``, and drives
``safe_fault`` (to the ``fault`` port, the DFI unit and ``safe_eng_abort``),
``safe_drv_freeze``, ``safe_drv_load_dflt``, ``safe_regs_fault_set``,
``safe_regs_fault_info``, ``safe_regs_valid_clr`` and ``safe_store_repair``
(one report for every shadow uncorrectable report).

``mrw_dfi_ctrl`` owns the active set point (``dfi_*_active_fsp``), the
handshake state, job selection and the update windows. It drives the
``dfi_eng_*``, ``dfi_drv_*`` and ``dfi_regs_*`` signals above and takes
``eng_dfi_*``, ``drv_dfi_*``, ``store_init_done``, ``regs_dfi_sp_valid`` and
``safe_fault``.

``mrw_recovery`` is started by the DFI unit (``dfi_rec_start``) before a
handshake completes after an abort, a step-limit timeout or under a latched
fault, and answers with ``rec_dfi_done``, ``rec_dfi_timeout`` and
``rec_dfi_timeout_ch``. While it runs, ``mrw_top`` drives the command port and
the MR-table read port of ``mrw_apb_regs`` from it (``mux_cmd_*``,
``mux_regs_mrt_rd_*``), and a command that engine A had on offer is held on
the port until it is taken. After a stop it also offers beat 1 of a
FIFO_WR whose beat 0 was taken, ahead of every other command, when filter A
asks for it (``filt_rec_fin_valid``). It sees the port through filter A:
``filt_rec_cmd_ready`` is the ready of the port gated by the filter's hold,
and ``filt_rec_block`` says the current offer is held back.

``mrw_rsp_filter #(NUM_CH, LANES_PER_CH)`` is placed twice inside
``mrw_lockstep``, one copy a side. Copy A filters the command-response port
for engine A and gates the command-request port after the recovery
multiplexer, and copy B does the same two cycles later for engine B. Its
design note is *Response filter*. The ports of one copy are:

=========================== === ============== ==================================================
Port                        Dir Type           Meaning
=========================== === ============== ==================================================
``safe_eng_abort``          in  logic          engines held in abort, its first cycle is a stop
``eng_filt_job_done``       in  logic          the side's job end, a stop with JOB_TIMEOUT
``eng_filt_job_status``     in  job_status_e   with the job end
``regs_filt_step_limit``    in  [23:0]         STEP_LIMIT of the active set point
``mux_filt_cmd_valid``      in  logic          offer of the recovery multiplexer
``mux_filt_cmd_ch``         in  [1:0]          its channel
``mux_filt_cmd_op``         in  cmd_op_e       its operation
``mux_filt_cmd_last``       in  logic          its ``cmd_req_last``
``cmd_req_ready``           in  logic          from the port
``filt_cmd_valid``          out logic          ``cmd_req_valid`` of the port
``filt_rec_cmd_ready``      out logic          ready to the recovery unit and, through it, engine A
``filt_rec_block``          out logic          the offer is held back this cycle
``eng_filt_cmd_valid``      in  logic          the side's engine offers a command
``rec_filt_hold_valid``     in  logic          the recovery unit holds an engine offer
``filt_rec_fin_valid``      out logic          offer beat 1 of the open FIFO_WR
``filt_rec_fin_ch``         out [1:0]          its channel
``filt_rec_fin_open``       out logic          a stopped burst may still need beat 1
``cmd_rsp_valid``           in  logic          from the port
``cmd_rsp_ch``              in  [1:0]
``cmd_rsp_last``            in  logic
``cmd_rsp_data``            in  [BEAT_W-1:0]
``filt_eng_rsp_valid``      out logic          filtered beat to the side's engine, registered
``filt_eng_rsp_ch``         out [1:0]
``filt_eng_rsp_last``       out logic
``filt_eng_rsp_data``       out [BEAT_W-1:0]
``filt_regs_rsp_err``       out logic          pulse, a beat was dropped or drained
``filt_regs_drain_timeout`` out logic          pulse, stale responses were given up, drain begins
``filt_regs_drain_ch``      out [1:0]          lowest channel given up, with the pulse
``ls_filt_drain_all``       in  logic          pulse, every channel enters the drain
``ls_filt_clear``           in  logic          pulse, every filter flop back to its reset value
``filt_ls_idle``            out logic          no drain, no stale count, no FIFO_WR waiting for beat 1
``filt_ls_signature``       out [63:0]         XOR fold of every filter state flop
=========================== === ============== ==================================================

``mrw_ls_resync`` is placed twice inside ``mrw_lockstep``, one copy a side
(``u_resync_a``, ``u_resync_b``). Copy A takes its inputs as they are, copy B
the same inputs two cycles late. Both follow filter A. The design note is
*Lockstep wrapper*, section Fault clear. The ports of one copy are:

========================= === ============== ==================================================
Port                      Dir Type           Meaning
========================= === ============== ==================================================
``regs_resync_clear``     in  logic          FAULT_CLEAR pulse of the register file
``safe_resync_abort``     in  logic          the fault is latched
``ls_resync_mismatch``    in  logic          the comparator's ``ls_safe_mismatch``
``filt_resync_idle``      in  logic          ``filt_ls_idle`` of filter A
``filt_resync_offer``     in  logic          ``filt_cmd_valid`` of filter A
``resync_filt_drain_all`` out logic          ``ls_filt_drain_all`` of the side's filter
``resync_filt_clear``     out logic          ``ls_filt_clear`` of the side's filter
``resync_safe_clear``     out logic          the clear passed on (copy A's is ``ls_safe_clear``)
``resync_ls_state``       out resync_state_t state and flush counter, compared by the comparator
========================= === ============== ==================================================
