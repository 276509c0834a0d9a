// Estimate-difference assertion of the closing-pass oscillator correction.
module mrw_osc_fix_chk
  import mrw_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        fix_wait_div,   // waiting for both estimates
    input logic                        div_now_done,
    input logic                        div_base_done,
    input logic        [OSC_EST_W-1:0] est_now,
    input logic        [OSC_EST_W-1:0] est_base,
    input logic signed [  OSC_EST_W:0] est_diff
);

  // The difference rebuilt from the registered one of the last cycle must
  // equal the plain difference of the quotients where the correction uses it.
  always @(posedge clk) begin
    if (rst_n && fix_wait_div && div_now_done && div_base_done) begin
      assert (est_diff == ($signed({1'b0, est_now}) - $signed({1'b0, est_base})))
      else $error("estimate difference %0d, quotients %0d, %0d", est_diff, est_now, est_base);
    end
  end

endmodule

bind mrw_seq_osc_fix mrw_osc_fix_chk u_osc_fix_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fix_wait_div (ctrl_q.state == FIX_DIV),
    .div_now_done (div_now_done),
    .div_base_done(div_base_done),
    .est_now      (est_now),
    .est_base     (est_base),
    .est_diff     (est_diff)
);
