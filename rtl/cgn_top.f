-Irtl/pkg
rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_reset_sync.sv
rtl/lib/cgn_fifo.sv
rtl/lib/cgn_ram_1p.sv
rtl/lib/cgn_ram_1r1w.sv
-f rtl/regs/files.f
-f rtl/mtab/files.f
-f rtl/cmd/files.f
-f rtl/dma/files.f
-f rtl/sig/files.f
-f rtl/spad/files.f
-f rtl/seq/files.f
-f rtl/mxu/files.f
-f rtl/vpu/files.f
-f rtl/beam/files.f
-f rtl/trace/files.f
rtl/top/cgn_top.sv
rtl/top/cgn_top_pnr.sv
