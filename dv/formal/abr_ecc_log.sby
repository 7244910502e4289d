[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 11

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DABR_SYNTH --top abr_ecc_log_props abr_pkg.sv abr_ecc_pkg.sv abr_ecc_table.sv abr_ecc_log.sv abr_ecc_log_sva.sv abr_ecc_log_props.sv
cover: read_slang -DSYNTHESIS -DABR_SYNTH -DABR_ECC_LOG_SMALL --top abr_ecc_log_props -G NumEntries=3 abr_pkg.sv abr_ecc_pkg.sv abr_ecc_table.sv abr_ecc_log.sv abr_ecc_log_sva.sv abr_ecc_log_props.sv
prep -top abr_ecc_log_props

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_ecc_pkg.sv
rtl/abr_ecc_table.sv
rtl/abr_ecc_log.sv
dv/formal/abr_ecc_log_sva.sv
dv/formal/abr_ecc_log_props.sv
