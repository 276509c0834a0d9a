[gold]
read_slang ../baseline/rtl/mrw_pkg.sv ../baseline/rtl/mrw_secded_enc.sv ../baseline/rtl/mrw_secded_dec.sv ../baseline/rtl/mrw_ram_sp.sv ../baseline/rtl/mrw_cfg_tables.sv --top mrw_cfg_tables
prep -top mrw_cfg_tables
async2sync

[gate]
read_slang ../M30/rtl/mrw_pkg.sv ../M30/rtl/mrw_secded_enc.sv ../M30/rtl/mrw_secded_dec.sv ../M30/rtl/mrw_ram_sp.sv ../M30/rtl/mrw_cfg_tables.sv --top mrw_cfg_tables
prep -top mrw_cfg_tables
async2sync

[strategy sby]
use sby
depth 5
engine smtbmc
