// Bound assertions of the oscillator correction: the kept quotient difference against the plain one.
// disable iff reads the reset that the design flops use asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mrw_osc_fix_chk
  import mrw_pkg::*;
#(
    parameter int unsigned DESIRED_W = OSC_EST_W - OSC_FRAC_W + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 fix_wait_div,   // waiting for both estimates
    input logic                 gap_restart,    // the dividers capture a start
    input logic                 div_now_done,
    input logic                 div_base_done,
    input logic [OSC_EST_W-1:0] est_now,
    input logic [OSC_EST_W-1:0] est_base,
    input logic [OSC_EST_W-1:0] gap,
    input logic [OSC_EST_W-1:0] gap_less,
    input logic [DESIRED_W-1:0] desired
);

  // PLAIN DIFFERENCE AND ROUNDING
  // The work registers of both dividers hold the same dividend bits above the
  // quotient bits, so their difference is that of the quotients so far.
  logic signed [  OSC_EST_W:0] plain_diff;
  logic signed [  OSC_EST_W:0] plain_round;
  logic        [DESIRED_W-1:0] plain_desired;
  logic signed [  OSC_EST_W:0] kept_diff;

  always_comb begin
    plain_diff = $signed({1'b0, est_now}) - $signed({1'b0, est_base});
    plain_round = plain_diff + (OSC_EST_W + 1)'(128);
    plain_desired = DESIRED_W'(plain_round >>> OSC_FRAC_W);
    kept_diff = $signed({gap, 1'b0}) + $signed((OSC_EST_W + 1)'(est_now[0])) -
        $signed((OSC_EST_W + 1)'(est_base[0]));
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
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_wait_div && div_now_done && div_base_done |-> desired == plain_desired)
  else $error("desired offset 0x%07h, plain rounding 0x%07h", desired, plain_desired);

endmodule

bind mrw_seq_osc_fix mrw_osc_fix_chk #(
    .DESIRED_W(DESIRED_W)
) u_osc_fix_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fix_wait_div (ctrl_q.state == FIX_DIV),
    .gap_restart  (gap_q.restart),
    .div_now_done (div_now_done),
    .div_base_done(div_base_done),
    .est_now      (est_now),
    .est_base     (est_base),
    .gap          (gap_q.gap),
    .gap_less     (gap_q.gap_less),
    .desired      (desired)
);
