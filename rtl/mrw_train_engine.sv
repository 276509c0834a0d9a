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
    output logic                     eng_regs_osc_reject,
    output logic        [      63:0] eng_ls_signature
);

  localparam int unsigned NUM_UNITS = 8 * LANES_PER_CH;

  // SEQUENCER TO EYE SEARCH
  logic                               seq_eye_clear;
  logic                               seq_eye_start;
  logic       [   NUM_UNITS-1:0]      seq_eye_unit_en;
  delay_t                             seq_eye_range_start;
  logic       [             9:0]      seq_eye_coarse_step;
  logic       [             7:0]      seq_eye_min_run;
  logic       [             7:0]      seq_eye_points;
  logic       [             2:0]      seq_eye_passes;
  logic                               seq_eye_rescan;
  logic                               seq_eye_recenter;
  logic                               seq_eye_first_run;
  delay_t     [   NUM_UNITS-1:0]      seq_eye_center;
  logic                               eye_seq_probe_valid;
  logic                               eye_seq_probe_uniform;
  logic       [   NUM_UNITS-1:0]      eye_seq_probe_mask;
  delay_t     [   NUM_UNITS-1:0]      eye_seq_probe_pos;
  logic                               seq_eye_probe_ack;
  logic                               seq_eye_pass_valid;
  logic       [   NUM_UNITS-1:0]      seq_eye_pass;
  logic                               eye_seq_done;
  logic       [   NUM_UNITS-1:0]      eye_seq_found;
  delay_t     [   NUM_UNITS-1:0]      eye_seq_center;
  delay_t     [   NUM_UNITS-1:0]      eye_seq_left;
  delay_t     [   NUM_UNITS-1:0]      eye_seq_right;
  logic       [            15:0]      eye_seq_signature;

  // SEQUENCER TO VREF SEARCH
  logic                               seq_vref_clear;
  logic                               seq_vref_start;
  vref_grid_t                         seq_vref_grid;
  logic                               seq_vref_per_lane;
  logic       [LANES_PER_CH-1:0][6:0] seq_vref_dflt;
  logic                               vref_seq_point_valid;
  logic       [LANES_PER_CH-1:0][6:0] vref_seq_code;
  logic       [LANES_PER_CH-1:0]      vref_seq_group_mask;
  logic                               vref_seq_uniform;
  logic       [   NUM_UNITS-1:0]      vref_seq_unit_en;
  logic                               vref_seq_halve;
  logic                               seq_vref_point_ack;
  logic                               vref_seq_done;
  logic       [LANES_PER_CH-1:0]      vref_seq_found;
  logic       [            15:0]      vref_seq_signature;

  // SEQUENCER TO PATTERN UNIT
  logic                               seq_pat_clear;
  logic                               seq_pat_load;
  logic       [             7:0]      seq_pat_lo;
  logic       [             7:0]      seq_pat_hi;
  logic       [             7:0]      seq_pat_inv;
  pat_mode_e                          seq_pat_mode;
  pattern_e                           seq_pat_pattern;
  logic                               seq_pat_seed;
  logic                               seq_pat_wr_next;
  logic       [      BEAT_W-1:0]      pat_seq_wr_data;
  logic                               seq_pat_rsp_valid;
  logic                               seq_pat_rsp_last;
  logic                               pat_seq_result_valid;
  logic       [   NUM_UNITS-1:0]      pat_seq_unit_pass;
  logic       [            15:0]      pat_seq_signature;

  // SEQUENCER TO DRIFT TRACKER
  logic                               drift_seq_osc_req;
  logic       [        CH_W-1:0]      drift_seq_osc_ch;
  logic                               drift_seq_osc_read;
  logic                               seq_drift_osc_done;
  logic       [ OSC_COUNT_W-1:0]      seq_drift_osc_count;
  trim_data_t                         seq_drift_osc_base;
  trim_data_t [LANES_PER_CH-1:0]      seq_drift_osc_ofs;
  logic                               seq_drift_track_on;
  logic       [        CH_W-1:0]      seq_drift_track_ch;
  logic                               seq_drift_cmd_busy;

  logic       [            15:0]      seq_eng_signature;
  logic       [            15:0]      drift_eng_signature;

  mrw_train_seq #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI),
      .NUM_UNITS   (NUM_UNITS),
      .BEAT_W      (BEAT_W)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .safe_eng_abort       (safe_eng_abort),
      .dfi_eng_job_start    (dfi_eng_job_start),
      .dfi_eng_job          (dfi_eng_job),
      .dfi_eng_win_grant    (dfi_eng_win_grant),
      .regs_eng_cfg         (regs_eng_cfg),
      .regs_eng_mrt_rd_data (regs_eng_mrt_rd_data),
      .drv_eng_trim_rd_data (drv_eng_trim_rd_data),
      .cmd_req_ready        (cmd_req_ready),
      .cmd_rsp_valid        (cmd_rsp_valid),
      .cmd_rsp_ch           (cmd_rsp_ch),
      .cmd_rsp_last         (cmd_rsp_last),
      .cmd_rsp_byte         (cmd_rsp_data[7:0]),
      .eng_cmd_valid        (eng_cmd_valid),
      .eng_cmd_req          (eng_cmd_req),
      .eng_cmd_data         (eng_cmd_data),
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
      .seq_eye_rescan       (seq_eye_rescan),
      .seq_eye_recenter     (seq_eye_recenter),
      .seq_eye_first_run    (seq_eye_first_run),
      .seq_eye_center       (seq_eye_center),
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
      .eye_seq_left         (eye_seq_left),
      .seq_vref_clear       (seq_vref_clear),
      .seq_vref_start       (seq_vref_start),
      .seq_vref_grid        (seq_vref_grid),
      .seq_vref_per_lane    (seq_vref_per_lane),
      .seq_vref_dflt        (seq_vref_dflt),
      .vref_seq_point_valid (vref_seq_point_valid),
      .vref_seq_code        (vref_seq_code),
      .vref_seq_group_mask  (vref_seq_group_mask),
      .vref_seq_uniform     (vref_seq_uniform),
      .vref_seq_unit_en     (vref_seq_unit_en),
      .vref_seq_halve       (vref_seq_halve),
      .seq_vref_point_ack   (seq_vref_point_ack),
      .vref_seq_done        (vref_seq_done),
      .vref_seq_found       (vref_seq_found),
      .seq_pat_clear        (seq_pat_clear),
      .seq_pat_load         (seq_pat_load),
      .seq_pat_lo           (seq_pat_lo),
      .seq_pat_hi           (seq_pat_hi),
      .seq_pat_inv          (seq_pat_inv),
      .seq_pat_mode         (seq_pat_mode),
      .seq_pat_pattern      (seq_pat_pattern),
      .seq_pat_seed         (seq_pat_seed),
      .seq_pat_wr_next      (seq_pat_wr_next),
      .pat_seq_wr_data      (pat_seq_wr_data),
      .seq_pat_rsp_valid    (seq_pat_rsp_valid),
      .seq_pat_rsp_last     (seq_pat_rsp_last),
      .pat_seq_result_valid (pat_seq_result_valid),
      .pat_seq_unit_pass    (pat_seq_unit_pass),
      .drift_seq_osc_req    (drift_seq_osc_req),
      .drift_seq_osc_ch     (drift_seq_osc_ch),
      .drift_seq_osc_read   (drift_seq_osc_read),
      .seq_drift_osc_done   (seq_drift_osc_done),
      .seq_drift_osc_count  (seq_drift_osc_count),
      .seq_drift_osc_base   (seq_drift_osc_base),
      .seq_drift_osc_ofs    (seq_drift_osc_ofs),
      .seq_drift_track_on   (seq_drift_track_on),
      .seq_drift_track_ch   (seq_drift_track_ch),
      .seq_drift_cmd_busy   (seq_drift_cmd_busy),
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
      .seq_eye_rescan       (seq_eye_rescan),
      .seq_eye_recenter     (seq_eye_recenter),
      .seq_eye_first_run    (seq_eye_first_run),
      .seq_eye_center       (seq_eye_center),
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
      .eye_seq_left         (eye_seq_left),
      .eye_seq_right        (eye_seq_right),
      .eye_seq_signature    (eye_seq_signature)
  );

  mrw_vref_search #(
      .NUM_UNITS   (NUM_UNITS),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI)
  ) u_vref (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_vref_clear      (seq_vref_clear),
      .seq_vref_start      (seq_vref_start),
      .seq_vref_grid       (seq_vref_grid),
      .seq_vref_per_lane   (seq_vref_per_lane),
      .seq_vref_dflt       (seq_vref_dflt),
      .vref_seq_point_valid(vref_seq_point_valid),
      .vref_seq_code       (vref_seq_code),
      .vref_seq_group_mask (vref_seq_group_mask),
      .vref_seq_uniform    (vref_seq_uniform),
      .vref_seq_unit_en    (vref_seq_unit_en),
      .vref_seq_halve      (vref_seq_halve),
      .seq_vref_point_ack  (seq_vref_point_ack),
      .eye_seq_done        (eye_seq_done),
      .eye_seq_found       (eye_seq_found),
      .eye_seq_left        (eye_seq_left),
      .eye_seq_right       (eye_seq_right),
      .vref_seq_done       (vref_seq_done),
      .vref_seq_found      (vref_seq_found),
      .vref_seq_signature  (vref_seq_signature)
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
      .seq_pat_mode        (seq_pat_mode),
      .seq_pat_pattern     (seq_pat_pattern),
      .seq_pat_seed        (seq_pat_seed),
      .seq_pat_wr_next     (seq_pat_wr_next),
      .pat_seq_wr_data     (pat_seq_wr_data),
      .seq_pat_rsp_valid   (seq_pat_rsp_valid),
      .seq_pat_rsp_last    (seq_pat_rsp_last),
      .seq_pat_rsp_data    (cmd_rsp_data),
      .pat_seq_result_valid(pat_seq_result_valid),
      .pat_seq_unit_pass   (pat_seq_unit_pass),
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
      .drift_seq_osc_req   (drift_seq_osc_req),
      .drift_seq_osc_ch    (drift_seq_osc_ch),
      .drift_seq_osc_read  (drift_seq_osc_read),
      .seq_drift_osc_done  (seq_drift_osc_done),
      .seq_drift_osc_count (seq_drift_osc_count),
      .seq_drift_osc_base  (seq_drift_osc_base),
      .seq_drift_osc_ofs   (seq_drift_osc_ofs),
      .seq_drift_track_on  (seq_drift_track_on),
      .seq_drift_track_ch  (seq_drift_track_ch),
      .seq_drift_cmd_busy  (seq_drift_cmd_busy),
      .eng_drv_delta       (eng_drv_delta),
      .eng_dfi_step_pending(eng_dfi_step_pending),
      .eng_dfi_phyupd_req  (eng_dfi_phyupd_req),
      .drift_eng_osc_reject(eng_regs_osc_reject),
      .drift_eng_signature (drift_eng_signature)
  );

  // The Vref search shares the eye search's signature slice
  assign eng_ls_signature = {
    seq_eng_signature,
    eye_seq_signature ^ vref_seq_signature,
    pat_seq_signature,
    drift_eng_signature
  };

endmodule
