# =============================================================================
# rings.sby
# Submission and completion ring pointers of cgn_cmd
# =============================================================================
# The ring sizes are free between 2 and 32,768. Run from the repository root.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang cgn_pkg.sv cgn_fifo.sv cgn_cmd_fetch.sv cgn_cmd_cpl.sv cgn_cmd_sched.sv cgn_cmd.sv rings_formal.sv --top rings_formal
prep -top rings_formal

[files]
../../rtl/pkg/cgn_pkg.sv
../../rtl/lib/cgn_fifo.sv
../../rtl/cmd/cgn_cmd_fetch.sv
../../rtl/cmd/cgn_cmd_cpl.sv
../../rtl/cmd/cgn_cmd_sched.sv
../../rtl/cmd/cgn_cmd.sv
rings_formal.sv
