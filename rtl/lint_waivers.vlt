`verilator_config

// Each waiver names the rule, the file and lines, and the reason.

// The ingest forwards every status index, so the Alloc-ID count is set by the
// top only to keep the unit's parameter set uniform.
lint_off -rule UNUSEDPARAM -file "*rtl/dsc_ingest.v" -match "*ALLOCS*"
