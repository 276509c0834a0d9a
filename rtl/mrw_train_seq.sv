// Training micro-sequencer with its step timer, probe timing and response routing.
module mrw_train_seq
  import mrw_pkg::*;
  import mrw_ucode_pkg::*;
#(
    parameter int unsigned NUM_CH       = 2,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned TAPS_PER_UI  = 64,
    parameter int unsigned NUM_UNITS    = 8 * LANES_PER_CH
) (
    input logic clk,
    input logic rst_n,

    input logic safe_eng_abort,
    input logic dfi_eng_job_start,
    input job_e dfi_eng_job,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tracking and later-step fields of the configuration are not used here
    input fsp_cfg_t regs_eng_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input mrt_entry_t regs_eng_mrt_rd_data,
    input trim_data_t drv_eng_trim_rd_data,

    // COMMANDS AND RESPONSES
    input  logic                cmd_req_ready,
    input  logic                cmd_rsp_valid,
    input  logic     [CH_W-1:0] cmd_rsp_ch,
    input  logic                cmd_rsp_last,
    output logic                eng_cmd_valid,
    output cmd_req_t            eng_cmd_req,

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
    output logic   [          8:0] seq_eye_coarse_step,
    output logic   [          7:0] seq_eye_min_run,
    output logic   [          7:0] seq_eye_points,
    output logic   [          2:0] seq_eye_passes,
    input  logic                   eye_seq_probe_valid,
    input  logic                   eye_seq_probe_uniform,
    /* verilator lint_off UNUSEDSIGNAL */
    // The gate step searches units 0 to L-1 only
    input  logic   [NUM_UNITS-1:0] eye_seq_probe_mask,
    input  delay_t [NUM_UNITS-1:0] eye_seq_probe_pos,
    input  logic   [NUM_UNITS-1:0] eye_seq_found,
    input  delay_t [NUM_UNITS-1:0] eye_seq_center,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   seq_eye_probe_ack,
    output logic                   seq_eye_pass_valid,
    output logic   [NUM_UNITS-1:0] seq_eye_pass,
    input  logic                   eye_seq_done,

    // PATTERN UNIT
    output logic                    seq_pat_clear,
    output logic                    seq_pat_load,
    output logic [             7:0] seq_pat_lo,
    output logic [             7:0] seq_pat_hi,
    output logic [             7:0] seq_pat_inv,
    output logic                    seq_pat_rsp_valid,
    output logic                    seq_pat_rsp_last,
    input  logic                    pat_seq_result_valid,
    input  logic [LANES_PER_CH-1:0] pat_seq_lane_pass,

    output logic [15:0] seq_eng_signature
);

  localparam int unsigned LANE_IDX_W = (LANES_PER_CH > 1) ? $clog2(LANES_PER_CH) : 1;
  localparam int unsigned LANE_CNT_W = $clog2(LANES_PER_CH + 1);
  localparam int unsigned STEP_CNT_W = 25;  // one above STEP_LIMIT, so the timer never wraps
  localparam int unsigned PASS_W = 3;

  typedef enum logic [3:0] {
    SEQ_IDLE       = 4'd0,
    SEQ_DECODE     = 4'd1,
    SEQ_TRD        = 4'd2,
    SEQ_MRT        = 4'd3,
    SEQ_CMD        = 4'd4,
    SEQ_WAIT       = 4'd5,
    SEQ_PR_WRITE   = 4'd6,
    SEQ_PR_SETTLE  = 4'd7,
    SEQ_PR_CMD     = 4'd8,
    SEQ_PR_COLLECT = 4'd9,
    SEQ_WB         = 4'd10
  } seq_state_e;

  // Every control register, cleared by reset and by the abort
  typedef struct packed {
    seq_state_e              state;
    uc_addr_t                pc;
    logic                    start_pending;  // start seen while a command drains
    job_e                    start_job;
    logic [CH_W-1:0]         ch;
    step_e                   step;
    logic                    step_active;
    logic [STEP_CNT_W-1:0]   step_count;
    logic [NUM_STEPS-1:0]    step_err;
    logic [LANE_CNT_W-1:0]   lane;
    logic [LANES_PER_CH-1:0] lane_left;
    logic                    rd_cap;
    logic [LANE_IDX_W-1:0]   rd_cap_lane;
    logic                    mrt_cap;
    logic [7:0]              wait_count;
    logic                    cmd_valid;
    cmd_req_t                cmd_req;
    logic [PASS_W-1:0]       cmd_count;
    logic [PASS_W-1:0]       result_count;
    logic                    probe_uniform;
    logic                    eye_done;       // done pulse seen since the start
    trim_wr_t                trim_wr;
    trim_rd_t                trim_rd;
    logic                    mrt_rd_valid;
    logic [MRT_IDX_W-1:0]    mrt_rd_idx;
    logic                    pat_load;
    logic                    pat_clear;
    logic                    eye_start;
    logic                    eye_clear;
    logic                    probe_ack;
    logic                    job_done;
    job_status_e             job_status;
    logic [CH_W-1:0]         timeout_ch;
  } seq_ctrl_t;

  seq_ctrl_t ctrl_q;
  seq_ctrl_t ctrl_d;

  logic [7:0] pat_lo_q;
  logic [7:0] pat_hi_q;
  logic [7:0] pat_inv_q;
  trim_data_t word_q;  // scratch word of OP_TRD_WORD
  trim_data_t [LANES_PER_CH-1:0] dflt_q;  // default per lane, from OP_TRD_LANES
  delay_t [LANES_PER_CH-1:0] probe_pos_q;

  logic pat_lo_en;
  logic pat_hi_en;
  logic pat_inv_en;
  logic word_en;
  logic [LANES_PER_CH-1:0] dflt_en;
  logic probe_en;

  uc_inst_t inst;
  logic cmd_accept;
  logic step_over;
  logic probe_rsp_open;
  logic pass_fwd;
  logic [LANE_IDX_W-1:0] write_lane;
  delay_t write_pos;
  logic wb_found;
  trim_data_t wb_data;
  logic [LANES_PER_CH-1:0] lane_left_next;
  logic [LANE_IDX_W-1:0] lane_idx;
  logic [LANE_IDX_W-1:0] last_rd_lane;
  logic job_request;
  job_e job_selected;
  logic [7:0] mrw_opcode;
  logic [LANES_PER_CH-1:0] lane_found;
  delay_t [LANES_PER_CH-1:0] lane_center;

  // DECODE FUNCTIONS
  function automatic logic [SLOT_W-1:0] lane_slot(input logic [LANE_IDX_W-1:0] lane,
                                                  input logic [4:0] offset);
    return {LANE_W'(lane), offset};
  endfunction

  assign inst = UCODE_ROM[ctrl_q.pc];
  assign lane_found = eye_seq_found[LANES_PER_CH-1:0];
  assign lane_center = eye_seq_center[LANES_PER_CH-1:0];
  assign cmd_accept = ctrl_q.cmd_valid && cmd_req_ready;
  assign step_over = ctrl_q.step_active && (ctrl_q.step_count > STEP_CNT_W'(regs_eng_cfg.step_limit));
  assign lane_idx = LANE_IDX_W'(ctrl_q.lane);
  assign last_rd_lane = (inst.op == OP_TRD_LANES) ? LANE_IDX_W'(LANES_PER_CH - 1) : '0;
  assign job_request = dfi_eng_job_start || ctrl_q.start_pending;
  assign job_selected = dfi_eng_job_start ? dfi_eng_job : ctrl_q.start_job;
  assign mrw_opcode = inst.vref ? {regs_eng_mrt_rd_data.opcode[7], word_q[6:0]}
                                : regs_eng_mrt_rd_data.opcode;

  // RESPONSE ROUTING
  assign probe_rsp_open = (ctrl_q.state == SEQ_PR_CMD) || (ctrl_q.state == SEQ_PR_COLLECT);
  assign seq_pat_rsp_valid = cmd_rsp_valid && (cmd_rsp_ch == ctrl_q.ch) && probe_rsp_open;
  assign seq_pat_rsp_last = cmd_rsp_last;
  assign pass_fwd = pat_seq_result_valid && probe_rsp_open &&
                    (ctrl_q.result_count != regs_eng_cfg.passes);
  assign seq_eye_pass_valid = pass_fwd;
  assign seq_eye_pass = NUM_UNITS'(pat_seq_lane_pass);

  // LOWEST LANE LEFT TO WRITE
  always_comb begin
    write_lane = '0;
    write_pos  = '0;
    for (int lane = LANES_PER_CH - 1; lane >= 0; lane--) begin
      if (ctrl_q.lane_left[lane]) begin
        write_lane = LANE_IDX_W'(lane);
        write_pos  = probe_pos_q[lane];
      end
    end
    lane_left_next = ctrl_q.lane_left & ~(LANES_PER_CH'(1) << write_lane);
  end

  // WRITE-BACK WORD OF THE CURRENT LANE
  always_comb begin
    wb_found = 1'b0;
    wb_data  = '0;
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      if (lane_idx == LANE_IDX_W'(lane)) begin
        wb_found = lane_found[lane];
        wb_data  = lane_found[lane] ? lane_center[lane] : dflt_q[lane];
      end
    end
  end

  // SEQUENCER
  always_comb begin
    ctrl_d = ctrl_q;
    ctrl_d.trim_wr = '0;
    ctrl_d.trim_rd = '0;
    ctrl_d.mrt_rd_valid = 1'b0;
    ctrl_d.mrt_rd_idx = '0;
    ctrl_d.pat_load = 1'b0;
    ctrl_d.pat_clear = 1'b0;
    ctrl_d.eye_start = 1'b0;
    ctrl_d.eye_clear = 1'b0;
    ctrl_d.probe_ack = 1'b0;
    ctrl_d.job_done = 1'b0;
    ctrl_d.rd_cap = ctrl_q.trim_rd.valid;
    ctrl_d.rd_cap_lane = LANE_IDX_W'(ctrl_q.trim_rd.slot[SLOT_W-1:5]);
    ctrl_d.mrt_cap = ctrl_q.mrt_rd_valid;
    pat_lo_en = 1'b0;
    pat_hi_en = 1'b0;
    pat_inv_en = 1'b0;
    word_en = 1'b0;
    dflt_en = '0;
    probe_en = 1'b0;

    // step timer
    if (ctrl_q.step_active) begin
      ctrl_d.step_count = ctrl_q.step_count + 1'b1;
    end

    // command register, payload held until taken
    if (cmd_accept) begin
      ctrl_d.cmd_valid = 1'b0;
    end
    if (pass_fwd) begin
      ctrl_d.result_count = ctrl_q.result_count + 1'b1;
    end
    if (eye_seq_done) begin
      ctrl_d.eye_done = 1'b1;
    end

    // a start seen while busy waits for the sequencer
    if (dfi_eng_job_start) begin
      ctrl_d.start_pending = 1'b1;
      ctrl_d.start_job = dfi_eng_job;
    end

    unique case (ctrl_q.state)
      SEQ_IDLE: begin
        if (job_request && !ctrl_q.cmd_valid) begin
          ctrl_d.start_pending = 1'b0;
          ctrl_d.start_job = JOB_NONE;
          ctrl_d.ch = '0;
          ctrl_d.step_err = '0;
          ctrl_d.eye_clear = 1'b1;
          ctrl_d.pat_clear = 1'b1;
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
        end
      end

      SEQ_DECODE: begin
        unique case (inst.op)
          OP_JOB_END: begin
            ctrl_d.job_done = 1'b1;
            ctrl_d.job_status = (ctrl_q.step_err != '0) ? JOB_STEP_ERR : JOB_OK;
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
          OP_TRD_LANES: begin
            ctrl_d.trim_rd = '{valid: 1'b1, ch: ctrl_q.ch, slot: lane_slot('0, inst.offset)};
            ctrl_d.lane = LANE_CNT_W'(1);
            ctrl_d.state = SEQ_TRD;
          end
          OP_TRD_WORD: begin
            ctrl_d.trim_rd = '{valid: 1'b1, ch: ctrl_q.ch, slot: lane_slot('0, inst.offset)};
            ctrl_d.lane = LANE_CNT_W'(LANES_PER_CH);
            ctrl_d.state = SEQ_TRD;
          end
          OP_MRW: begin
            ctrl_d.mrt_rd_valid = 1'b1;
            ctrl_d.mrt_rd_idx = inst.entry;
            ctrl_d.state = SEQ_MRT;
          end
          OP_PAT_LOAD: begin
            ctrl_d.pat_load = 1'b1;
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_EYE_START: begin
            ctrl_d.eye_start = 1'b1;
            ctrl_d.eye_done = 1'b0;
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          OP_EYE_WAIT: begin
            if (ctrl_q.eye_done || eye_seq_done) begin
              ctrl_d.pc = inst.target;
            end else if (eye_seq_probe_valid) begin
              probe_en = 1'b1;
              ctrl_d.probe_uniform = eye_seq_probe_uniform;
              ctrl_d.lane_left = eye_seq_probe_mask[LANES_PER_CH-1:0];
              ctrl_d.pc = ctrl_q.pc + 1'b1;
            end
          end
          OP_PROBE: begin
            ctrl_d.cmd_count = '0;
            ctrl_d.result_count = '0;
            ctrl_d.wait_count = regs_eng_cfg.settle;
            if (ctrl_q.probe_uniform) begin
              ctrl_d.trim_wr = '{
                  valid: 1'b1,
                  mode: TWR_CHANNEL,
                  ch: ctrl_q.ch,
                  slot: lane_slot('0, inst.offset),
                  data: probe_pos_q[0]
              };
              ctrl_d.state = SEQ_PR_SETTLE;
            end else if (ctrl_q.lane_left != '0) begin
              ctrl_d.state = SEQ_PR_WRITE;
            end else begin
              ctrl_d.state = SEQ_PR_SETTLE;
            end
          end
          OP_EYE_WB: begin
            ctrl_d.lane  = '0;
            ctrl_d.state = SEQ_WB;
          end
          OP_WAIT: begin
            ctrl_d.wait_count = regs_eng_cfg.settle;
            ctrl_d.state = SEQ_WAIT;
          end
          OP_TWR: begin
            ctrl_d.trim_wr = '{
                valid: 1'b1,
                mode: inst.mode,
                ch: ctrl_q.ch,
                slot: lane_slot('0, inst.offset),
                data: word_q
            };
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
          default: begin
            ctrl_d.pc = ctrl_q.pc + 1'b1;
          end
        endcase
      end

      // trim reads, one request a cycle, data in the cycle after the request
      SEQ_TRD: begin
        if (ctrl_q.lane < LANE_CNT_W'(LANES_PER_CH)) begin
          ctrl_d.trim_rd = '{valid: 1'b1, ch: ctrl_q.ch, slot: lane_slot(lane_idx, inst.offset)};
          ctrl_d.lane = ctrl_q.lane + 1'b1;
        end
        if (ctrl_q.rd_cap) begin
          if (inst.op == OP_TRD_LANES) begin
            dflt_en[ctrl_q.rd_cap_lane] = 1'b1;
          end else begin
            word_en = 1'b1;
          end
          if (ctrl_q.rd_cap_lane == last_rd_lane) begin
            ctrl_d.pc = ctrl_q.pc + 1'b1;
            ctrl_d.state = SEQ_DECODE;
          end
        end
      end

      SEQ_MRT: begin
        if (ctrl_q.mrt_cap) begin
          ctrl_d.cmd_valid = 1'b1;
          ctrl_d.cmd_req = '{
              ch: ctrl_q.ch,
              op: CMD_MRW,
              mr_addr: regs_eng_mrt_rd_data.addr,
              mr_opcode: mrw_opcode,
              last: 1'b1
          };
          pat_lo_en = (inst.pat == PAT_LO);
          pat_hi_en = (inst.pat == PAT_HI);
          pat_inv_en = (inst.pat == PAT_INV);
          ctrl_d.state = SEQ_CMD;
        end
      end

      SEQ_CMD: begin
        if (cmd_accept) begin
          ctrl_d.cmd_req = '0;
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end
      end

      SEQ_WAIT: begin
        if (ctrl_q.wait_count == '0) begin
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end else begin
          ctrl_d.wait_count = ctrl_q.wait_count - 1'b1;
        end
      end

      // PROBE
      SEQ_PR_WRITE: begin
        ctrl_d.trim_wr = '{
            valid: 1'b1,
            mode: TWR_WORD,
            ch: ctrl_q.ch,
            slot: lane_slot(write_lane, inst.offset),
            data: write_pos
        };
        ctrl_d.lane_left = lane_left_next;
        if (lane_left_next == '0) begin
          ctrl_d.state = SEQ_PR_SETTLE;
        end
      end

      SEQ_PR_SETTLE: begin
        if (ctrl_q.wait_count == '0) begin
          ctrl_d.cmd_valid = 1'b1;
          ctrl_d.cmd_req = '{
              ch: ctrl_q.ch,
              op: inst.cmd,
              mr_addr: '0,
              mr_opcode: '0,
              last: 1'b1
          };
          ctrl_d.probe_ack = 1'b1;
          ctrl_d.state = SEQ_PR_CMD;
        end else begin
          ctrl_d.wait_count = ctrl_q.wait_count - 1'b1;
        end
      end

      SEQ_PR_CMD: begin
        if (cmd_accept) begin
          ctrl_d.cmd_count = ctrl_q.cmd_count + 1'b1;
          if (ctrl_q.cmd_count + 1'b1 == regs_eng_cfg.passes) begin
            ctrl_d.cmd_req = '0;
            ctrl_d.state   = SEQ_PR_COLLECT;
          end else begin
            ctrl_d.cmd_valid = 1'b1;
          end
        end
      end

      SEQ_PR_COLLECT: begin
        if (ctrl_q.result_count == regs_eng_cfg.passes) begin
          ctrl_d.pc = ctrl_q.pc + 1'b1;
          ctrl_d.state = SEQ_DECODE;
        end
      end

      // centre of every found lane, default of the others
      SEQ_WB: begin
        ctrl_d.trim_wr = '{
            valid: 1'b1,
            mode: TWR_WORD,
            ch: ctrl_q.ch,
            slot: lane_slot(lane_idx, inst.offset),
            data: wb_data
        };
        if (!wb_found) begin
          ctrl_d.step_err[ctrl_q.step] = 1'b1;
        end
        ctrl_d.lane = ctrl_q.lane + 1'b1;
        if (ctrl_q.lane == LANE_CNT_W'(LANES_PER_CH - 1)) begin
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
      ctrl_d.cmd_valid = ctrl_q.cmd_valid && !cmd_accept;
      ctrl_d.trim_wr = '0;
      ctrl_d.trim_rd = '0;
      ctrl_d.mrt_rd_valid = 1'b0;
      ctrl_d.mrt_rd_idx = '0;
      ctrl_d.pat_load = 1'b0;
      ctrl_d.eye_start = 1'b0;
      ctrl_d.probe_ack = 1'b0;
      ctrl_d.eye_clear = 1'b1;
      ctrl_d.pat_clear = 1'b1;
      ctrl_d.job_done = 1'b1;
      ctrl_d.job_status = JOB_TIMEOUT;
      ctrl_d.timeout_ch = ctrl_q.ch;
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

  // DATAPATH REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pat_lo_q <= '0;
      pat_hi_q <= '0;
      pat_inv_q <= '0;
      word_q <= '0;
      dflt_q <= '0;
      probe_pos_q <= '0;
    end else if (safe_eng_abort) begin
      pat_lo_q <= '0;
      pat_hi_q <= '0;
      pat_inv_q <= '0;
      word_q <= '0;
      dflt_q <= '0;
      probe_pos_q <= '0;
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
      if (word_en) begin
        word_q <= drv_eng_trim_rd_data;
      end
      for (int lane = 0; lane < LANES_PER_CH; lane++) begin
        if (dflt_en[lane]) begin
          dflt_q[lane] <= drv_eng_trim_rd_data;
        end
      end
      if (probe_en) begin
        probe_pos_q <= eye_seq_probe_pos[LANES_PER_CH-1:0];
      end
    end
  end

  // OUTPUTS, idle from the first abort cycle
  assign eng_cmd_valid = ctrl_q.cmd_valid && !safe_eng_abort;
  assign eng_cmd_req = ctrl_q.cmd_req;
  assign eng_drv_trim_wr = safe_eng_abort ? '0 : ctrl_q.trim_wr;
  assign eng_drv_trim_rd = safe_eng_abort ? '0 : ctrl_q.trim_rd;
  assign eng_regs_mrt_rd_valid = ctrl_q.mrt_rd_valid && !safe_eng_abort;
  assign eng_regs_mrt_rd_idx = ctrl_q.mrt_rd_idx;
  assign eng_dfi_job_done = ctrl_q.job_done && !safe_eng_abort;
  assign eng_dfi_job_status = ctrl_q.job_status;
  assign eng_dfi_timeout_ch = ctrl_q.timeout_ch;
  assign eng_dfi_step_err = ctrl_q.step_err;

  assign seq_eye_clear = ctrl_q.eye_clear || safe_eng_abort;
  assign seq_eye_start = ctrl_q.eye_start && !safe_eng_abort;
  assign seq_eye_unit_en = NUM_UNITS'({LANES_PER_CH{1'b1}});
  assign seq_eye_range_start = regs_eng_cfg.gate_start;
  assign seq_eye_coarse_step = 9'(TAPS_PER_UI);
  assign seq_eye_min_run = regs_eng_cfg.min_run;
  assign seq_eye_points = regs_eng_cfg.gate_points;
  assign seq_eye_passes = regs_eng_cfg.passes;
  assign seq_eye_probe_ack = ctrl_q.probe_ack && !safe_eng_abort;

  assign seq_pat_clear = ctrl_q.pat_clear || safe_eng_abort;
  assign seq_pat_load = ctrl_q.pat_load && !safe_eng_abort;
  assign seq_pat_lo = pat_lo_q;
  assign seq_pat_hi = pat_hi_q;
  assign seq_pat_inv = pat_inv_q;

  // STATE SIGNATURE
  localparam int unsigned SIG_W = 16;
  localparam int unsigned CTRL_W = $bits(seq_ctrl_t);
  localparam int unsigned DATA_W = 3 * 8 + TRIM_DATA_W + LANES_PER_CH * 2 * TRIM_DATA_W;
  localparam int unsigned SIG_CHUNKS = (CTRL_W + DATA_W + SIG_W - 1) / SIG_W;

  logic [SIG_CHUNKS*SIG_W-1:0] state_bits;

  assign state_bits = (SIG_CHUNKS * SIG_W)'({
    ctrl_q, pat_lo_q, pat_hi_q, pat_inv_q, word_q, dflt_q, probe_pos_q
  });

  always_comb begin
    seq_eng_signature = '0;
    for (int chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      seq_eng_signature ^= state_bits[chunk*SIG_W+:SIG_W];
    end
  end

endmodule
