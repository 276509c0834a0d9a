dv/model/mrw_model_selftest_tb.sv
