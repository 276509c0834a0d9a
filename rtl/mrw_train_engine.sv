// One training engine: sequencer, eye search, pattern checker and drift tracker.
module mrw_train_engine
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH       = 2,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned TAPS_PER_UI  = 64,
    parameter int unsigned BEAT_W       = 64 * LANES_PER_CH
) (
    input logic clk,
    input logic rst_n,

    input logic                    safe_eng_abort,
    input logic                    dfi_eng_job_start,
    input job_e                    dfi_eng_job,
    input logic                    dfi_eng_hs_busy,
    input logic       [NUM_CH-1:0] dfi_eng_win_grant,
    input fsp_cfg_t                regs_eng_cfg,
    input mrt_entry_t              regs_eng_mrt_rd_data,
    input trim_data_t              drv_eng_trim_rd_data,

    input logic                           cmd_req_ready,
    input logic                           cmd_rsp_valid,
    input logic [                    1:0] cmd_rsp_ch,
    input logic                           cmd_rsp_last,
    input logic [             BEAT_W-1:0] cmd_rsp_data,
    input logic [NUM_CH*LANES_PER_CH-1:0] phy_gate_early,
    input logic [NUM_CH*LANES_PER_CH-1:0] phy_gate_late,

    output logic                     eng_cmd_valid,
    output cmd_req_t                 eng_cmd_req,
    output logic        [BEAT_W-1:0] eng_cmd_data,
    output trim_wr_t                 eng_drv_trim_wr,
    output trim_rd_t                 eng_drv_trim_rd,
    output trim_delta_t              eng_drv_delta,
    output logic                     eng_regs_mrt_rd_valid,
    output logic        [       4:0] eng_regs_mrt_rd_idx,
    output logic        [NUM_CH-1:0] eng_dfi_phyupd_req,
    output logic        [NUM_CH-1:0] eng_dfi_step_pending,
    output logic                     eng_dfi_job_done,
    output job_status_e              eng_dfi_job_status,
    output logic        [       1:0] eng_dfi_timeout_ch,
    output logic        [       7:0] eng_dfi_step_err,
    output logic        [      63:0] eng_ls_signature
);

  localparam int unsigned NUM_UNITS = 8 * LANES_PER_CH;

  // SEQUENCER TO EYE SEARCH
  logic                        seq_eye_clear;
  logic                        seq_eye_start;
  logic   [     NUM_UNITS-1:0] seq_eye_unit_en;
  delay_t                      seq_eye_range_start;
  logic   [               8:0] seq_eye_coarse_step;
  logic   [               7:0] seq_eye_min_run;
  logic   [               7:0] seq_eye_points;
  logic   [               2:0] seq_eye_passes;
  logic                        eye_seq_probe_valid;
  logic                        eye_seq_probe_uniform;
  logic   [     NUM_UNITS-1:0] eye_seq_probe_mask;
  delay_t [     NUM_UNITS-1:0] eye_seq_probe_pos;
  logic                        seq_eye_probe_ack;
  logic                        seq_eye_pass_valid;
  logic   [     NUM_UNITS-1:0] seq_eye_pass;
  logic                        eye_seq_done;
  logic   [     NUM_UNITS-1:0] eye_seq_found;
  delay_t [     NUM_UNITS-1:0] eye_seq_center;
  logic   [              15:0] eye_seq_signature;

  // SEQUENCER TO PATTERN UNIT
  logic                        seq_pat_clear;
  logic                        seq_pat_load;
  logic   [               7:0] seq_pat_lo;
  logic   [               7:0] seq_pat_hi;
  logic   [               7:0] seq_pat_inv;
  logic                        seq_pat_rsp_valid;
  logic                        seq_pat_rsp_last;
  logic                        pat_seq_result_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Per-DQ results are for the per-bit steps, not built yet
  logic   [8*LANES_PER_CH-1:0] pat_seq_dq_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [  LANES_PER_CH-1:0] pat_seq_lane_pass;
  logic   [              15:0] pat_seq_signature;

  logic   [              15:0] seq_eng_signature;
  logic   [              15:0] drift_eng_signature;

  mrw_train_seq #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI),
      .NUM_UNITS   (NUM_UNITS)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .safe_eng_abort       (safe_eng_abort),
      .dfi_eng_job_start    (dfi_eng_job_start),
      .dfi_eng_job          (dfi_eng_job),
      .regs_eng_cfg         (regs_eng_cfg),
      .regs_eng_mrt_rd_data (regs_eng_mrt_rd_data),
      .drv_eng_trim_rd_data (drv_eng_trim_rd_data),
      .cmd_req_ready        (cmd_req_ready),
      .cmd_rsp_valid        (cmd_rsp_valid),
      .cmd_rsp_ch           (cmd_rsp_ch),
      .cmd_rsp_last         (cmd_rsp_last),
      .eng_cmd_valid        (eng_cmd_valid),
      .eng_cmd_req          (eng_cmd_req),
      .eng_drv_trim_wr      (eng_drv_trim_wr),
      .eng_drv_trim_rd      (eng_drv_trim_rd),
      .eng_regs_mrt_rd_valid(eng_regs_mrt_rd_valid),
      .eng_regs_mrt_rd_idx  (eng_regs_mrt_rd_idx),
      .eng_dfi_job_done     (eng_dfi_job_done),
      .eng_dfi_job_status   (eng_dfi_job_status),
      .eng_dfi_timeout_ch   (eng_dfi_timeout_ch),
      .eng_dfi_step_err     (eng_dfi_step_err),
      .seq_eye_clear        (seq_eye_clear),
      .seq_eye_start        (seq_eye_start),
      .seq_eye_unit_en      (seq_eye_unit_en),
      .seq_eye_range_start  (seq_eye_range_start),
      .seq_eye_coarse_step  (seq_eye_coarse_step),
      .seq_eye_min_run      (seq_eye_min_run),
      .seq_eye_points       (seq_eye_points),
      .seq_eye_passes       (seq_eye_passes),
      .eye_seq_probe_valid  (eye_seq_probe_valid),
      .eye_seq_probe_uniform(eye_seq_probe_uniform),
      .eye_seq_probe_mask   (eye_seq_probe_mask),
      .eye_seq_probe_pos    (eye_seq_probe_pos),
      .eye_seq_found        (eye_seq_found),
      .eye_seq_center       (eye_seq_center),
      .seq_eye_probe_ack    (seq_eye_probe_ack),
      .seq_eye_pass_valid   (seq_eye_pass_valid),
      .seq_eye_pass         (seq_eye_pass),
      .eye_seq_done         (eye_seq_done),
      .seq_pat_clear        (seq_pat_clear),
      .seq_pat_load         (seq_pat_load),
      .seq_pat_lo           (seq_pat_lo),
      .seq_pat_hi           (seq_pat_hi),
      .seq_pat_inv          (seq_pat_inv),
      .seq_pat_rsp_valid    (seq_pat_rsp_valid),
      .seq_pat_rsp_last     (seq_pat_rsp_last),
      .pat_seq_result_valid (pat_seq_result_valid),
      .pat_seq_lane_pass    (pat_seq_lane_pass),
      .seq_eng_signature    (seq_eng_signature)
  );

  mrw_eye_search #(
      .NUM_UNITS  (NUM_UNITS),
      .TAPS_PER_UI(TAPS_PER_UI)
  ) u_eye (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_eye_clear        (seq_eye_clear),
      .seq_eye_start        (seq_eye_start),
      .seq_eye_unit_en      (seq_eye_unit_en),
      .seq_eye_range_start  (seq_eye_range_start),
      .seq_eye_coarse_step  (seq_eye_coarse_step),
      .seq_eye_min_run      (seq_eye_min_run),
      .seq_eye_points       (seq_eye_points),
      .seq_eye_passes       (seq_eye_passes),
      .eye_seq_probe_valid  (eye_seq_probe_valid),
      .eye_seq_probe_uniform(eye_seq_probe_uniform),
      .eye_seq_probe_mask   (eye_seq_probe_mask),
      .eye_seq_probe_pos    (eye_seq_probe_pos),
      .seq_eye_probe_ack    (seq_eye_probe_ack),
      .seq_eye_pass_valid   (seq_eye_pass_valid),
      .seq_eye_pass         (seq_eye_pass),
      .eye_seq_done         (eye_seq_done),
      .eye_seq_found        (eye_seq_found),
      .eye_seq_center       (eye_seq_center),
      .eye_seq_signature    (eye_seq_signature)
  );

  mrw_pattern #(
      .LANES_PER_CH(LANES_PER_CH)
  ) u_pattern (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_pat_clear       (seq_pat_clear),
      .seq_pat_load        (seq_pat_load),
      .seq_pat_lo          (seq_pat_lo),
      .seq_pat_hi          (seq_pat_hi),
      .seq_pat_inv         (seq_pat_inv),
      .seq_pat_rsp_valid   (seq_pat_rsp_valid),
      .seq_pat_rsp_last    (seq_pat_rsp_last),
      .seq_pat_rsp_data    (cmd_rsp_data),
      .pat_seq_result_valid(pat_seq_result_valid),
      .pat_seq_dq_pass     (pat_seq_dq_pass),
      .pat_seq_lane_pass   (pat_seq_lane_pass),
      .pat_seq_signature   (pat_seq_signature)
  );

  mrw_drift_track #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH)
  ) u_drift (
      .clk                 (clk),
      .rst_n               (rst_n),
      .safe_eng_abort      (safe_eng_abort),
      .dfi_eng_hs_busy     (dfi_eng_hs_busy),
      .dfi_eng_win_grant   (dfi_eng_win_grant),
      .regs_eng_cfg        (regs_eng_cfg),
      .phy_gate_early      (phy_gate_early),
      .phy_gate_late       (phy_gate_late),
      .eng_drv_delta       (eng_drv_delta),
      .eng_dfi_step_pending(eng_dfi_step_pending),
      .eng_dfi_phyupd_req  (eng_dfi_phyupd_req),
      .drift_eng_signature (drift_eng_signature)
  );

  // FIFO writes come with the write steps
  assign eng_cmd_data = '0;

  assign eng_ls_signature = {
    seq_eng_signature, eye_seq_signature, pat_seq_signature, drift_eng_signature
  };

endmodule
