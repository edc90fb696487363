rtl/regs/jice_apb_if.sv
rtl/regs/jice_irq.sv
rtl/regs/jice_reg_queue.sv
rtl/regs/jice_regfile.sv
rtl/regs/jice_regs.sv
