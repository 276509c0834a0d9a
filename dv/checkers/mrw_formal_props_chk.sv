// The invariants of the formal proofs, as concurrent assertions bound into mrw_top.
// disable iff reads the reset that the design flops use asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mrw_formal_props_chk
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    parameter  int unsigned TAPS_PER_UI  = 64,
    // cycles from an uncorrectable word landing to its report
    localparam int unsigned UE_LIMIT     = 4,
    localparam int unsigned POS_W        = 17,
    localparam int unsigned WORDS        = LANE_WORDS * LANES_PER_CH + CH_WORDS
) (
    input logic clk,
    input logic rst_n_sync,

    // LOCKSTEP
    input logic ls_safe_mismatch,
    input logic fault_injected,

    // TRIM DRIVER
    /* verilator lint_off UNUSEDSIGNAL */  // the slot, lane and data fields are not needed
    input trim_wr_t                 eng_drv_trim_wr,
    input trim_delta_t              eng_drv_delta,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     dfi_drv_train_open,
    input logic        [NUM_CH-1:0] dfi_drv_win_open,
    input logic                     dfi_drv_load_dflt,
    input logic                     dfi_drv_load_bulk,
    input logic        [NUM_CH-1:0] dfi_drv_load_ch_mask,
    input logic                     safe_drv_freeze,
    input logic                     safe_drv_load_dflt,
    input logic                     store_drv_bulk_valid,
    input logic        [SLOT_W-1:0] store_drv_bulk_slot,
    input trim_cw_t    [NUM_CH-1:0] store_drv_bulk_cw,
    /* verilator lint_off UNUSEDSIGNAL */  // only the valid bit is checked
    input ue_report_t               drv_safe_active_ue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_CH-1:0][WORDS-1:0] drv_word_bad,  // double error or poisoned

    // TRIM BUS
    input logic [NUM_CH-1:0][            15:0]                        trim_ca_dly,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][           15:0]       trim_wl_dqs,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][           15:0]       trim_gate,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][            6:0]       trim_rd_vref,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][15:0] trim_rd_dq,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][15:0] trim_wr_dq
);

  // Word number of a slot in the driver: lane 0 holds its lane words and the channel
  // words, every other lane its lane words.
  function automatic int unsigned word_of(input logic [SLOT_W-1:0] slot);
    int unsigned lane;
    int unsigned offset;
    lane   = int'(slot[SLOT_W-1:5]);
    offset = int'(slot[4:0]);
    if (lane == 0) return offset;
    return LANE_WORDS + CH_WORDS + (lane - 1) * LANE_WORDS + offset;
  endfunction

  // LOCKSTEP COPIES MATCH
  a_lockstep_match :
  assert property (@(posedge clk) disable iff (!rst_n_sync) ls_safe_mismatch |-> fault_injected)
  else $error("lockstep mismatch with no injected fault");

  // DRIFT STEP RANGE
  logic signed [3:0] step;

  assign step = signed'(eng_drv_delta.step);

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      eng_drv_delta.valid |-> step >= -4 && step <= 4)
  else $error("delta step %0d outside -4 to +4", step);

  // INCOMING CODEWORDS
  logic [NUM_CH-1:0] bulk_bad;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic [4:0] syndrome;
      logic       parity;
      syndrome = '0;
      for (int unsigned p = 1; p < TRIM_CW_W; p++) begin
        if (store_drv_bulk_cw[ch][p]) syndrome ^= 5'(p);
      end
      parity       = ^store_drv_bulk_cw[ch];
      bulk_bad[ch] = (!parity && syndrome != '0) || (parity && syndrome > 5'(TRIM_CW_W - 1));
    end
  end

  // GRANTED CAUSES
  logic [NUM_CH-1:0] cause;
  logic [NUM_CH-1:0] delta_only;
  logic [NUM_CH-1:0] dflt_cause;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic write_granted;
      logic delta_granted;
      write_granted  = eng_drv_trim_wr.valid && dfi_drv_train_open && !safe_drv_freeze &&
          eng_drv_trim_wr.ch == CH_W'(ch);
      delta_granted  = eng_drv_delta.valid && dfi_drv_win_open[ch] && !safe_drv_freeze &&
          eng_drv_delta.ch == CH_W'(ch);
      dflt_cause[ch] = safe_drv_load_dflt || (dfi_drv_load_dflt && dfi_drv_load_ch_mask[ch]);
      cause[ch]      = dflt_cause[ch] || store_drv_bulk_valid || write_granted || delta_granted;
      delta_only[ch] = delta_granted && !(eng_drv_trim_wr.valid && dfi_drv_train_open) &&
          !dfi_drv_load_dflt && !dfi_drv_load_bulk && !store_drv_bulk_valid && !safe_drv_load_dflt;
    end
  end

  // HISTORY
  // Kept in flops, so every check reads one consistent cycle.
  logic [NUM_CH-1:0] cause_d1_q;
  logic [NUM_CH-1:0] cause_d2_q;
  logic [NUM_CH-1:0] delta_only_d1_q;
  logic [NUM_CH-1:0] delta_only_d2_q;
  logic [NUM_CH-1:0] dflt_cause_d1_q;
  logic [NUM_CH-1:0] dflt_cause_d2_q;
  logic              frozen_d1_q;
  logic              frozen_d2_q;
  logic              armed_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      cause_d1_q      <= '0;
      cause_d2_q      <= '0;
      delta_only_d1_q <= '0;
      delta_only_d2_q <= '0;
      dflt_cause_d1_q <= '0;
      dflt_cause_d2_q <= '0;
      frozen_d1_q     <= 1'b0;
      frozen_d2_q     <= 1'b0;
      armed_q         <= 1'b0;
    end else begin
      cause_d1_q      <= cause;
      cause_d2_q      <= cause_d1_q;
      delta_only_d1_q <= delta_only;
      delta_only_d2_q <= delta_only_d1_q;
      dflt_cause_d1_q <= dflt_cause;
      dflt_cause_d2_q <= dflt_cause_d1_q;
      frozen_d1_q     <= safe_drv_freeze;
      frozen_d2_q     <= frozen_d1_q;
      armed_q         <= 1'b1;
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch

    // ACTIVE TRIMS CHANGE ONLY IN GRANTED WINDOWS
    localparam int unsigned BUS_W = 16 + LANES_PER_CH * (16 + 16 + 7 + 2 * DQ_PER_LANE * 16);

    logic [BUS_W-1:0] bus;
    logic [BUS_W-1:0] bus_q;

    assign bus = {
      trim_ca_dly[ch],
      trim_wl_dqs[ch],
      trim_gate[ch],
      trim_rd_vref[ch],
      trim_rd_dq[ch],
      trim_wr_dq[ch]
    };

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        bus_q <= '0;
      end else begin
        bus_q <= bus;
      end
    end

    a_trim_window :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        armed_q && bus != bus_q |-> cause_d2_q[ch])
    else $error("trim bus of channel %0d changed outside a write, load or window", ch);

    // WHILE FROZEN ONLY A DEFAULT LOAD CHANGES THE TRIMS
    a_trim_frozen :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        armed_q && frozen_d2_q && bus != bus_q |-> dflt_cause_d2_q[ch])
    else $error("trim bus of channel %0d changed while frozen, not by a default load", ch);

    // UNCORRECTABLE ACTIVE WORD IS REPORTED
    // The latest uncorrectable bulk word is tracked until anything may overwrite it.
    logic              bad_in;
    logic              other_write;
    logic              bad_q;
    logic              reported_q;
    logic [       2:0] age_q;
    logic [SLOT_W-1:0] bad_slot_q;

    // Bulk words are dropped while the driver is frozen.
    assign bad_in = store_drv_bulk_valid && bulk_bad[ch] && !safe_drv_freeze;
    // Training writes and deltas never write a poisoned word, so only loads end the
    // tracking.
    assign other_write = dfi_drv_load_dflt || dfi_drv_load_bulk || safe_drv_load_dflt ||
        (store_drv_bulk_valid && !bulk_bad[ch] && store_drv_bulk_slot == bad_slot_q);

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        bad_q      <= 1'b0;
        reported_q <= 1'b0;
        age_q      <= '0;
        bad_slot_q <= '0;
      end else begin
        bad_q      <= (bad_in || bad_q) && !other_write;
        reported_q <= drv_safe_active_ue.valid || (reported_q && !bad_in);
        if (bad_in) begin
          age_q      <= '0;
          bad_slot_q <= store_drv_bulk_slot;
        end else if (bad_q && age_q != '1) begin
          age_q <= age_q + 3'd1;
        end
      end
    end

    a_active_ue_reported :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        bad_q && age_q >= 3'(UE_LIMIT) |-> reported_q || drv_safe_active_ue.valid)
    else $error("uncorrectable active word of channel %0d not reported", ch);

    // The two invariants that close the proof by induction
    a_ue_word_bad :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        bad_q |-> drv_word_bad[ch][word_of(bad_slot_q)])
    else $error("tracked word of channel %0d no longer reads as bad in the driver", ch);

    a_ue_report_next :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        bad_q && age_q != '0 |-> drv_safe_active_ue.valid)
    else $error("uncorrectable active word of channel %0d not reported the next cycle", ch);

    // A DELTA MOVES A DELAY BY AT MOST FOUR TAPS
    localparam int unsigned DELAYS = LANES_PER_CH * (DQ_PER_LANE + 1);
    localparam logic signed [POS_W-1:0] MAX_STEP = 4;

    delay_t [DELAYS-1:0] delay_now;
    delay_t [DELAYS-1:0] delay_q;

    always_comb begin
      for (int unsigned l = 0; l < LANES_PER_CH; l++) begin
        for (int unsigned b = 0; b < DQ_PER_LANE; b++) begin
          delay_now[l*(DQ_PER_LANE+1)+b] = trim_wr_dq[ch][l][b];
        end
        delay_now[l*(DQ_PER_LANE+1)+DQ_PER_LANE] = trim_gate[ch][l];
      end
    end

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        delay_q <= '0;
      end else begin
        delay_q <= delay_now;
      end
    end

    for (genvar i = 0; i < DELAYS; i++) begin : g_delay
      logic signed [POS_W-1:0] pos_now;
      logic signed [POS_W-1:0] pos_before;
      logic signed [POS_W-1:0] move;
      logic                    legal;

      assign pos_now = POS_W'(delay_now[i].ui) * POS_W'(TAPS_PER_UI) + POS_W'(delay_now[i].tap);
      assign pos_before = POS_W'(delay_q[i].ui) * POS_W'(TAPS_PER_UI) + POS_W'(delay_q[i].tap);
      assign move = pos_now - pos_before;
      assign legal = delay_now[i].tap < 8'(TAPS_PER_UI) && delay_q[i].tap < 8'(TAPS_PER_UI);

      a_delta_size :
      assert property (@(posedge clk) disable iff (!rst_n_sync)
          delta_only_d2_q[ch] && legal |-> move >= -MAX_STEP && move <= MAX_STEP)
      else $error("delta moved delay %0d of channel %0d by %0d taps", i, ch, move);
    end
  end

endmodule

bind mrw_top mrw_formal_props_chk #(
    .NUM_CH      (NUM_CH),
    .LANES_PER_CH(LANES_PER_CH),
    .TAPS_PER_UI (TAPS_PER_UI)
) u_formal_props_chk (
    .clk                 (clk),
    .rst_n_sync          (rst_n_sync),
    .ls_safe_mismatch    (ls_safe_mismatch),
    .fault_injected      (u_lockstep_chk.fault_injected),
    .eng_drv_trim_wr     (eng_drv_trim_wr),
    .eng_drv_delta       (eng_drv_delta),
    .dfi_drv_train_open  (dfi_drv_train_open),
    .dfi_drv_win_open    (dfi_drv_win_open),
    .dfi_drv_load_dflt   (dfi_drv_load_dflt),
    .dfi_drv_load_bulk   (dfi_drv_load_bulk),
    .dfi_drv_load_ch_mask(dfi_drv_load_ch_mask),
    .safe_drv_freeze     (safe_drv_freeze),
    .safe_drv_load_dflt  (safe_drv_load_dflt),
    .store_drv_bulk_valid(store_drv_bulk_valid),
    .store_drv_bulk_slot (store_drv_bulk_slot),
    .store_drv_bulk_cw   (store_drv_bulk_cw),
    .drv_safe_active_ue  (drv_safe_active_ue),
    .drv_word_bad        (u_trim_driver.word_bad),
    .trim_ca_dly         (trim_ca_dly),
    .trim_wl_dqs         (trim_wl_dqs),
    .trim_gate           (trim_gate),
    .trim_rd_vref        (trim_rd_vref),
    .trim_rd_dq          (trim_rd_dq),
    .trim_wr_dq          (trim_wr_dq)
);
