// Morwong-PHY training and drift-tracking controller, top level.
module mrw_top
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    parameter  int unsigned TAPS_PER_UI  = 64,
    parameter  int unsigned NUM_FSP      = 4,
    localparam int unsigned BEAT_W       = 64 * LANES_PER_CH
) (
    // CLOCK AND RESET
    input  logic clk,
    input  logic rst_n,
    output logic fault,
    output logic irq,

    // APB4
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // DFI
    input  logic                   dfi_init_start,
    input  logic [       4:0]      dfi_frequency,
    output logic                   dfi_init_complete,
    output logic [NUM_CH-1:0]      dfi_phyupd_req,
    output logic [NUM_CH-1:0][1:0] dfi_phyupd_type,
    input  logic [NUM_CH-1:0]      dfi_phyupd_ack,
    input  logic [NUM_CH-1:0]      dfi_ctrlupd_req,
    output logic [NUM_CH-1:0]      dfi_ctrlupd_ack,

    // COMMAND REQUEST
    output logic              cmd_req_valid,
    input  logic              cmd_req_ready,
    output logic [       1:0] cmd_req_ch,
    output logic [       3:0] cmd_req_op,
    output logic [       7:0] cmd_req_mr_addr,
    output logic [       7:0] cmd_req_mr_opcode,
    output logic              cmd_req_last,
    output logic [BEAT_W-1:0] cmd_req_data,

    // COMMAND RESPONSE
    input logic              cmd_rsp_valid,
    input logic [       1:0] cmd_rsp_ch,
    input logic              cmd_rsp_last,
    input logic [BEAT_W-1:0] cmd_rsp_data,

    // GATE SAMPLES
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0] phy_gate_early,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0] phy_gate_late,

    // TRIM BUS
    output logic [NUM_CH-1:0][            15:0]             trim_ca_dly,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][15:0]       trim_wl_dqs,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][15:0]       trim_gate,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][ 6:0]       trim_rd_vref,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][ 7:0][15:0] trim_rd_dq,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][ 7:0][15:0] trim_wr_dq
);

  localparam int unsigned NUM_LANES = NUM_CH * LANES_PER_CH;
  localparam int unsigned UPD_CNT_W = 12;

  // RESET
  logic rst_n_sync;

  mrw_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // ENGINE BOUNDARY
  logic                                    safe_eng_abort;
  logic                                    dfi_eng_job_start;
  job_e                                    dfi_eng_job;
  logic                                    dfi_eng_hs_busy;
  logic        [   NUM_CH-1:0]             dfi_eng_win_grant;
  fsp_cfg_t                                regs_eng_cfg;
  mrt_entry_t                              regs_eng_mrt_rd_data;
  trim_data_t                              drv_eng_trim_rd_data;
  logic                                    eng_cmd_valid;
  cmd_req_t                                eng_cmd_req;
  logic        [   BEAT_W-1:0]             eng_cmd_data;
  trim_wr_t                                eng_drv_trim_wr;
  trim_rd_t                                eng_drv_trim_rd;
  trim_delta_t                             eng_drv_delta;
  logic                                    eng_regs_mrt_rd_valid;
  logic        [MRT_IDX_W-1:0]             eng_regs_mrt_rd_idx;
  logic        [   NUM_CH-1:0]             eng_dfi_phyupd_req;
  logic        [   NUM_CH-1:0]             eng_dfi_step_pending;
  logic                                    eng_dfi_job_done;
  job_status_e                             eng_dfi_job_status;
  logic        [     CH_W-1:0]             eng_dfi_timeout_ch;
  logic        [NUM_STEPS-1:0]             eng_dfi_step_err;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the comparator reads the signature, here it is kept for testbench probes.
  logic        [         63:0]             eng_ls_signature;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NUM_LANES-1:0]             eng_gate_early;  // flattened for the engines
  logic        [NUM_LANES-1:0]             eng_gate_late;
  logic                                    ls_safe_mismatch;

  // TRIM DRIVER
  logic        [    FSP_W-1:0]             dfi_drv_active_fsp;
  logic                                    dfi_drv_train_open;
  logic        [   NUM_CH-1:0]             dfi_drv_win_open;
  logic                                    dfi_drv_load_dflt;
  logic                                    dfi_drv_load_bulk;
  logic        [   NUM_CH-1:0]             dfi_drv_load_ch_mask;
  logic                                    drv_dfi_load_done;
  logic                                    dfi_drv_mirror_all;
  logic                                    drv_dfi_mirror_idle;
  trim_data_t  [NUM_KINDS-1:0]             regs_drv_dflt;
  logic        [NUM_KINDS-1:0]             regs_drv_dflt_ue;
  logic                                    safe_drv_freeze;
  logic                                    safe_drv_load_dflt;
  ue_report_t                              drv_safe_active_ue;
  ue_report_t                              drv_safe_dflt_ue;
  logic        [     CH_W-1:0]             regs_drv_rd_ch;
  logic        [   SLOT_W-1:0]             regs_drv_rd_slot;
  trim_data_t                              drv_regs_rd_data;
  logic        [          7:0]             drv_regs_sbe_count;
  logic                                    drv_regs_delta_sat;

  // TRIM STORE
  logic                                    drv_store_bulk_req;
  logic        [    FSP_W-1:0]             drv_store_bulk_fsp;
  logic                                    store_drv_bulk_valid;
  logic        [   SLOT_W-1:0]             store_drv_bulk_slot;
  trim_cw_t    [   NUM_CH-1:0]             store_drv_bulk_cw;
  logic                                    store_drv_bulk_done;
  logic        [   NUM_CH-1:0]             drv_store_mir_valid;
  logic        [    FSP_W-1:0]             drv_store_mir_fsp;
  logic        [   NUM_CH-1:0][SLOT_W-1:0] drv_store_mir_slot;
  trim_cw_t    [   NUM_CH-1:0]             drv_store_mir_cw;
  logic        [   NUM_CH-1:0]             store_drv_mir_ready;
  logic                                    store_init_done;
  logic                                    regs_store_req;
  logic                                    regs_store_we;
  logic        [     CH_W-1:0]             regs_store_ch;
  logic        [    FSP_W-1:0]             regs_store_fsp;
  logic        [   SLOT_W-1:0]             regs_store_slot;
  trim_data_t                              regs_store_wdata;
  logic                                    store_regs_ack;
  trim_data_t                              store_regs_rdata;
  logic                                    store_regs_ue;
  logic        [          7:0]             store_regs_sbe_count;
  logic        [         15:0]             regs_store_scrub_interval;
  logic                                    eng_regs_osc_reject;
  ue_report_t                              store_safe_ue;
  ue_report_t                              safe_store_repair;

  // REGISTERS
  logic        [    FSP_W-1:0]             dfi_regs_active_fsp;
  logic                                    dfi_regs_hs_busy;
  logic        [    FSP_W-1:0]             dfi_regs_hs_fsp;
  logic                                    dfi_regs_hs_fsp_valid;
  logic                                    dfi_regs_training;
  logic                                    dfi_regs_complete;
  logic                                    dfi_regs_job_end;
  job_status_e                             dfi_regs_job_status;
  logic        [NUM_STEPS-1:0]             dfi_regs_step_err;
  logic        [     CH_W-1:0]             dfi_regs_timeout_ch;
  logic                                    dfi_regs_freq_err;
  logic                                    dfi_regs_phyupd_timeout;
  logic        [  NUM_FSP-1:0]             dfi_regs_valid_set;
  logic        [  NUM_FSP-1:0]             dfi_regs_valid_clr;
  logic        [  NUM_FSP-1:0]             regs_dfi_sp_valid;
  logic        [UPD_CNT_W-1:0]             regs_dfi_tphyupd_resp;
  logic        [UPD_CNT_W-1:0]             regs_dfi_tctrlupd_max;
  logic        [  NUM_FSP-1:0]             safe_regs_valid_clr;
  logic                                    safe_regs_fault;
  logic                                    safe_regs_fault_set;
  fault_info_t                             safe_regs_fault_info;
  logic                                    regs_safe_clear;
  logic                                    ls_safe_clear;
  ue_report_t                              regs_safe_mrt_ue;
  ue_report_t                              regs_safe_dflt_ue;
  logic                                    regs_irq;

  // SAFE STATE
  logic                                    safe_fault;
  logic        [    FSP_W-1:0]             dfi_safe_active_fsp;

  // RECOVERY AND COMMAND PORT
  logic                                    dfi_rec_start;
  logic                                    rec_dfi_done;
  logic                                    rec_dfi_timeout;
  logic        [     CH_W-1:0]             rec_dfi_timeout_ch;
  logic                                    rec_regs_mrt_rd_valid;
  logic        [MRT_IDX_W-1:0]             rec_regs_mrt_rd_idx;
  logic                                    rec_eng_cmd_ready;
  logic                                    rec_cmd_sel;
  logic                                    rec_cmd_valid;
  cmd_req_t                                rec_cmd_req;
  logic        [   BEAT_W-1:0]             rec_cmd_data;
  logic                                    mux_regs_mrt_rd_valid;  // engine or recovery
  logic        [MRT_IDX_W-1:0]             mux_regs_mrt_rd_idx;
  logic                                    mux_cmd_valid;
  cmd_req_t                                mux_cmd_req;
  logic        [   BEAT_W-1:0]             mux_cmd_data;

  // RESPONSE FILTER
  logic                                    filt_cmd_valid;
  logic                                    filt_rec_cmd_ready;
  logic                                    filt_rec_block;
  logic                                    filt_rec_fin_valid;
  logic        [     CH_W-1:0]             filt_rec_fin_ch;
  logic                                    filt_rec_fin_open;
  logic                                    rec_filt_hold_valid;
  logic                                    filt_regs_rsp_err;
  logic                                    filt_regs_drain_timeout;
  logic        [     CH_W-1:0]             filt_regs_drain_ch;

  // REGISTER FILE
  mrw_apb_regs #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI),
      .NUM_FSP     (NUM_FSP)
  ) u_apb_regs (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .regs_eng_cfg             (regs_eng_cfg),
      .eng_regs_mrt_rd_valid    (mux_regs_mrt_rd_valid),
      .eng_regs_mrt_rd_idx      (mux_regs_mrt_rd_idx),
      .regs_eng_mrt_rd_data     (regs_eng_mrt_rd_data),
      .eng_regs_osc_reject      (eng_regs_osc_reject),
      .regs_drv_dflt            (regs_drv_dflt),
      .regs_drv_dflt_ue         (regs_drv_dflt_ue),
      .regs_drv_rd_ch           (regs_drv_rd_ch),
      .regs_drv_rd_slot         (regs_drv_rd_slot),
      .drv_regs_rd_data         (drv_regs_rd_data),
      .drv_regs_sbe_count       (drv_regs_sbe_count),
      .drv_regs_delta_sat       (drv_regs_delta_sat),
      .regs_store_req           (regs_store_req),
      .regs_store_we            (regs_store_we),
      .regs_store_ch            (regs_store_ch),
      .regs_store_fsp           (regs_store_fsp),
      .regs_store_slot          (regs_store_slot),
      .regs_store_wdata         (regs_store_wdata),
      .store_regs_ack           (store_regs_ack),
      .store_regs_rdata         (store_regs_rdata),
      .store_regs_ue            (store_regs_ue),
      .store_regs_sbe_count     (store_regs_sbe_count),
      .regs_store_scrub_interval(regs_store_scrub_interval),
      .store_init_done          (store_init_done),
      .dfi_regs_active_fsp      (dfi_regs_active_fsp),
      .dfi_regs_hs_busy         (dfi_regs_hs_busy),
      .dfi_regs_hs_fsp          (dfi_regs_hs_fsp),
      .dfi_regs_hs_fsp_valid    (dfi_regs_hs_fsp_valid),
      .dfi_regs_training        (dfi_regs_training),
      .dfi_regs_complete        (dfi_regs_complete),
      .dfi_regs_job_end         (dfi_regs_job_end),
      .dfi_regs_job_status      (dfi_regs_job_status),
      .dfi_regs_step_err        (dfi_regs_step_err),
      .dfi_regs_timeout_ch      (dfi_regs_timeout_ch),
      .dfi_regs_freq_err        (dfi_regs_freq_err),
      .dfi_regs_phyupd_timeout  (dfi_regs_phyupd_timeout),
      .dfi_regs_valid_set       (dfi_regs_valid_set),
      .dfi_regs_valid_clr       (dfi_regs_valid_clr),
      .regs_dfi_sp_valid        (regs_dfi_sp_valid),
      .safe_regs_valid_clr      (safe_regs_valid_clr),
      .safe_regs_fault          (safe_regs_fault),
      .safe_regs_fault_set      (safe_regs_fault_set),
      .safe_regs_fault_info     (safe_regs_fault_info),
      .regs_safe_clear          (regs_safe_clear),
      .regs_safe_mrt_ue         (regs_safe_mrt_ue),
      .regs_safe_dflt_ue        (regs_safe_dflt_ue),
      .filt_regs_rsp_err        (filt_regs_rsp_err),
      .filt_regs_drain_timeout  (filt_regs_drain_timeout),
      .filt_regs_drain_ch       (filt_regs_drain_ch),
      .regs_irq                 (regs_irq)
  );

  assign regs_dfi_tphyupd_resp = regs_eng_cfg.tphyupd_resp;
  assign regs_dfi_tctrlupd_max = regs_eng_cfg.tctrlupd_max;

  // SHADOW STORE
  mrw_trim_store #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI),
      .NUM_FSP     (NUM_FSP)
  ) u_trim_store (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .safe_store_repair        (safe_store_repair),
      .store_init_done          (store_init_done),
      .drv_store_bulk_req       (drv_store_bulk_req),
      .drv_store_bulk_fsp       (drv_store_bulk_fsp),
      .store_drv_bulk_valid     (store_drv_bulk_valid),
      .store_drv_bulk_slot      (store_drv_bulk_slot),
      .store_drv_bulk_cw        (store_drv_bulk_cw),
      .store_drv_bulk_done      (store_drv_bulk_done),
      .drv_store_mir_valid      (drv_store_mir_valid),
      .drv_store_mir_fsp        (drv_store_mir_fsp),
      .drv_store_mir_slot       (drv_store_mir_slot),
      .drv_store_mir_cw         (drv_store_mir_cw),
      .store_drv_mir_ready      (store_drv_mir_ready),
      .regs_store_req           (regs_store_req),
      .regs_store_we            (regs_store_we),
      .regs_store_ch            (regs_store_ch),
      .regs_store_fsp           (regs_store_fsp),
      .regs_store_slot          (regs_store_slot),
      .regs_store_wdata         (regs_store_wdata),
      .store_regs_ack           (store_regs_ack),
      .store_regs_rdata         (store_regs_rdata),
      .store_regs_ue            (store_regs_ue),
      .store_regs_sbe_count     (store_regs_sbe_count),
      .regs_store_scrub_interval(regs_store_scrub_interval),
      .store_safe_ue            (store_safe_ue)
  );

  // ACTIVE BANK AND TRIM BUS
  mrw_trim_driver #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI),
      .NUM_FSP     (NUM_FSP)
  ) u_trim_driver (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .eng_drv_trim_wr     (eng_drv_trim_wr),
      .eng_drv_trim_rd     (eng_drv_trim_rd),
      .drv_eng_trim_rd_data(drv_eng_trim_rd_data),
      .eng_drv_delta       (eng_drv_delta),
      .dfi_drv_active_fsp  (dfi_drv_active_fsp),
      .dfi_drv_train_open  (dfi_drv_train_open),
      .dfi_drv_win_open    (dfi_drv_win_open),
      .dfi_drv_load_dflt   (dfi_drv_load_dflt),
      .dfi_drv_load_bulk   (dfi_drv_load_bulk),
      .dfi_drv_load_ch_mask(dfi_drv_load_ch_mask),
      .drv_dfi_load_done   (drv_dfi_load_done),
      .dfi_drv_mirror_all  (dfi_drv_mirror_all),
      .drv_dfi_mirror_idle (drv_dfi_mirror_idle),
      .regs_drv_dflt       (regs_drv_dflt),
      .regs_drv_dflt_ue    (regs_drv_dflt_ue),
      .safe_drv_freeze     (safe_drv_freeze),
      .safe_drv_load_dflt  (safe_drv_load_dflt),
      .drv_safe_active_ue  (drv_safe_active_ue),
      .drv_safe_dflt_ue    (drv_safe_dflt_ue),
      .regs_drv_rd_ch      (regs_drv_rd_ch),
      .regs_drv_rd_slot    (regs_drv_rd_slot),
      .drv_regs_rd_data    (drv_regs_rd_data),
      .drv_regs_sbe_count  (drv_regs_sbe_count),
      .drv_regs_delta_sat  (drv_regs_delta_sat),
      .drv_store_bulk_req  (drv_store_bulk_req),
      .drv_store_bulk_fsp  (drv_store_bulk_fsp),
      .store_drv_bulk_valid(store_drv_bulk_valid),
      .store_drv_bulk_slot (store_drv_bulk_slot),
      .store_drv_bulk_cw   (store_drv_bulk_cw),
      .store_drv_bulk_done (store_drv_bulk_done),
      .drv_store_mir_valid (drv_store_mir_valid),
      .drv_store_mir_fsp   (drv_store_mir_fsp),
      .drv_store_mir_slot  (drv_store_mir_slot),
      .drv_store_mir_cw    (drv_store_mir_cw),
      .store_drv_mir_ready (store_drv_mir_ready),
      .trim_ca_dly         (trim_ca_dly),
      .trim_wl_dqs         (trim_wl_dqs),
      .trim_gate           (trim_gate),
      .trim_rd_vref        (trim_rd_vref),
      .trim_rd_dq          (trim_rd_dq),
      .trim_wr_dq          (trim_wr_dq)
  );

  // DFI HANDSHAKE AND WINDOWS
  mrw_dfi_ctrl #(
      .NUM_CH (NUM_CH),
      .NUM_FSP(NUM_FSP)
  ) u_dfi_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .dfi_init_start         (dfi_init_start),
      .dfi_frequency          (dfi_frequency),
      .dfi_init_complete      (dfi_init_complete),
      .dfi_phyupd_req         (dfi_phyupd_req),
      .dfi_phyupd_type        (dfi_phyupd_type),
      .dfi_phyupd_ack         (dfi_phyupd_ack),
      .dfi_ctrlupd_req        (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack        (dfi_ctrlupd_ack),
      .dfi_eng_job_start      (dfi_eng_job_start),
      .dfi_eng_job            (dfi_eng_job),
      .dfi_eng_hs_busy        (dfi_eng_hs_busy),
      .dfi_eng_win_grant      (dfi_eng_win_grant),
      .eng_dfi_phyupd_req     (eng_dfi_phyupd_req),
      .eng_dfi_step_pending   (eng_dfi_step_pending),
      .eng_dfi_job_done       (eng_dfi_job_done),
      .eng_dfi_job_status     (eng_dfi_job_status),
      .eng_dfi_timeout_ch     (eng_dfi_timeout_ch),
      .eng_dfi_step_err       (eng_dfi_step_err),
      .regs_dfi_tphyupd_resp  (regs_dfi_tphyupd_resp),
      .regs_dfi_tctrlupd_max  (regs_dfi_tctrlupd_max),
      .dfi_drv_active_fsp     (dfi_drv_active_fsp),
      .dfi_drv_train_open     (dfi_drv_train_open),
      .dfi_drv_win_open       (dfi_drv_win_open),
      .dfi_drv_load_dflt      (dfi_drv_load_dflt),
      .dfi_drv_load_bulk      (dfi_drv_load_bulk),
      .dfi_drv_load_ch_mask   (dfi_drv_load_ch_mask),
      .drv_dfi_load_done      (drv_dfi_load_done),
      .dfi_drv_mirror_all     (dfi_drv_mirror_all),
      .drv_dfi_mirror_idle    (drv_dfi_mirror_idle),
      .dfi_rec_start          (dfi_rec_start),
      .rec_dfi_done           (rec_dfi_done),
      .rec_dfi_timeout        (rec_dfi_timeout),
      .rec_dfi_timeout_ch     (rec_dfi_timeout_ch),
      .store_init_done        (store_init_done),
      .regs_dfi_sp_valid      (regs_dfi_sp_valid),
      .dfi_regs_active_fsp    (dfi_regs_active_fsp),
      .dfi_regs_hs_busy       (dfi_regs_hs_busy),
      .dfi_regs_hs_fsp        (dfi_regs_hs_fsp),
      .dfi_regs_hs_fsp_valid  (dfi_regs_hs_fsp_valid),
      .dfi_regs_training      (dfi_regs_training),
      .dfi_regs_complete      (dfi_regs_complete),
      .dfi_regs_job_end       (dfi_regs_job_end),
      .dfi_regs_job_status    (dfi_regs_job_status),
      .dfi_regs_step_err      (dfi_regs_step_err),
      .dfi_regs_timeout_ch    (dfi_regs_timeout_ch),
      .dfi_regs_freq_err      (dfi_regs_freq_err),
      .dfi_regs_phyupd_timeout(dfi_regs_phyupd_timeout),
      .dfi_regs_valid_set     (dfi_regs_valid_set),
      .dfi_regs_valid_clr     (dfi_regs_valid_clr),
      .safe_fault             (safe_fault),
      .dfi_safe_active_fsp    (dfi_safe_active_fsp)
  );

  // SAFE STATE
  mrw_safe_state #(
      .NUM_FSP(NUM_FSP)
  ) u_safe_state (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .safe_store_repair   (safe_store_repair),
      .ls_safe_mismatch    (ls_safe_mismatch),
      .store_safe_ue       (store_safe_ue),
      .drv_safe_active_ue  (drv_safe_active_ue),
      .drv_safe_dflt_ue    (drv_safe_dflt_ue),
      .regs_safe_mrt_ue    (regs_safe_mrt_ue),
      .regs_safe_dflt_ue   (regs_safe_dflt_ue),
      .regs_safe_clear     (ls_safe_clear),
      .dfi_safe_active_fsp (dfi_safe_active_fsp),
      .safe_fault          (safe_fault),
      .safe_drv_freeze     (safe_drv_freeze),
      .safe_drv_load_dflt  (safe_drv_load_dflt),
      .safe_regs_fault_set (safe_regs_fault_set),
      .safe_regs_fault_info(safe_regs_fault_info),
      .safe_regs_valid_clr (safe_regs_valid_clr)
  );

  assign safe_eng_abort  = safe_fault;
  assign safe_regs_fault = safe_fault;

  // TRAINING ENGINES AND RESPONSE FILTERS
  assign eng_gate_early  = phy_gate_early;
  assign eng_gate_late   = phy_gate_late;

  mrw_lockstep #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI)
  ) u_lockstep (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .safe_eng_abort         (safe_eng_abort),
      .dfi_eng_job_start      (dfi_eng_job_start),
      .dfi_eng_job            (dfi_eng_job),
      .dfi_eng_hs_busy        (dfi_eng_hs_busy),
      .dfi_eng_win_grant      (dfi_eng_win_grant),
      .regs_eng_cfg           (regs_eng_cfg),
      .regs_eng_mrt_rd_data   (regs_eng_mrt_rd_data),
      .drv_eng_trim_rd_data   (drv_eng_trim_rd_data),
      .rec_eng_cmd_ready      (rec_eng_cmd_ready),
      .phy_gate_early         (eng_gate_early),
      .phy_gate_late          (eng_gate_late),
      .mux_filt_cmd_valid     (mux_cmd_valid),
      .mux_filt_cmd_ch        (mux_cmd_req.ch),
      .mux_filt_cmd_op        (mux_cmd_req.op),
      .mux_filt_cmd_last      (mux_cmd_req.last),
      .rec_filt_hold_valid    (rec_filt_hold_valid),
      .cmd_req_ready          (cmd_req_ready),
      .filt_cmd_valid         (filt_cmd_valid),
      .filt_rec_cmd_ready     (filt_rec_cmd_ready),
      .filt_rec_block         (filt_rec_block),
      .filt_rec_fin_valid     (filt_rec_fin_valid),
      .filt_rec_fin_ch        (filt_rec_fin_ch),
      .filt_rec_fin_open      (filt_rec_fin_open),
      .cmd_rsp_valid          (cmd_rsp_valid),
      .cmd_rsp_ch             (cmd_rsp_ch),
      .cmd_rsp_last           (cmd_rsp_last),
      .cmd_rsp_data           (cmd_rsp_data),
      .eng_cmd_valid          (eng_cmd_valid),
      .eng_cmd_req            (eng_cmd_req),
      .eng_cmd_data           (eng_cmd_data),
      .eng_drv_trim_wr        (eng_drv_trim_wr),
      .eng_drv_trim_rd        (eng_drv_trim_rd),
      .eng_drv_delta          (eng_drv_delta),
      .eng_regs_mrt_rd_valid  (eng_regs_mrt_rd_valid),
      .eng_regs_mrt_rd_idx    (eng_regs_mrt_rd_idx),
      .eng_dfi_phyupd_req     (eng_dfi_phyupd_req),
      .eng_dfi_step_pending   (eng_dfi_step_pending),
      .eng_dfi_job_done       (eng_dfi_job_done),
      .eng_dfi_job_status     (eng_dfi_job_status),
      .eng_dfi_timeout_ch     (eng_dfi_timeout_ch),
      .eng_dfi_step_err       (eng_dfi_step_err),
      .eng_regs_osc_reject    (eng_regs_osc_reject),
      .eng_ls_signature       (eng_ls_signature),
      .filt_regs_rsp_err      (filt_regs_rsp_err),
      .filt_regs_drain_timeout(filt_regs_drain_timeout),
      .filt_regs_drain_ch     (filt_regs_drain_ch),
      .regs_ls_clear          (regs_safe_clear),
      .ls_safe_clear          (ls_safe_clear),
      .ls_safe_mismatch       (ls_safe_mismatch)
  );

  // RECOVERY COMMANDS
  mrw_recovery #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH)
  ) u_recovery (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .dfi_rec_start        (dfi_rec_start),
      .rec_dfi_done         (rec_dfi_done),
      .rec_dfi_timeout      (rec_dfi_timeout),
      .rec_dfi_timeout_ch   (rec_dfi_timeout_ch),
      .regs_rec_step_limit  (regs_eng_cfg.step_limit),
      .regs_rec_ca_vref     (regs_drv_dflt[KIND_CA_VREF][6:0]),
      .regs_rec_ca_vref_ue  (regs_drv_dflt_ue[KIND_CA_VREF]),
      .regs_rec_wr_vref     (regs_drv_dflt[KIND_WR_VREF][6:0]),
      .regs_rec_wr_vref_ue  (regs_drv_dflt_ue[KIND_WR_VREF]),
      .rec_regs_mrt_rd_valid(rec_regs_mrt_rd_valid),
      .rec_regs_mrt_rd_idx  (rec_regs_mrt_rd_idx),
      .regs_rec_mrt_rd_data (regs_eng_mrt_rd_data),
      .eng_cmd_valid        (eng_cmd_valid),
      .eng_cmd_req          (eng_cmd_req),
      .eng_cmd_data         (eng_cmd_data),
      .rec_eng_cmd_ready    (rec_eng_cmd_ready),
      .filt_rec_block       (filt_rec_block),
      .filt_rec_cmd_ready   (filt_rec_cmd_ready),
      .filt_rec_fin_valid   (filt_rec_fin_valid),
      .filt_rec_fin_ch      (filt_rec_fin_ch),
      .filt_rec_fin_open    (filt_rec_fin_open),
      .rec_filt_hold_valid  (rec_filt_hold_valid),
      .rec_cmd_sel          (rec_cmd_sel),
      .rec_cmd_valid        (rec_cmd_valid),
      .rec_cmd_req          (rec_cmd_req),
      .rec_cmd_data         (rec_cmd_data)
  );

  // The engines are stopped or idle while the recovery unit reads the MR table.
  assign mux_regs_mrt_rd_valid = eng_regs_mrt_rd_valid || rec_regs_mrt_rd_valid;
  assign mux_regs_mrt_rd_idx   = rec_regs_mrt_rd_valid ? rec_regs_mrt_rd_idx : eng_regs_mrt_rd_idx;

  assign mux_cmd_valid         = rec_cmd_sel ? rec_cmd_valid : eng_cmd_valid;
  assign mux_cmd_req           = rec_cmd_sel ? rec_cmd_req : eng_cmd_req;
  assign mux_cmd_data          = rec_cmd_sel ? rec_cmd_data : eng_cmd_data;

  // PORTS
  assign cmd_req_valid         = filt_cmd_valid;
  assign cmd_req_ch            = mux_cmd_req.ch;
  assign cmd_req_op            = mux_cmd_req.op;
  assign cmd_req_mr_addr       = mux_cmd_req.mr_addr;
  assign cmd_req_mr_opcode     = mux_cmd_req.mr_opcode;
  assign cmd_req_last          = mux_cmd_req.last;
  assign cmd_req_data          = mux_cmd_data;

  assign fault                 = safe_fault;
  assign irq                   = regs_irq;

endmodule
