`verilator_config

// Line coverage of the RTL alone. Cover properties and covergroups of the
// testbench are still counted.
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"
