+incdir+dv/model
dv/checkers/mrw_eye_search_chk.sv
dv/checkers/mrw_vref_search_chk.sv
dv/unit/mrw_eye_tb.sv
dv/checkers/mrw_cover_chk.sv
