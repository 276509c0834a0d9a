[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 50

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -f rtl/mrw.f formal/mrw_drift_step_fv.sv --top mrw_drift_step_fv
prep -top mrw_drift_step_fv

[files]
rtl
dv/formal
