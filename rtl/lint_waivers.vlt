`verilator_config

// The package defines every format of the interface specification, some of
// which belong to units that this release does not build yet.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_pkg.sv"

// The recovery controller is left out of rh_qae, so the sequencer's build-record
// outputs and the partitioner's offset outputs have no consumer there.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rh_qae.sv" -match "*seq_rcv_build*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rh_qae.sv" -match "*part_rcv_start*"

// The recovery modules are built on their own, and each uses only part of the
// front end and recovery packages.
lint_off -rule UNUSEDPARAM -file "*rtl/frontend/rh_frontend_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/recovery/rh_recovery_pkg.sv"

// The RAM package names every macro the wrappers can choose, so a build that
// uses no register-file wrapper (the sort unit alone) leaves those entries unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_ram_pkg.sv" -match "*REGFILE_*"
