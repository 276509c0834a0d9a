// Sequencer control: program counter, states, step timer and the work of each microinstruction.
module mrw_seq_ctrl
  import mrw_pkg::*;
  import mrw_ucode_pkg::*;
#(
    parameter int unsigned NUM_CH       = 2,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned NUM_UNITS    = 8 * LANES_PER_CH,
    parameter int unsigned UNIT_IDX_W   = (NUM_UNITS > 1) ? $clog2(NUM_UNITS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                    safe_eng_abort,
    input logic                    dfi_eng_job_start,
    input job_e                    dfi_eng_job,
    input logic       [NUM_CH-1:0] dfi_eng_win_grant,
    /* verilator lint_off UNUSEDSIGNAL */
    input fsp_cfg_t                regs_eng_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input mrt_entry_t              regs_eng_mrt_rd_data,
    input logic                    cmd_rsp_valid,
    input logic       [  CH_W-1:0] cmd_rsp_ch,
    input logic                    cmd_rsp_last,

    // SEARCH AND DRIFT REQUESTS
    input logic                    eye_seq_probe_valid,
    input logic                    eye_seq_done,
    input logic                    vref_seq_point_valid,
    input logic [             6:0] vref_seq_code0,        // code of lane 0, the uniform one
    input logic [LANES_PER_CH-1:0] vref_seq_group_mask,
    input logic                    vref_seq_uniform,
    input logic [   NUM_UNITS-1:0] vref_seq_unit_en,
    input logic                    vref_seq_halve,
    input logic                    vref_seq_done,
    input logic                    drift_seq_osc_req,
    input logic [        CH_W-1:0] drift_seq_osc_ch,
    input logic                    drift_seq_osc_read,

    // ISSUE UNIT
    input  logic     issue_ctrl_cmd_taken,
    input  logic     issue_ctrl_cmd_busy,
    input  logic     issue_ctrl_probe_done,
    output trim_wr_t ctrl_issue_twr,
    output logic     ctrl_issue_cmd_valid,
    output cmd_req_t ctrl_issue_cmd,
    output logic     ctrl_issue_offer_en,
    output logic     ctrl_issue_cmd_drop,
    output logic     ctrl_issue_probe_start,

    // UNIT STORE AND OSCILLATOR CORRECTION
    input  trim_data_t                  units_ctrl_scratch,
    input  logic       [          14:0] units_ctrl_count,
    input  logic       [ NUM_UNITS-1:0] units_ctrl_walk_next,
    input  logic       [    SLOT_W-1:0] units_ctrl_walk_slot,
    input  trim_data_t                  units_ctrl_walk_data,
    input  logic                        units_ctrl_walk_miss,
    output logic                        ctrl_units_cap_valid,
    output logic       [UNIT_IDX_W-1:0] ctrl_units_cap_idx,
    output logic                        ctrl_units_scratch_load,
    output trim_data_t                  ctrl_units_scratch_data,
    output logic                        ctrl_units_count_lo,
    output logic                        ctrl_units_count_hi,
    output logic       [ NUM_UNITS-1:0] ctrl_units_walk_left,
    input  logic                        fix_ctrl_done,
    input  trim_wr_t                    fix_ctrl_twr,
    output logic                        ctrl_fix_start,

    // STATE SEEN BY THE SEQUENCER
    output uc_inst_t                    ctrl_seq_inst,
    output logic                        ctrl_seq_step_over,
    output logic        [     CH_W-1:0] ctrl_seq_ch,
    output step_e                       ctrl_seq_step,
    output trim_rd_t                    ctrl_seq_trim_rd,
    output logic                        ctrl_seq_mrt_rd_valid,
    output logic        [MRT_IDX_W-1:0] ctrl_seq_mrt_rd_idx,
    output logic                        ctrl_seq_job_done,
    output job_status_e                 ctrl_seq_job_status,
    output logic        [     CH_W-1:0] ctrl_seq_timeout_ch,
    output logic        [NUM_STEPS-1:0] ctrl_seq_step_err,
    output logic                        ctrl_seq_eye_clear,
    output logic                        ctrl_seq_eye_start,
    output logic        [NUM_UNITS-1:0] ctrl_seq_eye_unit_en,
    output logic                        ctrl_seq_eye_rescan,
    output logic                        ctrl_seq_eye_recenter,
    output logic                        ctrl_seq_eye_gate,
    output logic                        ctrl_seq_eye_grid_halve,
    output logic                        ctrl_seq_vref_clear,
    output logic                        ctrl_seq_vref_start,
    output logic                        ctrl_seq_vref_ack,
    output logic                        ctrl_seq_pat_clear,
    output logic                        ctrl_seq_pat_load,
    output logic        [          7:0] ctrl_seq_pat_lo,
    output logic        [          7:0] ctrl_seq_pat_hi,
    output logic        [          7:0] ctrl_seq_pat_inv,
    output logic                        ctrl_seq_osc_done,
    output logic                        ctrl_seq_track_on,
    output logic                        ctrl_seq_rsp_wait,
    output logic        [         15:0] ctrl_seq_signature
);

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

  seq_ctrl_t                  ctrl_q;
  seq_ctrl_t                  ctrl_d;

  logic      [           7:0] pat_lo_q;
  logic      [           7:0] pat_hi_q;
  logic      [           7:0] pat_inv_q;
  logic                       pat_lo_en;
  logic                       pat_hi_en;
  logic                       pat_inv_en;

  uc_inst_t                   inst;
  logic                       step_over;
  logic                       job_request;
  job_e                       job_selected;
  logic                       drift_match;  // the tracker still asks for this job
  logic                       drift_hold;  // a drift command waits for its window
  logic                       drift_quit;  // the oscillator job is given up
  logic                       win_grant;  // window open on the channel
  logic      [           7:0] mrw_opcode;
  logic      [UNIT_CNT_W-1:0] inst_unit_count;
  logic      [ NUM_UNITS-1:0] inst_unit_mask;

  assign inst = UCODE_ROM[ctrl_q.pc];
  assign step_over = ctrl_q.step_active &&
                     (ctrl_q.step_count > STEP_CNT_W'(regs_eng_cfg.step_limit));
  assign job_request = dfi_eng_job_start || ctrl_q.start_pending;
  assign job_selected = dfi_eng_job_start ? dfi_eng_job : ctrl_q.start_job;
  assign mrw_opcode = inst.vref ? {regs_eng_mrt_rd_data.opcode[7], units_ctrl_scratch[6:0]}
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
    ctrl_issue_twr = '0;
    ctrl_issue_cmd_valid = 1'b0;
    ctrl_issue_cmd = '0;
    ctrl_issue_probe_start = 1'b0;
    ctrl_fix_start = 1'b0;
    ctrl_units_scratch_load = 1'b0;
    ctrl_units_scratch_data = '0;
    ctrl_units_count_lo = 1'b0;
    ctrl_units_count_hi = 1'b0;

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
        if (job_request && !issue_ctrl_cmd_busy) begin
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
        end else if (drift_seq_osc_req && !issue_ctrl_cmd_busy) begin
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
          OP_STEP_BEGIN, OP_STEP_FIXED: begin
            if (regs_eng_cfg.step_en[inst.step] || (inst.op == OP_STEP_FIXED)) begin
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
              ctrl_issue_cmd_valid = 1'b1;
              ctrl_issue_cmd = '{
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
            ctrl_issue_probe_start = 1'b1;
            ctrl_d.state = SEQ_PROBE;
          end
          OP_EYE_WB, OP_VREF_WB: begin
            ctrl_d.walk_left = inst_unit_mask;
            ctrl_d.state = SEQ_WALK;
          end
          OP_FIX_START: begin
            ctrl_fix_start = 1'b1;
            ctrl_d.state   = SEQ_FIX;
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
            ctrl_issue_twr = '{
                valid: 1'b1,
                mode: inst.mode,
                ch: ctrl_q.ch,
                slot: unit_slot(UNITS_ONE, '0, inst.offset),
                data: units_ctrl_scratch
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
              ctrl_issue_twr = '{
                  valid: 1'b1,
                  mode: TWR_CHANNEL,
                  ch: ctrl_q.ch,
                  slot: unit_slot(UNITS_ONE, '0, inst.offset),
                  data: TRIM_DATA_W'(vref_seq_code0)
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
            ctrl_units_scratch_load = 1'b1;
            ctrl_units_scratch_data = TRIM_DATA_W'(vref_seq_code0);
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
            ctrl_units_scratch_load = 1'b1;
            ctrl_units_scratch_data = {1'b1, units_ctrl_count};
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
          ctrl_issue_cmd_valid = 1'b1;
          ctrl_issue_cmd = '{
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
        if (issue_ctrl_cmd_taken) begin
          if (inst.op == OP_MRR) begin
            ctrl_d.state = SEQ_RSP;
          end else begin
            ctrl_d.pc = ctrl_q.pc + 1'b1;
            ctrl_d.state = SEQ_DECODE;
          end
        end else if (ctrl_q.drift && !issue_ctrl_cmd_busy) begin
          ctrl_d.drift = 1'b0;
          ctrl_d.state = SEQ_IDLE;
        end
      end

      // one-beat MRR response of the channel
      SEQ_RSP: begin
        if (cmd_rsp_valid && (cmd_rsp_ch == ctrl_q.ch)) begin
          ctrl_units_count_lo = (inst.pat == PAT_LO);
          ctrl_units_count_hi = (inst.pat == PAT_HI);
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

      // moved write DQ words and cleared offsets of the correction
      SEQ_FIX: begin
        ctrl_issue_twr = fix_ctrl_twr;
        if (fix_ctrl_done) begin
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end
      end

      SEQ_PROBE: begin
        if (issue_ctrl_probe_done) begin
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end
      end

      // one word write a cycle, ascending unit order
      SEQ_WALK: begin
        ctrl_issue_twr = '{
            valid: 1'b1,
            mode: TWR_WORD,
            ch: ctrl_q.ch,
            slot: units_ctrl_walk_slot,
            data: units_ctrl_walk_data
        };
        if (units_ctrl_walk_miss) begin
          ctrl_d.step_err[ctrl_q.step] = 1'b1;
        end
        if (inst.op == OP_VREF_WB) begin
          ctrl_units_scratch_load = 1'b1;
          ctrl_units_scratch_data = units_ctrl_walk_data;
        end
        ctrl_d.walk_left = units_ctrl_walk_next;
        if (units_ctrl_walk_next == '0) begin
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
      ctrl_issue_twr = '0;
      ctrl_issue_cmd_valid = 1'b0;
      ctrl_issue_probe_start = 1'b0;
      ctrl_fix_start = 1'b0;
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

  // OUTPUTS
  assign ctrl_seq_inst = inst;
  assign ctrl_seq_step_over = step_over;
  assign ctrl_seq_ch = ctrl_q.ch;
  assign ctrl_seq_step = ctrl_q.step;
  assign ctrl_seq_trim_rd = ctrl_q.trim_rd;
  assign ctrl_seq_mrt_rd_valid = ctrl_q.mrt_rd_valid;
  assign ctrl_seq_mrt_rd_idx = ctrl_q.mrt_rd_idx;
  assign ctrl_seq_job_done = ctrl_q.job_done;
  assign ctrl_seq_job_status = ctrl_q.job_status;
  assign ctrl_seq_timeout_ch = ctrl_q.timeout_ch;
  assign ctrl_seq_step_err = ctrl_q.step_err;
  assign ctrl_units_cap_valid = ctrl_q.rd_cap && (ctrl_q.state == SEQ_TRD);
  assign ctrl_units_cap_idx = ctrl_q.rd_cap_unit;
  assign ctrl_units_walk_left = ctrl_q.walk_left;

  // search settings by kind
  assign ctrl_seq_eye_clear = ctrl_q.eye_clear;
  assign ctrl_seq_eye_start = ctrl_q.eye_start;
  assign ctrl_seq_eye_unit_en = ctrl_q.eye_unit_en;
  assign ctrl_seq_eye_rescan = (ctrl_q.eye_setting == EYE_SCAN);
  assign ctrl_seq_eye_recenter = (ctrl_q.eye_setting == EYE_RECENTER);
  assign ctrl_seq_eye_gate = (ctrl_q.eye_setting == EYE_GATE);
  assign ctrl_seq_eye_grid_halve = (ctrl_q.eye_setting == EYE_GRID) && ctrl_q.eye_halve;
  assign ctrl_seq_vref_clear = ctrl_q.vref_clear;
  assign ctrl_seq_vref_start = ctrl_q.vref_start;
  assign ctrl_seq_vref_ack = ctrl_q.vref_ack;
  assign ctrl_seq_pat_clear = ctrl_q.pat_clear;
  assign ctrl_seq_pat_load = ctrl_q.pat_load;
  assign ctrl_seq_pat_lo = pat_lo_q;
  assign ctrl_seq_pat_hi = pat_hi_q;
  assign ctrl_seq_pat_inv = pat_inv_q;
  assign ctrl_seq_osc_done = ctrl_q.osc_done;

  // A tracking command must first go on offer in a cycle in which its window is open, but it
  // is loaded one or more cycles earlier, so the grant of the offer cycle gates it. This is a
  // path from dfi_phyupd_ack and dfi_ctrlupd_req to cmd_req_valid. A command not yet on offer
  // when the job is given up is withdrawn.
  assign ctrl_issue_offer_en = !ctrl_q.drift || (win_grant && !drift_quit);
  assign ctrl_issue_cmd_drop = drift_quit && (ctrl_q.state == SEQ_CMD);

  // gate tracking handover of the closing pass
  assign ctrl_seq_track_on = (ctrl_q.state == SEQ_DECODE) && (inst.op == OP_TRACK_ON) &&
      !safe_eng_abort;
  assign ctrl_seq_rsp_wait = (ctrl_q.state == SEQ_RSP);

  // STATE SIGNATURE
  localparam int unsigned SIG_W = 16;
  localparam int unsigned CTRL_W = $bits(seq_ctrl_t);
  localparam int unsigned DATA_W = 3 * 8;
  localparam int unsigned SIG_CHUNKS = (CTRL_W + DATA_W + SIG_W - 1) / SIG_W;

  logic [SIG_CHUNKS*SIG_W-1:0] state_bits;

  assign state_bits = (SIG_CHUNKS * SIG_W)'({ctrl_q, pat_lo_q, pat_hi_q, pat_inv_q});

  always_comb begin
    ctrl_seq_signature = '0;
    for (int chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      ctrl_seq_signature ^= state_bits[chunk*SIG_W+:SIG_W];
    end
  end

endmodule
