[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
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
