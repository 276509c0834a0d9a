[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/mrw.f formal/mrw_lockstep_fv.sv --top mrw_lockstep_fv
prep -top mrw_lockstep_fv
flatten
write_json side_state.json
exec -expect-return 0 -- python3 formal/side_state.py side_state.json side_state.ys --top mrw_lockstep_fv --wrapper formal/mrw_lockstep_fv.sv --pair u_lockstep.u_engine_a=u_lockstep.u_engine_b --pair u_lockstep.u_filter_a=u_lockstep.u_filter_b --pair u_lockstep.u_resync_a=u_lockstep.u_resync_b
design -reset
script side_state.ys
# Every undefined value is a free input in every cycle, drawn apart in each side.
setundef -undriven -anyseq

[files]
rtl
dv/formal
