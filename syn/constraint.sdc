# CLOCKS
# ASAP7 Liberty times are in picoseconds.
set core_period 2500
set tck_period  20000

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name tck -period $tck_period [get_ports tck_i]

# The two clocks never meet except through the two-flop synchronizer
# wrappers, so paths between them are not timed.
set_clock_groups -asynchronous -group [get_clocks core_clk] -group [get_clocks tck]

# CORE PORTS
set core_in_max  [expr {0.30 * $core_period}]
set core_in_min  40
set core_out_max [expr {0.30 * $core_period}]
set core_out_min -40

set core_inputs [get_ports {
  rst_ni psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
  fuse_rdata_i* quiesce_ack_i selftest_strap_i
  tag_en_i* tag_we_i* tag_addr_i* tag_wdata_i*
  dbuf_en_i* dbuf_we_i* dbuf_addr_i* dbuf_wdata_i*
  trk_en_i* trk_we_i* trk_addr_i* trk_wdata_i*
}]
set core_outputs [get_ports {
  pready_o prdata_o* pslverr_o
  fuse_addr_o* fuse_rd_o fuse_prog_o fuse_wdata_o*
  quiesce_req_o ready_o repair_loaded_o irq_o
  tag_rdata_o* dbuf_rdata_o* trk_rdata_o*
}]

# rst_ni reaches only asynchronous clear pins. Its recovery and removal are
# checked after placement, once the reset tree is buffered.
set_input_delay  -clock core_clk -max $core_in_max  $core_inputs
set_input_delay  -clock core_clk -min $core_in_min  $core_inputs
set_output_delay -clock core_clk -max $core_out_max $core_outputs
set_output_delay -clock core_clk -min $core_out_min $core_outputs

# The self-test strap is static and is read through a synchronizer, so it
# carries no timing.
set_false_path -from [get_ports selftest_strap_i]

# TAP PORTS
set tap_in_max  [expr {0.20 * $tck_period}]
set tap_in_min  200
set tap_out_max [expr {0.20 * $tck_period}]
set tap_out_min -200

set tap_inputs  [get_ports {trst_ni tms_i tdi_i}]
set tap_outputs [get_ports {tdo_o tdo_en_o}]

# The tester or the previous device drives TMS and TDI on the falling edge
# of TCK. trst_ni is timed like rst_ni, after placement.
set_input_delay -clock tck -clock_fall -max $tap_in_max $tap_inputs
set_input_delay -clock tck -clock_fall -min $tap_in_min $tap_inputs

# TDO is driven from the falling edge of TCK and sampled by the next device
# on the rising edge, which leaves it half a period.
set_output_delay -clock tck -max $tap_out_max $tap_outputs
set_output_delay -clock tck -min $tap_out_min $tap_outputs

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
