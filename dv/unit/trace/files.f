rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/lib/cgn_ram_1r1w.sv
rtl/trace/cgn_trace.sv
dv/unit/trace/tb_cgn_trace.sv
