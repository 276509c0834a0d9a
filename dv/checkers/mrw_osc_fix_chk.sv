// Bound assertions of the oscillator correction: quotient difference, rounding and lane writes.
// disable iff reads the reset that the design flops use asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mrw_osc_fix_chk
  import mrw_pkg::*;
#(
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned TAPS_PER_UI  = 64,
    parameter int unsigned DESIRED_W    = OSC_EST_W - OSC_FRAC_W + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          fix_wait_div,     // waiting for both estimates
    input logic                          gap_restart,      // the dividers capture a start
    input logic                          div_now_done,
    input logic                          div_base_done,
    input logic       [   OSC_EST_W-1:0] est_now,
    input logic       [   OSC_EST_W-1:0] est_base,
    input logic       [   OSC_EST_W-1:0] gap,
    input logic       [   OSC_EST_W-1:0] gap_less,
    input logic       [   DESIRED_W-1:0] desired,
    // lane pass
    input logic                          fix_clear,        // step limit or abort
    input logic                          fix_lane_start,   // first cycle of a lane
    input logic                          fix_done,
    input logic                          fix_reject,
    input logic       [   DESIRED_W-1:0] fix_desired,      // registered desired
    input logic       [      LANE_W-1:0] fix_lane,
    input trim_data_t [LANES_PER_CH-1:0] fix_offsets,
    input delay_t                        fix_word,         // word before the move
    input trim_wr_t                      fix_twr,
    input logic                          fix_word_write,
    input logic                          fix_offset_write
);

  localparam int unsigned WIDE_W = 40;
  localparam longint TOP = 256 * TAPS_PER_UI - 1;

  // PLAIN DIFFERENCE AND ROUNDING
  // The work registers of both dividers hold the same dividend bits above the
  // quotient bits, so their difference is that of the quotients so far.
  logic signed [  OSC_EST_W:0] plain_diff;
  logic signed [  OSC_EST_W:0] plain_round;
  logic        [DESIRED_W-1:0] plain_desired;
  logic signed [  OSC_EST_W:0] kept_diff;
  logic                        desired_ready;  // both estimates done

  always_comb begin
    plain_diff = $signed({1'b0, est_now}) - $signed({1'b0, est_base});
    plain_round = plain_diff + (OSC_EST_W + 1)'(128);
    plain_desired = DESIRED_W'(plain_round >>> OSC_FRAC_W);
    desired_ready = fix_wait_div && div_now_done && div_base_done;
    kept_diff = $signed({gap, 1'b0}) + $signed((OSC_EST_W + 1)'(est_now[0])) -
        $signed((OSC_EST_W + 1)'(est_base[0]));
  end

  // PLAIN LANE MOVE
  // desired - a[l] and the moved word as linear positions, wide enough for any operands
  trim_data_t               lane_offset;
  logic signed [WIDE_W-1:0] lane_move;
  logic signed [WIDE_W-1:0] word_linear;
  logic signed [WIDE_W-1:0] moved_linear;
  logic signed [WIDE_W-1:0] written_linear;
  delay_t                   written;

  always_comb begin
    lane_offset = '0;
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      if (fix_lane == LANE_W'(lane)) begin
        lane_offset = fix_offsets[lane];
      end
    end
    lane_move = WIDE_W'($signed(fix_desired)) - WIDE_W'($signed(lane_offset));
    word_linear = WIDE_W'(fix_word.ui) * WIDE_W'(TAPS_PER_UI) + WIDE_W'(fix_word.tap);
    moved_linear = word_linear + lane_move;
    if (moved_linear < 0) begin
      moved_linear = '0;
    end else if (moved_linear > WIDE_W'(TOP)) begin
      moved_linear = WIDE_W'(TOP);
    end
    written = delay_t'(fix_twr.data);
    written_linear = WIDE_W'(written.ui) * WIDE_W'(TAPS_PER_UI) + WIDE_W'(written.tap);
  end

  // KEPT DIFFERENCE
  a_gap_less :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_wait_div && !gap_restart |-> gap_less == gap - 1'b1)
  else $error("gap 0x%08h, decrement 0x%08h", gap, gap_less);

  a_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_wait_div && !gap_restart |-> kept_diff == plain_diff)
  else $error("kept difference %0d, quotients %0d and %0d", kept_diff, est_now, est_base);

  // ROUNDING
  a_desired :
  assert property (@(posedge clk) disable iff (!rst_n) desired_ready |-> desired == plain_desired)
  else $error("desired offset 0x%07h, plain rounding 0x%07h", desired, plain_desired);

  // LANE WRITES
  // A word is checked only when its tap is below T, the only words training writes.
  a_word_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_word_write |-> !fix_reject && (lane_move != '0))
  else $error("lane %0d words written with move %0d, reject %0b", fix_lane, lane_move, fix_reject);

  a_word_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_word_write && (fix_word.tap < 8'(TAPS_PER_UI)) |->
      (written.tap < 8'(TAPS_PER_UI)) && (written_linear == moved_linear))
  else $error("lane %0d word 0x%04h moved %0d to 0x%04h", fix_lane, fix_word, lane_move, written);

  a_word_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_word_write |-> fix_twr.valid && (fix_twr.mode == TWR_WORD) &&
      (fix_twr.slot[SLOT_W-1:5] == fix_lane) && (fix_twr.slot[4:3] == 2'b01))
  else $error("lane %0d write DQ word at slot %0d", fix_lane, fix_twr.slot);

  a_offset_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_offset_write |-> (lane_offset != '0) && fix_twr.valid && (fix_twr.mode == TWR_WORD) &&
      (fix_twr.slot == {fix_lane, 5'(SLOT_WR_OFS)}) && (fix_twr.data == '0))
  else
    $error(
        "lane %0d offset 0x%04h, write slot %0d data 0x%04h",
        fix_lane,
        lane_offset,
        fix_twr.slot,
        fix_twr.data
    );

  // REGISTERED DESIRED OFFSET
  logic [DESIRED_W-1:0] desired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desired_q <= '0;
    end else if (desired_ready) begin
      desired_q <= plain_desired;
    end
  end

  a_desired_kept :
  assert property (@(posedge clk) disable iff (!rst_n || fix_clear)
    fix_lane_start |-> fix_desired == desired_q)
  else $error("registered desired 0x%07h, rounded 0x%07h", fix_desired, desired_q);

  // WRITES OF EACH LANE
  // Counted from the lane's first cycle: eight words when it moves, then its
  // offset word when that is set, and nothing else.
  logic       lane_open_q;
  logic       lane_words_due_q;
  logic       lane_offset_due_q;
  logic [3:0] lane_words_q;
  logic       lane_offset_q;
  logic       lane_close;
  logic       lane_complete;

  assign lane_close = lane_open_q && (fix_lane_start || fix_done);
  assign lane_complete = (lane_words_q == (lane_words_due_q ? 4'd8 : 4'd0)) &&
      (lane_offset_q == lane_offset_due_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_open_q       <= 1'b0;
      lane_words_due_q  <= 1'b0;
      lane_offset_due_q <= 1'b0;
      lane_words_q      <= '0;
      lane_offset_q     <= 1'b0;
    end else if (fix_clear) begin
      lane_open_q <= 1'b0;
    end else if (fix_lane_start) begin
      lane_open_q       <= 1'b1;
      lane_words_due_q  <= !fix_reject && (lane_move != '0);
      lane_offset_due_q <= (lane_offset != '0);
      lane_words_q      <= '0;
      lane_offset_q     <= 1'b0;
    end else begin
      if (fix_done) begin
        lane_open_q <= 1'b0;
      end
      if (fix_word_write) begin
        lane_words_q <= lane_words_q + 1'b1;
      end
      if (fix_offset_write) begin
        lane_offset_q <= 1'b1;
      end
    end
  end

  a_lane_write_order :
  assert property (@(posedge clk) disable iff (!rst_n || fix_clear)
    fix_word_write || fix_offset_write |-> lane_open_q && !lane_offset_q &&
      (!fix_offset_write || (lane_words_q == (lane_words_due_q ? 4'd8 : 4'd0))))
  else $error("lane %0d: a write out of order", fix_lane);

  a_lane_complete :
  assert property (@(posedge clk) disable iff (!rst_n || fix_clear) lane_close |-> lane_complete)
  else $error("a lane ended with a write missing or one too many");

endmodule

bind mrw_seq_osc_fix mrw_osc_fix_chk #(
    .LANES_PER_CH(LANES_PER_CH),
    .TAPS_PER_UI (TAPS_PER_UI),
    .DESIRED_W   (DESIRED_W)
) u_osc_fix_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .fix_wait_div    (ctrl_q.state == FIX_DIV),
    .gap_restart     (gap_q.restart),
    .div_now_done    (div_now_done),
    .div_base_done   (div_base_done),
    .est_now         (est_now),
    .est_base        (est_base),
    .gap             (gap_q.gap),
    .gap_less        (gap_q.gap_less),
    .desired         (desired),
    .fix_clear       (seq_fix_clear || safe_eng_abort),
    .fix_lane_start  (ctrl_q.state == FIX_LANE),
    .fix_done        (ctrl_q.done),
    .fix_reject      (ctrl_q.reject),
    .fix_desired     (ctrl_q.desired),
    .fix_lane        (ctrl_q.lane),
    .fix_offsets     (seq_fix_offsets),
    .fix_word        (word_from),
    .fix_twr         (fix_seq_twr),
    .fix_word_write  (ctrl_q.state == FIX_WORD),
    .fix_offset_write(ctrl_q.state == FIX_OFS)
);
