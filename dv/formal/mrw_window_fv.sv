// Trim-bus outputs change only two cycles after a granted write, a load or a step.
module mrw_window_fv
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH       = 1,
    parameter int unsigned LANES_PER_CH = 1,
    parameter int unsigned TAPS_PER_UI  = 32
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
    input logic        [   NUM_CH-1:0] store_drv_mir_ready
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

  // GRANTED CAUSES PER CHANNEL
  logic [NUM_CH-1:0] cause;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      cause[ch] = safe_drv_load_dflt || (dfi_drv_load_dflt && dfi_drv_load_ch_mask[ch]) ||
          store_drv_bulk_valid ||
          (eng_drv_trim_wr.valid && dfi_drv_train_open && !safe_drv_freeze &&
           (eng_drv_trim_wr.ch == CH_W'(ch))) ||
          (eng_drv_delta.valid && dfi_drv_win_open[ch] && !safe_drv_freeze &&
           (eng_drv_delta.ch == CH_W'(ch)));
    end
  end

  // HISTORY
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

  // BUS CHANGES
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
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

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bus_q <= '0;
      end else begin
        bus_q <= bus;
      end
    end

    always_comb begin
      if (armed_q && !cause_d2_q[ch]) assert (bus == bus_q);
    end

    // REACHABILITY
    always_comb begin
      cover (armed_q && bus != bus_q);
    end
  end

endmodule
