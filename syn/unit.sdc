# CLOCK
set core_period 2500

create_clock -name core_clk -period $core_period [get_ports clk_i]

# PORTS
# Every port of a unit gets the share of the period that the chip's core ports get, so a
# path from an input straight to an output is left 40% of the period. Inside the chip
# most such paths start and end at flops and have more.
set unit_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

set_input_delay  -clock core_clk -max [expr {0.30 * $core_period}] $unit_inputs
set_output_delay -clock core_clk -max [expr {0.30 * $core_period}] [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
