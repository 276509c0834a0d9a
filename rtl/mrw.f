rtl/mrw_pkg.sv
rtl/mrw_ucode_pkg.sv
rtl/mrw_rst_sync.sv
rtl/mrw_secded_enc.sv
rtl/mrw_secded_dec.sv
rtl/mrw_ram_sp.sv
rtl/mrw_cfg_tables.sv
rtl/mrw_fsp_regs.sv
rtl/mrw_apb_regs.sv
rtl/mrw_trim_store.sv
rtl/mrw_trim_delta.sv
rtl/mrw_trim_driver.sv
rtl/mrw_recovery.sv
rtl/mrw_dfi_ctrl.sv
rtl/mrw_safe_state.sv
rtl/mrw_rsp_filter.sv
rtl/mrw_ls_resync.sv
rtl/mrw_pattern.sv
rtl/mrw_eye_ctrl.sv
rtl/mrw_eye_units.sv
rtl/mrw_eye_search.sv
rtl/mrw_vref_search.sv
rtl/mrw_seq_issue.sv
rtl/mrw_seq_units.sv
rtl/mrw_seq_osc_fix.sv
rtl/mrw_seq_ctrl.sv
rtl/mrw_train_seq.sv
rtl/mrw_osc_div.sv
rtl/mrw_drift_track.sv
rtl/mrw_train_engine.sv
rtl/mrw_lockstep.sv
rtl/mrw_top.sv
