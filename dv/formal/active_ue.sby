[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/mrw.f -I formal formal/mrw_active_ue_fv.sv --top mrw_active_ue_fv
prep -top mrw_active_ue_fv

[files]
rtl
dv/formal
