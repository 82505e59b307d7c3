rtl/irq/ib_irq_prio_tree.sv
rtl/irq/ib_irq_stack.sv
rtl/irq/ib_irq_ctrl.sv
rtl/irq/ib_mtimer.sv
