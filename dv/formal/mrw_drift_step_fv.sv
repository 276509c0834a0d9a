// Drift and gate steps leave the tracker within four taps.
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
    input logic     [ LANES-1:0] phy_gate_late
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

  // REACHABILITY OF BOTH LIMITS
  always_comb begin
    if (started_q) cover (eng_drv_delta.valid && step > 0);
    if (started_q) cover (eng_drv_delta.valid && step < 0);
  end

endmodule
