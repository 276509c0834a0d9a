[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/mrw.f -I formal formal/mrw_window_fv.sv --top mrw_window_fv
prep -top mrw_window_fv

[files]
rtl
dv/formal
