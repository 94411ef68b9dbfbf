rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/regs/cgn_regs.sv
dv/unit/regs/tb_cgn_regs.sv
