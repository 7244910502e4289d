`verilator_config
// Counters only in the design and the cover points. The testbench's own
// counters would make its inlined test tasks several times larger to compile.
coverage_off -file "*dv/tb/abr_tb.sv"
coverage_off -file "*dv/tb/abr_array_model.sv"
coverage_off -file "*dv/tb/abr_rom_model.sv"
coverage_off -file "*dv/tb/abr_cam_model.sv"
coverage_off -file "*dv/tb/abr_pin_watch_pkg.sv"
coverage_off -file "*dv/tb/*.svh"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/formal/*"
