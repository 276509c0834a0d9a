// Fault clear resynchronisation of one lockstep side's response filter.
module mrw_ls_resync
  import mrw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CLEAR REQUEST
    input logic regs_resync_clear,
    input logic safe_resync_abort,
    input logic ls_resync_mismatch,

    // LEADING FILTER
    input logic filt_resync_idle,
    input logic filt_resync_offer,

    // OUTPUTS
    output logic          resync_filt_drain_all,
    output logic          resync_filt_clear,
    output logic          resync_safe_clear,
    output resync_state_t resync_ls_state
);

  // B's clear two cycles late, then the comparator's two register stages
  localparam logic [RESYNC_COUNT_W-1:0] FLUSH_CYCLES = 3'd5;
  // filter idle cycles before the reset, the earlier two counted here
  localparam logic [RESYNC_COUNT_W-1:0] IDLE_CYCLES = 3'd2;

  resync_e                      state_q;
  resync_e                      state_d;
  logic    [RESYNC_COUNT_W-1:0] flush_count_q;
  logic    [RESYNC_COUNT_W-1:0] flush_count_d;
  logic                         release_clear;

  // STEP CONDITIONS
  // A clear that finds the controller already draining starts the drain
  // again. An upset can leave one side's controller in DRAIN with stale
  // counts that would otherwise wait for the give-up timer.
  assign resync_filt_drain_all = (state_q inside {RESYNC_IDLE, RESYNC_DRAIN}) &&
      regs_resync_clear && safe_resync_abort && ls_resync_mismatch;

  // filter idle in this and the two cycles before, and nothing on offer
  assign resync_filt_clear = (state_q == RESYNC_DRAIN) && filt_resync_idle &&
      (flush_count_q == IDLE_CYCLES) && !filt_resync_offer && !resync_filt_drain_all;

  assign release_clear = (state_q == RESYNC_FLUSH) && (flush_count_q == FLUSH_CYCLES);

  // STATE MACHINE
  always_comb begin
    state_d       = state_q;
    flush_count_d = '0;
    unique case (state_q)
      RESYNC_IDLE: begin
        if (resync_filt_drain_all) begin
          state_d = RESYNC_DRAIN;
        end
      end
      RESYNC_DRAIN: begin
        if (resync_filt_drain_all) begin
          flush_count_d = '0;
        end else if (resync_filt_clear) begin
          state_d       = RESYNC_FLUSH;
          flush_count_d = RESYNC_COUNT_W'(1);
        end else if (filt_resync_idle && flush_count_q != IDLE_CYCLES) begin
          flush_count_d = flush_count_q + RESYNC_COUNT_W'(1);
        end else if (filt_resync_idle) begin
          flush_count_d = IDLE_CYCLES;
        end
      end
      RESYNC_FLUSH: begin
        flush_count_d = flush_count_q + RESYNC_COUNT_W'(1);
        if (release_clear) begin
          state_d       = RESYNC_IDLE;
          flush_count_d = '0;
        end
      end
      default: begin
        state_d = RESYNC_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= RESYNC_IDLE;
      flush_count_q <= '0;
    end else begin
      state_q       <= state_d;
      flush_count_q <= flush_count_d;
    end
  end

  // OUTPUTS
  assign resync_safe_clear = release_clear ||
      ((state_q == RESYNC_IDLE) && regs_resync_clear && !resync_filt_drain_all);

  assign resync_ls_state = '{state: state_q, flush_count: flush_count_q};

endmodule
