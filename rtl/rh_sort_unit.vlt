`verilator_config

// The package holds the formats of every unit, and the sort unit built alone
// uses only its own.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_pkg.sv"
