// Comparator quiet without an injected fault, and safe-state entry steps, bound into mrw_top.
module mrw_lockstep_chk
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    parameter  int unsigned NUM_FSP      = 4,
    // cycles from the rise of fault to defaults on the trim bus, 64 less the five of detection
    localparam int unsigned SAFE_BOUND   = 59
) (
    input logic clk,
    input logic rst_n_sync,

    // CAUSES
    input logic       ls_safe_mismatch,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the valid bit of each report starts an entry.
    input ue_report_t store_safe_ue,
    input ue_report_t drv_safe_active_ue,
    input ue_report_t drv_safe_dflt_ue,
    input ue_report_t regs_safe_mrt_ue,
    input ue_report_t regs_safe_dflt_ue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       regs_ls_clear,       // FAULT_CLEAR written
    input logic       ls_safe_clear,       // the clear the safe-state unit acts on
    input logic       resync_clear,        // the wrapper resets filter A
    input logic       resync_busy,         // the wrapper keeps a clear
    input logic       cmd_req_valid,
    input logic       cmd_rsp_valid,

    // SAFE STATE
    input logic                        safe_fault,
    input logic                        safe_drv_freeze,
    input logic                        safe_drv_load_dflt,
    input logic                        safe_regs_fault_set,
    input logic        [  NUM_FSP-1:0] safe_regs_valid_clr,
    input fault_info_t                 safe_regs_fault_info,
    input logic        [    FSP_W-1:0] dfi_safe_active_fsp,
    input trim_data_t  [NUM_KINDS-1:0] regs_drv_dflt,
    input logic        [NUM_KINDS-1:0] regs_drv_dflt_ue,

    // TRIM BUS
    input logic [NUM_CH-1:0][            15:0]             trim_ca_dly,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][15:0]       trim_wl_dqs,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][15:0]       trim_gate,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][ 6:0]       trim_rd_vref,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][ 7:0][15:0] trim_rd_dq,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][ 7:0][15:0] trim_wr_dq
);

  // A test that upsets an engine sets this bit, by plusarg or by a hierarchical write.
  logic fault_injected;
  // A test that upsets a resynchronisation controller sets this bit the same way.
  logic resync_upset;

  initial begin
    fault_injected = $test$plusargs("mrw_fault_inject") != 0;
    resync_upset   = 1'b0;
  end

  // CAUSES
  logic               cause_present;
  logic [MAX_FSP-1:0] valid_clr_wide;

  logic               cause_q;
  logic [  FSP_W-1:0] active_fsp_q;

  assign valid_clr_wide = MAX_FSP'(safe_regs_valid_clr);

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      cause_q      <= 1'b0;
      active_fsp_q <= '0;
    end else begin
      cause_q      <= cause_present;
      active_fsp_q <= dfi_safe_active_fsp;
    end
  end

  assign cause_present = ls_safe_mismatch || store_safe_ue.valid || drv_safe_active_ue.valid ||
      drv_safe_dflt_ue.valid || regs_safe_mrt_ue.valid || regs_safe_dflt_ue.valid;

  a_comparator_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sync) ls_safe_mismatch |-> fault_injected)
  else $error("lockstep comparator fired with no injected fault");

  // ENTRY STEPS
  a_entry_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cause_present && (!safe_fault || ls_safe_clear) |=>
      safe_fault && safe_drv_freeze && safe_drv_load_dflt && safe_regs_fault_set &&
      valid_clr_wide[active_fsp_q] && (safe_regs_fault_info.cause != CAUSE_NONE))
  else $error("safe-state entry steps missing in the cycle after the cause");

  a_load_only_at_entry :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      safe_drv_load_dflt || safe_regs_fault_set |-> safe_fault && cause_q)
  else $error("safe-state load or fault pulse without a cause");

  a_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      safe_fault && !ls_safe_clear |=> safe_fault && $stable(
      safe_regs_fault_info
  ))
  else $error("fault or FAULT_INFO changed while latched");

  a_freeze_with_fault :
  assert property (@(posedge clk) disable iff (!rst_n_sync) safe_drv_freeze == safe_fault)
  else $error("freeze and fault disagree");

  // FAULT CLEAR
  // A clear that meets a comparator difference under the fault is kept
  // until the filters are reset, and the clear that follows meets none.
  a_clear_kept_on_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      regs_ls_clear && safe_fault && ls_safe_mismatch |-> !ls_safe_clear)
  else $error("FAULT_CLEAR passed on while the comparator reports a difference");

  a_clear_passed_through :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      regs_ls_clear && !resync_busy && !(safe_fault && ls_safe_mismatch) |-> ls_safe_clear)
  else $error("FAULT_CLEAR not passed on although the filters agree");

  a_resync_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sync || resync_upset)
      resync_clear |-> safe_fault && !cmd_req_valid)
  else $error("filters reset with the fault clear or with a command on offer");

  // An upset controller can reset filter A on its own, and the comparator
  // then keeps the fault, which the test checks instead.
  a_resync_release_clean :
  assert property (@(posedge clk) disable iff (!rst_n_sync || resync_upset)
      resync_clear |-> ##5 ls_safe_clear && !ls_safe_mismatch)
  else $error("filters still disagree when the kept FAULT_CLEAR is passed on");

  // DEFAULTS ON THE TRIM BUS
  /* verilator lint_off UNUSEDSIGNAL */
  // Kinds without a trim-bus output are not compared.
  trim_data_t [NUM_KINDS-1:0] dflt_expected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   NUM_CH-1:0] channel_default;

  always_comb begin
    for (int k = 0; k < NUM_KINDS; k++) begin
      dflt_expected[k] = regs_drv_dflt_ue[k] ? KIND_RESET_VALUE[k] : regs_drv_dflt[k];
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      channel_default[ch] = trim_ca_dly[ch] == dflt_expected[KIND_CA_DLY];
      for (int l = 0; l < LANES_PER_CH; l++) begin
        channel_default[ch] &= trim_wl_dqs[ch][l] == dflt_expected[KIND_WL_DQS];
        channel_default[ch] &= trim_gate[ch][l] == dflt_expected[KIND_GATE];
        channel_default[ch] &= trim_rd_vref[ch][l] == dflt_expected[KIND_RD_VREF][6:0];
        for (int b = 0; b < DQ_PER_LANE; b++) begin
          channel_default[ch] &= trim_rd_dq[ch][l][b] == dflt_expected[KIND_RD_DQ];
          channel_default[ch] &= trim_wr_dq[ch][l][b] == dflt_expected[KIND_WR_DQ];
        end
      end
    end
  end

  a_defaults_in_time :
  assert property (@(posedge clk) disable iff (!rst_n_sync || ls_safe_clear) $rose(
      safe_fault
  ) |-> ##[0:SAFE_BOUND] (channel_default == '1))
  else $error("trim bus not at defaults within the safe-state bound");

endmodule

bind mrw_top mrw_lockstep_chk #(
    .NUM_CH      (NUM_CH),
    .LANES_PER_CH(LANES_PER_CH),
    .NUM_FSP     (NUM_FSP)
) u_lockstep_chk (
    .clk                 (clk),
    .rst_n_sync          (rst_n_sync),
    .ls_safe_mismatch    (ls_safe_mismatch),
    .store_safe_ue       (store_safe_ue),
    .drv_safe_active_ue  (drv_safe_active_ue),
    .drv_safe_dflt_ue    (drv_safe_dflt_ue),
    .regs_safe_mrt_ue    (regs_safe_mrt_ue),
    .regs_safe_dflt_ue   (regs_safe_dflt_ue),
    .regs_ls_clear       (regs_safe_clear),
    .ls_safe_clear       (ls_safe_clear),
    .resync_clear        (u_lockstep.u_resync_a.resync_filt_clear),
    .resync_busy         (|u_lockstep.u_resync_a.state_q),
    .cmd_req_valid       (cmd_req_valid),
    .cmd_rsp_valid       (cmd_rsp_valid),
    .safe_fault          (safe_fault),
    .safe_drv_freeze     (safe_drv_freeze),
    .safe_drv_load_dflt  (safe_drv_load_dflt),
    .safe_regs_fault_set (safe_regs_fault_set),
    .safe_regs_valid_clr (safe_regs_valid_clr),
    .safe_regs_fault_info(safe_regs_fault_info),
    .dfi_safe_active_fsp (dfi_safe_active_fsp),
    .regs_drv_dflt       (regs_drv_dflt),
    .regs_drv_dflt_ue    (regs_drv_dflt_ue),
    .trim_ca_dly         (trim_ca_dly),
    .trim_wl_dqs         (trim_wl_dqs),
    .trim_gate           (trim_gate),
    .trim_rd_vref        (trim_rd_vref),
    .trim_rd_dq          (trim_rd_dq),
    .trim_wr_dq          (trim_wr_dq)
);
