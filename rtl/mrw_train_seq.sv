// Training micro-sequencer with its program ROM, step timer, write-backs and Vref grid control.
module mrw_train_seq
  import mrw_pkg::*;
  import mrw_ucode_pkg::*;
#(
    parameter int unsigned NUM_CH       = 2,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned TAPS_PER_UI  = 64,
    parameter int unsigned NUM_UNITS    = 8 * LANES_PER_CH,
    parameter int unsigned BEAT_W       = 64 * LANES_PER_CH
) (
    input logic clk,
    input logic rst_n,

    input logic                    safe_eng_abort,
    input logic                    dfi_eng_job_start,
    input job_e                    dfi_eng_job,
    input logic       [NUM_CH-1:0] dfi_eng_win_grant,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tracking fields of the configuration belong to the drift tracker
    input fsp_cfg_t                regs_eng_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input mrt_entry_t              regs_eng_mrt_rd_data,
    input trim_data_t              drv_eng_trim_rd_data,

    // COMMANDS AND RESPONSES
    input  logic                  cmd_req_ready,
    input  logic                  cmd_rsp_valid,
    input  logic     [  CH_W-1:0] cmd_rsp_ch,
    input  logic                  cmd_rsp_last,
    input  logic     [       7:0] cmd_rsp_byte,   // bits 7:0 of the beat, MRR value
    output logic                  eng_cmd_valid,
    output cmd_req_t              eng_cmd_req,
    output logic     [BEAT_W-1:0] eng_cmd_data,

    // TRIMS, MR TABLE AND JOB RESULT
    output trim_wr_t                    eng_drv_trim_wr,
    output trim_rd_t                    eng_drv_trim_rd,
    output logic                        eng_regs_mrt_rd_valid,
    output logic        [MRT_IDX_W-1:0] eng_regs_mrt_rd_idx,
    output logic                        eng_dfi_job_done,
    output job_status_e                 eng_dfi_job_status,
    output logic        [     CH_W-1:0] eng_dfi_timeout_ch,
    output logic        [NUM_STEPS-1:0] eng_dfi_step_err,

    // EYE SEARCH
    output logic                   seq_eye_clear,
    output logic                   seq_eye_start,
    output logic   [NUM_UNITS-1:0] seq_eye_unit_en,
    output delay_t                 seq_eye_range_start,
    output logic   [          9:0] seq_eye_coarse_step,
    output logic   [          7:0] seq_eye_min_run,
    output logic   [          7:0] seq_eye_points,
    output logic   [          2:0] seq_eye_passes,
    output logic                   seq_eye_rescan,
    output logic                   seq_eye_recenter,
    output delay_t [NUM_UNITS-1:0] seq_eye_center,
    input  logic                   eye_seq_probe_valid,
    input  logic                   eye_seq_probe_uniform,
    input  logic   [NUM_UNITS-1:0] eye_seq_probe_mask,
    input  delay_t [NUM_UNITS-1:0] eye_seq_probe_pos,
    output logic                   seq_eye_probe_ack,
    output logic                   seq_eye_pass_valid,
    output logic   [NUM_UNITS-1:0] seq_eye_pass,
    input  logic                   eye_seq_done,
    input  logic   [NUM_UNITS-1:0] eye_seq_found,
    input  delay_t [NUM_UNITS-1:0] eye_seq_center,
    input  delay_t [NUM_UNITS-1:0] eye_seq_left,

    // VREF SEARCH
    output logic                               seq_vref_clear,
    output logic                               seq_vref_start,
    output vref_grid_t                         seq_vref_grid,
    output logic                               seq_vref_per_lane,
    output logic       [LANES_PER_CH-1:0][6:0] seq_vref_dflt,
    input  logic                               vref_seq_point_valid,
    input  logic       [LANES_PER_CH-1:0][6:0] vref_seq_code,
    input  logic       [LANES_PER_CH-1:0]      vref_seq_group_mask,
    input  logic                               vref_seq_uniform,
    input  logic       [   NUM_UNITS-1:0]      vref_seq_unit_en,
    input  logic                               vref_seq_halve,
    output logic                               seq_vref_point_ack,
    input  logic                               vref_seq_done,
    input  logic       [LANES_PER_CH-1:0]      vref_seq_found,

    // PATTERN UNIT
    output logic                      seq_pat_clear,
    output logic                      seq_pat_load,
    output logic      [          7:0] seq_pat_lo,
    output logic      [          7:0] seq_pat_hi,
    output logic      [          7:0] seq_pat_inv,
    output pat_mode_e                 seq_pat_mode,
    output pattern_e                  seq_pat_pattern,
    output logic                      seq_pat_seed,
    output logic                      seq_pat_wr_next,
    input  logic      [   BEAT_W-1:0] pat_seq_wr_data,
    output logic                      seq_pat_rsp_valid,
    output logic                      seq_pat_rsp_last,
    input  logic                      pat_seq_result_valid,
    input  logic      [NUM_UNITS-1:0] pat_seq_unit_pass,

    // DRIFT TRACKER
    input  logic                          drift_seq_osc_req,
    input  logic       [        CH_W-1:0] drift_seq_osc_ch,
    input  logic                          drift_seq_osc_read,   // read job, else start job
    output logic                          seq_drift_osc_done,
    output logic       [ OSC_COUNT_W-1:0] seq_drift_osc_count,
    output trim_data_t                    seq_drift_osc_base,
    output trim_data_t [LANES_PER_CH-1:0] seq_drift_osc_ofs,
    output logic                          seq_drift_track_on,
    output logic       [        CH_W-1:0] seq_drift_track_ch,

    output logic [15:0] seq_eng_signature
);

  localparam int unsigned UNIT_IDX_W = (NUM_UNITS > 1) ? $clog2(NUM_UNITS) : 1;
  localparam int unsigned UNIT_CNT_W = $clog2(NUM_UNITS + 1);
  localparam int unsigned STEP_CNT_W = 25;  // one above STEP_LIMIT, so the timer never wraps
  localparam logic [NUM_UNITS-1:0] LANE_UNITS = NUM_UNITS'({LANES_PER_CH{1'b1}});

  typedef enum logic [3:0] {
    SEQ_IDLE   = 4'd0,
    SEQ_DECODE = 4'd1,
    SEQ_TRD    = 4'd2,
    SEQ_MRT    = 4'd3,
    SEQ_CMD    = 4'd4,
    SEQ_RSP    = 4'd5,
    SEQ_WAIT   = 4'd6,
    SEQ_PROBE  = 4'd7,
    SEQ_WALK   = 4'd8,
    SEQ_FIX    = 4'd9
  } seq_state_e;

  // Search settings handed to the eye search with its start
  typedef enum logic [1:0] {
    EYE_SCAN = 2'd0,  // R0 = 0, S = COARSE_STEP, N = SCAN_POINTS, rescans
    EYE_GATE = 2'd1,  // R0 = GATE_START, S = T, N = GATE_POINTS
    EYE_GRID = 2'd2,  // a 2D grid point, S' and N' when halved, no rescans
    EYE_RECENTER = 2'd3  // fine scans around the unit defaults, S = 2T
  } eye_setting_e;

  // Every control register, cleared by reset and by the abort
  typedef struct packed {
    seq_state_e            state;
    uc_addr_t              pc;
    logic                  start_pending;  // start seen while busy
    job_e                  start_job;
    logic                  drift;          // the job is an oscillator job of the tracker
    logic                  drift_read;     // oscillator read, else oscillator start
    logic [CH_W-1:0]       ch;
    step_e                 step;
    logic                  step_active;
    logic [STEP_CNT_W-1:0] step_count;
    logic [NUM_STEPS-1:0]  step_err;
    logic [UNIT_CNT_W-1:0] rd_next;        // next unit to read
    logic [UNIT_IDX_W-1:0] rd_unit;        // unit of the read on the bus
    logic                  rd_cap;         // read data this cycle
    logic [UNIT_IDX_W-1:0] rd_cap_unit;
    logic                  mrt_cap;
    logic [15:0]           wait_count;
    logic [NUM_UNITS-1:0]  walk_left;
    logic                  eye_done;       // done pulse seen since the start
    logic                  vref_done;
    eye_setting_e          eye_setting;
    logic                  eye_halve;
    logic [NUM_UNITS-1:0]  eye_unit_en;
    trim_rd_t              trim_rd;
    logic                  mrt_rd_valid;
    logic [MRT_IDX_W-1:0]  mrt_rd_idx;
    logic                  pat_load;
    logic                  pat_clear;
    logic                  eye_start;
    logic                  eye_clear;
    logic                  vref_start;
    logic                  vref_clear;
    logic                  vref_ack;
    logic                  job_done;
    job_status_e           job_status;
    logic [CH_W-1:0]       timeout_ch;
    logic                  osc_done;
  } seq_ctrl_t;

  seq_ctrl_t                     ctrl_q;
  seq_ctrl_t                     ctrl_d;

  logic       [             7:0] pat_lo_q;
  logic       [             7:0] pat_hi_q;
  logic       [             7:0] pat_inv_q;
  logic                          pat_lo_en;
  logic                          pat_hi_en;
  logic                          pat_inv_en;

  uc_inst_t                      inst;
  logic                          step_over;
  logic                          job_request;
  job_e                          job_selected;
  logic                          drift_match;  // the tracker still asks for this job
  logic                          drift_hold;  // a drift command waits for its window
  logic                          drift_quit;  // the oscillator job is given up
  logic                          win_grant;  // window open on the channel
  logic       [             7:0] mrw_opcode;
  logic       [  UNIT_CNT_W-1:0] inst_unit_count;
  logic       [   NUM_UNITS-1:0] inst_unit_mask;
  logic       [   NUM_UNITS-1:0] walk_left_next;
  trim_data_t                    walk_data;
  logic                          walk_miss;

  // requests to the issue unit and the unit store
  trim_wr_t                      issue_twr;
  logic                          issue_cmd_valid;
  cmd_req_t                      issue_cmd;
  logic                          issue_probe_start;
  logic                          issue_cmd_taken;
  logic                          issue_cmd_busy;
  logic                          issue_probe_done;
  logic       [            15:0] issue_signature;
  logic                          scratch_load;
  trim_data_t                    scratch_data;
  logic                          count_lo;
  logic                          count_hi;

  trim_data_t [   NUM_UNITS-1:0] unit_dflt;
  trim_data_t [LANES_PER_CH-1:0] vref_dflt;
  trim_data_t                    scratch;
  logic       [            14:0] osc_count;
  logic       [            15:0] units_signature;
  logic                          fix_start;
  logic                          fix_done;
  logic                          fix_apply;
  delay_t                        fix_word;
  logic       [            15:0] fix_signature;
  logic       [      SLOT_W-1:0] walk_slot;
  uc_walk_e                      walk_kind;
  delay_t                        fix_from;

  assign inst = UCODE_ROM[ctrl_q.pc];
  assign step_over = ctrl_q.step_active &&
                     (ctrl_q.step_count > STEP_CNT_W'(regs_eng_cfg.step_limit));
  assign job_request = dfi_eng_job_start || ctrl_q.start_pending;
  assign job_selected = dfi_eng_job_start ? dfi_eng_job : ctrl_q.start_job;
  assign mrw_opcode = inst.vref ? {regs_eng_mrt_rd_data.opcode[7], scratch[6:0]}
                                : regs_eng_mrt_rd_data.opcode;
  assign drift_match = drift_seq_osc_req && (drift_seq_osc_ch == ctrl_q.ch) &&
                       (drift_seq_osc_read == ctrl_q.drift_read);
  assign drift_quit = ctrl_q.drift && (!drift_match || job_request);
  assign drift_hold = ctrl_q.drift && !win_grant;

  always_comb begin
    win_grant = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ctrl_q.ch == CH_W'(ch)) begin
        win_grant = dfi_eng_win_grant[ch];
      end
    end
  end

  // UNITS OF THE INSTRUCTION
  always_comb begin
    unique case (inst.unit_set)
      UNITS_LANES: begin
        inst_unit_count = UNIT_CNT_W'(LANES_PER_CH);
        inst_unit_mask  = LANE_UNITS;
      end
      UNITS_BITS: begin
        inst_unit_count = UNIT_CNT_W'(NUM_UNITS);
        inst_unit_mask  = '1;
      end
      default: begin
        inst_unit_count = UNIT_CNT_W'(1);
        inst_unit_mask  = NUM_UNITS'(1);
      end
    endcase
  end

  // WORD OF THE WALK
  always_comb begin
    unique case (inst.op)
      OP_VREF_TWR: walk_kind = WALK_VREF_POINT;
      OP_VREF_WB:  walk_kind = WALK_VREF;
      OP_FIX_WB:   walk_kind = WALK_FIX;
      default:     walk_kind = WALK_EYE;
    endcase
  end

  // SEQUENCER
  always_comb begin
    ctrl_d = ctrl_q;
    ctrl_d.trim_rd = '0;
    ctrl_d.mrt_rd_valid = 1'b0;
    ctrl_d.mrt_rd_idx = '0;
    ctrl_d.pat_load = 1'b0;
    ctrl_d.pat_clear = 1'b0;
    ctrl_d.eye_start = 1'b0;
    ctrl_d.eye_clear = 1'b0;
    ctrl_d.vref_start = 1'b0;
    ctrl_d.vref_clear = 1'b0;
    ctrl_d.vref_ack = 1'b0;
    ctrl_d.job_done = 1'b0;
    ctrl_d.osc_done = 1'b0;
    ctrl_d.rd_cap = ctrl_q.trim_rd.valid;
    ctrl_d.rd_cap_unit = ctrl_q.rd_unit;
    ctrl_d.mrt_cap = ctrl_q.mrt_rd_valid;
    pat_lo_en = 1'b0;
    pat_hi_en = 1'b0;
    pat_inv_en = 1'b0;
    issue_twr = '0;
    issue_cmd_valid = 1'b0;
    issue_cmd = '0;
    issue_probe_start = 1'b0;
    fix_start = 1'b0;
    scratch_load = 1'b0;
    scratch_data = '0;
    count_lo = 1'b0;
    count_hi = 1'b0;

    // step timer
    if (ctrl_q.step_active) begin
      ctrl_d.step_count = ctrl_q.step_count + 1'b1;
    end

    if (eye_seq_done) begin
      ctrl_d.eye_done = 1'b1;
    end
    if (vref_seq_done) begin
      ctrl_d.vref_done = 1'b1;
    end

    // a start seen while busy waits for the sequencer
    if (dfi_eng_job_start) begin
      ctrl_d.start_pending = 1'b1;
      ctrl_d.start_job = dfi_eng_job;
    end

    unique case (ctrl_q.state)
      SEQ_IDLE: begin
        if (job_request && !issue_cmd_busy) begin
          ctrl_d.start_pending = 1'b0;
          ctrl_d.start_job = JOB_NONE;
          ctrl_d.drift = 1'b0;
          ctrl_d.drift_read = 1'b0;
          ctrl_d.ch = '0;
          ctrl_d.step_err = '0;
          ctrl_d.eye_clear = 1'b1;
          ctrl_d.pat_clear = 1'b1;
          ctrl_d.vref_clear = 1'b1;
          ctrl_d.state = SEQ_DECODE;
          unique case (job_selected)
            JOB_TRAIN:   ctrl_d.pc = L_TRAIN;
            JOB_RESTORE: ctrl_d.pc = L_RESTORE;
            default: begin
              ctrl_d.job_done = 1'b1;
              ctrl_d.job_status = JOB_OK;
              ctrl_d.state = SEQ_IDLE;
            end
          endcase
        end else if (drift_seq_osc_req && !issue_cmd_busy) begin
          ctrl_d.drift = 1'b1;
          ctrl_d.drift_read = drift_seq_osc_read;
          ctrl_d.ch = drift_seq_osc_ch;
          ctrl_d.pc = drift_seq_osc_read ? L_DRIFT_READ : L_DRIFT_START;
          ctrl_d.state = SEQ_DECODE;
        end
      end

      SEQ_DECODE: begin
        unique case (inst.op)
          OP_JOB_END: begin
            if (ctrl_q.drift) begin
              ctrl_d.osc_done = drift_match;
              ctrl_d.drift = 1'b0;
            end else begin
              ctrl_d.job_done   = 1'b1;
              ctrl_d.job_status = (ctrl_q.step_err != '0) ? JOB_STEP_ERR : JOB_OK;
            end
            ctrl_d.state = SEQ_IDLE;
          end
          OP_STEP_BEGIN: begin
            if (regs_eng_cfg.step_en[inst.step]) begin
              ctrl_d.step = inst.step;
              ctrl_d.step_active = 1'b1;
              ctrl_d.step_count = STEP_CNT_W'(1);
              ctrl_d.pc = ctrl_q.pc + 1'b1;
            end else begin
              ctrl_d.pc = inst.target;
            end
          end
          OP_STEP_END: begin
            ctrl_d.step_active = 1'b0;
            ctrl_d.step_count = '0;
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_CH_LOOP: begin
            if (ctrl_q.ch == CH_W'(NUM_CH - 1)) begin
              ctrl_d.pc = ctrl_q.pc + 1'b1;
            end else begin
              ctrl_d.ch = ctrl_q.ch + 1'b1;
              ctrl_d.pc = inst.target;
            end
          end
          OP_JMP: begin
            ctrl_d.pc = inst.target;
          end
          OP_TRD_UNITS, OP_TRD_WORD, OP_TRD_VREF: begin
            ctrl_d.trim_rd = '{
                valid: 1'b1,
                ch: ctrl_q.ch,
                slot: unit_slot(inst.unit_set, '0, inst.offset)
            };
            ctrl_d.rd_unit = '0;
            ctrl_d.rd_next = UNIT_CNT_W'(1);
            ctrl_d.state = SEQ_TRD;
          end
          OP_MRW, OP_MRR: begin
            if (drift_quit) begin
              ctrl_d.drift = 1'b0;
              ctrl_d.state = SEQ_IDLE;
            end else if (!drift_hold) begin
              ctrl_d.mrt_rd_valid = 1'b1;
              ctrl_d.mrt_rd_idx = inst.entry;
              ctrl_d.state = SEQ_MRT;
            end
          end
          OP_CMD: begin
            if (drift_quit) begin
              ctrl_d.drift = 1'b0;
              ctrl_d.state = SEQ_IDLE;
            end else if (!drift_hold) begin
              issue_cmd_valid = 1'b1;
              issue_cmd = '{
                  ch: ctrl_q.ch,
                  op: inst.cmd,
                  mr_addr: '0,
                  mr_opcode: '0,
                  last: 1'b1
              };
              ctrl_d.state = SEQ_CMD;
            end
          end
          OP_PAT_LOAD: begin
            ctrl_d.pat_load = 1'b1;
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_EYE_START: begin
            ctrl_d.eye_start = 1'b1;
            ctrl_d.eye_done = 1'b0;
            ctrl_d.eye_setting = (ctrl_q.step == STEP_GATE) ? EYE_GATE : EYE_SCAN;
            ctrl_d.eye_halve = 1'b0;
            ctrl_d.eye_unit_en = inst_unit_mask;
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_EYE_WAIT: begin
            if (ctrl_q.eye_done || eye_seq_done) begin
              ctrl_d.pc = inst.target;
            end else if (eye_seq_probe_valid) begin
              ctrl_d.pc = ctrl_q.pc + 1'b1;
            end
          end
          OP_PROBE: begin
            issue_probe_start = 1'b1;
            ctrl_d.state = SEQ_PROBE;
          end
          OP_EYE_WB, OP_VREF_WB: begin
            ctrl_d.walk_left = inst_unit_mask;
            ctrl_d.state = SEQ_WALK;
          end
          OP_FIX_WB: begin
            if (fix_apply) begin
              ctrl_d.walk_left = inst_unit_mask;
              ctrl_d.state = SEQ_WALK;
            end else begin
              ctrl_d.pc = ctrl_q.pc + 1'b1;
            end
          end
          OP_FIX_START: begin
            fix_start = 1'b1;
            ctrl_d.state = SEQ_FIX;
          end
          OP_CH_FIRST: begin
            ctrl_d.ch = '0;
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_TRACK_ON: begin
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_EYE_RECENTER: begin
            ctrl_d.eye_start = 1'b1;
            ctrl_d.eye_done = 1'b0;
            ctrl_d.eye_setting = EYE_RECENTER;
            ctrl_d.eye_halve = 1'b0;
            ctrl_d.eye_unit_en = inst_unit_mask;
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_WAIT: begin
            ctrl_d.wait_count = (inst.wait_for == WAIT_OSC) ? regs_eng_cfg.osc_runtime
                                                            : 16'(regs_eng_cfg.settle);
            ctrl_d.state = SEQ_WAIT;
          end
          OP_TWR: begin
            issue_twr = '{
                valid: 1'b1,
                mode: inst.mode,
                ch: ctrl_q.ch,
                slot: unit_slot(UNITS_ONE, '0, inst.offset),
                data: scratch
            };
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_VREF_START: begin
            ctrl_d.vref_start = 1'b1;
            ctrl_d.vref_done = 1'b0;
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_VREF_WAIT: begin
            if (ctrl_q.vref_done || vref_seq_done) begin
              ctrl_d.pc = inst.target;
            end else if (vref_seq_point_valid) begin
              ctrl_d.pc = ctrl_q.pc + 1'b1;
            end
          end
          OP_VREF_TWR: begin
            if (vref_seq_uniform) begin
              issue_twr = '{
                  valid: 1'b1,
                  mode: TWR_CHANNEL,
                  ch: ctrl_q.ch,
                  slot: unit_slot(UNITS_ONE, '0, inst.offset),
                  data: TRIM_DATA_W'(vref_seq_code[0])
              };
              ctrl_d.pc = ctrl_q.pc + 1'b1;
            end else if (vref_seq_group_mask != '0) begin
              ctrl_d.walk_left = NUM_UNITS'(vref_seq_group_mask);
              ctrl_d.state = SEQ_WALK;
            end else begin
              ctrl_d.pc = ctrl_q.pc + 1'b1;
            end
          end
          OP_VREF_CODE: begin
            scratch_load = 1'b1;
            scratch_data = TRIM_DATA_W'(vref_seq_code[0]);
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_VREF_ACK: begin
            ctrl_d.vref_ack = 1'b1;
            ctrl_d.eye_start = 1'b1;
            ctrl_d.eye_done = 1'b0;
            ctrl_d.eye_setting = EYE_GRID;
            ctrl_d.eye_halve = vref_seq_halve;
            ctrl_d.eye_unit_en = vref_seq_unit_en;
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_OSC_WORD: begin
            scratch_load = 1'b1;
            scratch_data = {1'b1, osc_count};
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          default: begin
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
        endcase
      end

      // trim reads, one request a cycle, data in the cycle after the request
      SEQ_TRD: begin
        if (ctrl_q.rd_next < inst_unit_count) begin
          ctrl_d.trim_rd = '{
              valid: 1'b1,
              ch: ctrl_q.ch,
              slot: unit_slot(inst.unit_set, 5'(ctrl_q.rd_next), inst.offset)
          };
          ctrl_d.rd_unit = UNIT_IDX_W'(ctrl_q.rd_next);
          ctrl_d.rd_next = ctrl_q.rd_next + 1'b1;
        end
        if (ctrl_q.rd_cap && (UNIT_CNT_W'(ctrl_q.rd_cap_unit) == inst_unit_count - 1'b1)) begin
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end
      end

      SEQ_MRT: begin
        if (drift_quit) begin
          ctrl_d.drift = 1'b0;
          ctrl_d.state = SEQ_IDLE;
        end else if (ctrl_q.mrt_cap) begin
          issue_cmd_valid = 1'b1;
          issue_cmd = '{
              ch: ctrl_q.ch,
              op: (inst.op == OP_MRR) ? CMD_MRR : CMD_MRW,
              mr_addr: regs_eng_mrt_rd_data.addr,
              mr_opcode: (inst.op == OP_MRR) ? 8'h00 : mrw_opcode,
              last: 1'b1
          };
          pat_lo_en = (inst.op == OP_MRW) && (inst.pat == PAT_LO);
          pat_hi_en = (inst.op == OP_MRW) && (inst.pat == PAT_HI);
          pat_inv_en = (inst.op == OP_MRW) && (inst.pat == PAT_INV);
          ctrl_d.state = SEQ_CMD;
        end
      end

      SEQ_CMD: begin
        if (issue_cmd_taken) begin
          if (inst.op == OP_MRR) begin
            ctrl_d.state = SEQ_RSP;
          end else begin
            ctrl_d.pc = ctrl_q.pc + 1'b1;
            ctrl_d.state = SEQ_DECODE;
          end
        end
      end

      // one-beat MRR response of the channel
      SEQ_RSP: begin
        if (cmd_rsp_valid && (cmd_rsp_ch == ctrl_q.ch)) begin
          count_lo = (inst.pat == PAT_LO);
          count_hi = (inst.pat == PAT_HI);
          if (cmd_rsp_last) begin
            ctrl_d.pc = ctrl_q.pc + 1'b1;
            ctrl_d.state = SEQ_DECODE;
          end
        end
      end

      SEQ_WAIT: begin
        if (drift_quit) begin
          ctrl_d.drift = 1'b0;
          ctrl_d.state = SEQ_IDLE;
        end else if (ctrl_q.wait_count == '0) begin
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end else begin
          ctrl_d.wait_count = ctrl_q.wait_count - 1'b1;
        end
      end

      SEQ_FIX: begin
        if (fix_done) begin
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end
      end

      SEQ_PROBE: begin
        if (issue_probe_done) begin
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end
      end

      // one word write a cycle, ascending unit order
      SEQ_WALK: begin
        issue_twr = '{
            valid: 1'b1,
            mode: TWR_WORD,
            ch: ctrl_q.ch,
            slot: walk_slot,
            data: walk_data
        };
        if (walk_miss) begin
          ctrl_d.step_err[ctrl_q.step] = 1'b1;
        end
        if (inst.op == OP_VREF_WB) begin
          scratch_load = 1'b1;
          scratch_data = walk_data;
        end
        ctrl_d.walk_left = walk_left_next;
        if (walk_left_next == '0) begin
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end
      end

      default: begin
        ctrl_d.state = SEQ_IDLE;
      end
    endcase

    // Step limit. The job ends at once and responses still on their way are
    // dropped, but an offered command stays valid until it is taken.
    if (step_over) begin
      ctrl_d.state = SEQ_IDLE;
      ctrl_d.step_active = 1'b0;
      ctrl_d.step_count = '0;
      ctrl_d.trim_rd = '0;
      ctrl_d.mrt_rd_valid = 1'b0;
      ctrl_d.mrt_rd_idx = '0;
      ctrl_d.pat_load = 1'b0;
      ctrl_d.eye_start = 1'b0;
      ctrl_d.vref_start = 1'b0;
      ctrl_d.vref_ack = 1'b0;
      ctrl_d.eye_clear = 1'b1;
      ctrl_d.pat_clear = 1'b1;
      ctrl_d.vref_clear = 1'b1;
      ctrl_d.job_done = 1'b1;
      ctrl_d.job_status = JOB_TIMEOUT;
      ctrl_d.timeout_ch = ctrl_q.ch;
      issue_twr = '0;
      issue_cmd_valid = 1'b0;
      issue_probe_start = 1'b0;
      fix_start = 1'b0;
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else if (safe_eng_abort) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= ctrl_d;
    end
  end

  // CALIBRATION PATTERN BYTES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pat_lo_q  <= '0;
      pat_hi_q  <= '0;
      pat_inv_q <= '0;
    end else if (safe_eng_abort) begin
      pat_lo_q  <= '0;
      pat_hi_q  <= '0;
      pat_inv_q <= '0;
    end else begin
      if (pat_lo_en) begin
        pat_lo_q <= regs_eng_mrt_rd_data.opcode;
      end
      if (pat_hi_en) begin
        pat_hi_q <= regs_eng_mrt_rd_data.opcode;
      end
      if (pat_inv_en) begin
        pat_inv_q <= regs_eng_mrt_rd_data.opcode;
      end
    end
  end

  // PROBE AND COMMAND ISSUE
  mrw_seq_issue #(
      .LANES_PER_CH(LANES_PER_CH),
      .NUM_UNITS   (NUM_UNITS),
      .BEAT_W      (BEAT_W)
  ) u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .safe_eng_abort        (safe_eng_abort),
      .seq_issue_stop        (step_over),
      .seq_issue_ch          (ctrl_q.ch),
      .seq_issue_settle      (regs_eng_cfg.settle),
      .seq_issue_passes      (regs_eng_cfg.passes),
      .seq_issue_twr         (issue_twr),
      .seq_issue_cmd_valid   (issue_cmd_valid),
      .seq_issue_cmd         (issue_cmd),
      .seq_issue_probe_start (issue_probe_start),
      .seq_issue_probe_cmd   (inst.cmd),
      .seq_issue_probe_units (inst.unit_set),
      .seq_issue_probe_offset(inst.offset),
      .issue_seq_cmd_taken   (issue_cmd_taken),
      .issue_seq_cmd_busy    (issue_cmd_busy),
      .issue_seq_probe_done  (issue_probe_done),
      .eye_seq_probe_uniform (eye_seq_probe_uniform),
      .eye_seq_probe_mask    (eye_seq_probe_mask),
      .eye_seq_probe_pos     (eye_seq_probe_pos),
      .seq_eye_probe_ack     (seq_eye_probe_ack),
      .seq_eye_pass_valid    (seq_eye_pass_valid),
      .seq_eye_pass          (seq_eye_pass),
      .seq_pat_seed          (seq_pat_seed),
      .seq_pat_wr_next       (seq_pat_wr_next),
      .pat_seq_wr_data       (pat_seq_wr_data),
      .seq_pat_rsp_valid     (seq_pat_rsp_valid),
      .seq_pat_rsp_last      (seq_pat_rsp_last),
      .pat_seq_result_valid  (pat_seq_result_valid),
      .pat_seq_unit_pass     (pat_seq_unit_pass),
      .cmd_req_ready         (cmd_req_ready),
      .cmd_rsp_valid         (cmd_rsp_valid),
      .cmd_rsp_ch            (cmd_rsp_ch),
      .cmd_rsp_last          (cmd_rsp_last),
      .eng_cmd_valid         (eng_cmd_valid),
      .eng_cmd_req           (eng_cmd_req),
      .eng_cmd_data          (eng_cmd_data),
      .eng_drv_trim_wr       (eng_drv_trim_wr),
      .issue_seq_signature   (issue_signature)
  );

  // UNIT DEFAULTS, SCRATCH WORD AND COUNT
  logic cap_valid;
  uc_dst_e cap_dst;

  assign cap_valid = ctrl_q.rd_cap && (ctrl_q.state == SEQ_TRD);
  assign cap_dst = (inst.op == OP_TRD_WORD) ? DST_SCRATCH :
                   (inst.op == OP_TRD_VREF) ? DST_VREF : DST_UNIT;

  mrw_seq_units #(
      .LANES_PER_CH(LANES_PER_CH),
      .NUM_UNITS   (NUM_UNITS)
  ) u_units (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .safe_eng_abort        (safe_eng_abort),
      .seq_units_cap_valid   (cap_valid),
      .seq_units_cap_dst     (cap_dst),
      .seq_units_cap_idx     (ctrl_q.rd_cap_unit),
      .drv_eng_trim_rd_data  (drv_eng_trim_rd_data),
      .seq_units_scratch_load(scratch_load),
      .seq_units_scratch_data(scratch_data),
      .seq_units_count_lo    (count_lo),
      .seq_units_count_hi    (count_hi),
      .seq_units_count_byte  (cmd_rsp_byte),
      .units_seq_dflt        (unit_dflt),
      .units_seq_vref_dflt   (vref_dflt),
      .units_seq_scratch     (scratch),
      .units_seq_count       (osc_count),
      .seq_units_walk_left   (ctrl_q.walk_left),
      .seq_units_walk_kind   (walk_kind),
      .seq_units_walk_set    (inst.unit_set),
      .seq_units_walk_offset (inst.offset),
      .seq_units_walk_edge   (inst.left_edge),
      .eye_seq_found         (eye_seq_found),
      .eye_seq_center        (eye_seq_center),
      .eye_seq_left          (eye_seq_left),
      .vref_seq_found        (vref_seq_found),
      .vref_seq_code         (vref_seq_code),
      .fix_seq_word          (fix_word),
      .units_seq_walk_next   (walk_left_next),
      .units_seq_walk_slot   (walk_slot),
      .units_seq_walk_data   (walk_data),
      .units_seq_walk_miss   (walk_miss),
      .units_seq_fix_from    (fix_from),
      .units_seq_signature   (units_signature)
  );

  // OSCILLATOR CORRECTION OF THE CLOSING PASS
  mrw_seq_osc_fix #(
      .TAPS_PER_UI(TAPS_PER_UI)
  ) u_osc_fix (
      .clk              (clk),
      .rst_n            (rst_n),
      .safe_eng_abort   (safe_eng_abort),
      .seq_fix_clear    (step_over),
      .seq_fix_start    (fix_start),
      .seq_fix_k        (regs_eng_cfg.osc_k),
      .seq_fix_count    (osc_count),
      .seq_fix_base     (scratch),
      .seq_fix_window   (regs_eng_cfg.osc_window),
      .fix_seq_done     (fix_done),
      .fix_seq_apply    (fix_apply),
      .seq_fix_word     (fix_from),
      .fix_seq_word     (fix_word),
      .fix_seq_signature(fix_signature)
  );

  // OUTPUTS, idle from the first abort cycle
  assign eng_drv_trim_rd = safe_eng_abort ? '0 : ctrl_q.trim_rd;
  assign eng_regs_mrt_rd_valid = ctrl_q.mrt_rd_valid && !safe_eng_abort;
  assign eng_regs_mrt_rd_idx = ctrl_q.mrt_rd_idx;
  assign eng_dfi_job_done = ctrl_q.job_done && !safe_eng_abort;
  assign eng_dfi_job_status = ctrl_q.job_status;
  assign eng_dfi_timeout_ch = ctrl_q.timeout_ch;
  assign eng_dfi_step_err = ctrl_q.step_err;

  // eye search settings, sampled with the start
  assign seq_eye_clear = ctrl_q.eye_clear || safe_eng_abort;
  assign seq_eye_start = ctrl_q.eye_start && !safe_eng_abort;
  assign seq_eye_unit_en = ctrl_q.eye_unit_en;
  assign seq_eye_min_run = regs_eng_cfg.min_run;
  assign seq_eye_passes = regs_eng_cfg.passes;
  assign seq_eye_rescan = (ctrl_q.eye_setting == EYE_SCAN);
  assign seq_eye_recenter = (ctrl_q.eye_setting == EYE_RECENTER);

  always_comb begin
    seq_eye_center = '0;
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      seq_eye_center[lane] = unit_dflt[lane];
    end
  end

  // The re-centre scans two UI either side, because a gate window can be 2T wide.
  always_comb begin
    seq_eye_range_start = '0;
    seq_eye_coarse_step = 10'(regs_eng_cfg.coarse_step);
    seq_eye_points = regs_eng_cfg.scan_points;
    if (ctrl_q.eye_setting inside {EYE_GATE, EYE_RECENTER}) begin
      seq_eye_range_start = regs_eng_cfg.gate_start;
      seq_eye_coarse_step = (ctrl_q.eye_setting == EYE_RECENTER) ? 10'(2 * TAPS_PER_UI) :
                                                                   10'(TAPS_PER_UI);
      seq_eye_points = regs_eng_cfg.gate_points;
    end else if ((ctrl_q.eye_setting == EYE_GRID) && ctrl_q.eye_halve) begin
      seq_eye_coarse_step = (regs_eng_cfg.coarse_step > 8'd1) ?
                            10'(regs_eng_cfg.coarse_step[7:1]) : 10'd1;
      seq_eye_points = (regs_eng_cfg.scan_points > 8'd127) ?
                       8'd255 : {regs_eng_cfg.scan_points[6:0], 1'b0} - 8'd1;
    end
  end

  // Vref search
  assign seq_vref_clear = ctrl_q.vref_clear || safe_eng_abort;
  assign seq_vref_start = ctrl_q.vref_start && !safe_eng_abort;
  assign seq_vref_point_ack = ctrl_q.vref_ack && !safe_eng_abort;
  assign seq_vref_per_lane = (ctrl_q.step == STEP_RD_2D);
  assign seq_vref_grid = (ctrl_q.step == STEP_RD_2D) ? regs_eng_cfg.rd_vref : regs_eng_cfg.wr_vref;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      seq_vref_dflt[lane] = vref_dflt[lane][6:0];
    end
  end

  // pattern unit
  assign seq_pat_clear = ctrl_q.pat_clear || safe_eng_abort;
  assign seq_pat_load = ctrl_q.pat_load && !safe_eng_abort;
  assign seq_pat_lo = pat_lo_q;
  assign seq_pat_hi = pat_hi_q;
  assign seq_pat_inv = pat_inv_q;
  assign seq_pat_pattern = regs_eng_cfg.pattern;

  // The closing pass re-centres the gate inside the OSC step
  always_comb begin
    unique case ((ctrl_q.eye_setting == EYE_RECENTER) ? STEP_GATE : ctrl_q.step)
      STEP_CA:                seq_pat_mode = PM_CBT;
      STEP_WL:                seq_pat_mode = PM_WL;
      STEP_GATE:              seq_pat_mode = PM_CAL_LANE;
      STEP_WR_DQ, STEP_WR_2D: seq_pat_mode = PM_FIFO;
      default:                seq_pat_mode = PM_CAL_DQ;
    endcase
  end

  // drift measurement
  assign seq_drift_osc_done  = ctrl_q.osc_done && !safe_eng_abort;
  assign seq_drift_osc_count = osc_count;
  assign seq_drift_osc_base  = scratch;
  assign seq_drift_osc_ofs   = unit_dflt[LANES_PER_CH-1:0];

  // gate tracking handover of the closing pass
  logic track_decode;

  assign track_decode = (ctrl_q.state == SEQ_DECODE) && (inst.op == OP_TRACK_ON);
  assign seq_drift_track_on = track_decode && !safe_eng_abort;
  assign seq_drift_track_ch = ctrl_q.ch;

  // STATE SIGNATURE
  localparam int unsigned SIG_W = 16;
  localparam int unsigned CTRL_W = $bits(seq_ctrl_t);
  localparam int unsigned DATA_W = 3 * 8;
  localparam int unsigned SIG_CHUNKS = (CTRL_W + DATA_W + SIG_W - 1) / SIG_W;

  logic [SIG_CHUNKS*SIG_W-1:0] state_bits;
  logic [SIG_W-1:0] core_signature;

  assign state_bits = (SIG_CHUNKS * SIG_W)'({ctrl_q, pat_lo_q, pat_hi_q, pat_inv_q});

  always_comb begin
    core_signature = '0;
    for (int chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      core_signature ^= state_bits[chunk*SIG_W+:SIG_W];
    end
  end

  assign seq_eng_signature = core_signature ^ issue_signature ^ units_signature ^ fix_signature;

endmodule
