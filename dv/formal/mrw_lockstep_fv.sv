// Lockstep comparator stays quiet with free inputs and no injected fault.
module mrw_lockstep_fv
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 1,
    parameter  int unsigned LANES_PER_CH = 1,
    parameter  int unsigned TAPS_PER_UI  = 32,
    parameter  int unsigned STATE_W      = 1,  // flop bits of one side, set by the proof script
    localparam int unsigned LANES        = NUM_CH * LANES_PER_CH,
    localparam int unsigned BEAT_W       = 64 * LANES_PER_CH
) (
    input logic clk,
    input logic rst_n,

    input logic                    safe_eng_abort,
    input logic                    regs_ls_clear,
    input logic                    dfi_eng_job_start,
    input job_e                    dfi_eng_job,
    input logic                    dfi_eng_hs_busy,
    input logic       [NUM_CH-1:0] dfi_eng_win_grant,
    input fsp_cfg_t                regs_eng_cfg,
    input mrt_entry_t              regs_eng_mrt_rd_data,
    input trim_data_t              drv_eng_trim_rd_data,
    input logic                    rec_eng_cmd_ready,
    input logic                    mux_filt_cmd_valid,
    input logic       [  CH_W-1:0] mux_filt_cmd_ch,
    input cmd_op_e                 mux_filt_cmd_op,
    input logic                    mux_filt_cmd_last,
    input logic                    rec_filt_hold_valid,
    input logic                    cmd_req_ready,
    input logic                    cmd_rsp_valid,
    input logic       [  CH_W-1:0] cmd_rsp_ch,
    input logic                    cmd_rsp_last,
    input logic       [BEAT_W-1:0] cmd_rsp_data,
    input logic       [ LANES-1:0] phy_gate_early,
    input logic       [ LANES-1:0] phy_gate_late,

    // The proof script takes these two out of the port list and connects state_a to
    // every flop of engine A, filter copy A and resynchronisation controller A, state_b
    // to the flop of the same name in side B. Left as inputs, they are free and the
    // equality fails.
    input logic [STATE_W-1:0] state_a,
    input logic [STATE_W-1:0] state_b
);

  // RESET AT THE FIRST STEP
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // UNIT UNDER PROOF
  logic                     eng_cmd_valid;
  cmd_req_t                 eng_cmd_req;
  logic        [BEAT_W-1:0] eng_cmd_data;
  trim_wr_t                 eng_drv_trim_wr;
  trim_rd_t                 eng_drv_trim_rd;
  trim_delta_t              eng_drv_delta;
  logic                     eng_regs_mrt_rd_valid;
  logic        [       4:0] eng_regs_mrt_rd_idx;
  logic        [NUM_CH-1:0] eng_dfi_phyupd_req;
  logic        [NUM_CH-1:0] eng_dfi_step_pending;
  logic                     eng_dfi_job_done;
  job_status_e              eng_dfi_job_status;
  logic        [       1:0] eng_dfi_timeout_ch;
  logic        [       7:0] eng_dfi_step_err;
  logic        [      63:0] eng_ls_signature;
  logic                     filt_cmd_valid;
  logic                     filt_rec_cmd_ready;
  logic                     filt_rec_block;
  logic                     filt_rec_fin_valid;
  logic        [  CH_W-1:0] filt_rec_fin_ch;
  logic                     filt_rec_fin_open;
  logic                     filt_regs_rsp_err;
  logic                     filt_regs_drain_timeout;
  logic        [  CH_W-1:0] filt_regs_drain_ch;
  logic                     ls_safe_mismatch;

  mrw_lockstep #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI)
  ) u_lockstep (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .safe_eng_abort         (safe_eng_abort),
      .regs_ls_clear          (regs_ls_clear),
      .ls_safe_clear          (),
      .dfi_eng_job_start      (dfi_eng_job_start),
      .dfi_eng_job            (dfi_eng_job),
      .dfi_eng_hs_busy        (dfi_eng_hs_busy),
      .dfi_eng_win_grant      (dfi_eng_win_grant),
      .regs_eng_cfg           (regs_eng_cfg),
      .regs_eng_mrt_rd_data   (regs_eng_mrt_rd_data),
      .drv_eng_trim_rd_data   (drv_eng_trim_rd_data),
      .rec_eng_cmd_ready      (rec_eng_cmd_ready),
      .phy_gate_early         (phy_gate_early),
      .phy_gate_late          (phy_gate_late),
      .mux_filt_cmd_valid     (mux_filt_cmd_valid),
      .mux_filt_cmd_ch        (mux_filt_cmd_ch),
      .mux_filt_cmd_op        (mux_filt_cmd_op),
      .mux_filt_cmd_last      (mux_filt_cmd_last),
      .rec_filt_hold_valid    (rec_filt_hold_valid),
      .cmd_req_ready          (cmd_req_ready),
      .filt_cmd_valid         (filt_cmd_valid),
      .filt_rec_cmd_ready     (filt_rec_cmd_ready),
      .filt_rec_block         (filt_rec_block),
      .filt_rec_fin_valid     (filt_rec_fin_valid),
      .filt_rec_fin_ch        (filt_rec_fin_ch),
      .filt_rec_fin_open      (filt_rec_fin_open),
      .cmd_rsp_valid          (cmd_rsp_valid),
      .cmd_rsp_ch             (cmd_rsp_ch),
      .cmd_rsp_last           (cmd_rsp_last),
      .cmd_rsp_data           (cmd_rsp_data),
      .eng_cmd_valid          (eng_cmd_valid),
      .eng_cmd_req            (eng_cmd_req),
      .eng_cmd_data           (eng_cmd_data),
      .eng_drv_trim_wr        (eng_drv_trim_wr),
      .eng_drv_trim_rd        (eng_drv_trim_rd),
      .eng_drv_delta          (eng_drv_delta),
      .eng_regs_mrt_rd_valid  (eng_regs_mrt_rd_valid),
      .eng_regs_mrt_rd_idx    (eng_regs_mrt_rd_idx),
      .eng_dfi_phyupd_req     (eng_dfi_phyupd_req),
      .eng_dfi_step_pending   (eng_dfi_step_pending),
      .eng_dfi_job_done       (eng_dfi_job_done),
      .eng_dfi_job_status     (eng_dfi_job_status),
      .eng_dfi_timeout_ch     (eng_dfi_timeout_ch),
      .eng_dfi_step_err       (eng_dfi_step_err),
      .eng_ls_signature       (eng_ls_signature),
      .filt_regs_rsp_err      (filt_regs_rsp_err),
      .filt_regs_drain_timeout(filt_regs_drain_timeout),
      .filt_regs_drain_ch     (filt_regs_drain_ch),
      .ls_safe_mismatch       (ls_safe_mismatch)
  );

  // HISTORY OF SIDE A
  // Reset loads the history with side A's own flops, which hold their reset values
  // then. Side B is in reset for the first two cycles after the release, so the
  // equality holds in every cycle and needs no guard.
  logic [STATE_W-1:0] state_a_d1_q;
  logic [STATE_W-1:0] state_a_d2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_a_d1_q <= state_a;
      state_a_d2_q <= state_a;
    end else begin
      state_a_d1_q <= state_a;
      state_a_d2_q <= state_a_d1_q;
    end
  end

  // SIDE B IS SIDE A TWO CYCLES LATE
  always_comb begin
    assert (state_b == state_a_d2_q);
  end

  // COMPARATOR QUIET
  always_comb begin
    if (started_q) assert (!ls_safe_mismatch);
  end

  // REACHABILITY OF ENGINE AND FILTER ACTIVITY
  always_comb begin
    if (started_q) cover (eng_cmd_valid);
  end

  always_comb begin
    if (started_q) cover (filt_regs_rsp_err);
  end

  always_comb begin
    if (started_q) cover (filt_rec_block);
  end

endmodule
