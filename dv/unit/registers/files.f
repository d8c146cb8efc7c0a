rtl/common/rh_pkg.sv
rtl/regs/rh_registers.sv
rtl/regs/rh_registers_checker.sv
dv/unit/registers/tb.sv
