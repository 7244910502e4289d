[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DABR_SYNTH -I . --libmap mutant_romcam.map --top abr_romcam_miter_cfg abr_pkg.sv abr_romcam_pkg.sv abr_romcam.sv abr_romcam_miter.sv
prep -top abr_romcam_miter

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_romcam_pkg.sv
rtl/abr_romcam.sv
mutant/rtl/abr_romcam.sv mutant/rtl/abr_romcam.sv
dv/mutants/mutant_romcam.map
dv/mutants/abr_romcam_miter.sv
