-Irtl/pkg
rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/lib/cgn_ram_1p.sv
rtl/spad/cgn_spad_win.sv
rtl/spad/cgn_spad.sv
dv/unit/spad/tb_cgn_spad_env.sv
dv/unit/spad/tb_cgn_spad.sv
