// OUTPUTS OF THE DRIVER
trim_data_t                                                   drv_eng_trim_rd_data;
logic                                                         drv_dfi_load_done;
logic                                                         drv_dfi_mirror_idle;
trim_data_t                                                   drv_regs_rd_data;
logic       [       7:0]                                      drv_regs_sbe_count;
logic                                                         drv_regs_delta_sat;
ue_report_t                                                   drv_safe_active_ue;
ue_report_t                                                   drv_safe_dflt_ue;
logic                                                         drv_store_bulk_req;
logic       [ FSP_W-1:0]                                      drv_store_bulk_fsp;
logic       [NUM_CH-1:0]                                      drv_store_mir_valid;
logic       [ FSP_W-1:0]                                      drv_store_mir_fsp;
logic       [NUM_CH-1:0][SLOT_W-1:0]                          drv_store_mir_slot;
trim_cw_t   [NUM_CH-1:0]                                      drv_store_mir_cw;
logic       [NUM_CH-1:0][                 15:0]               trim_ca_dly;
logic       [NUM_CH-1:0][LANES_PER_CH-1:0][15:0]              trim_wl_dqs;
logic       [NUM_CH-1:0][LANES_PER_CH-1:0][15:0]              trim_gate;
logic       [NUM_CH-1:0][LANES_PER_CH-1:0][ 6:0]              trim_rd_vref;
logic       [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][15:0] trim_rd_dq;
logic       [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][15:0] trim_wr_dq;

mrw_trim_driver #(
    .NUM_CH      (NUM_CH),
    .LANES_PER_CH(LANES_PER_CH),
    .TAPS_PER_UI (TAPS_PER_UI)
) u_trim_driver (
    .clk                 (clk),
    .rst_n               (rst_n),
    .eng_drv_trim_wr     (eng_drv_trim_wr),
    .eng_drv_trim_rd     (eng_drv_trim_rd),
    .eng_drv_delta       (eng_drv_delta),
    .drv_eng_trim_rd_data(drv_eng_trim_rd_data),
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
    .regs_drv_rd_ch      (regs_drv_rd_ch),
    .regs_drv_rd_slot    (regs_drv_rd_slot),
    .drv_regs_rd_data    (drv_regs_rd_data),
    .drv_regs_sbe_count  (drv_regs_sbe_count),
    .drv_regs_delta_sat  (drv_regs_delta_sat),
    .safe_drv_freeze     (safe_drv_freeze),
    .safe_drv_load_dflt  (safe_drv_load_dflt),
    .drv_safe_active_ue  (drv_safe_active_ue),
    .drv_safe_dflt_ue    (drv_safe_dflt_ue),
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
