# =============================================================================
# cgn_beam_queue.sby
# Queue order and unique-hash proof at depth four
# =============================================================================
# k-induction, so the proof is unbounded. The queue is built with MaxBeam = 4 and
# a 4-bit hash key. Run from the repository root.

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL --top cgn_beam_queue_formal cgn_pkg.sv cgn_beam_pkg.sv cgn_beam_logadd_table.sv cgn_beam_logadd.sv cgn_beam_queue.sv cgn_beam_queue_formal.sv
prep -top cgn_beam_queue_formal

[files]
../../rtl/pkg/cgn_pkg.sv
../../rtl/beam/cgn_beam_pkg.sv
../../rtl/beam/cgn_beam_logadd_table.sv
../../rtl/beam/cgn_beam_logadd.sv
../../rtl/beam/cgn_beam_queue.sv
./cgn_beam_queue_formal.sv
