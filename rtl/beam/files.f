rtl/beam/cgn_beam_pkg.sv
rtl/beam/cgn_beam_logadd_table.sv
rtl/beam/cgn_beam_logadd.sv
rtl/beam/cgn_beam_softmax_table.sv
rtl/beam/cgn_beam_softmax.sv
rtl/beam/cgn_beam_queue.sv
rtl/beam/cgn_beam_search.sv
rtl/beam/cgn_beam.sv
