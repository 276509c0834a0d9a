[gold]
read_slang ../baseline/rtl/mrw_pkg.sv ../baseline/rtl/mrw_secded_enc.sv ../baseline/rtl/mrw_secded_dec.sv ../baseline/rtl/mrw_trim_driver.sv --top mrw_trim_driver
prep -top mrw_trim_driver
async2sync

[gate]
read_slang ../M14/rtl/mrw_pkg.sv ../M14/rtl/mrw_secded_enc.sv ../M14/rtl/mrw_secded_dec.sv ../M14/rtl/mrw_trim_driver.sv --top mrw_trim_driver
prep -top mrw_trim_driver
async2sync

[strategy simple]
use sat
depth 5
