// Per-set-point configuration registers and the engine configuration of the active set point.
module mrw_fsp_regs
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_FSP = 4,
    localparam int unsigned WORD_W  = 3
) (
    input logic clk,
    input logic rst_n,

    // APB access from the register file
    input  logic              regs_fsp_wr,      // write, first access cycle
    input  logic              regs_fsp_second,  // 0 block at 0x040, 1 block at 0x140
    input  logic [ FSP_W-1:0] regs_fsp_sel,
    input  logic [WORD_W-1:0] regs_fsp_word,
    input  logic [      31:0] regs_fsp_wdata,
    output logic [      31:0] fsp_regs_rd_data,

    // Engine configuration
    input  logic     [FSP_W-1:0] dfi_regs_active_fsp,
    input  logic                 regs_fsp_track_en,
    input  logic                 regs_fsp_gate_track_en,
    output fsp_cfg_t             regs_eng_cfg
);

  // ---------------------------------------------------------------------
  // REGISTER FIELDS
  // ---------------------------------------------------------------------
  typedef struct packed {
    logic [12:0]          rate;
    logic [NUM_STEPS-1:0] step_en;
    logic [2:0]           passes;
    logic [7:0]           settle;
    logic [7:0]           coarse_step;
    logic [7:0]           min_run;
    delay_t               gate_start;
    logic [7:0]           gate_points;
    logic [23:0]          step_limit;
    logic [11:0]          tphyupd_resp;
    logic [11:0]          tctrlupd_max;
    logic [15:0]          track_interval;
    logic [15:0]          osc_runtime;
    logic [23:0]          osc_k;
    logic [7:0]           scan_points;
    logic [1:0]           pattern;         // 3 reads back as written and acts as 0
    vref_grid_t           rd_vref;
    vref_grid_t           wr_vref;
    logic [14:0]          osc_window;
    logic [15:0]          gate_wait;
  } fsp_regs_t;

  localparam fsp_regs_t FSP_REGS_RESET = '{
      rate: 13'd4266,
      step_en: 8'hFF,
      passes: 3'd3,
      settle: 8'd8,
      coarse_step: 8'd8,
      min_run: 8'd4,
      gate_start: 16'h0000,
      gate_points: 8'd8,
      step_limit: 24'd200000,
      tphyupd_resp: 12'h100,
      tctrlupd_max: 12'h040,
      track_interval: 16'h1000,
      osc_runtime: 16'h0200,
      osc_k: 24'h100000,
      scan_points: 8'h20,
      pattern: 2'd0,
      rd_vref: '{start: 7'h20, step: 7'h08, points: 4'd6},
      wr_vref: '{start: 7'h10, step: 7'h08, points: 4'd6},
      osc_window: 15'h0100,
      gate_wait: 16'h0400
  };

  // Word numbers inside each block
  localparam logic [WORD_W-1:0] W_RATE = WORD_W'(FSP_RATE[4:2]);
  localparam logic [WORD_W-1:0] W_TRAIN_CFG = WORD_W'(FSP_TRAIN_CFG[4:2]);
  localparam logic [WORD_W-1:0] W_EYE_CFG = WORD_W'(FSP_EYE_CFG[4:2]);
  localparam logic [WORD_W-1:0] W_GATE_CFG = WORD_W'(FSP_GATE_CFG[4:2]);
  localparam logic [WORD_W-1:0] W_STEP_LIMIT = WORD_W'(FSP_STEP_LIMIT[4:2]);
  localparam logic [WORD_W-1:0] W_UPD_CFG = WORD_W'(FSP_UPD_CFG[4:2]);
  localparam logic [WORD_W-1:0] W_TRACK_CFG = WORD_W'(FSP_TRACK_CFG[4:2]);
  localparam logic [WORD_W-1:0] W_SCAN_CFG = WORD_W'(FSP2_SCAN_CFG[3:2]);
  localparam logic [WORD_W-1:0] W_RD_VREF = WORD_W'(FSP2_RD_VREF[3:2]);
  localparam logic [WORD_W-1:0] W_WR_VREF = WORD_W'(FSP2_WR_VREF[3:2]);

  /* verilator lint_off UNUSEDSIGNAL */
  // RATE is for software only and does not reach the engines.
  function automatic fsp_cfg_t engine_config(input fsp_regs_t regs, input logic track_en,
                                             input logic gate_track_en);
    /* verilator lint_on UNUSEDSIGNAL */
    fsp_cfg_t cfg;
    cfg.track_en       = track_en;
    cfg.gate_track_en  = gate_track_en;
    cfg.step_en        = regs.step_en;
    cfg.passes         = regs.passes;
    cfg.settle         = regs.settle;
    cfg.coarse_step    = regs.coarse_step;
    cfg.min_run        = regs.min_run;
    cfg.gate_start     = regs.gate_start;
    cfg.gate_points    = regs.gate_points;
    cfg.step_limit     = regs.step_limit;
    cfg.tphyupd_resp   = regs.tphyupd_resp;
    cfg.tctrlupd_max   = regs.tctrlupd_max;
    cfg.track_interval = regs.track_interval;
    cfg.osc_runtime    = regs.osc_runtime;
    cfg.osc_k          = regs.osc_k;
    cfg.scan_points    = regs.scan_points;
    cfg.pattern        = (regs.pattern == 2'd3) ? PAT_PRBS7 : pattern_e'(regs.pattern);
    cfg.rd_vref        = regs.rd_vref;
    cfg.wr_vref        = regs.wr_vref;
    cfg.osc_window     = regs.osc_window;
    cfg.gate_wait      = regs.gate_wait;
    return cfg;
  endfunction

  // ---------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------
  fsp_regs_t [NUM_FSP-1:0] fsp_regs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsp_regs_q <= {NUM_FSP{FSP_REGS_RESET}};
    end else if (regs_fsp_wr) begin
      for (int unsigned f = 0; f < NUM_FSP; f++) begin
        if (32'(regs_fsp_sel) == f) begin
          if (regs_fsp_second) begin
            unique case (regs_fsp_word)
              W_SCAN_CFG: begin
                fsp_regs_q[f].scan_points <= regs_fsp_wdata[7:0];
                fsp_regs_q[f].pattern     <= regs_fsp_wdata[17:16];
              end
              W_RD_VREF: begin
                fsp_regs_q[f].rd_vref.start  <= regs_fsp_wdata[6:0];
                fsp_regs_q[f].rd_vref.step   <= regs_fsp_wdata[14:8];
                fsp_regs_q[f].rd_vref.points <= regs_fsp_wdata[19:16];
              end
              W_WR_VREF: begin
                fsp_regs_q[f].wr_vref.start  <= regs_fsp_wdata[6:0];
                fsp_regs_q[f].wr_vref.step   <= regs_fsp_wdata[14:8];
                fsp_regs_q[f].wr_vref.points <= regs_fsp_wdata[19:16];
              end
              default: begin
                fsp_regs_q[f].osc_window <= regs_fsp_wdata[14:0];
                fsp_regs_q[f].gate_wait  <= regs_fsp_wdata[31:16];
              end
            endcase
          end else begin
            unique case (regs_fsp_word)
              W_RATE:       fsp_regs_q[f].rate <= regs_fsp_wdata[12:0];
              W_TRAIN_CFG: begin
                fsp_regs_q[f].step_en <= regs_fsp_wdata[7:0];
                fsp_regs_q[f].passes  <= regs_fsp_wdata[10:8];
                fsp_regs_q[f].settle  <= regs_fsp_wdata[23:16];
              end
              W_EYE_CFG: begin
                fsp_regs_q[f].coarse_step <= regs_fsp_wdata[7:0];
                fsp_regs_q[f].min_run     <= regs_fsp_wdata[15:8];
              end
              W_GATE_CFG: begin
                fsp_regs_q[f].gate_start  <= regs_fsp_wdata[15:0];
                fsp_regs_q[f].gate_points <= regs_fsp_wdata[23:16];
              end
              W_STEP_LIMIT: fsp_regs_q[f].step_limit <= regs_fsp_wdata[23:0];
              W_UPD_CFG: begin
                fsp_regs_q[f].tphyupd_resp <= regs_fsp_wdata[11:0];
                fsp_regs_q[f].tctrlupd_max <= regs_fsp_wdata[23:12];
              end
              W_TRACK_CFG: begin
                fsp_regs_q[f].track_interval <= regs_fsp_wdata[15:0];
                fsp_regs_q[f].osc_runtime    <= regs_fsp_wdata[31:16];
              end
              default:      fsp_regs_q[f].osc_k <= regs_fsp_wdata[23:0];
            endcase
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // READS AND ENGINE CONFIGURATION
  // ---------------------------------------------------------------------
  fsp_regs_t read_regs;
  fsp_regs_t active_regs;
  fsp_cfg_t  eng_cfg_q;

  always_comb begin
    read_regs   = FSP_REGS_RESET;
    active_regs = FSP_REGS_RESET;
    for (int unsigned f = 0; f < NUM_FSP; f++) begin
      if (32'(regs_fsp_sel) == f) begin
        read_regs = fsp_regs_q[f];
      end
      if (32'(dfi_regs_active_fsp) == f) begin
        active_regs = fsp_regs_q[f];
      end
    end
  end

  always_comb begin
    fsp_regs_rd_data = '0;
    if (regs_fsp_second) begin
      unique case (regs_fsp_word)
        W_SCAN_CFG: begin
          fsp_regs_rd_data[7:0]   = read_regs.scan_points;
          fsp_regs_rd_data[17:16] = read_regs.pattern;
        end
        W_RD_VREF: begin
          fsp_regs_rd_data[6:0]   = read_regs.rd_vref.start;
          fsp_regs_rd_data[14:8]  = read_regs.rd_vref.step;
          fsp_regs_rd_data[19:16] = read_regs.rd_vref.points;
        end
        W_WR_VREF: begin
          fsp_regs_rd_data[6:0]   = read_regs.wr_vref.start;
          fsp_regs_rd_data[14:8]  = read_regs.wr_vref.step;
          fsp_regs_rd_data[19:16] = read_regs.wr_vref.points;
        end
        default: begin
          fsp_regs_rd_data[14:0]  = read_regs.osc_window;
          fsp_regs_rd_data[31:16] = read_regs.gate_wait;
        end
      endcase
    end else begin
      unique case (regs_fsp_word)
        W_RATE: fsp_regs_rd_data[12:0] = read_regs.rate;
        W_TRAIN_CFG: begin
          fsp_regs_rd_data[7:0]   = read_regs.step_en;
          fsp_regs_rd_data[10:8]  = read_regs.passes;
          fsp_regs_rd_data[23:16] = read_regs.settle;
        end
        W_EYE_CFG: begin
          fsp_regs_rd_data[7:0]  = read_regs.coarse_step;
          fsp_regs_rd_data[15:8] = read_regs.min_run;
        end
        W_GATE_CFG: begin
          fsp_regs_rd_data[15:0]  = read_regs.gate_start;
          fsp_regs_rd_data[23:16] = read_regs.gate_points;
        end
        W_STEP_LIMIT: fsp_regs_rd_data[23:0] = read_regs.step_limit;
        W_UPD_CFG: begin
          fsp_regs_rd_data[11:0]  = read_regs.tphyupd_resp;
          fsp_regs_rd_data[23:12] = read_regs.tctrlupd_max;
        end
        W_TRACK_CFG: begin
          fsp_regs_rd_data[15:0]  = read_regs.track_interval;
          fsp_regs_rd_data[31:16] = read_regs.osc_runtime;
        end
        default: fsp_regs_rd_data[23:0] = read_regs.osc_k;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_cfg_q <= engine_config(FSP_REGS_RESET, 1'b0, 1'b0);
    end else begin
      eng_cfg_q <= engine_config(active_regs, regs_fsp_track_en, regs_fsp_gate_track_en);
    end
  end

  assign regs_eng_cfg = eng_cfg_q;

endmodule
