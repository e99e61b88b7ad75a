`verilator_config

// Each waiver names the rule, the file and lines, and the reason.

