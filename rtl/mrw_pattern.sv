// Pattern unit: FIFO write data, expected data and per-unit response checker.
module mrw_pattern
  import mrw_pkg::*;
#(
    parameter  int unsigned LANES_PER_CH = 2,
    localparam int unsigned NUM_DQ       = DQ_PER_LANE * LANES_PER_CH,
    localparam int unsigned BEAT_W       = BEAT_XFERS * NUM_DQ
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   seq_pat_clear,
    input  logic                   seq_pat_load,
    input  logic      [       7:0] seq_pat_lo,
    input  logic      [       7:0] seq_pat_hi,
    input  logic      [       7:0] seq_pat_inv,
    input  pat_mode_e              seq_pat_mode,
    input  pattern_e               seq_pat_pattern,
    input  logic                   seq_pat_seed,
    input  logic                   seq_pat_wr_next,
    output logic      [BEAT_W-1:0] pat_seq_wr_data,
    input  logic                   seq_pat_rsp_valid,
    input  logic                   seq_pat_rsp_last,
    input  logic      [BEAT_W-1:0] seq_pat_rsp_data,
    output logic                   pat_seq_result_valid,
    output logic      [NUM_DQ-1:0] pat_seq_unit_pass,
    output logic      [      15:0] pat_seq_signature
);

  localparam int unsigned BEAT_IDX_W = 2;  // counts to 2, a third beat is an overrun
  localparam int unsigned WR_BEAT_W = 4;  // beat of the probe, pass in bits 3:1
  localparam int unsigned PASS_W = 3;  // pass of the probe, P is at most 7
  localparam int unsigned PRBS_W = 15;  // PRBS7 uses bits 6:0
  localparam int unsigned SIG_W = 16;
  localparam logic [7:0] CBT_EVEN = 8'h5A;
  localparam logic [7:0] CBT_ODD = 8'hA5;

  typedef struct packed {
    logic [7:0] hi;   // transfers 8 to 15
    logic [7:0] lo;   // transfers 0 to 7
    logic [7:0] inv;  // per DQ bit within a lane
  } cal_pattern_t;

  typedef logic [PRBS_W-1:0] prbs_t;

  // ---------------------------------------------------------------------
  // GENERATOR STEPS
  // ---------------------------------------------------------------------
  // Eight steps of one DQ's generator, unrolled: transfer t is bit t
  function automatic logic [BEAT_XFERS-1:0] prbs_bits(input prbs_t state, input logic long_prbs);
    prbs_t                  s;
    logic                   b;
    logic  [BEAT_XFERS-1:0] bits;
    s = state;
    for (int t = 0; t < BEAT_XFERS; t++) begin
      if (long_prbs) begin
        b = s[14] ^ s[13];
        s = {s[13:0], b};
      end else begin
        b = s[6] ^ s[5];
        s = {8'h00, s[5:0], b};
      end
      bits[t] = b;
    end
    return bits;
  endfunction

  function automatic prbs_t prbs_next(input prbs_t state, input logic long_prbs);
    prbs_t s;
    logic  b;
    s = state;
    for (int t = 0; t < BEAT_XFERS; t++) begin
      if (long_prbs) begin
        b = s[14] ^ s[13];
        s = {s[13:0], b};
      end else begin
        b = s[6] ^ s[5];
        s = {8'h00, s[5:0], b};
      end
    end
    return s;
  endfunction

  // Seed of DQ d, truncated to the generator width
  function automatic prbs_t prbs_seed(input int unsigned dq, input logic long_prbs);
    prbs_t seed;
    if (long_prbs) begin
      seed = 15'h7FFF ^ PRBS_W'(dq << 4);
    end else begin
      seed = {8'h00, 7'h7F ^ 7'(dq << 2)};
    end
    return seed;
  endfunction

  // ---------------------------------------------------------------------
  // CALIBRATION PATTERN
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
  // FIFO DATA SELECTION
  // ---------------------------------------------------------------------
  // The generator kind is taken at the seed, so a probe never mixes two.
  // Value 3 acts as PRBS7.
  logic fifo_long_q;  // PRBS15
  logic fifo_aggr_q;  // aggressor-victim
  logic seed_long;
  logic seed_aggr;

  assign seed_long = (seq_pat_pattern == PAT_PRBS15);
  assign seed_aggr = (seq_pat_pattern == PAT_AGGRESSOR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_long_q <= 1'b0;
      fifo_aggr_q <= 1'b0;
    end else if (seq_pat_clear) begin
      fifo_long_q <= 1'b0;
      fifo_aggr_q <= 1'b0;
    end else if (seq_pat_seed) begin
      fifo_long_q <= seed_long;
      fifo_aggr_q <= seed_aggr;
    end
  end

  // Seeds of the selected generator. In the aggressor pattern every DQ of
  // a lane runs the PRBS7 of the lane's DQ 0.
  prbs_t [NUM_DQ-1:0] seed_state;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      for (int bit_idx = 0; bit_idx < DQ_PER_LANE; bit_idx++) begin
        if (seed_aggr) begin
          seed_state[lane*DQ_PER_LANE+bit_idx] = prbs_seed(lane * DQ_PER_LANE, 1'b0);
        end else begin
          seed_state[lane*DQ_PER_LANE+bit_idx] = prbs_seed(lane * DQ_PER_LANE + bit_idx, seed_long);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // WRITER
  // ---------------------------------------------------------------------
  // wr_data_q holds the next FIFO_WR beat and wr_state_q the generators
  // just past it. wr_beat_q is that beat's index in the probe.
  //
  // Both candidate beats are built without the strobes: the step from
  // wr_state_q and beat 0 from the seeds. Seed and wr_next only drive the
  // late select and the enable, because they arrive late from the sequencer.
  prbs_t [NUM_DQ-1:0] wr_state_q, wr_state_d;
  logic [BEAT_W-1:0] wr_data_q, wr_data_d;
  logic [WR_BEAT_W-1:0] wr_beat_q, wr_beat_d;
  prbs_t [   NUM_DQ-1:0] step_state;
  logic  [   BEAT_W-1:0] step_data;
  logic  [WR_BEAT_W-1:0] step_beat;
  logic  [   PASS_W-1:0] step_victim;
  prbs_t [   NUM_DQ-1:0] first_state;
  logic  [   BEAT_W-1:0] first_data;
  logic                  wr_we;

  assign wr_we = seq_pat_clear || seq_pat_seed || seq_pat_wr_next;
  assign step_beat = wr_beat_q + WR_BEAT_W'(1);
  assign step_victim = step_beat[WR_BEAT_W-1:1];

  // Next beat of the running probe
  always_comb begin
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      for (int bit_idx = 0; bit_idx < DQ_PER_LANE; bit_idx++) begin
        step_state[lane*DQ_PER_LANE+bit_idx] =
            prbs_next(wr_state_q[lane*DQ_PER_LANE+bit_idx], fifo_long_q);
        step_data[(lane*DQ_PER_LANE+bit_idx)*BEAT_XFERS+:BEAT_XFERS] =
            prbs_bits(wr_state_q[lane*DQ_PER_LANE+bit_idx], fifo_long_q) ^
            {BEAT_XFERS{fifo_aggr_q && (step_victim == PASS_W'(bit_idx))}};
      end
    end
  end

  // Beat 0 of pass 0
  always_comb begin
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      for (int bit_idx = 0; bit_idx < DQ_PER_LANE; bit_idx++) begin
        first_state[lane*DQ_PER_LANE+bit_idx] =
            prbs_next(seed_state[lane*DQ_PER_LANE+bit_idx], seed_long);
        first_data[(lane*DQ_PER_LANE+bit_idx)*BEAT_XFERS+:BEAT_XFERS] =
            prbs_bits(seed_state[lane*DQ_PER_LANE+bit_idx], seed_long) ^
            {BEAT_XFERS{seed_aggr && (bit_idx == 0)}};
      end
    end
  end

  // Late select
  always_comb begin
    if (seq_pat_clear) begin
      wr_state_d = '0;
      wr_data_d  = '0;
      wr_beat_d  = '0;
    end else if (seq_pat_seed) begin
      wr_state_d = first_state;
      wr_data_d  = first_data;
      wr_beat_d  = '0;
    end else begin
      wr_state_d = step_state;
      wr_data_d  = step_data;
      wr_beat_d  = step_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= '0;
      wr_data_q  <= '0;
      wr_beat_q  <= '0;
    end else if (wr_we) begin
      wr_state_q <= wr_state_d;
      wr_data_q  <= wr_data_d;
      wr_beat_q  <= wr_beat_d;
    end
  end

  // ---------------------------------------------------------------------
  // CHECKER GENERATORS
  // ---------------------------------------------------------------------
  // A second set of generators replays the written sequence as FIFO_RD
  // beats arrive, so no written data is stored. chk_state_q is at the start
  // of the next expected beat.
  prbs_t [NUM_DQ-1:0] chk_state_q, chk_state_d;
  logic [PASS_W-1:0] rsp_pass_q, rsp_pass_d;  // response index since the seed
  logic fifo_beat;
  logic chk_we;

  assign fifo_beat = seq_pat_rsp_valid && (seq_pat_mode == PM_FIFO);
  assign chk_we    = seq_pat_clear || seq_pat_seed || fifo_beat;

  always_comb begin
    for (int dq = 0; dq < NUM_DQ; dq++) begin
      chk_state_d[dq] = prbs_next(chk_state_q[dq], fifo_long_q);
    end
    if (seq_pat_clear) begin
      chk_state_d = '0;
    end else if (seq_pat_seed) begin
      chk_state_d = seed_state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_state_q <= '0;
    end else if (chk_we) begin
      chk_state_q <= chk_state_d;
    end
  end

  // ---------------------------------------------------------------------
  // EXPECTED BEAT
  // ---------------------------------------------------------------------
  // CBT compares DQ 0 only, the other bytes of that beat are not looked at
  logic [BEAT_IDX_W-1:0] beat_idx_q;
  logic [    BEAT_W-1:0] expected_beat;
  logic [           7:0] cal_byte;
  logic [           7:0] cbt_byte;

  assign cal_byte = (beat_idx_q == '0) ? pattern_q.lo : pattern_q.hi;
  assign cbt_byte = rsp_pass_q[0] ? CBT_ODD : CBT_EVEN;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      for (int bit_idx = 0; bit_idx < DQ_PER_LANE; bit_idx++) begin
        unique case (seq_pat_mode)
          PM_FIFO: begin
            expected_beat[(lane*DQ_PER_LANE+bit_idx)*BEAT_XFERS+:BEAT_XFERS] =
                prbs_bits(chk_state_q[lane*DQ_PER_LANE+bit_idx], fifo_long_q) ^
                {BEAT_XFERS{fifo_aggr_q && (rsp_pass_q == PASS_W'(bit_idx))}};
          end
          PM_CBT: begin
            expected_beat[(lane*DQ_PER_LANE+bit_idx)*BEAT_XFERS+:BEAT_XFERS] = cbt_byte;
          end
          PM_WL: begin
            expected_beat[(lane*DQ_PER_LANE+bit_idx)*BEAT_XFERS+:BEAT_XFERS] = '1;
          end
          default: begin
            expected_beat[(lane*DQ_PER_LANE+bit_idx)*BEAT_XFERS+:BEAT_XFERS] =
                cal_byte ^ {BEAT_XFERS{pattern_q.inv[bit_idx]}};
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------
  // CHECK
  // ---------------------------------------------------------------------
  // A DQ passes when every beat of the response matches and the response
  // has exactly the mode's beat count. Any other count fails every unit.
  logic [    NUM_DQ-1:0] beat_match;
  logic                  beat_in_range;
  logic [BEAT_IDX_W-1:0] last_idx;
  logic [NUM_DQ-1:0] dq_ok_q, dq_ok_d;
  logic [BEAT_IDX_W-1:0] beat_idx_d;
  logic [NUM_DQ-1:0] dq_pass_q, dq_pass_d;
  pat_mode_e result_mode_q;
  logic      result_valid_q;
  logic      rsp_end;
  logic      track_we;
  logic      result_we;

  assign last_idx = ((seq_pat_mode == PM_CBT) || (seq_pat_mode == PM_WL)) ?
      BEAT_IDX_W'(0) : BEAT_IDX_W'(1);
  assign beat_in_range = beat_idx_q <= last_idx;

  always_comb begin
    for (int dq = 0; dq < NUM_DQ; dq++) begin
      beat_match[dq] = beat_in_range &&
          (seq_pat_rsp_data[dq*BEAT_XFERS+:BEAT_XFERS] ==
           expected_beat[dq*BEAT_XFERS+:BEAT_XFERS]);
    end
  end

  assign rsp_end   = seq_pat_rsp_valid && seq_pat_rsp_last;
  assign track_we  = seq_pat_clear || seq_pat_seed || seq_pat_rsp_valid;
  assign result_we = seq_pat_clear || rsp_end;

  always_comb begin
    dq_ok_d    = dq_ok_q;
    beat_idx_d = beat_idx_q;
    dq_pass_d  = dq_pass_q;
    rsp_pass_d = rsp_pass_q;

    if (seq_pat_clear) begin
      dq_ok_d    = '1;
      beat_idx_d = '0;
      dq_pass_d  = '0;
      rsp_pass_d = '0;
    end else if (rsp_end) begin
      dq_ok_d    = '1;
      beat_idx_d = '0;
      dq_pass_d  = (beat_idx_q == last_idx) ? (dq_ok_q & beat_match) : '0;
      rsp_pass_d = seq_pat_seed ? '0 : rsp_pass_q + PASS_W'(1);
    end else if (seq_pat_rsp_valid) begin
      dq_ok_d = dq_ok_q & beat_match;
      if (beat_idx_q < BEAT_IDX_W'(2)) begin
        beat_idx_d = beat_idx_q + BEAT_IDX_W'(1);
      end
      if (seq_pat_seed) begin
        rsp_pass_d = '0;
      end
    end else if (seq_pat_seed) begin
      rsp_pass_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_ok_q    <= '1;
      beat_idx_q <= '0;
      rsp_pass_q <= '0;
    end else if (track_we) begin
      dq_ok_q    <= dq_ok_d;
      beat_idx_q <= beat_idx_d;
      rsp_pass_q <= rsp_pass_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_pass_q     <= '0;
      result_mode_q <= PM_CAL_DQ;
    end else if (result_we) begin
      dq_pass_q     <= dq_pass_d;
      result_mode_q <= seq_pat_clear ? PM_CAL_DQ : seq_pat_mode;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= !seq_pat_clear && rsp_end;
    end
  end

  // ---------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------
  logic [LANES_PER_CH-1:0] lane_pass;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      lane_pass[lane] = &dq_pass_q[lane*DQ_PER_LANE+:DQ_PER_LANE];
    end
  end

  always_comb begin
    pat_seq_unit_pass = '0;
    unique case (result_mode_q)
      PM_CAL_LANE, PM_WL: pat_seq_unit_pass[LANES_PER_CH-1:0] = lane_pass;
      PM_CBT:             pat_seq_unit_pass[0] = dq_pass_q[0];
      default:            pat_seq_unit_pass = dq_pass_q;
    endcase
  end

  assign pat_seq_result_valid = result_valid_q;
  assign pat_seq_wr_data      = wr_data_q;

  // ---------------------------------------------------------------------
  // SIGNATURE
  // ---------------------------------------------------------------------
  localparam int unsigned STATE_W = $bits(
      cal_pattern_t
  ) + 2 + 2 * PRBS_W * NUM_DQ + BEAT_W + WR_BEAT_W + PASS_W + BEAT_IDX_W + 2 * NUM_DQ + $bits(
      pat_mode_e
  ) + 1;
  localparam int unsigned FOLD_WORDS = (STATE_W + SIG_W - 1) / SIG_W;

  logic [STATE_W-1:0] state_flat;
  logic [FOLD_WORDS*SIG_W-1:0] state_padded;

  assign state_flat = {
    pattern_q,
    fifo_long_q,
    fifo_aggr_q,
    wr_state_q,
    chk_state_q,
    wr_data_q,
    wr_beat_q,
    rsp_pass_q,
    beat_idx_q,
    dq_ok_q,
    dq_pass_q,
    result_mode_q,
    result_valid_q
  };
  assign state_padded = (FOLD_WORDS * SIG_W)'(state_flat);

  always_comb begin
    pat_seq_signature = '0;
    for (int w = 0; w < FOLD_WORDS; w++) begin
      pat_seq_signature ^= state_padded[w*SIG_W+:SIG_W];
    end
  end

endmodule
