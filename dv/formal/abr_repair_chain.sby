[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DABR_SYNTH --top abr_repair_chain_props abr_repair_chain.sv abr_repair_chain_props.sv
prep -top abr_repair_chain_props

[files]
rtl/abr_repair_chain.sv
dv/formal/abr_repair_chain_props.sv
