[gold]
read_slang -DSYNTHESIS -DABR_SYNTH -I rtl --top abr_romcam rtl/abr_pkg.sv rtl/abr_romcam_pkg.sv rtl/abr_romcam.sv
prep -top abr_romcam

[gate]
read_slang -DSYNTHESIS -DABR_SYNTH -I rtl --top abr_romcam rtl/abr_pkg.sv rtl/abr_romcam_pkg.sv mutant/rtl/abr_romcam.sv
prep -top abr_romcam

[strategy sat]
use sat
depth 2
