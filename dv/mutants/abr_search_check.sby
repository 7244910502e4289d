[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 31
cover: mode cover
cover: depth 31

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DABR_SYNTH --top abr_search_check abr_pkg.sv abr_analyzer_pkg.sv abr_analyzer_search.sv abr_search_check.sv
prep -top abr_search_check

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_analyzer_pkg.sv
rtl/abr_analyzer_search.sv
dv/mutants/abr_search_check.sv
