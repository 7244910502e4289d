[tasks]
bmc
copies
cover

[options]
bmc: mode bmc
bmc: depth 11
copies: mode bmc
copies: depth 10
cover: mode cover
cover: depth 11

[engines]
bmc: smtbmc bitwuzla
copies: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS -DABR_SYNTH --top abr_ecc_log_props -G NumEntries=3 abr_pkg.sv abr_ecc_pkg.sv abr_ecc_log.sv abr_ecc_log_props.sv
copies: read_slang -DSYNTHESIS -DABR_SYNTH -DABR_ECC_LOG_COPIES --top abr_ecc_log_props -G NumEntries=3 abr_pkg.sv abr_ecc_pkg.sv abr_ecc_log.sv abr_ecc_log_props.sv
cover: read_slang -DSYNTHESIS -DABR_SYNTH --top abr_ecc_log_props -G NumEntries=3 abr_pkg.sv abr_ecc_pkg.sv abr_ecc_log.sv abr_ecc_log_props.sv
prep -top abr_ecc_log_props

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_ecc_pkg.sv
rtl/abr_ecc_log.sv
dv/formal/abr_ecc_log_props.sv
