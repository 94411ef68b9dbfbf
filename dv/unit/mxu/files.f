-Irtl/pkg
rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/lib/cgn_ram_1r1w.sv
rtl/mxu/cgn_mxu_row.sv
rtl/mxu/cgn_mxu_array.sv
rtl/mxu/cgn_mxu_acc.sv
rtl/mxu/cgn_mxu.sv
dv/unit/mxu/tb_cgn_mxu_env.sv
dv/unit/mxu/tb_cgn_mxu.sv
