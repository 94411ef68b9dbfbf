-Idv/unit/dma
rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/lib/cgn_ram_1r1w.sv
rtl/dma/cgn_dma_split.sv
rtl/dma/cgn_dma_rbuf.sv
rtl/dma/cgn_dma_tile.sv
rtl/dma/cgn_dma_wr.sv
rtl/dma/cgn_dma.sv
dv/unit/dma/tb_cgn_dma.sv
