rtl/common/rh_pkg.sv
rtl/regs/rh_registers.sv
dv/unit/registers/tb.sv
