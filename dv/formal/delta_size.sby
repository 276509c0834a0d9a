[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/mrw.f -I formal formal/mrw_delta_size_fv.sv --top mrw_delta_size_fv
prep -top mrw_delta_size_fv

[files]
rtl
dv/formal
