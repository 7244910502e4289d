[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DABR_SYNTH --top abr_vmin_props abr_pkg.sv abr_vmin_pkg.sv abr_vmin.sv abr_vmin_sva.sv abr_vmin_props.sv
prep -top abr_vmin_props

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_vmin_pkg.sv
rtl/abr_vmin.sv
dv/formal/abr_vmin_sva.sv
dv/formal/abr_vmin_props.sv
