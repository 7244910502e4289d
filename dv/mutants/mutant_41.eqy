[gold]
read_slang -DSYNTHESIS --top abr_analyzer_search rtl/abr_pkg.sv rtl/abr_analyzer_pkg.sv rtl/abr_analyzer_search.sv
prep -top abr_analyzer_search

[gate]
read_slang -DSYNTHESIS --top abr_analyzer_search rtl/abr_pkg.sv rtl/abr_analyzer_pkg.sv mutant/rtl/abr_analyzer_search.sv
prep -top abr_analyzer_search

# The group flag stays inside one partition with the state that qualifies it,
# so the proof follows it over cycles instead of cutting it at its register.
[match *]
gold-nomatch grp_q
gate-nomatch grp_q

[strategy sby]
use sby
depth 4
engine smtbmc yices
