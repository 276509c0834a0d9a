+incdir+dv/model
+incdir+dv/tb
dv/checkers/mrw_apb_chk.sv
dv/checkers/mrw_trim_store_chk.sv
dv/checkers/mrw_trim_driver_chk.sv
dv/checkers/mrw_dfi_chk.sv
dv/checkers/mrw_lockstep_chk.sv
dv/checkers/mrw_cmd_chk.sv
dv/checkers/mrw_train_seq_chk.sv
dv/checkers/mrw_osc_fix_chk.sv
dv/checkers/mrw_eye_search_chk.sv
dv/checkers/mrw_vref_search_chk.sv
dv/checkers/mrw_formal_props_chk.sv
dv/checkers/mrw_cover_chk.sv
dv/tb/mrw_tb_dram.sv
dv/tb/mrw_tb.sv
