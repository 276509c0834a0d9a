// Training micro-sequencer: control unit, probe issue, unit store, oscillator fix and search settings.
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
    output logic                   seq_eye_first_run,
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
    output logic                          seq_drift_cmd_busy,

    output logic [15:0] seq_eng_signature
);

  localparam int unsigned UNIT_IDX_W = (NUM_UNITS > 1) ? $clog2(NUM_UNITS) : 1;

  // state of the control unit
  /* verilator lint_off UNUSEDSIGNAL */
  // fields of the instruction that the units take
  uc_inst_t                       inst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           step_over;
  logic        [        CH_W-1:0] ctrl_ch;
  step_e                          ctrl_step;
  trim_rd_t                       ctrl_trim_rd;
  logic                           ctrl_mrt_rd_valid;
  logic        [   MRT_IDX_W-1:0] ctrl_mrt_rd_idx;
  logic                           ctrl_job_done;
  job_status_e                    ctrl_job_status;
  logic        [        CH_W-1:0] ctrl_timeout_ch;
  logic        [   NUM_STEPS-1:0] ctrl_step_err;
  logic                           ctrl_eye_clear;
  logic                           ctrl_eye_start;
  logic        [   NUM_UNITS-1:0] ctrl_eye_unit_en;
  logic                           ctrl_eye_rescan;
  logic                           ctrl_eye_recenter;
  logic                           ctrl_eye_gate;
  logic                           ctrl_eye_grid_halve;
  logic                           ctrl_vref_clear;
  logic                           ctrl_vref_start;
  logic                           ctrl_vref_ack;
  logic                           ctrl_pat_clear;
  logic                           ctrl_pat_load;
  logic        [             7:0] ctrl_pat_lo;
  logic        [             7:0] ctrl_pat_hi;
  logic        [             7:0] ctrl_pat_inv;
  logic                           ctrl_osc_done;
  logic                           ctrl_track_on;
  logic                           ctrl_rsp_wait;
  logic        [            15:0] ctrl_signature;

  // requests to the issue unit and the unit store
  trim_wr_t                       issue_twr;
  logic                           issue_cmd_valid;
  cmd_req_t                       issue_cmd;
  logic                           issue_offer_en;
  logic                           issue_cmd_drop;
  logic                           issue_probe_start;
  logic                           issue_cmd_taken;
  logic                           issue_cmd_busy;
  logic                           issue_probe_done;
  logic        [            15:0] issue_signature;
  logic                           cap_valid;
  logic        [  UNIT_IDX_W-1:0] cap_idx;
  uc_dst_e                        cap_dst;
  logic                           scratch_load;
  trim_data_t                     scratch_data;
  logic                           count_lo;
  logic                           count_hi;
  logic        [   NUM_UNITS-1:0] walk_left;
  logic        [   NUM_UNITS-1:0] walk_left_next;
  trim_data_t                     walk_data;
  logic                           walk_miss;
  logic        [      SLOT_W-1:0] walk_slot;
  uc_walk_e                       walk_kind;

  trim_data_t  [   NUM_UNITS-1:0] unit_dflt;
  trim_data_t  [LANES_PER_CH-1:0] vref_dflt;
  trim_data_t                     scratch;
  logic        [            14:0] osc_count;
  logic        [            15:0] units_signature;
  logic                           fix_start;
  logic                           fix_done;
  trim_wr_t                       fix_twr;
  logic        [            15:0] fix_signature;

  // MICROPROGRAM CONTROL
  mrw_seq_ctrl #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .NUM_UNITS   (NUM_UNITS)
  ) u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .safe_eng_abort         (safe_eng_abort),
      .dfi_eng_job_start      (dfi_eng_job_start),
      .dfi_eng_job            (dfi_eng_job),
      .dfi_eng_win_grant      (dfi_eng_win_grant),
      .regs_eng_cfg           (regs_eng_cfg),
      .regs_eng_mrt_rd_data   (regs_eng_mrt_rd_data),
      .cmd_rsp_valid          (cmd_rsp_valid),
      .cmd_rsp_ch             (cmd_rsp_ch),
      .cmd_rsp_last           (cmd_rsp_last),
      .eye_seq_probe_valid    (eye_seq_probe_valid),
      .eye_seq_done           (eye_seq_done),
      .vref_seq_point_valid   (vref_seq_point_valid),
      .vref_seq_code0         (vref_seq_code[0]),
      .vref_seq_group_mask    (vref_seq_group_mask),
      .vref_seq_uniform       (vref_seq_uniform),
      .vref_seq_unit_en       (vref_seq_unit_en),
      .vref_seq_halve         (vref_seq_halve),
      .vref_seq_done          (vref_seq_done),
      .drift_seq_osc_req      (drift_seq_osc_req),
      .drift_seq_osc_ch       (drift_seq_osc_ch),
      .drift_seq_osc_read     (drift_seq_osc_read),
      .issue_ctrl_cmd_taken   (issue_cmd_taken),
      .issue_ctrl_cmd_busy    (issue_cmd_busy),
      .issue_ctrl_probe_done  (issue_probe_done),
      .ctrl_issue_twr         (issue_twr),
      .ctrl_issue_cmd_valid   (issue_cmd_valid),
      .ctrl_issue_cmd         (issue_cmd),
      .ctrl_issue_offer_en    (issue_offer_en),
      .ctrl_issue_cmd_drop    (issue_cmd_drop),
      .ctrl_issue_probe_start (issue_probe_start),
      .units_ctrl_scratch     (scratch),
      .units_ctrl_count       (osc_count),
      .units_ctrl_walk_next   (walk_left_next),
      .units_ctrl_walk_slot   (walk_slot),
      .units_ctrl_walk_data   (walk_data),
      .units_ctrl_walk_miss   (walk_miss),
      .ctrl_units_cap_valid   (cap_valid),
      .ctrl_units_cap_idx     (cap_idx),
      .ctrl_units_scratch_load(scratch_load),
      .ctrl_units_scratch_data(scratch_data),
      .ctrl_units_count_lo    (count_lo),
      .ctrl_units_count_hi    (count_hi),
      .ctrl_units_walk_left   (walk_left),
      .fix_ctrl_done          (fix_done),
      .fix_ctrl_twr           (fix_twr),
      .ctrl_fix_start         (fix_start),
      .ctrl_seq_inst          (inst),
      .ctrl_seq_step_over     (step_over),
      .ctrl_seq_ch            (ctrl_ch),
      .ctrl_seq_step          (ctrl_step),
      .ctrl_seq_trim_rd       (ctrl_trim_rd),
      .ctrl_seq_mrt_rd_valid  (ctrl_mrt_rd_valid),
      .ctrl_seq_mrt_rd_idx    (ctrl_mrt_rd_idx),
      .ctrl_seq_job_done      (ctrl_job_done),
      .ctrl_seq_job_status    (ctrl_job_status),
      .ctrl_seq_timeout_ch    (ctrl_timeout_ch),
      .ctrl_seq_step_err      (ctrl_step_err),
      .ctrl_seq_eye_clear     (ctrl_eye_clear),
      .ctrl_seq_eye_start     (ctrl_eye_start),
      .ctrl_seq_eye_unit_en   (ctrl_eye_unit_en),
      .ctrl_seq_eye_rescan    (ctrl_eye_rescan),
      .ctrl_seq_eye_recenter  (ctrl_eye_recenter),
      .ctrl_seq_eye_gate      (ctrl_eye_gate),
      .ctrl_seq_eye_grid_halve(ctrl_eye_grid_halve),
      .ctrl_seq_vref_clear    (ctrl_vref_clear),
      .ctrl_seq_vref_start    (ctrl_vref_start),
      .ctrl_seq_vref_ack      (ctrl_vref_ack),
      .ctrl_seq_pat_clear     (ctrl_pat_clear),
      .ctrl_seq_pat_load      (ctrl_pat_load),
      .ctrl_seq_pat_lo        (ctrl_pat_lo),
      .ctrl_seq_pat_hi        (ctrl_pat_hi),
      .ctrl_seq_pat_inv       (ctrl_pat_inv),
      .ctrl_seq_osc_done      (ctrl_osc_done),
      .ctrl_seq_track_on      (ctrl_track_on),
      .ctrl_seq_rsp_wait      (ctrl_rsp_wait),
      .ctrl_seq_signature     (ctrl_signature)
  );

  // WORD OF THE WALK
  always_comb begin
    unique case (inst.op)
      OP_VREF_TWR: walk_kind = WALK_VREF_POINT;
      OP_VREF_WB:  walk_kind = WALK_VREF;
      default:     walk_kind = WALK_EYE;
    endcase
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
      .seq_issue_ch          (ctrl_ch),
      .seq_issue_settle      (regs_eng_cfg.settle),
      .seq_issue_passes      (regs_eng_cfg.passes),
      .seq_issue_twr         (issue_twr),
      .seq_issue_cmd_valid   (issue_cmd_valid),
      .seq_issue_cmd         (issue_cmd),
      .seq_issue_offer_en    (issue_offer_en),
      .seq_issue_cmd_drop    (issue_cmd_drop),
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
      .seq_units_cap_idx     (cap_idx),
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
      .seq_units_walk_left   (walk_left),
      .seq_units_walk_kind   (walk_kind),
      .seq_units_walk_set    (inst.unit_set),
      .seq_units_walk_offset (inst.offset),
      .seq_units_walk_edge   (inst.left_edge),
      .eye_seq_found         (eye_seq_found),
      .eye_seq_center        (eye_seq_center),
      .eye_seq_left          (eye_seq_left),
      .vref_seq_found        (vref_seq_found),
      .vref_seq_code         (vref_seq_code),
      .units_seq_walk_next   (walk_left_next),
      .units_seq_walk_slot   (walk_slot),
      .units_seq_walk_data   (walk_data),
      .units_seq_walk_miss   (walk_miss),
      .units_seq_signature   (units_signature)
  );

  // OSCILLATOR CORRECTION OF THE CLOSING PASS
  mrw_seq_osc_fix #(
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI),
      .NUM_UNITS   (NUM_UNITS)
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
      .seq_fix_ch       (ctrl_ch),
      .seq_fix_words    (unit_dflt),
      .seq_fix_offsets  (vref_dflt),
      .fix_seq_twr      (fix_twr),
      .fix_seq_signature(fix_signature)
  );

  // OUTPUTS, idle from the first abort cycle
  assign eng_drv_trim_rd = safe_eng_abort ? '0 : ctrl_trim_rd;
  assign eng_regs_mrt_rd_valid = ctrl_mrt_rd_valid && !safe_eng_abort;
  assign eng_regs_mrt_rd_idx = ctrl_mrt_rd_idx;
  assign eng_dfi_job_done = ctrl_job_done && !safe_eng_abort;
  assign eng_dfi_job_status = ctrl_job_status;
  assign eng_dfi_timeout_ch = ctrl_timeout_ch;
  assign eng_dfi_step_err = ctrl_step_err;

  // eye search settings, sampled with the start
  assign seq_eye_clear = ctrl_eye_clear || safe_eng_abort;
  assign seq_eye_start = ctrl_eye_start && !safe_eng_abort;
  assign seq_eye_unit_en = ctrl_eye_unit_en;
  assign seq_eye_min_run = regs_eng_cfg.min_run;
  assign seq_eye_passes = regs_eng_cfg.passes;
  assign seq_eye_rescan = ctrl_eye_rescan;
  assign seq_eye_recenter = ctrl_eye_recenter;

  // Write leveling locks onto the first rising edge of the feedback
  assign seq_eye_first_run = ctrl_step == STEP_WL;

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
    if (ctrl_eye_gate || ctrl_eye_recenter) begin
      seq_eye_range_start = regs_eng_cfg.gate_start;
      seq_eye_coarse_step = ctrl_eye_recenter ? 10'(2 * TAPS_PER_UI) : 10'(TAPS_PER_UI);
      seq_eye_points = regs_eng_cfg.gate_points;
    end else if (ctrl_eye_grid_halve) begin
      seq_eye_coarse_step = (regs_eng_cfg.coarse_step > 8'd1) ?
                            10'(regs_eng_cfg.coarse_step[7:1]) : 10'd1;
      seq_eye_points = (regs_eng_cfg.scan_points > 8'd127) ?
                       8'd255 : {regs_eng_cfg.scan_points[6:0], 1'b0} - 8'd1;
    end
  end

  // Vref search
  assign seq_vref_clear = ctrl_vref_clear || safe_eng_abort;
  assign seq_vref_start = ctrl_vref_start && !safe_eng_abort;
  assign seq_vref_point_ack = ctrl_vref_ack && !safe_eng_abort;
  assign seq_vref_per_lane = (ctrl_step == STEP_RD_2D);
  assign seq_vref_grid = (ctrl_step == STEP_RD_2D) ? regs_eng_cfg.rd_vref : regs_eng_cfg.wr_vref;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      seq_vref_dflt[lane] = vref_dflt[lane][6:0];
    end
  end

  // pattern unit
  assign seq_pat_clear = ctrl_pat_clear || safe_eng_abort;
  assign seq_pat_load = ctrl_pat_load && !safe_eng_abort;
  assign seq_pat_lo = ctrl_pat_lo;
  assign seq_pat_hi = ctrl_pat_hi;
  assign seq_pat_inv = ctrl_pat_inv;
  assign seq_pat_pattern = regs_eng_cfg.pattern;

  // The closing pass re-centres the gate inside the OSC step
  always_comb begin
    unique case (ctrl_eye_recenter ? STEP_GATE : ctrl_step)
      STEP_CA:                seq_pat_mode = PM_CBT;
      STEP_WL:                seq_pat_mode = PM_WL;
      STEP_GATE:              seq_pat_mode = PM_CAL_LANE;
      STEP_WR_DQ, STEP_WR_2D: seq_pat_mode = PM_FIFO;
      default:                seq_pat_mode = PM_CAL_DQ;
    endcase
  end

  // drift measurement
  assign seq_drift_osc_done  = ctrl_osc_done && !safe_eng_abort;
  assign seq_drift_osc_count = osc_count;
  assign seq_drift_osc_base  = scratch;
  assign seq_drift_osc_ofs   = unit_dflt[LANES_PER_CH-1:0];

  // gate tracking handover of the closing pass
  assign seq_drift_track_on  = ctrl_track_on;
  assign seq_drift_track_ch  = ctrl_ch;

  // A command of the channel is loaded, on offer or waiting for its response.
  // The tracker holds that channel's gate steps meanwhile, so a gate moved
  // during a job never lands under an MRR burst.
  assign seq_drift_cmd_busy  = issue_cmd_valid || issue_cmd_busy || ctrl_rsp_wait;

  // STATE SIGNATURE
  assign seq_eng_signature   = ctrl_signature ^ issue_signature ^ units_signature ^ fix_signature;

endmodule
