rtl/common/rh_pkg.sv
rtl/regs/rh_irq_ctrl.sv
rtl/regs/rh_irq_ctrl_checker.sv
dv/unit/irq/tb.sv
