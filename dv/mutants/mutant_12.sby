[tasks]
prove check
start reset
cover check
start_cover reset

[options]
prove: mode bmc
prove: depth 31
start: mode prove
start: depth 3
cover: mode cover
cover: depth 31
start_cover: mode cover
start_cover: depth 12

[engines]
prove: abc bmc3
start: smtbmc yices
cover: smtbmc yices
start_cover: smtbmc yices

[script]
check: read_slang -DSYNTHESIS -DABR_SYNTH --top abr_search_check abr_pkg.sv abr_analyzer_pkg.sv abr_analyzer_search.sv abr_search_check.sv
reset: read_slang -DSYNTHESIS -DABR_SYNTH -G FromReset=1 --top abr_search_check abr_pkg.sv abr_analyzer_pkg.sv abr_analyzer_search.sv abr_search_check.sv
prep -top abr_search_check

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_analyzer_pkg.sv
rtl/abr_analyzer_search.sv
dv/mutants/abr_search_check.sv
