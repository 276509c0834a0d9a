// Calibration pattern store and per-DQ response checker.
module mrw_pattern
  import mrw_pkg::*;
#(
    parameter  int unsigned LANES_PER_CH = 2,
    localparam int unsigned NUM_DQ       = DQ_PER_LANE * LANES_PER_CH,
    localparam int unsigned BEAT_W       = BEAT_XFERS * NUM_DQ
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    seq_pat_clear,
    input  logic                    seq_pat_load,
    input  logic [             7:0] seq_pat_lo,
    input  logic [             7:0] seq_pat_hi,
    input  logic [             7:0] seq_pat_inv,
    input  logic                    seq_pat_rsp_valid,
    input  logic                    seq_pat_rsp_last,
    input  logic [      BEAT_W-1:0] seq_pat_rsp_data,
    output logic                    pat_seq_result_valid,
    output logic [      NUM_DQ-1:0] pat_seq_dq_pass,
    output logic [LANES_PER_CH-1:0] pat_seq_lane_pass,
    output logic [            15:0] pat_seq_signature
);

  localparam int unsigned BEATS_PER_RSP = 2;
  localparam int unsigned BEAT_IDX_W = 2;  // counts to 2, a third beat is an overrun
  localparam int unsigned SIG_W = 16;

  typedef struct packed {
    logic [7:0] hi;   // transfers 8 to 15
    logic [7:0] lo;   // transfers 0 to 7
    logic [7:0] inv;  // per DQ bit within a lane
  } cal_pattern_t;

  localparam int unsigned STATE_W = $bits(cal_pattern_t) + BEAT_IDX_W + 2 * NUM_DQ + 1;
  localparam int unsigned FOLD_WORDS = (STATE_W + SIG_W - 1) / SIG_W;

  // ---------------------------------------------------------------------
  // PATTERN
  // ---------------------------------------------------------------------
  cal_pattern_t pattern_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_q <= '0;
    end else if (seq_pat_clear) begin
      pattern_q <= '0;
    end else if (seq_pat_load) begin
      pattern_q.hi  <= seq_pat_hi;
      pattern_q.lo  <= seq_pat_lo;
      pattern_q.inv <= seq_pat_inv;
    end
  end

  // ---------------------------------------------------------------------
  // EXPECTED BEAT
  // ---------------------------------------------------------------------
  // beat 0 carries transfers 0 to 7, beat 1 transfers 8 to 15
  logic [BEAT_IDX_W-1:0] beat_idx_q;
  logic [    BEAT_W-1:0] expected_beat;
  logic [           7:0] pattern_byte;

  assign pattern_byte = (beat_idx_q == '0) ? pattern_q.lo : pattern_q.hi;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      for (int bit_idx = 0; bit_idx < DQ_PER_LANE; bit_idx++) begin
        expected_beat[(lane*DQ_PER_LANE+bit_idx)*BEAT_XFERS+:BEAT_XFERS] =
            pattern_byte ^ {BEAT_XFERS{pattern_q.inv[bit_idx]}};
      end
    end
  end

  // ---------------------------------------------------------------------
  // CHECK
  // ---------------------------------------------------------------------
  // A DQ passes when both beats match. A response that ends after one beat
  // or runs past two fails every DQ.
  logic [NUM_DQ-1:0] beat_match;
  logic              beat_in_range;
  logic [NUM_DQ-1:0] dq_ok_q, dq_ok_d;
  logic [BEAT_IDX_W-1:0] beat_idx_d;
  logic [NUM_DQ-1:0] dq_pass_q, dq_pass_d;
  logic result_valid_q;
  logic track_we;
  logic result_we;

  assign beat_in_range = beat_idx_q < BEAT_IDX_W'(BEATS_PER_RSP);

  always_comb begin
    for (int dq = 0; dq < NUM_DQ; dq++) begin
      beat_match[dq] = beat_in_range &&
          (seq_pat_rsp_data[dq*BEAT_XFERS+:BEAT_XFERS] ==
           expected_beat[dq*BEAT_XFERS+:BEAT_XFERS]);
    end
  end

  assign track_we  = seq_pat_clear || seq_pat_rsp_valid;
  assign result_we = seq_pat_clear || (seq_pat_rsp_valid && seq_pat_rsp_last);

  always_comb begin
    dq_ok_d    = dq_ok_q;
    beat_idx_d = beat_idx_q;
    dq_pass_d  = dq_pass_q;

    if (seq_pat_clear) begin
      dq_ok_d    = '1;
      beat_idx_d = '0;
      dq_pass_d  = '0;
    end else if (seq_pat_rsp_valid && seq_pat_rsp_last) begin
      dq_ok_d    = '1;
      beat_idx_d = '0;
      dq_pass_d  = (beat_idx_q == BEAT_IDX_W'(BEATS_PER_RSP - 1)) ? (dq_ok_q & beat_match) : '0;
    end else if (seq_pat_rsp_valid) begin
      dq_ok_d = dq_ok_q & beat_match;
      if (beat_in_range) begin
        beat_idx_d = beat_idx_q + BEAT_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_ok_q    <= '1;
      beat_idx_q <= '0;
    end else if (track_we) begin
      dq_ok_q    <= dq_ok_d;
      beat_idx_q <= beat_idx_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_pass_q <= '0;
    end else if (result_we) begin
      dq_pass_q <= dq_pass_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= !seq_pat_clear && seq_pat_rsp_valid && seq_pat_rsp_last;
    end
  end

  // ---------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------
  assign pat_seq_result_valid = result_valid_q;
  assign pat_seq_dq_pass      = dq_pass_q;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      pat_seq_lane_pass[lane] = &dq_pass_q[lane*DQ_PER_LANE+:DQ_PER_LANE];
    end
  end

  // ---------------------------------------------------------------------
  // SIGNATURE
  // ---------------------------------------------------------------------
  logic [STATE_W-1:0] state_flat;
  logic [FOLD_WORDS*SIG_W-1:0] state_padded;

  assign state_flat   = {pattern_q, beat_idx_q, dq_ok_q, dq_pass_q, result_valid_q};
  assign state_padded = (FOLD_WORDS * SIG_W)'(state_flat);

  always_comb begin
    pat_seq_signature = '0;
    for (int w = 0; w < FOLD_WORDS; w++) begin
      pat_seq_signature ^= state_padded[w*SIG_W+:SIG_W];
    end
  end

endmodule
