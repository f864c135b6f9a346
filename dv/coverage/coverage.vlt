`verilator_config

// line points only in the rtl, the cover points of the testbench stay
coverage_off -file "*dv/*"
coverage_off -file "*verilated_std.sv"
