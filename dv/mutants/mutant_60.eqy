[gold]
read_slang -DSYNTHESIS -DABR_SYNTH -I rtl --top abr_vmin rtl/abr_pkg.sv rtl/abr_vmin_pkg.sv rtl/abr_vmin.sv
prep -top abr_vmin

[gate]
read_slang -DSYNTHESIS -DABR_SYNTH -I rtl --top abr_vmin rtl/abr_pkg.sv rtl/abr_vmin_pkg.sv mutant/rtl/abr_vmin.sv
prep -top abr_vmin

[strategy sat]
use sat
depth 2
