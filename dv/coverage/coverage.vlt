`verilator_config

// Line coverage of the RTL alone
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"
