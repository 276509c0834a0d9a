// Restoring divider for oscillator delay estimates, one quotient bit a cycle.
module mrw_osc_div
  import mrw_pkg::*;
#(
    parameter  int unsigned DIVIDEND_W = OSC_K_W,
    parameter  int unsigned DIVISOR_W  = OSC_COUNT_W,
    parameter  int unsigned FRAC_W     = OSC_FRAC_W,
    localparam int unsigned QUOTIENT_W = DIVIDEND_W + FRAC_W
) (
    input logic clk,
    input logic rst_n,

    input  logic                  drift_div_clear,
    input  logic                  drift_div_start,
    input  logic [DIVIDEND_W-1:0] drift_div_dividend,
    input  logic [ DIVISOR_W-1:0] drift_div_divisor,
    output logic                  div_drift_done,
    output logic [QUOTIENT_W-1:0] div_drift_quotient,
    output logic [          15:0] div_drift_signature
);

  localparam int unsigned COUNT_W = $clog2(QUOTIENT_W + 1);

  // Dividend bits leave at the top of the work register while quotient bits
  // enter at the bottom, so one register holds both.
  typedef struct packed {
    logic [QUOTIENT_W-1:0] work;
    logic [DIVISOR_W-1:0]  remainder;
    logic [DIVISOR_W-1:0]  divisor;
    logic [COUNT_W-1:0]    bits_left;
    logic                  done;
  } div_state_t;

  // A start and its operands wait one cycle here before they reach the state,
  // so the start decision of the user drives one flop instead of every state
  // bit. The first quotient bit is formed from the captured operands, so the
  // quotient and done keep their cycles.
  typedef struct packed {
    logic                  start;
    logic [DIVIDEND_W-1:0] dividend;
    logic [DIVISOR_W-1:0]  divisor;
  } div_capture_t;

  div_capture_t capture_q;
  div_state_t state_q;
  div_state_t state_d;

  // State the next quotient bit is formed from
  logic [QUOTIENT_W-1:0] step_work;
  logic [ DIVISOR_W-1:0] step_remainder;
  logic [ DIVISOR_W-1:0] step_divisor;
  logic [   COUNT_W-1:0] step_bits_left;

  logic [DIVISOR_W:0] shifted;
  logic [DIVISOR_W+1:0] trial;
  logic quotient_bit;

  // START CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
    end else begin
      capture_q.start    <= drift_div_start && !drift_div_clear;
      capture_q.dividend <= drift_div_dividend;
      capture_q.divisor  <= drift_div_divisor;
    end
  end

  always_comb begin
    step_work      = state_q.work;
    step_remainder = state_q.remainder;
    step_divisor   = state_q.divisor;
    step_bits_left = state_q.bits_left;
    if (capture_q.start) begin
      step_work      = {capture_q.dividend, FRAC_W'(0)};
      step_remainder = '0;
      step_divisor   = capture_q.divisor;
      step_bits_left = COUNT_W'(QUOTIENT_W);
    end
  end

  // ONE QUOTIENT BIT
  always_comb begin
    shifted = {step_remainder, step_work[QUOTIENT_W-1]};
    trial = {1'b0, shifted} - {2'b00, step_divisor};
    quotient_bit = !trial[DIVISOR_W+1];
  end

  always_comb begin
    state_d = state_q;
    state_d.done = 1'b0;

    if (drift_div_clear) begin
      state_d = '0;
    end else if (step_bits_left != '0) begin
      state_d.work      = {step_work[QUOTIENT_W-2:0], quotient_bit};
      state_d.remainder = quotient_bit ? trial[DIVISOR_W-1:0] : shifted[DIVISOR_W-1:0];
      state_d.divisor   = step_divisor;
      state_d.bits_left = step_bits_left - 1'b1;
      state_d.done      = (step_bits_left == COUNT_W'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

  // A division cut short by a new start does not report done.
  assign div_drift_done     = state_q.done && !capture_q.start;
  assign div_drift_quotient = state_q.work;

  // STATE SIGNATURE
  localparam int unsigned SIG_W = 16;
  localparam int unsigned STATE_W = $bits(div_capture_t) + $bits(div_state_t);
  localparam int unsigned SIG_CHUNKS = (STATE_W + SIG_W - 1) / SIG_W;

  logic [SIG_CHUNKS*SIG_W-1:0] state_bits;

  assign state_bits = (SIG_CHUNKS * SIG_W)'({capture_q, state_q});

  always_comb begin
    div_drift_signature = '0;
    for (int chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      div_drift_signature ^= state_bits[chunk*SIG_W+:SIG_W];
    end
  end

endmodule
