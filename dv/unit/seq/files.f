rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/seq/cgn_seq_pkg.sv
rtl/seq/cgn_seq_div.sv
rtl/seq/cgn_seq_setup.sv
rtl/seq/cgn_seq_gen.sv
rtl/seq/cgn_seq_dwgen.sv
rtl/seq/cgn_seq.sv
dv/unit/seq/tb_cgn_seq.sv
