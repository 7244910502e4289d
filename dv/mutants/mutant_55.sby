[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DABR_SYNTH -I . --libmap mutant_lane_ctrl.map --top abr_lane_ctrl_miter_cfg abr_pkg.sv abr_analyzer_pkg.sv abr_ecc_pkg.sv abr_lane_ctrl.sv abr_lane_ctrl_miter.sv
prep -top abr_lane_ctrl_miter

[files]
rtl/abr_assert.svh
rtl/abr_pkg.sv
rtl/abr_analyzer_pkg.sv
rtl/abr_ecc_pkg.sv
rtl/abr_lane_ctrl.sv
mutant/rtl/abr_lane_ctrl.sv mutant/rtl/abr_lane_ctrl.sv
dv/mutants/mutant_lane_ctrl.map
dv/mutants/abr_lane_ctrl_miter.sv
