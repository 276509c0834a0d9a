// Drift and gate steps leave the tracker within four taps, and only into an open window.
module mrw_drift_step_fv
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 1,
    parameter  int unsigned LANES_PER_CH = 1,
    localparam int unsigned LANES        = NUM_CH * LANES_PER_CH
) (
    input logic clk,
    input logic rst_n,

    input logic                  safe_eng_abort,
    input logic                  dfi_eng_hs_busy,
    input logic     [NUM_CH-1:0] dfi_eng_win_grant,
    input fsp_cfg_t              regs_eng_cfg,
    input logic     [ LANES-1:0] phy_gate_early,
    input logic     [ LANES-1:0] phy_gate_late,

    input logic                          seq_drift_osc_done,
    input logic       [ OSC_COUNT_W-1:0] seq_drift_osc_count,
    input trim_data_t                    seq_drift_osc_base,
    input trim_data_t [LANES_PER_CH-1:0] seq_drift_osc_ofs,
    input logic                          seq_drift_track_on,
    input logic       [        CH_W-1:0] seq_drift_track_ch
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
  trim_delta_t              eng_drv_delta;
  logic        [NUM_CH-1:0] eng_dfi_step_pending;
  logic        [NUM_CH-1:0] eng_dfi_phyupd_req;
  logic        [      15:0] drift_eng_signature;
  logic                     drift_seq_osc_req;
  logic        [  CH_W-1:0] drift_seq_osc_ch;
  logic                     drift_seq_osc_read;
  logic                     drift_eng_osc_reject;

  mrw_drift_track #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH)
  ) u_drift_track (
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
      .drift_eng_osc_reject(drift_eng_osc_reject),
      .eng_drv_delta       (eng_drv_delta),
      .eng_dfi_step_pending(eng_dfi_step_pending),
      .eng_dfi_phyupd_req  (eng_dfi_phyupd_req),
      .drift_eng_signature (drift_eng_signature)
  );

  // STEP RANGE
  logic signed [3:0] step;

  assign step = signed'(eng_drv_delta.step);

  always_comb begin
    if (started_q && eng_drv_delta.valid) assert (step >= -4 && step <= 4);
  end

  // A lane operation needs its channel's window and a step that moves something.
  always_comb begin
    if (started_q && eng_drv_delta.valid) assert (dfi_eng_win_grant[eng_drv_delta.ch]);
    if (started_q && eng_drv_delta.valid) assert (step != 0);
  end

  // REQUESTS
  // A request follows a cycle with TRACK_EN or GATE_TRACK_EN set and no handshake
  // or abort, and the sequencer is asked only for a channel being measured.
  logic run_q = 1'b0;

  always_ff @(posedge clk) begin
    run_q <= (regs_eng_cfg.track_en || regs_eng_cfg.gate_track_en) && !dfi_eng_hs_busy &&
        !safe_eng_abort && rst_n;
  end

  always_comb begin
    if (started_q && eng_dfi_phyupd_req != '0) assert (run_q);
    if (started_q && drift_seq_osc_req) assert (eng_dfi_phyupd_req[drift_seq_osc_ch]);
  end

  // REACHABILITY OF BOTH LIMITS
  always_comb begin
    if (started_q) cover (eng_drv_delta.valid && eng_drv_delta.gate && step > 0);
    if (started_q) cover (eng_drv_delta.valid && eng_drv_delta.gate && step < 0);
    if (started_q) cover (eng_drv_delta.valid && !eng_drv_delta.gate && step == 4);
    if (started_q) cover (eng_drv_delta.valid && !eng_drv_delta.gate && step == -4);
  end

endmodule
