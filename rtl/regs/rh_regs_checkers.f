rtl/regs/rh_registers_checker.sv
rtl/regs/rh_irq_ctrl_checker.sv
