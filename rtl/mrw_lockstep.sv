// Two training engines and their response filters in lockstep, side B two cycles behind, with a registered comparator.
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
    input logic                       rec_eng_cmd_ready,
    input logic       [NUM_LANES-1:0] phy_gate_early,
    input logic       [NUM_LANES-1:0] phy_gate_late,

    // COMMAND PORT
    input  logic               mux_filt_cmd_valid,
    input  logic    [CH_W-1:0] mux_filt_cmd_ch,
    input  cmd_op_e            mux_filt_cmd_op,
    input  logic               mux_filt_cmd_last,
    input  logic               rec_filt_hold_valid,
    input  logic               cmd_req_ready,
    output logic               filt_cmd_valid,
    output logic               filt_rec_cmd_ready,
    output logic               filt_rec_block,
    output logic               filt_rec_fin_valid,
    output logic    [CH_W-1:0] filt_rec_fin_ch,
    output logic               filt_rec_fin_open,

    // RESPONSE PORT
    input logic              cmd_rsp_valid,
    input logic [  CH_W-1:0] cmd_rsp_ch,
    input logic              cmd_rsp_last,
    input logic [BEAT_W-1:0] cmd_rsp_data,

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

    // REGISTER FILE
    output logic            filt_regs_rsp_err,
    output logic            filt_regs_drain_timeout,
    output logic [CH_W-1:0] filt_regs_drain_ch,

    // SAFE STATE
    input  logic regs_ls_clear,
    output logic ls_safe_clear,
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
    logic [NUM_LANES-1:0] gate_early;
    logic [NUM_LANES-1:0] gate_late;
  } engine_in_t;

  typedef struct packed {
    logic              cmd_valid;
    logic [CH_W-1:0]   cmd_ch;
    cmd_op_e           cmd_op;
    logic              cmd_last;
    logic              hold_valid;
    logic              cmd_ready;
    logic              rsp_valid;
    logic [CH_W-1:0]   rsp_ch;
    logic              rsp_last;
    logic [BEAT_W-1:0] rsp_data;
  } filter_in_t;

  // Side B's resynchronisation follows filter A, so an upset of filter B
  // cannot hold a clear.
  typedef struct packed {
    logic clear;
    logic mismatch;
    logic idle;
    logic offer;
  } resync_in_t;

  typedef struct packed {
    logic          drain_all;
    logic          clear;
    logic          safe_clear;
    resync_state_t state;
  } resync_out_t;

  typedef struct packed {
    logic              valid;
    logic [CH_W-1:0]   ch;
    logic              last;
    logic [BEAT_W-1:0] data;
  } beat_t;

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

  // The filtered beat data is left out, the state signature holds it.
  typedef struct packed {
    logic            cmd_valid;
    logic            cmd_ready;
    logic            block;
    logic            fin_valid;
    logic [CH_W-1:0] fin_ch;
    logic            fin_open;
    logic            rsp_valid;
    logic [CH_W-1:0] rsp_ch;
    logic            rsp_last;
    logic            rsp_err;
    logic            drain_timeout;
    logic [CH_W-1:0] drain_ch;
    logic            idle;
  } filter_out_t;

  typedef struct packed {
    out_cmd_t    cmd;
    out_trim_t   trim;
    out_mrt_t    mrt;
    out_dfi_t    dfi;
    filter_out_t filter;
    resync_out_t resync;
    logic [63:0] signature;  // engine and filter folds
  } side_out_t;

  localparam int unsigned NUM_GROUPS = 7;
  localparam int unsigned PRIME_W = 2;
  localparam logic [PRIME_W-1:0] PRIME_CYCLES = 2'd2;  // delay-line depth

  // ENGINE B RESET, TWO CYCLES LATE
  logic rst_n_engine_b;

  mrw_rst_sync u_rst_delay_b (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_engine_b)
  );

  // INPUT DELAY LINES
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
          cmd_ready: rec_eng_cmd_ready,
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

  // FAULT CLEAR RESYNC
  // A clear that meets a lockstep difference under the fault would only
  // latch it again. It is kept back while every channel drains, both
  // filters are reset two cycles apart, and the comparator has flushed.
  // Each side has its own controller, timed by filter A and the port only.
  // Filter A drives the port, and an upset in filter B must not hold the
  // clear for ever.
  filter_out_t filter_out_a;
  filter_out_t filter_out_b;
  logic        mismatch_q;
  resync_in_t  resync_in_a;
  resync_in_t  resync_in_d1_q;
  resync_in_t  resync_in_d2_q;
  resync_out_t resync_out_a;
  resync_out_t resync_out_b;

  assign resync_in_a = '{
          clear: regs_ls_clear,
          mismatch: mismatch_q,
          idle: filter_out_a.idle,
          offer: filter_out_a.cmd_valid
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_in_d1_q <= '0;
      resync_in_d2_q <= '0;
    end else begin
      resync_in_d1_q <= resync_in_a;
      resync_in_d2_q <= resync_in_d1_q;
    end
  end

  mrw_ls_resync u_resync_a (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_resync_clear    (resync_in_a.clear),
      .safe_resync_abort    (engine_in_a.safe_abort),
      .ls_resync_mismatch   (resync_in_a.mismatch),
      .filt_resync_idle     (resync_in_a.idle),
      .filt_resync_offer    (resync_in_a.offer),
      .resync_filt_drain_all(resync_out_a.drain_all),
      .resync_filt_clear    (resync_out_a.clear),
      .resync_safe_clear    (resync_out_a.safe_clear),
      .resync_ls_state      (resync_out_a.state)
  );

  mrw_ls_resync u_resync_b (
      .clk                  (clk),
      .rst_n                (rst_n_engine_b),
      .regs_resync_clear    (resync_in_d2_q.clear),
      .safe_resync_abort    (engine_in_d2_q.safe_abort),
      .ls_resync_mismatch   (resync_in_d2_q.mismatch),
      .filt_resync_idle     (resync_in_d2_q.idle),
      .filt_resync_offer    (resync_in_d2_q.offer),
      .resync_filt_drain_all(resync_out_b.drain_all),
      .resync_filt_clear    (resync_out_b.clear),
      .resync_safe_clear    (resync_out_b.safe_clear),
      .resync_ls_state      (resync_out_b.state)
  );

  assign ls_safe_clear = resync_out_a.safe_clear;

  // filter inputs from outside the wrapper
  filter_in_t filter_in_a;
  filter_in_t filter_in_d1_q;
  filter_in_t filter_in_d2_q;

  assign filter_in_a = '{
          cmd_valid: mux_filt_cmd_valid,
          cmd_ch: mux_filt_cmd_ch,
          cmd_op: mux_filt_cmd_op,
          cmd_last: mux_filt_cmd_last,
          hold_valid: rec_filt_hold_valid,
          cmd_ready: cmd_req_ready,
          rsp_valid: cmd_rsp_valid,
          rsp_ch: cmd_rsp_ch,
          rsp_last: cmd_rsp_last,
          rsp_data: cmd_rsp_data
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_in_d1_q <= '0;
      filter_in_d2_q <= '0;
    end else begin
      filter_in_d1_q <= filter_in_a;
      filter_in_d2_q <= filter_in_d1_q;
    end
  end

  // ENGINE A
  beat_t       filter_beat_a;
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
      .cmd_rsp_valid        (filter_beat_a.valid),
      .cmd_rsp_ch           (filter_beat_a.ch),
      .cmd_rsp_last         (filter_beat_a.last),
      .cmd_rsp_data         (filter_beat_a.data),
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
  beat_t       filter_beat_b;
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
      .cmd_rsp_valid        (filter_beat_b.valid),
      .cmd_rsp_ch           (filter_beat_b.ch),
      .cmd_rsp_last         (filter_beat_b.last),
      .cmd_rsp_data         (filter_beat_b.data),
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

  // RESPONSE FILTERS
  // Each side has its own filter, so an upset in the counts reaches one
  // engine only and shows at the comparator.
  logic [63:0] filter_signature_a;
  logic [63:0] filter_signature_b;

  mrw_rsp_filter #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH)
  ) u_filter_a (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .safe_eng_abort         (engine_in_a.safe_abort),
      .eng_filt_job_done      (engine_out_a.dfi.job_done),
      .eng_filt_job_status    (engine_out_a.dfi.job_status),
      .regs_filt_step_limit   (engine_in_a.cfg.step_limit),
      .mux_filt_cmd_valid     (filter_in_a.cmd_valid),
      .mux_filt_cmd_ch        (filter_in_a.cmd_ch),
      .mux_filt_cmd_op        (filter_in_a.cmd_op),
      .mux_filt_cmd_last      (filter_in_a.cmd_last),
      .cmd_req_ready          (filter_in_a.cmd_ready),
      .filt_cmd_valid         (filter_out_a.cmd_valid),
      .filt_rec_cmd_ready     (filter_out_a.cmd_ready),
      .filt_rec_block         (filter_out_a.block),
      .eng_filt_cmd_valid     (engine_out_a.cmd.cmd_valid),
      .rec_filt_hold_valid    (filter_in_a.hold_valid),
      .filt_rec_fin_valid     (filter_out_a.fin_valid),
      .filt_rec_fin_ch        (filter_out_a.fin_ch),
      .filt_rec_fin_open      (filter_out_a.fin_open),
      .cmd_rsp_valid          (filter_in_a.rsp_valid),
      .cmd_rsp_ch             (filter_in_a.rsp_ch),
      .cmd_rsp_last           (filter_in_a.rsp_last),
      .cmd_rsp_data           (filter_in_a.rsp_data),
      .filt_eng_rsp_valid     (filter_beat_a.valid),
      .filt_eng_rsp_ch        (filter_beat_a.ch),
      .filt_eng_rsp_last      (filter_beat_a.last),
      .filt_eng_rsp_data      (filter_beat_a.data),
      .filt_regs_rsp_err      (filter_out_a.rsp_err),
      .filt_regs_drain_timeout(filter_out_a.drain_timeout),
      .filt_regs_drain_ch     (filter_out_a.drain_ch),
      .ls_filt_drain_all      (resync_out_a.drain_all),
      .ls_filt_clear          (resync_out_a.clear),
      .filt_ls_idle           (filter_out_a.idle),
      .filt_ls_signature      (filter_signature_a)
  );

  mrw_rsp_filter #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH)
  ) u_filter_b (
      .clk                    (clk),
      .rst_n                  (rst_n_engine_b),
      .safe_eng_abort         (engine_in_d2_q.safe_abort),
      .eng_filt_job_done      (engine_out_b.dfi.job_done),
      .eng_filt_job_status    (engine_out_b.dfi.job_status),
      .regs_filt_step_limit   (engine_in_d2_q.cfg.step_limit),
      .mux_filt_cmd_valid     (filter_in_d2_q.cmd_valid),
      .mux_filt_cmd_ch        (filter_in_d2_q.cmd_ch),
      .mux_filt_cmd_op        (filter_in_d2_q.cmd_op),
      .mux_filt_cmd_last      (filter_in_d2_q.cmd_last),
      .cmd_req_ready          (filter_in_d2_q.cmd_ready),
      .filt_cmd_valid         (filter_out_b.cmd_valid),
      .filt_rec_cmd_ready     (filter_out_b.cmd_ready),
      .filt_rec_block         (filter_out_b.block),
      .eng_filt_cmd_valid     (engine_out_b.cmd.cmd_valid),
      .rec_filt_hold_valid    (filter_in_d2_q.hold_valid),
      .filt_rec_fin_valid     (filter_out_b.fin_valid),
      .filt_rec_fin_ch        (filter_out_b.fin_ch),
      .filt_rec_fin_open      (filter_out_b.fin_open),
      .cmd_rsp_valid          (filter_in_d2_q.rsp_valid),
      .cmd_rsp_ch             (filter_in_d2_q.rsp_ch),
      .cmd_rsp_last           (filter_in_d2_q.rsp_last),
      .cmd_rsp_data           (filter_in_d2_q.rsp_data),
      .filt_eng_rsp_valid     (filter_beat_b.valid),
      .filt_eng_rsp_ch        (filter_beat_b.ch),
      .filt_eng_rsp_last      (filter_beat_b.last),
      .filt_eng_rsp_data      (filter_beat_b.data),
      .filt_regs_rsp_err      (filter_out_b.rsp_err),
      .filt_regs_drain_timeout(filter_out_b.drain_timeout),
      .filt_regs_drain_ch     (filter_out_b.drain_ch),
      .ls_filt_drain_all      (resync_out_b.drain_all),
      .ls_filt_clear          (resync_out_b.clear),
      .filt_ls_idle           (filter_out_b.idle),
      .filt_ls_signature      (filter_signature_b)
  );

  assign filter_out_a.rsp_valid = filter_beat_a.valid;
  assign filter_out_a.rsp_ch    = filter_beat_a.ch;
  assign filter_out_a.rsp_last  = filter_beat_a.last;
  assign filter_out_b.rsp_valid = filter_beat_b.valid;
  assign filter_out_b.rsp_ch    = filter_beat_b.ch;
  assign filter_out_b.rsp_last  = filter_beat_b.last;

  // SIDE OUTPUTS
  side_out_t side_out_a;
  side_out_t side_out_b;

  assign side_out_a = '{
          cmd: engine_out_a.cmd,
          trim: engine_out_a.trim,
          mrt: engine_out_a.mrt,
          dfi: engine_out_a.dfi,
          filter: filter_out_a,
          resync: resync_out_a,
          signature: engine_out_a.signature ^ filter_signature_a
      };

  assign side_out_b = '{
          cmd: engine_out_b.cmd,
          trim: engine_out_b.trim,
          mrt: engine_out_b.mrt,
          dfi: engine_out_b.dfi,
          filter: filter_out_b,
          resync: resync_out_b,
          signature: engine_out_b.signature ^ filter_signature_b
      };

  // SIDE A OUTPUT DELAY LINE
  side_out_t side_out_a_d1_q;
  side_out_t side_out_a_d2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_out_a_d1_q <= '0;
      side_out_a_d2_q <= '0;
    end else begin
      side_out_a_d1_q <= side_out_a;
      side_out_a_d2_q <= side_out_a_d1_q;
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
  side_out_t                  side_diff;
  logic      [NUM_GROUPS-1:0] group_diff;
  logic      [NUM_GROUPS-1:0] group_diff_q;

  assign side_diff = side_out_a_d2_q ^ side_out_b;

  assign group_diff = {
    |side_diff.cmd,
    |side_diff.trim,
    |side_diff.mrt,
    |side_diff.dfi,
    |side_diff.filter,
    |side_diff.resync,
    |side_diff.signature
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
  assign eng_cmd_valid           = engine_out_a.cmd.cmd_valid;
  assign eng_cmd_req             = engine_out_a.cmd.cmd_req;
  assign eng_cmd_data            = engine_out_a.cmd.cmd_data;
  assign eng_drv_trim_wr         = engine_out_a.trim.trim_wr;
  assign eng_drv_trim_rd         = engine_out_a.trim.trim_rd;
  assign eng_drv_delta           = engine_out_a.trim.delta;
  assign eng_regs_mrt_rd_valid   = engine_out_a.mrt.mrt_rd_valid;
  assign eng_regs_mrt_rd_idx     = engine_out_a.mrt.mrt_rd_idx;
  assign eng_dfi_phyupd_req      = engine_out_a.dfi.phyupd_req;
  assign eng_dfi_step_pending    = engine_out_a.dfi.step_pending;
  assign eng_dfi_job_done        = engine_out_a.dfi.job_done;
  assign eng_dfi_job_status      = engine_out_a.dfi.job_status;
  assign eng_dfi_timeout_ch      = engine_out_a.dfi.timeout_ch;
  assign eng_dfi_step_err        = engine_out_a.dfi.step_err;
  assign eng_regs_osc_reject     = engine_out_a.dfi.osc_reject;
  assign eng_ls_signature        = side_out_a.signature;
  assign filt_cmd_valid          = filter_out_a.cmd_valid;
  assign filt_rec_cmd_ready      = filter_out_a.cmd_ready;
  assign filt_rec_block          = filter_out_a.block;
  assign filt_rec_fin_valid      = filter_out_a.fin_valid;
  assign filt_rec_fin_ch         = filter_out_a.fin_ch;
  assign filt_rec_fin_open       = filter_out_a.fin_open;
  assign filt_regs_rsp_err       = filter_out_a.rsp_err;
  assign filt_regs_drain_timeout = filter_out_a.drain_timeout;
  assign filt_regs_drain_ch      = filter_out_a.drain_ch;
  assign ls_safe_mismatch        = mismatch_q;

endmodule
