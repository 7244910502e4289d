[gold]
read_slang -DSYNTHESIS -DABR_SYNTH -I rtl --top abr_ecc_log rtl/abr_pkg.sv rtl/abr_ecc_pkg.sv rtl/abr_ecc_table.sv rtl/abr_ecc_log.sv
prep -top abr_ecc_log

[gate]
read_slang -DSYNTHESIS -DABR_SYNTH -I rtl --top abr_ecc_log rtl/abr_pkg.sv rtl/abr_ecc_pkg.sv mutant/rtl/abr_ecc_table.sv rtl/abr_ecc_log.sv
prep -top abr_ecc_log

[strategy sat]
use sat
depth 2
