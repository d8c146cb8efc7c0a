`verilator_config

// The package defines every format of the interface specification, some of
// which belong to units that this release does not build yet.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_pkg.sv"

// The RAM package names every macro the wrappers can choose, so a build that
// uses no register-file wrapper (the sort unit alone) leaves those entries unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_ram_pkg.sv" -match "*REGFILE_*"
