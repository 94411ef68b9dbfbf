rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/lib/cgn_ram_1r1w.sv
rtl/beam/cgn_beam_pkg.sv
rtl/beam/cgn_beam_logadd_table.sv
rtl/beam/cgn_beam_logadd.sv
rtl/beam/cgn_beam_softmax_table.sv
rtl/beam/cgn_beam_softmax.sv
rtl/beam/cgn_beam_queue.sv
rtl/beam/cgn_beam_search.sv
rtl/beam/cgn_beam.sv
rtl/trace/cgn_trace.sv
dv/unit/beam/beam_ref.cpp
dv/unit/beam/tb_cgn_beam.sv
