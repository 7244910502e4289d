[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DABR_SYNTH --top abr_fail_collect_props abr_pkg.sv abr_fail_collect.sv abr_fail_collect_props.sv
prep -top abr_fail_collect_props

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_fail_collect.sv
dv/formal/abr_fail_collect_props.sv
