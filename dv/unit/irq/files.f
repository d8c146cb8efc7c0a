rtl/common/rh_pkg.sv
rtl/regs/rh_irq_ctrl.sv
dv/unit/irq/tb.sv
