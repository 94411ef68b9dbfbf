-Idv/unit/dma
rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/lib/cgn_ram_1r1w.sv
-f rtl/dma/files.f
dv/unit/dma/tb_cgn_dma_bounds.sv
