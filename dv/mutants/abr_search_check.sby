[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 20
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DABR_SYNTH --top abr_analyzer_search abr_pkg.sv abr_analyzer_pkg.sv abr_analyzer_search.sv abr_search_check_props.sv
prep -top abr_analyzer_search

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_analyzer_pkg.sv
rtl/abr_analyzer_search.sv
dv/mutants/abr_search_check_props.sv
