[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DABR_SYNTH -I . --libmap mutant.map --top abr_search_miter_cfg abr_pkg.sv abr_analyzer_pkg.sv abr_analyzer_search.sv abr_search_miter.sv
prep -top abr_search_miter

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_analyzer_pkg.sv
rtl/abr_analyzer_search.sv
mutant/rtl/abr_analyzer_search.sv mutant/rtl/abr_analyzer_search.sv
dv/mutants/mutant.map
dv/mutants/abr_search_miter.sv
