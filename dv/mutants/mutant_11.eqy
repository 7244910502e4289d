[gold]
read_slang -DSYNTHESIS --top abr_analyzer_search rtl/abr_pkg.sv rtl/abr_analyzer_pkg.sv rtl/abr_analyzer_search.sv
prep -top abr_analyzer_search

[gate]
read_slang -DSYNTHESIS --top abr_analyzer_search rtl/abr_pkg.sv rtl/abr_analyzer_pkg.sv mutant/rtl/abr_analyzer_search.sv
prep -top abr_analyzer_search

# The evaluation flag and its valid bit stay inside one partition, so the proof follows
# them over cycles instead of cutting the flag at its register.
[match *]
gold-nomatch eval_ok_q
gate-nomatch eval_ok_q
gold-nomatch eval_valid_q
gate-nomatch eval_valid_q

[strategy sby]
use sby
depth 4
engine smtbmc yices
