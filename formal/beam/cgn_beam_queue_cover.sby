# =============================================================================
# cgn_beam_queue_cover.sby
# Reachability of a full queue and of a merge
# =============================================================================
# Same harness as the proof. Run from the repository root.

[options]
mode cover
depth 24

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
