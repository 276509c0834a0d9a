+define+MRW_MACROS
rtl/sim/fakeram7_256x32.sv
-f rtl/mrw.f
