// Shared types, trim-word layout, command encoding and register map of Morwong-PHY.
package mrw_pkg;

  // ---------------------------------------------------------------------
  // LIMITS OF THE PARAMETER RANGE
  // ---------------------------------------------------------------------
  localparam int unsigned MAX_CH          = 4;
  localparam int unsigned MAX_LANES       = 4;
  localparam int unsigned MAX_FSP         = 8;
  localparam int unsigned DQ_PER_LANE     = 8;
  localparam int unsigned BEAT_XFERS      = 8;   // transfers per DQ in one port beat

  localparam int unsigned CH_W            = 2;
  localparam int unsigned LANE_W          = 2;
  localparam int unsigned FSP_W           = 3;
  localparam int unsigned DFI_FREQ_W      = 5;
  localparam int unsigned SLOT_W          = 7;   // 32 slots per lane, 4 lanes
  localparam int unsigned SLOTS_PER_LANE  = 32;

  // ---------------------------------------------------------------------
  // TRIM WORDS
  // ---------------------------------------------------------------------
  localparam int unsigned TRIM_DATA_W     = 16;
  localparam int unsigned TRIM_CHECK_W    = 6;
  localparam int unsigned TRIM_CW_W       = 22;

  typedef logic [TRIM_DATA_W-1:0] trim_data_t;
  typedef logic [TRIM_CW_W-1:0]   trim_cw_t;

  // Delay words hold a split position, tap below TAPS_PER_UI
  typedef struct packed {
    logic [7:0] ui;
    logic [7:0] tap;
  } delay_t;

  // Slot offsets inside one lane's 32-slot block
  localparam int unsigned SLOT_RD_DQ0     = 0;   // 8 words, one per DQ
  localparam int unsigned SLOT_WR_DQ0     = 8;   // 8 words, one per DQ
  localparam int unsigned SLOT_WL_DQS     = 16;
  localparam int unsigned SLOT_GATE       = 17;
  localparam int unsigned SLOT_RD_VREF    = 18;
  localparam int unsigned SLOT_WR_OFS     = 19;
  localparam int unsigned SLOT_GATE_OFS   = 20;
  localparam int unsigned LANE_WORDS      = 21;
  // Channel words, lane 0 block only
  localparam int unsigned SLOT_CA_DLY     = 21;
  localparam int unsigned SLOT_CA_VREF    = 22;
  localparam int unsigned SLOT_WR_VREF    = 23;
  localparam int unsigned SLOT_OSC_BASE   = 24;
  localparam int unsigned CH_WORDS        = 4;

  typedef enum logic [3:0] {
    KIND_CA_DLY   = 4'd0,
    KIND_CA_VREF  = 4'd1,
    KIND_WR_VREF  = 4'd2,
    KIND_OSC_BASE = 4'd3,
    KIND_WL_DQS   = 4'd4,
    KIND_GATE     = 4'd5,
    KIND_RD_VREF  = 4'd6,
    KIND_RD_DQ    = 4'd7,
    KIND_WR_DQ    = 4'd8,
    KIND_WR_OFS   = 4'd9,
    KIND_GATE_OFS = 4'd10,
    KIND_NONE     = 4'd15
  } trim_kind_e;

  localparam int unsigned NUM_KINDS       = 11;

  // Hard-wired defaults, used at reset and when a default-table word is uncorrectable
  localparam trim_data_t KIND_RESET_VALUE [NUM_KINDS] = '{
    16'h0100,   // CA delay, 1 UI
    16'h0028,   // CA Vref code
    16'h0028,   // write Vref code
    16'h0000,   // oscillator baseline, not valid
    16'h0100,   // write-leveling DQS delay, 1 UI
    16'h0400,   // read gate, 4 UI
    16'h0040,   // read Vref code
    16'h0010,   // read DQ delay, 16 taps
    16'h0010,   // write DQ delay, 16 taps
    16'h0000,   // write DQ drift offset
    16'h0000    // gate drift offset
  };

  // Kind of a slot inside a lane block; channel words exist in lane 0 only
  function automatic trim_kind_e slot_kind(input logic [SLOT_W-1:0] slot);
    logic [4:0] offset;
    logic       lane0;
    offset = slot[4:0];
    lane0  = (slot[SLOT_W-1:5] == '0);
    if (offset < 5'd8)                    return KIND_RD_DQ;
    if (offset < 5'd16)                   return KIND_WR_DQ;
    if (offset == 5'(SLOT_WL_DQS))        return KIND_WL_DQS;
    if (offset == 5'(SLOT_GATE))          return KIND_GATE;
    if (offset == 5'(SLOT_RD_VREF))       return KIND_RD_VREF;
    if (offset == 5'(SLOT_WR_OFS))        return KIND_WR_OFS;
    if (offset == 5'(SLOT_GATE_OFS))      return KIND_GATE_OFS;
    if (lane0 && offset == 5'(SLOT_CA_DLY))   return KIND_CA_DLY;
    if (lane0 && offset == 5'(SLOT_CA_VREF))  return KIND_CA_VREF;
    if (lane0 && offset == 5'(SLOT_WR_VREF))  return KIND_WR_VREF;
    if (lane0 && offset == 5'(SLOT_OSC_BASE)) return KIND_OSC_BASE;
    return KIND_NONE;
  endfunction

  // SECDED encode of one trim word, usable in constants: data bits at the
  // non-power-of-two positions 3 to 21, check bit 2^k over the positions with
  // index bit k set, and c[0] the parity of c[21:1]
  function automatic trim_cw_t secded_encode(input trim_data_t data);
    trim_cw_t    cw;
    int unsigned data_bit;
    cw       = '0;
    data_bit = 0;
    for (int unsigned pos = 3; pos < TRIM_CW_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        cw[pos]  = data[data_bit];
        data_bit = data_bit + 1;
      end
    end
    for (int unsigned k = 0; (1 << k) < TRIM_CW_W; k++) begin
      for (int unsigned pos = 3; pos < TRIM_CW_W; pos++) begin
        if (((pos >> k) & 1) != 0 && (pos & (pos - 1)) != 0) begin
          cw[1<<k] = cw[1<<k] ^ cw[pos];
        end
      end
    end
    cw[0] = ^cw[TRIM_CW_W-1:1];
    return cw;
  endfunction

  // ---------------------------------------------------------------------
  // ENGINE TRIM PORTS
  // ---------------------------------------------------------------------
  typedef enum logic [1:0] {
    TWR_WORD     = 2'd0,   // one word at slot
    TWR_LANE     = 2'd1,   // every word of the slot's kind in the slot's lane
    TWR_CHANNEL  = 2'd2    // every word of the slot's kind in every lane of the channel
  } trim_wr_mode_e;

  typedef struct packed {
    logic               valid;
    trim_wr_mode_e      mode;
    logic [CH_W-1:0]    ch;
    logic [SLOT_W-1:0]  slot;
    trim_data_t         data;
  } trim_wr_t;

  typedef struct packed {
    logic               valid;
    logic [CH_W-1:0]    ch;
    logic [SLOT_W-1:0]  slot;
  } trim_rd_t;

  // Whole-lane drift or gate step, applied inside a granted window
  typedef struct packed {
    logic               valid;
    logic [CH_W-1:0]    ch;
    logic [LANE_W-1:0]  lane;
    logic               gate;   // 0 write DQ delays, 1 read gate
    logic [3:0]         step;   // signed taps, -4 to +4
  } trim_delta_t;

  // ---------------------------------------------------------------------
  // COMMAND-REQUEST AND RESPONSE PORTS
  // ---------------------------------------------------------------------
  typedef enum logic [3:0] {
    CMD_MRW       = 4'd0,
    CMD_MRR       = 4'd1,
    CMD_FIFO_WR   = 4'd2,
    CMD_FIFO_RD   = 4'd3,
    CMD_RDQ_CAL   = 4'd4,
    CMD_OSC_START = 4'd5,
    CMD_CBT_PAT   = 4'd6,
    CMD_WL_PULSE  = 4'd7,
    CMD_GATE_PROBE = 4'd8
  } cmd_op_e;

  typedef struct packed {
    logic [CH_W-1:0]    ch;
    cmd_op_e            op;
    logic [7:0]         mr_addr;
    logic [7:0]         mr_opcode;
    logic               last;      // last beat of the command
  } cmd_req_t;

  // ---------------------------------------------------------------------
  // MR TABLE ENTRIES
  // ---------------------------------------------------------------------
  localparam int unsigned MRT_ENTRIES     = 32;
  localparam int unsigned MRT_IDX_W       = 5;

  localparam logic [MRT_IDX_W-1:0] MRT_CBT_ENTER   = 5'd0;
  localparam logic [MRT_IDX_W-1:0] MRT_CBT_EXIT    = 5'd1;
  localparam logic [MRT_IDX_W-1:0] MRT_WL_ENTER    = 5'd2;
  localparam logic [MRT_IDX_W-1:0] MRT_WL_EXIT     = 5'd3;
  localparam logic [MRT_IDX_W-1:0] MRT_CA_VREF     = 5'd4;
  localparam logic [MRT_IDX_W-1:0] MRT_WR_VREF     = 5'd5;
  localparam logic [MRT_IDX_W-1:0] MRT_RDQCAL_LO   = 5'd6;
  localparam logic [MRT_IDX_W-1:0] MRT_RDQCAL_HI   = 5'd7;
  localparam logic [MRT_IDX_W-1:0] MRT_RDQCAL_INV  = 5'd8;
  localparam logic [MRT_IDX_W-1:0] MRT_OSC_LSB     = 5'd9;
  localparam logic [MRT_IDX_W-1:0] MRT_OSC_MSB     = 5'd10;

  typedef struct packed {
    logic [7:0] addr;
    logic [7:0] opcode;
  } mrt_entry_t;

  // ---------------------------------------------------------------------
  // TRAINING STEPS AND PER-SET-POINT CONFIGURATION
  // ---------------------------------------------------------------------
  localparam int unsigned NUM_STEPS       = 8;

  typedef enum logic [2:0] {
    STEP_CA       = 3'd0,
    STEP_WL       = 3'd1,
    STEP_GATE     = 3'd2,
    STEP_RD_DQ    = 3'd3,
    STEP_RD_2D    = 3'd4,
    STEP_WR_DQ    = 3'd5,
    STEP_WR_2D    = 3'd6,
    STEP_OSC      = 3'd7
  } step_e;

  typedef enum logic [1:0] {
    PAT_PRBS7     = 2'd0,
    PAT_PRBS15    = 2'd1,
    PAT_AGGRESSOR = 2'd2   // lane-wide PRBS7 with one inverted victim DQ per pass
  } pattern_e;

  // How the pattern unit judges a response
  typedef enum logic [2:0] {
    PM_CAL_DQ   = 3'd0,   // RDQ_CAL, per DQ
    PM_CAL_LANE = 3'd1,   // GATE_PROBE, per lane
    PM_FIFO     = 3'd2,   // FIFO_RD against the written data, per DQ
    PM_CBT      = 3'd3,   // CBT_PAT feedback, unit 0
    PM_WL       = 3'd4    // WL_PULSE feedback, per lane
  } pat_mode_e;

  // Coarse Vref grid of a 2D step: START + j * STEP for j = 0 .. POINTS - 1
  typedef struct packed {
    logic [6:0]           start;
    logic [6:0]           step;
    logic [3:0]           points;
  } vref_grid_t;

  typedef struct packed {
    logic                 track_en;      // CTRL.TRACK_EN
    logic                 gate_track_en; // CTRL.GATE_TRACK_EN
    logic [NUM_STEPS-1:0] step_en;
    logic [2:0]           passes;        // odd, 1 to 7
    logic [7:0]           settle;        // cycles from a trim write to a probe
    logic [7:0]           coarse_step;   // taps
    logic [7:0]           min_run;       // taps
    delay_t               gate_start;
    logic [7:0]           gate_points;   // coarse points, one UI apart
    logic [23:0]          step_limit;    // cycles
    logic [11:0]          tphyupd_resp;
    logic [11:0]          tctrlupd_max;
    logic [15:0]          track_interval;
    logic [15:0]          osc_runtime;
    logic [23:0]          osc_k;
    logic [7:0]           scan_points;   // coarse points of the CA, WL and per-bit scans
    pattern_e             pattern;       // FIFO write data
    vref_grid_t           rd_vref;       // receiver Vref grid of the read 2D step
    vref_grid_t           wr_vref;       // DRAM write Vref grid of the write 2D step
    logic [14:0]          osc_window;    // plausibility window, counts either side of the baseline
    logic [15:0]          gate_wait;     // cycles a gate step waits before its phyupd request
  } fsp_cfg_t;

  // ---------------------------------------------------------------------
  // EYE SEARCH
  // ---------------------------------------------------------------------
  localparam int unsigned EYE_FIELD_W     = 10;  // two's complement ui and tap of a work position

  // Position with room for a borrow below 0 and a carry above 255 UI
  typedef struct packed {
    logic [EYE_FIELD_W-1:0] ui;
    logic [EYE_FIELD_W-1:0] tap;
  } eye_pos_t;

  // Operation of the per-unit datapath in one cycle, issued by the pass controller
  typedef enum logic [4:0] {
    EOP_NONE        = 5'd0,
    EOP_RESTART     = 5'd1,   // start or clear: every unit register to zero
    EOP_PASS        = 5'd2,   // a rescan pass begins: runs and run lengths cleared
    EOP_COARSE_MASK = 5'd3,   // probe mask from the pass's units, pass counts cleared
    EOP_FINE_MASK   = 5'd4,   // probe mask from the units found in this pass at or above 0
    EOP_COUNT       = 5'd5,   // one pass result counted
    EOP_VOTE        = 5'd6,
    EOP_COARSE_RUN  = 5'd7,   // coarse run tracking on the votes
    EOP_COARSE_END  = 5'd8,   // units with a qualifying run are found
    EOP_LEFT_LOAD   = 5'd9,   // work position from c_k1
    EOP_RIGHT_LOAD  = 5'd10,  // work position from c_k2
    EOP_STEP        = 5'd11,  // work position plus one tap
    EOP_SUB         = 5'd12,  // work position minus the distance, raw fields
    EOP_BORROW      = 5'd13,
    EOP_LEFT_EDGE   = 5'd14,  // left edge count on the votes
    EOP_RIGHT_EDGE  = 5'd15,  // right edge count on the votes
    EOP_SUM         = 5'd16,  // centre or split point: field sums of the edges
    EOP_CARRY       = 5'd17,
    EOP_HALVE       = 5'd18,  // centre from the sum
    EOP_RECENTER    = 5'd19,  // re-centre start: units of unit_en found at their given centre
    EOP_SPLIT       = 5'd20,  // split point from the sum
    EOP_LEFT_START  = 5'd21,  // work position plus one tap, left count from there
    EOP_RIGHT_START = 5'd22   // work position plus one tap, right count from before it
  } eye_op_e;

  function automatic eye_pos_t eye_widen(input delay_t pos);
    eye_pos_t wide;
    wide.ui  = EYE_FIELD_W'(pos.ui);
    wide.tap = EYE_FIELD_W'(pos.tap);
    return wide;
  endfunction

  // Fold a tap sum in [0, 2T) back below T
  function automatic eye_pos_t eye_carry_fix(input eye_pos_t pos,
                                             input logic [EYE_FIELD_W-1:0] taps);
    eye_pos_t next_pos;
    logic [EYE_FIELD_W-1:0] over;
    over = pos.tap - taps;
    next_pos = pos;
    if (!over[EYE_FIELD_W-1]) begin
      next_pos.ui  = pos.ui + EYE_FIELD_W'(1);
      next_pos.tap = over;
    end
    return next_pos;
  endfunction

  // ---------------------------------------------------------------------
  // HANDSHAKE JOBS
  // ---------------------------------------------------------------------
  typedef enum logic [1:0] {
    JOB_NONE      = 2'd0,
    JOB_TRAIN     = 2'd1,
    JOB_RESTORE   = 2'd2
  } job_e;

  typedef enum logic [1:0] {
    JOB_OK        = 2'd0,
    JOB_STEP_ERR  = 2'd1,   // finished, one or more bits took their default
    JOB_TIMEOUT   = 2'd2    // stopped by a step cycle limit
  } job_status_e;

  // ---------------------------------------------------------------------
  // FAULTS
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    CAUSE_NONE     = 3'd0,
    CAUSE_LOCKSTEP = 3'd1,
    CAUSE_SHADOW   = 3'd2,
    CAUSE_ACTIVE   = 3'd3,
    CAUSE_DEFAULT  = 3'd4,
    CAUSE_MRT      = 3'd5
  } fault_cause_e;

  typedef struct packed {
    fault_cause_e       cause;
    logic [FSP_W-1:0]   fsp;
    logic [CH_W-1:0]    ch;
    logic [SLOT_W-1:0]  index;   // slot, kind or MR table entry
  } fault_info_t;

  // Uncorrectable-word report from one store
  typedef struct packed {
    logic               valid;
    logic [FSP_W-1:0]   fsp;
    logic [CH_W-1:0]    ch;
    logic [SLOT_W-1:0]  index;
  } ue_report_t;

  // Fault clear resynchronisation of the response filters
  localparam int unsigned RESYNC_COUNT_W  = 3;

  typedef enum logic [1:0] {
    RESYNC_IDLE   = 2'd0,
    RESYNC_DRAIN  = 2'd1,
    RESYNC_FLUSH  = 2'd2
  } resync_e;

  typedef struct packed {
    resync_e                   state;
    logic [RESYNC_COUNT_W-1:0] flush_count;
  } resync_state_t;

  // ---------------------------------------------------------------------
  // REGISTER MAP, BYTE ADDRESSES
  // ---------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W      = 16;

  localparam logic [15:0] REG_ID          = 16'h0000;
  localparam logic [15:0] REG_PARAM       = 16'h0004;
  localparam logic [15:0] REG_CTRL        = 16'h0008;
  localparam logic [15:0] REG_STATUS      = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS  = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE  = 16'h0014;
  localparam logic [15:0] REG_COMMAND     = 16'h0018;
  localparam logic [15:0] REG_FAULT_INFO  = 16'h001C;
  localparam logic [15:0] REG_SP_VALID    = 16'h0020;
  localparam logic [15:0] REG_TRAIN_STATUS = 16'h0024;
  localparam logic [15:0] REG_SBE_COUNT   = 16'h0028;
  localparam logic [15:0] REG_PHYUPD_TO   = 16'h002C;

  localparam logic [15:0] REG_FSP_BASE    = 16'h0040;   // + 0x20 per set point
  localparam logic [15:0] FSP_STRIDE      = 16'h0020;
  localparam logic [15:0] FSP_RATE        = 16'h0000;
  localparam logic [15:0] FSP_TRAIN_CFG   = 16'h0004;
  localparam logic [15:0] FSP_EYE_CFG     = 16'h0008;
  localparam logic [15:0] FSP_GATE_CFG    = 16'h000C;
  localparam logic [15:0] FSP_STEP_LIMIT  = 16'h0010;
  localparam logic [15:0] FSP_UPD_CFG     = 16'h0014;
  localparam logic [15:0] FSP_TRACK_CFG   = 16'h0018;
  localparam logic [15:0] FSP_OSC_K       = 16'h001C;

  // Second per-set-point block
  localparam logic [15:0] REG_FSP2_BASE   = 16'h0140;   // + 0x10 per set point
  localparam logic [15:0] FSP2_STRIDE     = 16'h0010;
  localparam logic [15:0] FSP2_SCAN_CFG   = 16'h0000;
  localparam logic [15:0] FSP2_RD_VREF    = 16'h0004;
  localparam logic [15:0] FSP2_WR_VREF    = 16'h0008;
  localparam logic [15:0] FSP2_OSC_CFG    = 16'h000C;

  localparam logic [15:0] REG_SCRUB_CFG   = 16'h0030;

  localparam logic [15:0] REG_MRT_BASE    = 16'h0200;   // 32 entries
  localparam logic [15:0] REG_DFLT_BASE   = 16'h0300;   // + 0x40 per set point, 16 kinds
  localparam logic [15:0] REG_ACTIVE_BASE = 16'h1000;   // + 0x200 per channel
  localparam logic [15:0] REG_SHADOW_BASE = 16'h4000;   // + 0x1000 per channel, 0x200 per set point

  localparam logic [31:0] ID_VALUE        = 32'h4D52_5701;

  // ---------------------------------------------------------------------
  // DRIFT TRACKING
  // ---------------------------------------------------------------------
  localparam int unsigned OSC_COUNT_W     = 15;  // oscillator count, {MSB[6:0], LSB[7:0]}
  localparam int unsigned OSC_K_W         = 24;
  localparam int unsigned OSC_FRAC_W      = 8;   // fraction bits of a delay estimate
  localparam int unsigned OSC_EST_W       = OSC_K_W + OSC_FRAC_W;
  localparam int unsigned DRIFT_STEP_MAX  = 4;   // taps per lane and window

endpackage
