dv/tb/mrw_reset_x_tb.sv
