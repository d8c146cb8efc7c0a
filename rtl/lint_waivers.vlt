`verilator_config

// The decoder ports take side A and side B columns as one block of streams from
// STREAM_SIDE_A, so the RTL never names the first side B stream. The read engine
// bench does.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_pkg.sv" -match "*STREAM_SIDE_B*"

// The RAM package names every macro the wrappers can choose, so a build that
// uses no register-file wrapper (the sort unit alone) leaves those entries unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_ram_pkg.sv" -match "*REGFILE_*"
