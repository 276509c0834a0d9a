[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/mrw.f formal/mrw_lockstep_fv.sv --top mrw_lockstep_fv
prep -top mrw_lockstep_fv

[files]
rtl
dv/formal
