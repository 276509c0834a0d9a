+incdir+dv/model
+incdir+dv/tb
+define+MRW_GATE_LEVEL
rtl/mrw_pkg.sv
dv/tb/mrw_tb_dram.sv
dv/tb/mrw_tb.sv
