// Closing-pass oscillator correction: count check, delay estimates and per-lane write DQ moves.
module mrw_seq_osc_fix
  import mrw_pkg::*;
#(
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned TAPS_PER_UI  = 64,
    parameter int unsigned NUM_UNITS    = 8 * LANES_PER_CH,
    parameter int unsigned UNIT_IDX_W   = (NUM_UNITS > 1) ? $clog2(NUM_UNITS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic safe_eng_abort,

    input  logic                         seq_fix_clear,
    input  logic                         seq_fix_start,
    input  logic       [    OSC_K_W-1:0] seq_fix_k,
    input  logic       [OSC_COUNT_W-1:0] seq_fix_count,
    input  trim_data_t                   seq_fix_base,
    input  logic       [OSC_COUNT_W-1:0] seq_fix_window,
    output logic                         fix_seq_done,

    // write DQ and WR_OFS words read at the start, and the writes of the correction
    input  logic       [        CH_W-1:0] seq_fix_ch,
    input  trim_data_t [   NUM_UNITS-1:0] seq_fix_words,
    input  trim_data_t [LANES_PER_CH-1:0] seq_fix_offsets,
    output trim_wr_t                      fix_seq_twr,
    output logic       [            15:0] fix_seq_signature
);

  localparam int unsigned LIN_W = 17;  // 256 UI of up to 256 taps
  localparam int unsigned DESIRED_W = OSC_EST_W - OSC_FRAC_W + 1;
  // desired less a signed 16-bit offset, with room for both extremes
  localparam int unsigned MOVE_W = ((DESIRED_W > TRIM_DATA_W) ? DESIRED_W : TRIM_DATA_W) + 1;
  localparam int unsigned SPLIT_BITS = 8;  // quotient bits of a UI count below 256
  localparam int unsigned SPLIT_CNT_W = 4;
  localparam logic [LIN_W-1:0] LIN_TAPS = LIN_W'(TAPS_PER_UI);
  localparam logic signed [MOVE_W-1:0] MOVE_TOP = MOVE_W'(256 * TAPS_PER_UI);
  localparam logic signed [MOVE_W-1:0] MOVE_BOTTOM = -MOVE_TOP;
  localparam logic [9:0] TAPS_10 = 10'(TAPS_PER_UI);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES_PER_CH - 1);

  typedef enum logic [2:0] {
    FIX_IDLE  = 3'd0,
    FIX_DIV   = 3'd1,  // both estimates
    FIX_LANE  = 3'd2,  // WR_OFS word of the lane
    FIX_MOVE  = 3'd3,  // move of the lane, desired less its offset
    FIX_SIGN  = 3'd4,  // magnitude and range of the move
    FIX_SPLIT = 3'd5,  // magnitude into UI and taps, one UI bit a cycle
    FIX_WORD  = 3'd6,  // write DQ words of the lane, one a cycle
    FIX_OFS   = 3'd7   // WR_OFS word of the lane cleared
  } fix_state_e;

  typedef struct packed {
    fix_state_e                  state;
    logic                        reject;
    logic signed [DESIRED_W-1:0] desired;
    logic [LANE_W-1:0]           lane;
    logic [2:0]                  dq;          // word of the lane on the write port
    trim_data_t                  offset;      // WR_OFS word of the lane
    logic                        offset_set;  // and it is not 0
    logic signed [MOVE_W-1:0]    move;
    logic                        negative;
    logic                        saturate;    // the move leaves the delay range for every word
    logic                        zero;
    logic [LIN_W-1:0]            remainder;
    logic [SPLIT_CNT_W-1:0]      bit_index;
    logic [7:0]                  move_ui;
    logic                        done;
  } fix_ctrl_t;

  // Quotient difference of the dividers without their newest bits, and the
  // desired offsets it rounds to.
  typedef struct packed {
    logic                        restart;     // the dividers capture a start
    logic signed [OSC_EST_W-1:0] gap;
    logic signed [OSC_EST_W-1:0] gap_less;    // gap - 1
    logic signed [DESIRED_W-1:0] round;
    logic signed [DESIRED_W-1:0] round_less;
  } fix_gap_t;

  fix_ctrl_t ctrl_q;
  fix_ctrl_t ctrl_d;
  fix_gap_t gap_q;
  fix_gap_t gap_d;
  logic gap_enable;

  logic div_clear;
  logic div_now_done;
  logic div_base_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // the correction takes the newest quotient bits, the checker the whole quotients
  logic [OSC_EST_W-1:0] est_now;
  logic [OSC_EST_W-1:0] est_base;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] div_now_signature;
  logic [15:0] div_base_signature;

  logic [OSC_COUNT_W:0] count_gap;
  logic reject_now;
  logic est_less;
  logic signed [DESIRED_W-1:0] desired;
  trim_data_t lane_offset;
  logic lane_apply;  // the lane's words move
  logic lane_end;
  logic [LIN_W-1:0] trial_step;
  logic [LIN_W:0] trial;

  assign div_clear = safe_eng_abort || seq_fix_clear;

  // COUNT CHECK
  always_comb begin
    count_gap = (seq_fix_count >= seq_fix_base[OSC_COUNT_W-1:0]) ?
                {1'b0, seq_fix_count} - {1'b0, seq_fix_base[OSC_COUNT_W-1:0]} :
                {1'b0, seq_fix_base[OSC_COUNT_W-1:0]} - {1'b0, seq_fix_count};
    reject_now = !seq_fix_base[TRIM_DATA_W-1] || (seq_fix_count == '0) ||
                 (seq_fix_base[OSC_COUNT_W-1:0] == '0) || (count_gap > {1'b0, seq_fix_window});
  end

  // DELAY ESTIMATES
  mrw_osc_div u_div_now (
      .clk                (clk),
      .rst_n              (rst_n),
      .drift_div_clear    (div_clear),
      .drift_div_start    (seq_fix_start),
      .drift_div_dividend (seq_fix_k),
      .drift_div_divisor  (seq_fix_count),
      .div_drift_done     (div_now_done),
      .div_drift_quotient (est_now),
      .div_drift_signature(div_now_signature)
  );

  mrw_osc_div u_div_base (
      .clk                (clk),
      .rst_n              (rst_n),
      .drift_div_clear    (div_clear),
      .drift_div_start    (seq_fix_start),
      .drift_div_dividend (seq_fix_k),
      .drift_div_divisor  (seq_fix_base[OSC_COUNT_W-1:0]),
      .div_drift_done     (div_base_done),
      .div_drift_quotient (est_base),
      .div_drift_signature(div_base_signature)
  );

  // QUOTIENT DIFFERENCE
  // Each cycle the difference of the quotients takes the newest bits as
  // 2 * gap + (qa - qb). It is kept together with its decrement, so both follow
  // by shifts and selection and no carry chain runs from the dividers into the
  // rounding.
  assign est_less = est_base[0] && !est_now[0];

  always_comb begin
    gap_d = gap_q;
    gap_d.restart = seq_fix_start && !div_clear;

    if (gap_q.restart) begin
      gap_d.gap      = '0;
      gap_d.gap_less = '1;
    end else if (est_less) begin
      gap_d.gap      = {gap_q.gap_less[OSC_EST_W-2:0], 1'b1};
      gap_d.gap_less = {gap_q.gap_less[OSC_EST_W-2:0], 1'b0};
    end else if (est_now[0] && !est_base[0]) begin
      gap_d.gap      = {gap_q.gap[OSC_EST_W-2:0], 1'b1};
      gap_d.gap_less = {gap_q.gap[OSC_EST_W-2:0], 1'b0};
    end else begin
      gap_d.gap      = {gap_q.gap[OSC_EST_W-2:0], 1'b0};
      gap_d.gap_less = {gap_q.gap_less[OSC_EST_W-2:0], 1'b1};
    end

    // rounding of the next cycle, halves up
    gap_d.round = $signed(gap_d.gap[OSC_EST_W-1:OSC_FRAC_W-1]) +
        $signed(DESIRED_W'(gap_d.gap[OSC_FRAC_W-2]));
    gap_d.round_less = $signed(gap_d.gap_less[OSC_EST_W-1:OSC_FRAC_W-1]) +
        $signed(DESIRED_W'(gap_d.gap_less[OSC_FRAC_W-2]));
  end

  assign gap_enable = gap_q.restart || gap_d.restart || (ctrl_q.state == FIX_DIV);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (div_clear) begin
      gap_q <= '0;
    end else if (gap_enable) begin
      gap_q <= gap_d;
    end
  end

  // DESIRED OFFSET
  // The last quotient bits only choose between the two prepared roundings,
  // because 2 * gap and 2 * gap + 1 round alike.
  assign desired = est_less ? gap_q.round_less : gap_q.round;

  // LANE MOVE
  always_comb begin
    lane_offset = '0;
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      if (ctrl_q.lane == LANE_W'(lane)) begin
        lane_offset = seq_fix_offsets[lane];
      end
    end
  end

  assign lane_apply = !ctrl_q.reject && !ctrl_q.zero;

  // one restoring step of the split by T
  assign trial_step = LIN_TAPS << ctrl_q.bit_index;
  assign trial = {1'b0, ctrl_q.remainder} - {1'b0, trial_step};

  // LANE PASS
  // The offset, the move and its range are registered one after the other,
  // so no carry chain follows the lane select or the subtraction in the same
  // cycle.
  always_comb begin
    ctrl_d = ctrl_q;
    ctrl_d.done = 1'b0;
    lane_end = 1'b0;

    unique case (ctrl_q.state)
      FIX_IDLE: begin
        if (seq_fix_start) begin
          ctrl_d.reject = reject_now;
          ctrl_d.state  = FIX_DIV;
        end
      end

      FIX_DIV: begin
        if (div_now_done && div_base_done) begin
          ctrl_d.desired = desired;
          ctrl_d.lane = '0;
          ctrl_d.state = FIX_LANE;
        end
      end

      FIX_LANE: begin
        ctrl_d.offset = lane_offset;
        ctrl_d.offset_set = (lane_offset != '0);
        ctrl_d.state = FIX_MOVE;
      end

      FIX_MOVE: begin
        ctrl_d.move  = MOVE_W'(ctrl_q.desired) - MOVE_W'($signed(ctrl_q.offset));
        ctrl_d.state = FIX_SIGN;
      end

      // Below 256 UI the magnitude fits the low bits, whose negation needs no
      // upper bit, and a saturating move makes the remainder a don't-care.
      FIX_SIGN: begin
        ctrl_d.negative = ctrl_q.move[MOVE_W-1];
        ctrl_d.zero = (ctrl_q.move == '0);
        ctrl_d.saturate = (ctrl_q.move >= MOVE_TOP) || (ctrl_q.move <= MOVE_BOTTOM);
        ctrl_d.remainder = ctrl_q.move[MOVE_W-1] ? LIN_W'(-ctrl_q.move[LIN_W-1:0]) :
                                                   ctrl_q.move[LIN_W-1:0];
        ctrl_d.bit_index = SPLIT_CNT_W'(SPLIT_BITS - 1);
        ctrl_d.move_ui = '0;
        ctrl_d.state = FIX_SPLIT;
      end

      FIX_SPLIT: begin
        if (!trial[LIN_W]) begin
          ctrl_d.remainder = trial[LIN_W-1:0];
          ctrl_d.move_ui[ctrl_q.bit_index[2:0]] = 1'b1;
        end
        ctrl_d.bit_index = ctrl_q.bit_index - 1'b1;
        if (ctrl_q.bit_index == '0) begin
          ctrl_d.dq = '0;
          if (lane_apply) begin
            ctrl_d.state = FIX_WORD;
          end else if (ctrl_q.offset_set) begin
            ctrl_d.state = FIX_OFS;
          end else begin
            lane_end = 1'b1;
          end
        end
      end

      FIX_WORD: begin
        ctrl_d.dq = ctrl_q.dq + 1'b1;
        if (ctrl_q.dq == 3'd7) begin
          if (ctrl_q.offset_set) begin
            ctrl_d.state = FIX_OFS;
          end else begin
            lane_end = 1'b1;
          end
        end
      end

      FIX_OFS: begin
        lane_end = 1'b1;
      end

      default: begin
        ctrl_d.state = FIX_IDLE;
      end
    endcase

    // next lane, or done after the last one
    if (lane_end) begin
      if (ctrl_q.lane == LAST_LANE) begin
        ctrl_d.done  = 1'b1;
        ctrl_d.state = FIX_IDLE;
      end else begin
        ctrl_d.lane  = ctrl_q.lane + 1'b1;
        ctrl_d.state = FIX_LANE;
      end
    end

    if (seq_fix_clear) begin
      ctrl_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else if (safe_eng_abort) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= ctrl_d;
    end
  end

  assign fix_seq_done = ctrl_q.done;

  // WORD MOVE, saturating at {0, 0} and {255, T-1}
  delay_t word_from;
  delay_t word_moved;
  logic [9:0] tap_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  // a wrapped tap sum is below T, so its top bits are zero
  logic [9:0] tap_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [9:0] ui_next;
  logic tap_wrap;

  assign word_from = delay_t'(seq_fix_words[UNIT_IDX_W'({ctrl_q.lane, ctrl_q.dq})]);

  always_comb begin
    if (ctrl_q.negative) begin
      tap_sum  = {2'b00, word_from.tap} - ctrl_q.remainder[9:0];
      tap_wrap = tap_sum[9];
      tap_next = tap_wrap ? tap_sum + TAPS_10 : tap_sum;
      ui_next  = {2'b00, word_from.ui} - {2'b00, ctrl_q.move_ui} - 10'(tap_wrap);
      if (ctrl_q.saturate || ui_next[9]) begin
        word_moved = '0;
      end else begin
        word_moved = '{ui: ui_next[7:0], tap: tap_next[7:0]};
      end
    end else begin
      tap_sum  = {2'b00, word_from.tap} + ctrl_q.remainder[9:0];
      tap_wrap = (tap_sum >= TAPS_10);
      tap_next = tap_wrap ? tap_sum - TAPS_10 : tap_sum;
      ui_next  = {2'b00, word_from.ui} + {2'b00, ctrl_q.move_ui} + 10'(tap_wrap);
      if (ctrl_q.saturate || (ui_next > 10'd255)) begin
        word_moved = '{ui: 8'hFF, tap: 8'(TAPS_PER_UI - 1)};
      end else begin
        word_moved = '{ui: ui_next[7:0], tap: tap_next[7:0]};
      end
    end
  end

  // TRAINING WRITES
  always_comb begin
    fix_seq_twr = '0;
    if (ctrl_q.state == FIX_WORD) begin
      fix_seq_twr = '{
          valid: 1'b1,
          mode: TWR_WORD,
          ch: seq_fix_ch,
          slot: {ctrl_q.lane, 5'(SLOT_WR_DQ0) + 5'(ctrl_q.dq)},
          data: word_moved
      };
    end else if (ctrl_q.state == FIX_OFS) begin
      fix_seq_twr = '{
          valid: 1'b1,
          mode: TWR_WORD,
          ch: seq_fix_ch,
          slot: {ctrl_q.lane, 5'(SLOT_WR_OFS)},
          data: '0
      };
    end
  end

  // STATE SIGNATURE
  localparam int unsigned SIG_W = 16;
  localparam int unsigned STATE_W = $bits(fix_gap_t) + $bits(fix_ctrl_t);
  localparam int unsigned SIG_CHUNKS = (STATE_W + SIG_W - 1) / SIG_W;

  logic [SIG_CHUNKS*SIG_W-1:0] state_bits;
  logic [SIG_W-1:0] ctrl_signature;

  assign state_bits = (SIG_CHUNKS * SIG_W)'({gap_q, ctrl_q});

  always_comb begin
    ctrl_signature = '0;
    for (int chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      ctrl_signature ^= state_bits[chunk*SIG_W+:SIG_W];
    end
  end

  assign fix_seq_signature = ctrl_signature ^ div_now_signature ^ div_base_signature;

endmodule
