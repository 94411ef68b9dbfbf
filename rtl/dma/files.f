rtl/dma/cgn_dma_split.sv
rtl/dma/cgn_dma_rbuf.sv
rtl/dma/cgn_dma_tile.sv
rtl/dma/cgn_dma_wr.sv
rtl/dma/cgn_dma.sv
