[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DABR_SYNTH -I . --top abr_analyzer_merge abr_pkg.sv abr_analyzer_pkg.sv abr_analyzer_merge.sv abr_merge_slot_check_props.sv
prep -top abr_analyzer_merge

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_analyzer_pkg.sv
rtl/abr_analyzer_merge.sv
dv/mutants/abr_merge_slot_check_props.sv
