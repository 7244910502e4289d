[gold]
read_slang -DSYNTHESIS -I rtl --top abr_analyzer_merge rtl/abr_pkg.sv rtl/abr_analyzer_pkg.sv rtl/abr_analyzer_merge.sv
prep -top abr_analyzer_merge

# An out-of-range read is X to slang, which the proof would take as any value. Simulation
# gives 0 for it (Verilator) or an X that skips the if, so the mutant reads it as 0.
[gate]
read_slang -DSYNTHESIS -I rtl --top abr_analyzer_merge rtl/abr_pkg.sv rtl/abr_analyzer_pkg.sv mutant/rtl/abr_analyzer_merge.sv
prep -top abr_analyzer_merge
setundef -zero

[strategy sby]
use sby
depth 4
engine smtbmc yices
