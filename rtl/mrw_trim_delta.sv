// Delta datapath of the trim driver: lane check, shared adders and the words a delta writes.
module mrw_trim_delta
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH = 2,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned TAPS_PER_UI = 64,
    parameter int unsigned WORDS = LANE_WORDS * LANES_PER_CH + CH_WORDS,
    parameter logic [WORDS-1:0][SLOT_W-1:0] WORD_SLOT = '0,  // slot of every word
    localparam int unsigned STEP_W = 4
) (
    input trim_delta_t                         drv_delta_req,
    input logic                                drv_delta_freeze,
    input logic        [NUM_CH-1:0]            drv_delta_win_open,
    input trim_data_t  [NUM_CH-1:0][WORDS-1:0] drv_delta_word_data,
    input logic        [NUM_CH-1:0][WORDS-1:0] drv_delta_word_bad,

    output logic     [NUM_CH-1:0][WORDS-1:0] delta_drv_target,      // written in an open window
    output trim_cw_t [NUM_CH-1:0][WORDS-1:0] delta_drv_cw,
    output logic     [NUM_CH-1:0][WORDS-1:0] delta_drv_word_sat,
    output logic     [NUM_CH-1:0][WORDS-1:0] delta_drv_at_limit,
    output logic     [NUM_CH-1:0][WORDS-1:0] delta_drv_zero_holds,
    output logic                             delta_drv_step_zero,
    output logic                             delta_drv_sat
);

  localparam int unsigned TAP_SUM_W = 10;
  localparam int unsigned OFS_SUM_W = TRIM_DATA_W + 1;

  localparam logic signed [TAP_SUM_W-1:0] TAPS = TAP_SUM_W'(TAPS_PER_UI);
  localparam logic [7:0] TAP_MAX = 8'(TAPS_PER_UI - 1);
  localparam logic [7:0] UI_MAX = 8'hFF;

  // Signed tap count, saturating at the ends of the 16-bit range
  function automatic trim_data_t offset_add(input trim_data_t word, input logic [STEP_W-1:0] step,
                                            output logic saturated);
    logic [OFS_SUM_W-1:0] sum;
    sum = {word[TRIM_DATA_W-1], word} + {{(OFS_SUM_W - STEP_W) {step[STEP_W-1]}}, step};
    saturated = (sum[OFS_SUM_W-1-:2] == 2'b01) || (sum[OFS_SUM_W-1-:2] == 2'b10);
    case (sum[OFS_SUM_W-1-:2])
      2'b01:   return 16'h7FFF;
      2'b10:   return 16'h8000;
      default: return sum[TRIM_DATA_W-1:0];
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // LANE CHECK
  // ---------------------------------------------------------------------
  // A lane with a poisoned target word takes no part of the delta, so the lane
  // never holds a mix of moved and unmoved delays.
  logic                         delta_ready;  // a delta that the open window takes
  logic                         delta_lane_bad;
  logic [NUM_CH-1:0][WORDS-1:0] delta_lane_word;  // words of the delta's lane and kinds

  always_comb begin
    delta_lane_bad = 1'b0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        trim_kind_e kind;
        logic       kind_hit;
        kind = slot_kind(WORD_SLOT[w]);
        if (drv_delta_req.gate) begin
          kind_hit = (kind == KIND_GATE) || (kind == KIND_GATE_OFS);
        end else begin
          kind_hit = (kind == KIND_WR_DQ) || (kind == KIND_WR_OFS);
        end
        delta_lane_word[ch][w] = kind_hit && (drv_delta_req.ch == CH_W'(ch))
                                 && (drv_delta_req.lane == LANE_W'(WORD_SLOT[w][SLOT_W-1:5]));
        delta_lane_bad |= delta_lane_word[ch][w] && drv_delta_word_bad[ch][w];
      end
    end
    delta_ready = drv_delta_req.valid && !drv_delta_freeze && !delta_lane_bad;
  end

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      delta_drv_target[ch] = delta_lane_word[ch] & {WORDS{delta_ready}};
    end
  end

  // ---------------------------------------------------------------------
  // SHARED ADDERS
  // ---------------------------------------------------------------------
  // One lane of one channel moves per cycle, so the arithmetic is shared. The
  // operands are picked by an AND-OR of one-hot lane selects rather than a
  // chain of compares, because the lane follows the open window in the cycle.
  logic       [     NUM_CH-1:0][LANES_PER_CH-1:0] delta_lane_sel;
  trim_data_t [DQ_PER_LANE-1:0]                   delta_delay_in;
  trim_data_t                                     delta_ofs_in;
  trim_cw_t   [DQ_PER_LANE-1:0]                   delta_delay_cw;
  logic       [DQ_PER_LANE-1:0]                   delta_delay_sat;
  trim_data_t                                     delta_ofs_out;
  trim_cw_t                                       delta_ofs_cw;
  logic                                           delta_ofs_sat;

  always_comb begin
    delta_delay_in = '0;
    delta_ofs_in   = '0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned lane = 0; lane < LANES_PER_CH; lane++) begin
        logic write_sel;
        logic gate_sel;
        delta_lane_sel[ch][lane] = (drv_delta_req.ch == CH_W'(ch))
                                   && (drv_delta_req.lane == LANE_W'(lane));
        write_sel = delta_lane_sel[ch][lane] && !drv_delta_req.gate;
        gate_sel = delta_lane_sel[ch][lane] && drv_delta_req.gate;
        for (int unsigned w = 0; w < WORDS; w++) begin
          trim_kind_e       kind;
          logic       [2:0] dq;
          kind = slot_kind(WORD_SLOT[w]);
          dq   = WORD_SLOT[w][2:0];
          if (32'(WORD_SLOT[w][SLOT_W-1:5]) == lane) begin
            if (kind == KIND_WR_DQ) begin
              delta_delay_in[dq] |= drv_delta_word_data[ch][w] & {TRIM_DATA_W{write_sel}};
            end else if (kind == KIND_GATE) begin
              delta_delay_in[0] |= drv_delta_word_data[ch][w] & {TRIM_DATA_W{gate_sel}};
            end else if (kind == KIND_WR_OFS) begin
              delta_ofs_in |= drv_delta_word_data[ch][w] & {TRIM_DATA_W{write_sel}};
            end else if (kind == KIND_GATE_OFS) begin
              delta_ofs_in |= drv_delta_word_data[ch][w] & {TRIM_DATA_W{gate_sel}};
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // DELAY AND OFFSET ADDERS
  // ---------------------------------------------------------------------
  // Delay adders
  // Split-form add with one carry or borrow across the UI boundary, saturating
  // at {0, 0} and {255, T-1}. The three outcomes are encoded in parallel with
  // the compares that choose one, so the choice selects finished codewords.
  localparam trim_cw_t DELAY_FLOOR_CW = secded_encode('0);
  localparam trim_cw_t DELAY_CEILING_CW = secded_encode({UI_MAX, TAP_MAX});

  logic       [DQ_PER_LANE-1:0] delta_borrow;
  logic       [DQ_PER_LANE-1:0] delta_carry;
  logic       [DQ_PER_LANE-1:0] delta_ui_low;
  logic       [DQ_PER_LANE-1:0] delta_ui_high;
  trim_data_t [DQ_PER_LANE-1:0] delta_keep_data;
  trim_data_t [DQ_PER_LANE-1:0] delta_borrow_data;
  trim_data_t [DQ_PER_LANE-1:0] delta_carry_data;
  trim_cw_t   [DQ_PER_LANE-1:0] delta_keep_cw;
  trim_cw_t   [DQ_PER_LANE-1:0] delta_borrow_cw;
  trim_cw_t   [DQ_PER_LANE-1:0] delta_carry_cw;

  always_comb begin
    for (int unsigned dq = 0; dq < DQ_PER_LANE; dq++) begin
      logic signed [TAP_SUM_W-1:0] tap_sum;
      logic        [          7:0] ui;
      ui = delta_delay_in[dq][15:8];
      tap_sum = $signed({2'b00, delta_delay_in[dq][7:0]}) +
          $signed({{(TAP_SUM_W - STEP_W) {drv_delta_req.step[STEP_W-1]}}, drv_delta_req.step});
      delta_borrow[dq] = (tap_sum < 0);
      delta_carry[dq] = (tap_sum >= TAPS);
      delta_ui_low[dq] = (ui == '0);
      delta_ui_high[dq] = (ui == UI_MAX);
      delta_keep_data[dq] = {ui, tap_sum[7:0]};
      delta_borrow_data[dq] = {ui - 1'b1, 8'(tap_sum + TAPS)};
      delta_carry_data[dq] = {ui + 1'b1, 8'(tap_sum - TAPS)};
      delta_delay_sat[dq] = (delta_borrow[dq] && delta_ui_low[dq])
                            || (delta_carry[dq] && delta_ui_high[dq]);
    end
  end

  for (genvar dq = 0; dq < DQ_PER_LANE; dq++) begin : g_delta_enc
    mrw_secded_enc u_keep_enc (
        .enc_data_in     (delta_keep_data[dq]),
        .enc_codeword_out(delta_keep_cw[dq])
    );

    mrw_secded_enc u_borrow_enc (
        .enc_data_in     (delta_borrow_data[dq]),
        .enc_codeword_out(delta_borrow_cw[dq])
    );

    mrw_secded_enc u_carry_enc (
        .enc_data_in     (delta_carry_data[dq]),
        .enc_codeword_out(delta_carry_cw[dq])
    );
  end

  // The outcomes are exclusive, so an AND-OR picks one.
  always_comb begin
    for (int unsigned dq = 0; dq < DQ_PER_LANE; dq++) begin
      logic keep_sel;
      logic borrow_sel;
      logic carry_sel;
      logic floor_sel;
      logic ceiling_sel;
      keep_sel = !delta_borrow[dq] && !delta_carry[dq];
      borrow_sel = delta_borrow[dq] && !delta_ui_low[dq];
      carry_sel = delta_carry[dq] && !delta_ui_high[dq];
      floor_sel = delta_borrow[dq] && delta_ui_low[dq];
      ceiling_sel = delta_carry[dq] && delta_ui_high[dq];
      delta_delay_cw[dq] = (delta_keep_cw[dq] & {TRIM_CW_W{keep_sel}})
                           | (delta_borrow_cw[dq] & {TRIM_CW_W{borrow_sel}})
                           | (delta_carry_cw[dq] & {TRIM_CW_W{carry_sel}})
                           | (DELAY_FLOOR_CW & {TRIM_CW_W{floor_sel}})
                           | (DELAY_CEILING_CW & {TRIM_CW_W{ceiling_sel}});
    end
  end

  // Offset adder
  always_comb begin
    delta_ofs_out = offset_add(delta_ofs_in, drv_delta_req.step, delta_ofs_sat);
  end

  mrw_secded_enc u_ofs_enc (
      .enc_data_in     (delta_ofs_out),
      .enc_codeword_out(delta_ofs_cw)
  );

  // Each word takes the adder output of its kind.
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        trim_kind_e       kind;
        logic       [2:0] dq;
        kind = slot_kind(WORD_SLOT[w]);
        dq = WORD_SLOT[w][2:0];
        delta_drv_cw[ch][w] = delta_ofs_cw;
        delta_drv_word_sat[ch][w] = delta_ofs_sat;
        if (kind == KIND_WR_DQ) begin
          delta_drv_cw[ch][w]       = delta_delay_cw[dq];
          delta_drv_word_sat[ch][w] = delta_delay_sat[dq];
        end else if (kind == KIND_GATE) begin
          delta_drv_cw[ch][w]       = delta_delay_cw[0];
          delta_drv_word_sat[ch][w] = delta_delay_sat[0];
        end
      end
    end
  end

  // Words a delta leaves as they are
  // A delta changes its word unless the step is zero on a normalised word, or
  // the add saturates at the value the word already holds. Both are known
  // from the word alone, so the dirty bit does not wait for a compare of the
  // sum.

  always_comb begin
    delta_drv_step_zero = (drv_delta_req.step == '0);
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        trim_kind_e kind;
        kind = slot_kind(WORD_SLOT[w]);
        if ((kind == KIND_WR_DQ) || (kind == KIND_GATE)) begin
          delta_drv_at_limit[ch][w] = (drv_delta_word_data[ch][w] == '0)
                                  || (drv_delta_word_data[ch][w] == {UI_MAX, TAP_MAX});
          delta_drv_zero_holds[ch][w] = ({2'b00, drv_delta_word_data[ch][w][7:0]} < TAP_SUM_W'(TAPS));
        end else begin
          delta_drv_at_limit[ch][w] = (drv_delta_word_data[ch][w] == 16'h7FFF) || (drv_delta_word_data[ch][w] == 16'h8000);
          delta_drv_zero_holds[ch][w] = 1'b1;
        end
      end
    end
  end

  // Only the words the delta writes count, and only in an open window.
  always_comb begin
    delta_drv_sat = 1'b0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      delta_drv_sat |= drv_delta_win_open[ch] && |(delta_drv_target[ch] & delta_drv_word_sat[ch]);
    end
  end

endmodule
