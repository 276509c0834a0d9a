[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/mrw.f formal/mrw_secded_fv.sv --top mrw_secded_fv
prep -top mrw_secded_fv

[files]
rtl
dv/formal
