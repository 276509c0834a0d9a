// Two training engines in lockstep, engine B two cycles behind, with a registered comparator.
module mrw_lockstep
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    parameter  int unsigned TAPS_PER_UI  = 64,
    localparam int unsigned BEAT_W       = 64 * LANES_PER_CH,
    localparam int unsigned NUM_LANES    = NUM_CH * LANES_PER_CH
) (
    input logic clk,
    input logic rst_n,

    // ENGINE INPUTS
    input logic                       safe_eng_abort,
    input logic                       dfi_eng_job_start,
    input job_e                       dfi_eng_job,
    input logic                       dfi_eng_hs_busy,
    input logic       [   NUM_CH-1:0] dfi_eng_win_grant,
    input fsp_cfg_t                   regs_eng_cfg,
    input mrt_entry_t                 regs_eng_mrt_rd_data,
    input trim_data_t                 drv_eng_trim_rd_data,
    input logic                       cmd_req_ready,
    input logic                       cmd_rsp_valid,
    input logic       [     CH_W-1:0] cmd_rsp_ch,
    input logic                       cmd_rsp_last,
    input logic       [   BEAT_W-1:0] cmd_rsp_data,
    input logic       [NUM_LANES-1:0] phy_gate_early,
    input logic       [NUM_LANES-1:0] phy_gate_late,

    // ENGINE A OUTPUTS
    output logic                        eng_cmd_valid,
    output cmd_req_t                    eng_cmd_req,
    output logic        [   BEAT_W-1:0] eng_cmd_data,
    output trim_wr_t                    eng_drv_trim_wr,
    output trim_rd_t                    eng_drv_trim_rd,
    output trim_delta_t                 eng_drv_delta,
    output logic                        eng_regs_mrt_rd_valid,
    output logic        [MRT_IDX_W-1:0] eng_regs_mrt_rd_idx,
    output logic        [   NUM_CH-1:0] eng_dfi_phyupd_req,
    output logic        [   NUM_CH-1:0] eng_dfi_step_pending,
    output logic                        eng_dfi_job_done,
    output job_status_e                 eng_dfi_job_status,
    output logic        [     CH_W-1:0] eng_dfi_timeout_ch,
    output logic        [NUM_STEPS-1:0] eng_dfi_step_err,
    output logic                        eng_regs_osc_reject,
    output logic        [         63:0] eng_ls_signature,

    // COMPARATOR
    output logic ls_safe_mismatch
);

  typedef struct packed {
    logic                 safe_abort;
    logic                 job_start;
    job_e                 job;
    logic                 hs_busy;
    logic [NUM_CH-1:0]    win_grant;
    fsp_cfg_t             cfg;
    mrt_entry_t           mrt_rd_data;
    trim_data_t           trim_rd_data;
    logic                 cmd_ready;
    logic                 rsp_valid;
    logic [CH_W-1:0]      rsp_ch;
    logic                 rsp_last;
    logic [BEAT_W-1:0]    rsp_data;
    logic [NUM_LANES-1:0] gate_early;
    logic [NUM_LANES-1:0] gate_late;
  } engine_in_t;

  typedef struct packed {
    logic              cmd_valid;
    cmd_req_t          cmd_req;
    logic [BEAT_W-1:0] cmd_data;
  } out_cmd_t;

  typedef struct packed {
    trim_wr_t    trim_wr;
    trim_rd_t    trim_rd;
    trim_delta_t delta;
  } out_trim_t;

  typedef struct packed {
    logic                 mrt_rd_valid;
    logic [MRT_IDX_W-1:0] mrt_rd_idx;
  } out_mrt_t;

  typedef struct packed {
    logic [NUM_CH-1:0]    phyupd_req;
    logic [NUM_CH-1:0]    step_pending;
    logic                 job_done;
    job_status_e          job_status;
    logic [CH_W-1:0]      timeout_ch;
    logic [NUM_STEPS-1:0] step_err;
    logic                 osc_reject;
  } out_dfi_t;

  typedef struct packed {
    out_cmd_t    cmd;
    out_trim_t   trim;
    out_mrt_t    mrt;
    out_dfi_t    dfi;
    logic [63:0] signature;
  } engine_out_t;

  localparam int unsigned NUM_GROUPS = 5;
  localparam int unsigned PRIME_W = 2;
  localparam logic [PRIME_W-1:0] PRIME_CYCLES = 2'd2;  // delay-line depth

  // ENGINE B RESET, TWO CYCLES LATE
  logic rst_n_engine_b;

  mrw_rst_sync u_rst_delay_b (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_engine_b)
  );

  // INPUT DELAY LINE
  engine_in_t engine_in_a;
  engine_in_t engine_in_d1_q;
  engine_in_t engine_in_d2_q;

  assign engine_in_a = '{
          safe_abort: safe_eng_abort,
          job_start: dfi_eng_job_start,
          job: dfi_eng_job,
          hs_busy: dfi_eng_hs_busy,
          win_grant: dfi_eng_win_grant,
          cfg: regs_eng_cfg,
          mrt_rd_data: regs_eng_mrt_rd_data,
          trim_rd_data: drv_eng_trim_rd_data,
          cmd_ready: cmd_req_ready,
          rsp_valid: cmd_rsp_valid,
          rsp_ch: cmd_rsp_ch,
          rsp_last: cmd_rsp_last,
          rsp_data: cmd_rsp_data,
          gate_early: phy_gate_early,
          gate_late: phy_gate_late
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_in_d1_q <= '0;
      engine_in_d2_q <= '0;
    end else begin
      engine_in_d1_q <= engine_in_a;
      engine_in_d2_q <= engine_in_d1_q;
    end
  end

  // ENGINE A
  engine_out_t engine_out_a;

  mrw_train_engine #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI)
  ) u_engine_a (
      .clk                  (clk),
      .rst_n                (rst_n),
      .safe_eng_abort       (engine_in_a.safe_abort),
      .dfi_eng_job_start    (engine_in_a.job_start),
      .dfi_eng_job          (engine_in_a.job),
      .dfi_eng_hs_busy      (engine_in_a.hs_busy),
      .dfi_eng_win_grant    (engine_in_a.win_grant),
      .regs_eng_cfg         (engine_in_a.cfg),
      .regs_eng_mrt_rd_data (engine_in_a.mrt_rd_data),
      .drv_eng_trim_rd_data (engine_in_a.trim_rd_data),
      .cmd_req_ready        (engine_in_a.cmd_ready),
      .cmd_rsp_valid        (engine_in_a.rsp_valid),
      .cmd_rsp_ch           (engine_in_a.rsp_ch),
      .cmd_rsp_last         (engine_in_a.rsp_last),
      .cmd_rsp_data         (engine_in_a.rsp_data),
      .phy_gate_early       (engine_in_a.gate_early),
      .phy_gate_late        (engine_in_a.gate_late),
      .eng_cmd_valid        (engine_out_a.cmd.cmd_valid),
      .eng_cmd_req          (engine_out_a.cmd.cmd_req),
      .eng_cmd_data         (engine_out_a.cmd.cmd_data),
      .eng_drv_trim_wr      (engine_out_a.trim.trim_wr),
      .eng_drv_trim_rd      (engine_out_a.trim.trim_rd),
      .eng_drv_delta        (engine_out_a.trim.delta),
      .eng_regs_mrt_rd_valid(engine_out_a.mrt.mrt_rd_valid),
      .eng_regs_mrt_rd_idx  (engine_out_a.mrt.mrt_rd_idx),
      .eng_dfi_phyupd_req   (engine_out_a.dfi.phyupd_req),
      .eng_dfi_step_pending (engine_out_a.dfi.step_pending),
      .eng_dfi_job_done     (engine_out_a.dfi.job_done),
      .eng_dfi_job_status   (engine_out_a.dfi.job_status),
      .eng_dfi_timeout_ch   (engine_out_a.dfi.timeout_ch),
      .eng_dfi_step_err     (engine_out_a.dfi.step_err),
      .eng_regs_osc_reject  (engine_out_a.dfi.osc_reject),
      .eng_ls_signature     (engine_out_a.signature)
  );

  // ENGINE B
  engine_out_t engine_out_b;

  mrw_train_engine #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI)
  ) u_engine_b (
      .clk                  (clk),
      .rst_n                (rst_n_engine_b),
      .safe_eng_abort       (engine_in_d2_q.safe_abort),
      .dfi_eng_job_start    (engine_in_d2_q.job_start),
      .dfi_eng_job          (engine_in_d2_q.job),
      .dfi_eng_hs_busy      (engine_in_d2_q.hs_busy),
      .dfi_eng_win_grant    (engine_in_d2_q.win_grant),
      .regs_eng_cfg         (engine_in_d2_q.cfg),
      .regs_eng_mrt_rd_data (engine_in_d2_q.mrt_rd_data),
      .drv_eng_trim_rd_data (engine_in_d2_q.trim_rd_data),
      .cmd_req_ready        (engine_in_d2_q.cmd_ready),
      .cmd_rsp_valid        (engine_in_d2_q.rsp_valid),
      .cmd_rsp_ch           (engine_in_d2_q.rsp_ch),
      .cmd_rsp_last         (engine_in_d2_q.rsp_last),
      .cmd_rsp_data         (engine_in_d2_q.rsp_data),
      .phy_gate_early       (engine_in_d2_q.gate_early),
      .phy_gate_late        (engine_in_d2_q.gate_late),
      .eng_cmd_valid        (engine_out_b.cmd.cmd_valid),
      .eng_cmd_req          (engine_out_b.cmd.cmd_req),
      .eng_cmd_data         (engine_out_b.cmd.cmd_data),
      .eng_drv_trim_wr      (engine_out_b.trim.trim_wr),
      .eng_drv_trim_rd      (engine_out_b.trim.trim_rd),
      .eng_drv_delta        (engine_out_b.trim.delta),
      .eng_regs_mrt_rd_valid(engine_out_b.mrt.mrt_rd_valid),
      .eng_regs_mrt_rd_idx  (engine_out_b.mrt.mrt_rd_idx),
      .eng_dfi_phyupd_req   (engine_out_b.dfi.phyupd_req),
      .eng_dfi_step_pending (engine_out_b.dfi.step_pending),
      .eng_dfi_job_done     (engine_out_b.dfi.job_done),
      .eng_dfi_job_status   (engine_out_b.dfi.job_status),
      .eng_dfi_timeout_ch   (engine_out_b.dfi.timeout_ch),
      .eng_dfi_step_err     (engine_out_b.dfi.step_err),
      .eng_regs_osc_reject  (engine_out_b.dfi.osc_reject),
      .eng_ls_signature     (engine_out_b.signature)
  );

  // ENGINE A OUTPUT DELAY LINE
  engine_out_t engine_out_a_d1_q;
  engine_out_t engine_out_a_d2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_out_a_d1_q <= '0;
      engine_out_a_d2_q <= '0;
    end else begin
      engine_out_a_d1_q <= engine_out_a;
      engine_out_a_d2_q <= engine_out_a_d1_q;
    end
  end

  // PRIMING
  logic [PRIME_W-1:0] prime_count_q;
  logic               compare_en;

  assign compare_en = (prime_count_q == PRIME_CYCLES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime_count_q <= '0;
    end else if (!compare_en) begin
      prime_count_q <= prime_count_q + PRIME_W'(1);
    end
  end

  // COMPARATOR
  engine_out_t                  engine_diff;
  logic        [NUM_GROUPS-1:0] group_diff;
  logic        [NUM_GROUPS-1:0] group_diff_q;
  logic                         mismatch_q;

  assign engine_diff = engine_out_a_d2_q ^ engine_out_b;

  assign group_diff = {
    |engine_diff.cmd, |engine_diff.trim, |engine_diff.mrt, |engine_diff.dfi, |engine_diff.signature
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_diff_q <= '0;
      mismatch_q   <= 1'b0;
    end else begin
      group_diff_q <= compare_en ? group_diff : '0;
      mismatch_q   <= |group_diff_q;
    end
  end

  // OUTPUTS
  assign eng_cmd_valid         = engine_out_a.cmd.cmd_valid;
  assign eng_cmd_req           = engine_out_a.cmd.cmd_req;
  assign eng_cmd_data          = engine_out_a.cmd.cmd_data;
  assign eng_drv_trim_wr       = engine_out_a.trim.trim_wr;
  assign eng_drv_trim_rd       = engine_out_a.trim.trim_rd;
  assign eng_drv_delta         = engine_out_a.trim.delta;
  assign eng_regs_mrt_rd_valid = engine_out_a.mrt.mrt_rd_valid;
  assign eng_regs_mrt_rd_idx   = engine_out_a.mrt.mrt_rd_idx;
  assign eng_dfi_phyupd_req    = engine_out_a.dfi.phyupd_req;
  assign eng_dfi_step_pending  = engine_out_a.dfi.step_pending;
  assign eng_dfi_job_done      = engine_out_a.dfi.job_done;
  assign eng_dfi_job_status    = engine_out_a.dfi.job_status;
  assign eng_dfi_timeout_ch    = engine_out_a.dfi.timeout_ch;
  assign eng_dfi_step_err      = engine_out_a.dfi.step_err;
  assign eng_regs_osc_reject   = engine_out_a.dfi.osc_reject;
  assign eng_ls_signature      = engine_out_a.signature;
  assign ls_safe_mismatch      = mismatch_q;

endmodule
