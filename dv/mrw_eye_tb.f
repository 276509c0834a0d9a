+incdir+dv/model
dv/unit/mrw_eye_tb.sv
