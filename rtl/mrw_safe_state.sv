// Safe-state entry: fault latch, cause capture, freeze and default load.
module mrw_safe_state
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_FSP = 4
) (
    input logic clk,
    input logic rst_n,

    // CAUSES
    input logic       ls_safe_mismatch,
    input ue_report_t store_safe_ue,
    input ue_report_t drv_safe_active_ue,
    input ue_report_t drv_safe_dflt_ue,
    input ue_report_t regs_safe_mrt_ue,
    input ue_report_t regs_safe_dflt_ue,

    input logic             regs_safe_clear,
    input logic [FSP_W-1:0] dfi_safe_active_fsp,

    // FREEZE AND LOAD
    output logic safe_fault,
    output logic safe_drv_freeze,
    output logic safe_drv_load_dflt,

    // REGISTERS
    output logic                      safe_regs_fault_set,
    output fault_info_t               safe_regs_fault_info,
    output logic        [NUM_FSP-1:0] safe_regs_valid_clr,

    // SHADOW REPAIR
    output ue_report_t safe_store_repair
);

  localparam int unsigned HISTORY_DEPTH = 8;

  // CAUSE PRIORITY
  logic        cause_present;
  fault_info_t cause_info;

  always_comb begin
    cause_present = 1'b1;
    cause_info    = '0;
    if (ls_safe_mismatch) begin
      cause_info.cause = CAUSE_LOCKSTEP;
      cause_info.fsp   = dfi_safe_active_fsp;
    end else if (drv_safe_active_ue.valid) begin
      cause_info = '{
          CAUSE_ACTIVE,
          drv_safe_active_ue.fsp,
          drv_safe_active_ue.ch,
          drv_safe_active_ue.index
      };
    end else if (store_safe_ue.valid) begin
      cause_info = '{CAUSE_SHADOW, store_safe_ue.fsp, store_safe_ue.ch, store_safe_ue.index};
    end else if (drv_safe_dflt_ue.valid) begin
      cause_info = '{
          CAUSE_DEFAULT,
          drv_safe_dflt_ue.fsp,
          drv_safe_dflt_ue.ch,
          drv_safe_dflt_ue.index
      };
    end else if (regs_safe_dflt_ue.valid) begin
      cause_info = '{
          CAUSE_DEFAULT,
          regs_safe_dflt_ue.fsp,
          regs_safe_dflt_ue.ch,
          regs_safe_dflt_ue.index
      };
    end else if (regs_safe_mrt_ue.valid) begin
      cause_info = '{CAUSE_MRT, regs_safe_mrt_ue.fsp, regs_safe_mrt_ue.ch, regs_safe_mrt_ue.index};
    end else begin
      cause_present = 1'b0;
    end
  end

  // ACTIVE SET-POINT HISTORY
  logic [HISTORY_DEPTH-1:0][NUM_FSP-1:0] history_q;  // one-hot per past cycle, newest first
  logic [      NUM_FSP-1:0]              active_onehot;
  logic [      NUM_FSP-1:0]              recent_mask;
  logic [      NUM_FSP-1:0]              shadow_owner;

  assign active_onehot = NUM_FSP'(1) << dfi_safe_active_fsp;

  // A failing shadow word also invalidates the set point that owns it.
  assign shadow_owner  = store_safe_ue.valid ? (NUM_FSP'(1) << store_safe_ue.fsp) : '0;

  always_comb begin
    recent_mask = active_onehot;
    for (int i = 0; i < HISTORY_DEPTH; i++) begin
      recent_mask = recent_mask | history_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[HISTORY_DEPTH-2:0], active_onehot};
    end
  end

  // FAULT LATCH
  logic                      fault_q;
  logic                      fault_d;
  logic                      entry;
  logic                      load_dflt_q;
  logic                      fault_set_q;
  fault_info_t               fault_info_q;
  fault_info_t               fault_info_d;
  logic        [NUM_FSP-1:0] valid_clr_q;
  logic        [NUM_FSP-1:0] valid_clr_d;

  // A clear in the cycle of a new cause counts as a fresh entry.
  assign entry = cause_present && (!fault_q || regs_safe_clear);

  always_comb begin
    fault_d      = fault_q;
    fault_info_d = fault_info_q;
    valid_clr_d  = shadow_owner;
    if (entry) begin
      fault_d      = 1'b1;
      fault_info_d = cause_info;
      valid_clr_d  = recent_mask | shadow_owner;
    end else if (regs_safe_clear && !cause_present) begin
      fault_d      = 1'b0;
      fault_info_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q      <= 1'b0;
      load_dflt_q  <= 1'b0;
      fault_set_q  <= 1'b0;
      fault_info_q <= '0;
      valid_clr_q  <= '0;
    end else begin
      fault_q      <= fault_d;
      load_dflt_q  <= entry;
      fault_set_q  <= entry;
      fault_info_q <= fault_info_d;
      valid_clr_q  <= valid_clr_d;
    end
  end

  // SHADOW REPAIR
  // Every shadow report is passed back, latched fault or not, so a second bad word
  // found while the fault is held is rewritten too.
  ue_report_t repair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_q <= '0;
    end else begin
      repair_q <= store_safe_ue;
    end
  end

  // OUTPUTS
  assign safe_fault           = fault_q;
  assign safe_drv_freeze      = fault_q;
  assign safe_drv_load_dflt   = load_dflt_q;
  assign safe_regs_fault_set  = fault_set_q;
  assign safe_regs_fault_info = fault_info_q;
  assign safe_regs_valid_clr  = valid_clr_q;
  assign safe_store_repair    = repair_q;

endmodule
