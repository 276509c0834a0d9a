// Read-gate drift tracking from the gate monitor's early and late samples.
module mrw_drift_track
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH       = 2,
    parameter int unsigned LANES_PER_CH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                           safe_eng_abort,
    input logic                           dfi_eng_hs_busy,
    input logic     [         NUM_CH-1:0] dfi_eng_win_grant,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only GATE_TRACK_EN is used until oscillator tracking is built
    input fsp_cfg_t                       regs_eng_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_CH*LANES_PER_CH-1:0] phy_gate_early,
    input logic     [NUM_CH*LANES_PER_CH-1:0] phy_gate_late,

    // OSCILLATOR MEASUREMENT BY THE SEQUENCER
    output logic                                drift_seq_osc_req,
    output logic       [CH_W-1:0]               drift_seq_osc_ch,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                seq_drift_osc_done,
    input  logic       [OSC_COUNT_W-1:0]        seq_drift_osc_count,
    input  trim_data_t                          seq_drift_osc_base,
    input  trim_data_t [LANES_PER_CH-1:0]       seq_drift_osc_ofs,
    /* verilator lint_on UNUSEDSIGNAL */

    output trim_delta_t              eng_drv_delta,
    output logic        [NUM_CH-1:0] eng_dfi_step_pending,
    output logic        [NUM_CH-1:0] eng_dfi_phyupd_req,
    output logic                     drift_eng_osc_reject,
    output logic        [      15:0] drift_eng_signature
);

  localparam int unsigned NUM_LANES = NUM_CH * LANES_PER_CH;
  localparam int GATE_VOTE_LIMIT = 8;  // net late-minus-early samples for one step
  localparam int unsigned GATE_SETTLE_CYCLES = 64;  // votes held cleared after a step
  localparam int unsigned VOTE_W = $clog2(GATE_VOTE_LIMIT) + 2;
  localparam int unsigned SETTLE_W = $clog2(GATE_SETTLE_CYCLES + 1);
  localparam int unsigned LANE_IDX_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;

  typedef struct packed {
    logic signed [VOTE_W-1:0] vote;
    logic                     pending;
    logic                     later;    // pending step is +1 tap
    logic [SETTLE_W-1:0]      settle;
  } gate_lane_t;

  gate_lane_t [NUM_LANES-1:0] lane_q;
  gate_lane_t [NUM_LANES-1:0] lane_d;

  logic tracking;
  logic [NUM_LANES-1:0] lane_ready;
  logic [NUM_LANES-1:0] lane_applied;
  logic [LANE_IDX_W-1:0] pick;
  logic pick_valid;

  assign tracking = regs_eng_cfg.gate_track_en && !dfi_eng_hs_busy && !safe_eng_abort;

  // LANES WITH A STEP AND AN OPEN WINDOW
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lane = 0; lane < LANES_PER_CH; lane++) begin
        lane_ready[ch*LANES_PER_CH+lane] = lane_q[ch*LANES_PER_CH+lane].pending &&
                                           dfi_eng_win_grant[ch];
      end
    end
  end

  // ONE LANE A CYCLE, LOWEST FIRST
  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int idx = NUM_LANES - 1; idx >= 0; idx--) begin
      if (lane_ready[idx]) begin
        pick = LANE_IDX_W'(idx);
        pick_valid = tracking;
      end
    end
    lane_applied = '0;
    lane_applied[pick] = pick_valid;
  end

  // VOTES AND PENDING STEPS
  always_comb begin
    for (int idx = 0; idx < NUM_LANES; idx++) begin
      lane_d[idx] = lane_q[idx];
      if (!tracking) begin
        lane_d[idx] = '0;
      end else if (lane_q[idx].pending) begin
        if (lane_applied[idx]) begin
          lane_d[idx].pending = 1'b0;
          lane_d[idx].later   = 1'b0;
          lane_d[idx].settle  = SETTLE_W'(GATE_SETTLE_CYCLES);
        end
      end else if (lane_q[idx].settle != '0) begin
        lane_d[idx].settle = lane_q[idx].settle - 1'b1;
      end else begin
        lane_d[idx].vote = lane_q[idx].vote + VOTE_W'(phy_gate_late[idx])
                         - VOTE_W'(phy_gate_early[idx]);
        if (lane_d[idx].vote == VOTE_W'(GATE_VOTE_LIMIT)) begin
          lane_d[idx].vote = '0;
          lane_d[idx].pending = 1'b1;
          lane_d[idx].later = 1'b1;
        end else if (lane_d[idx].vote == -VOTE_W'(GATE_VOTE_LIMIT)) begin
          lane_d[idx].vote = '0;
          lane_d[idx].pending = 1'b1;
          lane_d[idx].later = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else if (safe_eng_abort) begin
      lane_q <= '0;
    end else begin
      lane_q <= lane_d;
    end
  end

  // OUTPUTS
  always_comb begin
    eng_drv_delta = '0;
    eng_drv_delta.valid = pick_valid;
    eng_drv_delta.gate = pick_valid;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      eng_dfi_step_pending[ch] = 1'b0;
      for (int lane = 0; lane < LANES_PER_CH; lane++) begin
        eng_dfi_step_pending[ch] |= lane_q[ch*LANES_PER_CH+lane].pending && !safe_eng_abort;
        if (pick_valid && (pick == LANE_IDX_W'(ch * LANES_PER_CH + lane))) begin
          eng_drv_delta.ch   = CH_W'(ch);
          eng_drv_delta.lane = LANE_W'(lane);
          eng_drv_delta.step = lane_q[ch*LANES_PER_CH+lane].later ? 4'sd1 : -4'sd1;
        end
      end
    end
  end

  assign eng_dfi_phyupd_req = '0;
  assign drift_seq_osc_req = 1'b0;
  assign drift_seq_osc_ch = '0;
  assign drift_eng_osc_reject = 1'b0;

  // STATE SIGNATURE
  localparam int unsigned SIG_W = 16;
  localparam int unsigned STATE_W = NUM_LANES * $bits(gate_lane_t);
  localparam int unsigned SIG_CHUNKS = (STATE_W + SIG_W - 1) / SIG_W;

  logic [SIG_CHUNKS*SIG_W-1:0] state_bits;

  assign state_bits = (SIG_CHUNKS * SIG_W)'(lane_q);

  always_comb begin
    drift_eng_signature = '0;
    for (int chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      drift_eng_signature ^= state_bits[chunk*SIG_W+:SIG_W];
    end
  end

endmodule
