-f rtl/common/rh_common.f
rtl/write/rh_write_pkg.sv
rtl/write/rh_write_packer.sv
rtl/write/rh_write_line_check.sv
rtl/write/rh_write_engine.sv
dv/unit/write_engine/tb.sv
