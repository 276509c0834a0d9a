// A granted delta moves every delay on the trim bus by at most four taps.
module mrw_delta_size_fv
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 1,
    parameter  int unsigned LANES_PER_CH = 1,
    parameter  int unsigned TAPS_PER_UI  = 32,
    localparam int unsigned POS_W        = 17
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

  // LEGAL STEPS FROM THE ENGINES
  always_comb begin
    if (eng_drv_delta.valid) begin
      assume (signed'(eng_drv_delta.step) >= -4 && signed'(eng_drv_delta.step) <= 4);
    end
  end

  // ANY BULK DATA
  // An uncorrectable bulk word poisons its active word, which no delta may then
  // move, so bulk codewords are left free.
  `include "mrw_trim_driver_fv_dut.svh"

  // CYCLES WITH A DELTA AND NOTHING ELSE
  logic delta_only;
  logic delta_only_d1_q;
  logic delta_only_d2_q;

  assign delta_only = eng_drv_delta.valid && dfi_drv_win_open[0] && !safe_drv_freeze &&
      eng_drv_delta.ch == '0 &&
      !(eng_drv_trim_wr.valid && dfi_drv_train_open) && !dfi_drv_load_dflt &&
      !dfi_drv_load_bulk && !store_drv_bulk_valid && !safe_drv_load_dflt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_only_d1_q <= 1'b0;
      delta_only_d2_q <= 1'b0;
    end else begin
      delta_only_d1_q <= delta_only;
      delta_only_d2_q <= delta_only_d1_q;
    end
  end

  // DELAY WORDS MOVED BY DELTAS
  localparam int unsigned DELAYS = LANES_PER_CH * (DQ_PER_LANE + 1);

  delay_t [DELAYS-1:0] delay_now;
  delay_t [DELAYS-1:0] delay_q;

  always_comb begin
    for (int unsigned l = 0; l < LANES_PER_CH; l++) begin
      for (int unsigned b = 0; b < DQ_PER_LANE; b++) begin
        delay_now[l*(DQ_PER_LANE+1)+b] = trim_wr_dq[0][l][b];
      end
      delay_now[l*(DQ_PER_LANE+1)+DQ_PER_LANE] = trim_gate[0][l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
    end else begin
      delay_q <= delay_now;
    end
  end

  // SIZE OF EACH MOVE
  localparam logic signed [POS_W-1:0] MAX_STEP = 4;

  // Words outside split form come only from illegal writes, so they are not checked.
  for (genvar i = 0; i < DELAYS; i++) begin : g_delay
    logic signed [POS_W-1:0] pos_now;
    logic signed [POS_W-1:0] pos_before;
    logic signed [POS_W-1:0] move;

    assign pos_now    = POS_W'(delay_now[i].ui) * POS_W'(TAPS_PER_UI) + POS_W'(delay_now[i].tap);
    assign pos_before = POS_W'(delay_q[i].ui) * POS_W'(TAPS_PER_UI) + POS_W'(delay_q[i].tap);
    assign move       = pos_now - pos_before;

    always_comb begin
      if (delta_only_d2_q && delay_now[i].tap < 8'(TAPS_PER_UI) &&
          delay_q[i].tap < 8'(TAPS_PER_UI)) begin
        assert (move >= -MAX_STEP && move <= MAX_STEP);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    cover (delta_only_d2_q && delay_now != delay_q);
  end

endmodule
