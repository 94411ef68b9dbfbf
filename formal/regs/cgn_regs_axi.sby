# =============================================================================
# cgn_regs_axi.sby
# AXI4-Lite handshakes and response kinds of cgn_regs
# =============================================================================
# k-induction, so the proof is unbounded. The cover task shows that every kind
# of response and both stalls are reached. Run from the repository root.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang cgn_axi_pkg.sv cgn_pkg.sv cgn_regs.sv cgn_regs_axi_formal.sv --top cgn_regs_axi_formal
prep -top cgn_regs_axi_formal

[files]
../../rtl/pkg/cgn_axi_pkg.sv
../../rtl/pkg/cgn_pkg.sv
../../rtl/regs/cgn_regs.sv
cgn_regs_axi_formal.sv
