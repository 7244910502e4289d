[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DABR_SYNTH --top abr_repair_chain_props abr_pkg.sv abr_reg_pkg.sv abr_repair_chain.sv abr_repair_chain_props.sv
cover: read_slang -DSYNTHESIS -DABR_SYNTH -G ChainBits=32 --top abr_repair_chain_props abr_pkg.sv abr_reg_pkg.sv abr_repair_chain.sv abr_repair_chain_props.sv
prep -top abr_repair_chain_props

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_reg_pkg.sv
rtl/abr_repair_chain.sv
dv/formal/abr_repair_chain_props.sv
