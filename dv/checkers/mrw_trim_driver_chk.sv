// Bound assertions of the trim driver: trim bus causes and silent corrections.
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
    input logic [NUM_CH-1:0][TRIM_DATA_W-1:0] trim_ca_dly,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][TRIM_DATA_W-1:0] trim_wl_dqs,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][TRIM_DATA_W-1:0] trim_gate,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][VREF_W-1:0] trim_rd_vref,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][TRIM_DATA_W-1:0] trim_rd_dq,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][TRIM_DATA_W-1:0] trim_wr_dq,
    input trim_data_t [NUM_CH-1:0][WORDS-1:0] word_data,
    input logic [NUM_CH-1:0][WORDS-1:0] word_single,
    input logic [NUM_CH-1:0][WORDS-1:0] word_double,
    input logic [NUM_CH-1:0][WORDS-1:0] word_write
);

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
    .trim_ca_dly         (trim_ca_dly),
    .trim_wl_dqs         (trim_wl_dqs),
    .trim_gate           (trim_gate),
    .trim_rd_vref        (trim_rd_vref),
    .trim_rd_dq          (trim_rd_dq),
    .trim_wr_dq          (trim_wr_dq),
    .word_data           (word_data),
    .word_single         (word_single),
    .word_double         (word_double),
    .word_write          (word_write)
);
