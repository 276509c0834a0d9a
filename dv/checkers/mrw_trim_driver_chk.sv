// Bound assertions of the trim driver: trim bus causes, silent corrections and poisoned words.
// disable iff reads the reset that the design flops use asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mrw_trim_driver_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH       = 2,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned WORDS        = 46,
    parameter int unsigned VREF_W       = 7
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the valid and channel fields matter here
    input trim_wr_t eng_drv_trim_wr,
    input trim_delta_t eng_drv_delta,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic dfi_drv_train_open,
    input logic [NUM_CH-1:0] dfi_drv_win_open,
    input logic dfi_drv_load_dflt,
    input logic [NUM_CH-1:0] dfi_drv_load_ch_mask,
    input logic safe_drv_freeze,
    input logic safe_drv_load_dflt,
    input logic store_drv_bulk_valid,
    input logic [SLOT_W-1:0] store_drv_bulk_slot,
    input logic [NUM_CH-1:0][TRIM_DATA_W-1:0] trim_ca_dly,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][TRIM_DATA_W-1:0] trim_wl_dqs,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][TRIM_DATA_W-1:0] trim_gate,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][VREF_W-1:0] trim_rd_vref,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][TRIM_DATA_W-1:0] trim_rd_dq,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][TRIM_DATA_W-1:0] trim_wr_dq,
    input trim_cw_t [NUM_CH-1:0][WORDS-1:0] word_raw,
    input trim_data_t [NUM_CH-1:0][WORDS-1:0] word_data,
    input logic [NUM_CH-1:0][WORDS-1:0] word_single,
    input logic [NUM_CH-1:0][WORDS-1:0] word_double,
    input logic [NUM_CH-1:0][WORDS-1:0] word_write,
    input logic [NUM_CH-1:0][WORDS-1:0] word_en
);

  localparam int unsigned LANE0_WORDS = LANE_WORDS + CH_WORDS;

  // CAUSES SEEN AT THE PORTS
  // A cause lands in the active word at the next edge and on the trim bus one
  // edge later.
  logic [NUM_CH-1:0] cause;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      cause[ch] = safe_drv_load_dflt || (dfi_drv_load_dflt && dfi_drv_load_ch_mask[ch])
                  || store_drv_bulk_valid
                  || (eng_drv_trim_wr.valid && dfi_drv_train_open && !safe_drv_freeze
                      && (eng_drv_trim_wr.ch == CH_W'(ch)))
                  || (eng_drv_delta.valid && dfi_drv_win_open[ch] && !safe_drv_freeze
                      && (eng_drv_delta.ch == CH_W'(ch)));
    end
  end

  // The history is kept in flops, so the checks read one consistent cycle
  // whichever region a simulator samples assertions in.
  logic [NUM_CH-1:0] cause_d1_q;
  logic [NUM_CH-1:0] cause_d2_q;
  logic              armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_d1_q <= '0;
      cause_d2_q <= '0;
      armed_q    <= 1'b0;
    end else begin
      cause_d1_q <= cause;
      cause_d2_q <= cause_d1_q;
      armed_q    <= 1'b1;
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    localparam int unsigned BUS_W = $bits(
        trim_ca_dly[ch]
    ) + $bits(
        trim_wl_dqs[ch]
    ) + $bits(
        trim_gate[ch]
    ) + $bits(
        trim_rd_vref[ch]
    ) + $bits(
        trim_rd_dq[ch]
    ) + $bits(
        trim_wr_dq[ch]
    );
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

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bus_q <= '0;
      end else begin
        bus_q <= bus;
      end
    end

    a_bus_cause :
    assert property (@(posedge clk) disable iff (!rst_n) armed_q && (bus != bus_q) |-> cause_d2_q[ch])
    else $error("trim bus of channel %0d changed without a write, load or delta", ch);

    // CORRECTIONS ARE SILENT
    for (genvar w = 0; w < WORDS; w++) begin : g_word
      logic       corrected_q;
      trim_data_t data_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          corrected_q <= 1'b0;
          data_q      <= '0;
        end else begin
          corrected_q <= word_single[ch][w] && !word_write[ch][w];
          data_q      <= word_data[ch][w];
        end
      end

      a_silent_correction :
      assert property (@(posedge clk) disable iff (!rst_n)
          corrected_q && !word_double[ch][w] |-> word_data[ch][w] == data_q)
      else $error("correction changed word %0d of channel %0d", w, ch);
    end
  end

  // ---------------------------------------------------------------------
  // POISONED WORDS
  // ---------------------------------------------------------------------
  // A word is tainted from a cycle in which it is uncorrectable until a load
  // writes it. The decode and the loads are worked out here from the code
  // definition and the ports, not taken from the driver.
  function automatic logic uncorrectable(input trim_cw_t cw);
    logic [4:0] syndrome;
    logic       parity;
    syndrome = '0;
    for (int pos = 1; pos < TRIM_CW_W; pos++) begin
      if (cw[pos]) syndrome = syndrome ^ 5'(pos);
    end
    parity = ^cw;
    return (!parity && syndrome != '0) || (parity && 32'(syndrome) >= TRIM_CW_W);
  endfunction

  function automatic int unsigned word_index(input int unsigned lane, input int unsigned offset);
    return (lane == 0) ? offset : LANE0_WORDS + (lane - 1) * LANE_WORDS + offset;
  endfunction

  function automatic logic [SLOT_W-1:0] word_slot(input int unsigned w);
    if (w < LANE0_WORDS) return SLOT_W'(w);
    return SLOT_W'(((w - LANE0_WORDS) / LANE_WORDS + 1) * SLOTS_PER_LANE
                   + (w - LANE0_WORDS) % LANE_WORDS);
  endfunction

  logic [NUM_CH-1:0][WORDS-1:0] loaded;
  logic [NUM_CH-1:0][WORDS-1:0] bad_now;
  logic [NUM_CH-1:0][WORDS-1:0] taint_q;
  logic [NUM_CH-1:0][WORDS-1:0] tainted;
  logic [NUM_CH-1:0][WORDS-1:0] tainted_d1_q;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        loaded[ch][w] = safe_drv_load_dflt || (dfi_drv_load_dflt && dfi_drv_load_ch_mask[ch])
                        || (store_drv_bulk_valid && !safe_drv_freeze
                            && store_drv_bulk_slot == word_slot(w));
        bad_now[ch][w] = uncorrectable(word_raw[ch][w]);
      end
    end
  end

  assign tainted = taint_q | bad_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taint_q      <= '0;
      tainted_d1_q <= '0;
    end else begin
      taint_q      <= tainted & ~loaded;
      tainted_d1_q <= tainted;
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_poison
    for (genvar w = 0; w < WORDS; w++) begin : g_word
      // The driver's own write enable is checked rather than the stored word,
      // because a testbench flip may change a poisoned word.
      a_poison_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          tainted[ch][w] && !loaded[ch][w] |-> !word_en[ch][w])
      else $error("poisoned word %0d of channel %0d was written without a load", w, ch);
    end

    // The bus takes a word's value one cycle after the word, so a tainted word
    // must leave its output unchanged in the next cycle.
    a_poison_ca :
    assert property (@(posedge clk) disable iff (!rst_n) armed_q && tainted_d1_q[ch][word_index(
        0, SLOT_CA_DLY
    )] |-> $stable(
        trim_ca_dly[ch]
    ))
    else $error("trim bus CA delay of channel %0d took a poisoned word", ch);

    for (genvar l = 0; l < LANES_PER_CH; l++) begin : g_lane
      a_poison_wl :
      assert property (@(posedge clk) disable iff (!rst_n) armed_q && tainted_d1_q[ch][word_index(
          l, SLOT_WL_DQS
      )] |-> $stable(
          trim_wl_dqs[ch][l]
      ))
      else $error("trim bus WL DQS of channel %0d lane %0d took a poisoned word", ch, l);

      a_poison_gate :
      assert property (@(posedge clk) disable iff (!rst_n) armed_q && tainted_d1_q[ch][word_index(
          l, SLOT_GATE
      )] |-> $stable(
          trim_gate[ch][l]
      ))
      else $error("trim bus gate of channel %0d lane %0d took a poisoned word", ch, l);

      a_poison_rd_vref :
      assert property (@(posedge clk) disable iff (!rst_n) armed_q && tainted_d1_q[ch][word_index(
          l, SLOT_RD_VREF
      )] |-> $stable(
          trim_rd_vref[ch][l]
      ))
      else $error("trim bus read Vref of channel %0d lane %0d took a poisoned word", ch, l);

      for (genvar b = 0; b < DQ_PER_LANE; b++) begin : g_bit
        a_poison_rd_dq :
        assert property (@(posedge clk) disable iff (!rst_n) armed_q && tainted_d1_q[ch][word_index(
            l, SLOT_RD_DQ0+b
        )] |-> $stable(
            trim_rd_dq[ch][l][b]
        ))
        else $error("trim bus read DQ %0d of channel %0d lane %0d took a poisoned word", b, ch, l);

        a_poison_wr_dq :
        assert property (@(posedge clk) disable iff (!rst_n) armed_q && tainted_d1_q[ch][word_index(
            l, SLOT_WR_DQ0+b
        )] |-> $stable(
            trim_wr_dq[ch][l][b]
        ))
        else $error("trim bus write DQ %0d of channel %0d lane %0d took a poisoned word", b, ch, l);
      end
    end
  end

endmodule

bind mrw_trim_driver mrw_trim_driver_chk #(
    .NUM_CH      (NUM_CH),
    .LANES_PER_CH(LANES_PER_CH),
    .WORDS       (WORDS),
    .VREF_W      (VREF_W)
) u_trim_driver_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .eng_drv_trim_wr     (eng_drv_trim_wr),
    .eng_drv_delta       (eng_drv_delta),
    .dfi_drv_train_open  (dfi_drv_train_open),
    .dfi_drv_win_open    (dfi_drv_win_open),
    .dfi_drv_load_dflt   (dfi_drv_load_dflt),
    .dfi_drv_load_ch_mask(dfi_drv_load_ch_mask),
    .safe_drv_freeze     (safe_drv_freeze),
    .safe_drv_load_dflt  (safe_drv_load_dflt),
    .store_drv_bulk_valid(store_drv_bulk_valid),
    .store_drv_bulk_slot (store_drv_bulk_slot),
    .trim_ca_dly         (trim_ca_dly),
    .trim_wl_dqs         (trim_wl_dqs),
    .trim_gate           (trim_gate),
    .trim_rd_vref        (trim_rd_vref),
    .trim_rd_dq          (trim_rd_dq),
    .trim_wr_dq          (trim_wr_dq),
    .word_raw            (word_raw),
    .word_data           (word_data),
    .word_single         (word_single),
    .word_double         (word_double),
    .word_write          (word_write),
    .word_en             (word_en)
);
