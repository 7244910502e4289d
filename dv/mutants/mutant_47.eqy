[gold]
read_slang -DSYNTHESIS -I rtl --top abr_analyzer_merge rtl/abr_pkg.sv rtl/abr_analyzer_pkg.sv rtl/abr_analyzer_merge.sv
prep -top abr_analyzer_merge

[gate]
read_slang -DSYNTHESIS -I rtl --top abr_analyzer_merge rtl/abr_pkg.sv rtl/abr_analyzer_pkg.sv mutant/rtl/abr_analyzer_merge.sv
prep -top abr_analyzer_merge

[strategy sat]
use sat
depth 2
