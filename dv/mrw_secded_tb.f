dv/smoke/mrw_secded_tb.sv
