rtl/regs/cgn_regs.sv
