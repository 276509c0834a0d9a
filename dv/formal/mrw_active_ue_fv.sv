// An uncorrectable codeword held in an active word is reported to the safe state and never reaches the trim bus.
module mrw_active_ue_fv
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 1,
    parameter  int unsigned LANES_PER_CH = 1,
    parameter  int unsigned TAPS_PER_UI  = 32,
    // cycles from the word landing to the report, a small share of the 64-cycle safe-state budget
    localparam int unsigned UE_LIMIT     = 4
) (
    input logic clk,
    input logic rst_n,

    input trim_wr_t                    eng_drv_trim_wr,
    input trim_rd_t                    eng_drv_trim_rd,
    input trim_delta_t                 eng_drv_delta,
    input logic        [    FSP_W-1:0] dfi_drv_active_fsp,
    input logic                        dfi_drv_train_open,
    input logic        [   NUM_CH-1:0] dfi_drv_win_open,
    input logic                        dfi_drv_load_dflt,
    input logic                        dfi_drv_load_bulk,
    input logic        [   NUM_CH-1:0] dfi_drv_load_ch_mask,
    input logic                        dfi_drv_mirror_all,
    input trim_data_t  [NUM_KINDS-1:0] regs_drv_dflt,
    input logic        [NUM_KINDS-1:0] regs_drv_dflt_ue,
    input logic        [     CH_W-1:0] regs_drv_rd_ch,
    input logic        [   SLOT_W-1:0] regs_drv_rd_slot,
    input logic                        safe_drv_freeze,
    input logic                        safe_drv_load_dflt,
    input logic                        store_drv_bulk_valid,
    input logic        [   SLOT_W-1:0] store_drv_bulk_slot,
    input trim_cw_t    [   NUM_CH-1:0] store_drv_bulk_cw,
    input logic                        store_drv_bulk_done,
    input logic        [   NUM_CH-1:0] store_drv_mir_ready,
    input logic        [   SLOT_W-1:0] watch_slot
);

  // RESET AT THE FIRST STEP ONLY
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  `include "mrw_trim_driver_fv_dut.svh"

  // LEGAL BULK LOADS
  // The store answers a bulk request only, with defined slots, and ends it with done
  // in a cycle after the last slot.
  logic bulk_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_open_q <= 1'b0;
    end else if (drv_store_bulk_req || store_drv_bulk_done) begin
      bulk_open_q <= drv_store_bulk_req;
    end
  end

  always_comb begin
    if (!bulk_open_q) assume (!store_drv_bulk_valid && !store_drv_bulk_done);
    assume (!(store_drv_bulk_valid && store_drv_bulk_done));
    if (store_drv_bulk_valid) begin
      assume (store_drv_bulk_slot < SLOT_W'(SLOTS_PER_LANE * LANES_PER_CH));
      assume (slot_kind(store_drv_bulk_slot) != KIND_NONE);
    end
  end

  // WATCHED SLOT, ONE DEFINED SLOT FOR THE WHOLE TRACE
  logic [SLOT_W-1:0] watch_slot_q;

  always_ff @(posedge clk) begin
    watch_slot_q <= watch_slot;
  end

  always_comb begin
    assume (watch_slot < SLOT_W'(SLOTS_PER_LANE * LANES_PER_CH));
    assume (slot_kind(watch_slot) != KIND_NONE);
    if (started_q) assume (watch_slot == watch_slot_q);
  end

  // REFERENCE CHECK OF THE INCOMING CODEWORD
  trim_cw_t       bulk_cw;
  logic     [4:0] syndrome;
  logic           parity;
  logic           bulk_bad;

  assign bulk_cw = store_drv_bulk_cw[0];

  always_comb begin
    syndrome = '0;
    for (int unsigned p = 1; p < TRIM_CW_W; p++) begin
      if (bulk_cw[p]) syndrome ^= 5'(p);
    end
  end

  assign parity   = ^bulk_cw;
  assign bulk_bad = (!parity && syndrome != '0) || (parity && syndrome > 5'(TRIM_CW_W - 1));

  // TRACKING OF THE WATCHED WORD
  // A load may overwrite the word, so it ends the tracking. Training writes and
  // deltas do not, because a poisoned word takes neither.
  logic       bad_in;
  logic       other_write;
  logic       bad_q;
  logic       reported_q;
  logic [2:0] age_q;

  // A default load during a bulk load may cancel it, so only bulk loads started and run
  // without one are tracked.
  logic       bulk_clean_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_clean_q <= 1'b0;
    end else if (dfi_drv_load_bulk || dfi_drv_load_dflt || safe_drv_load_dflt) begin
      bulk_clean_q <= dfi_drv_load_bulk && !dfi_drv_load_dflt && !safe_drv_load_dflt;
    end
  end

  // Bulk words are dropped while the safe state holds the driver frozen.
  assign bad_in = store_drv_bulk_valid && store_drv_bulk_slot == watch_slot && bulk_bad &&
      bulk_clean_q && !safe_drv_freeze;
  assign other_write = dfi_drv_load_dflt || dfi_drv_load_bulk || safe_drv_load_dflt ||
      (store_drv_bulk_valid && store_drv_bulk_slot == watch_slot && !bulk_bad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q      <= 1'b0;
      reported_q <= 1'b0;
      age_q      <= '0;
    end else begin
      bad_q      <= (bad_in || bad_q) && !other_write;
      reported_q <= drv_safe_active_ue.valid || (reported_q && !bad_in);
      if (bad_in) begin
        age_q <= '0;
      end else if (bad_q && age_q != '1) begin
        age_q <= age_q + 3'd1;
      end
    end
  end

  always_comb begin
    if (bad_q && age_q >= 3'(UE_LIMIT)) assert (reported_q || drv_safe_active_ue.valid);
  end

  // INDUCTIVE STRENGTHENING
  // The tracked word reads as bad in the driver (double error or poison flag) for as
  // long as it is tracked, and the registered report is up from the next cycle on.
  function automatic int unsigned word_of(input logic [SLOT_W-1:0] slot);
    int unsigned lane;
    int unsigned offset;
    lane   = int'(slot[SLOT_W-1:5]);
    offset = int'(slot[4:0]);
    if (lane == 0) return offset;
    return LANE_WORDS + CH_WORDS + (lane - 1) * LANE_WORDS + offset;
  endfunction

  logic watch_bad;

  assign watch_bad = u_trim_driver.word_bad[0][word_of(watch_slot)];

  always_comb begin
    if (bad_q) assert (watch_bad);
  end

  always_comb begin
    if (bad_q && age_q != '0) assert (drv_safe_active_ue.valid);
  end

  // TRIM BUS HOLDS
  // The bus takes a word's value one cycle after the word, so the output of the
  // watched word must not move in the cycle after the word held bad data.
  logic        bad_d1_q;
  logic [15:0] bus_now;
  logic [15:0] bus_q;
  logic        on_bus;

  always_comb begin
    bus_now = '0;
    on_bus  = 1'b1;
    if (watch_slot < SLOT_W'(SLOT_WR_DQ0)) begin
      bus_now = trim_rd_dq[0][0][watch_slot[2:0]];
    end else if (watch_slot < SLOT_W'(SLOT_WL_DQS)) begin
      bus_now = trim_wr_dq[0][0][watch_slot[2:0]];
    end else if (watch_slot == SLOT_W'(SLOT_WL_DQS)) begin
      bus_now = trim_wl_dqs[0][0];
    end else if (watch_slot == SLOT_W'(SLOT_GATE)) begin
      bus_now = trim_gate[0][0];
    end else if (watch_slot == SLOT_W'(SLOT_RD_VREF)) begin
      bus_now = 16'(trim_rd_vref[0][0]);
    end else if (watch_slot == SLOT_W'(SLOT_CA_DLY)) begin
      bus_now = trim_ca_dly[0];
    end else begin
      on_bus = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_d1_q <= 1'b0;
      bus_q    <= '0;
    end else begin
      bad_d1_q <= bad_q;
      bus_q    <= bus_now;
    end
  end

  always_comb begin
    if (bad_d1_q && on_bus) assert (bus_now == bus_q);
  end

  // REACHABILITY
  always_comb begin
    cover (bad_q && age_q == 3'(UE_LIMIT));
    cover (bad_d1_q && on_bus && eng_drv_delta.valid && dfi_drv_win_open[0]);
  end

endmodule
