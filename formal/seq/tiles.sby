# =============================================================================
# tiles.sby
# Weight tile and parameter block requests of cgn_seq within the weight image
# =============================================================================
# k-induction, so the proof is unbounded. The harness assumes the VERIFY rules
# of the image and of each layer record (Interface Specification, section 7.3)
# and proves that every weight tile request lies within its layer's tiles and
# every parameter block request is its layer's block, both within the image.
# The invariants are written out, so induction closes at depth 1.
#
# The properties are proven in three steps, each by induction with the groups
# proven before it assumed: the layer setup and the parameter loader, then the
# loop nest, then the tile queue and the requests. Each step assumes only
# invariants that an earlier step proves, so the chain is sound, and the
# solver closes each step far sooner than all of them at once.
#
# Every step runs at both ArrayDim values of the package, 16 (CgnPnrCfg, the
# smallest) and 64 (CgnDefaultCfg).
#
# The two cover tasks fix every input and run from reset through the layer
# setup: cover_tiles reaches the last tile of a layer of two output, tap and
# channel groups each, queued and then requested at the end of an image that
# ends at 2^40 (steps 131 and 132), and cover_params a parameter block request
# that ends that image (step 124).
#
# The RTL's own assertions are left out (read_slang defines SYNTHESIS), since
# they need environment rules this harness does not make. Run from the
# repository root.

[tasks]
setup_pnr     prove
loop_pnr      prove
requests_pnr  prove
setup_dflt    prove
loop_dflt     prove
requests_dflt prove
cover_tiles   cover
cover_params  cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 140

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# Groups of properties, bit 0 requests, 1 layer setup, 2 loop nest, 3 tile queue, 4 parameter loader
setup_pnr:     read_slang -G Proves=5'b10010 -G Assumes=5'b00000 cgn_pkg.sv cgn_seq_pkg.sv cgn_fifo.sv cgn_seq_div.sv cgn_seq_setup.sv cgn_seq_gen.sv cgn_seq_dwgen.sv cgn_seq.sv tiles_formal.sv --top tiles_formal
loop_pnr:      read_slang -G Proves=5'b00100 -G Assumes=5'b10010 cgn_pkg.sv cgn_seq_pkg.sv cgn_fifo.sv cgn_seq_div.sv cgn_seq_setup.sv cgn_seq_gen.sv cgn_seq_dwgen.sv cgn_seq.sv tiles_formal.sv --top tiles_formal
requests_pnr:  read_slang -G Proves=5'b01001 -G Assumes=5'b10110 cgn_pkg.sv cgn_seq_pkg.sv cgn_fifo.sv cgn_seq_div.sv cgn_seq_setup.sv cgn_seq_gen.sv cgn_seq_dwgen.sv cgn_seq.sv tiles_formal.sv --top tiles_formal
setup_dflt:    read_slang -G Proves=5'b10010 -G Assumes=5'b00000 -G DefaultCfg=1 cgn_pkg.sv cgn_seq_pkg.sv cgn_fifo.sv cgn_seq_div.sv cgn_seq_setup.sv cgn_seq_gen.sv cgn_seq_dwgen.sv cgn_seq.sv tiles_formal.sv --top tiles_formal
loop_dflt:     read_slang -G Proves=5'b00100 -G Assumes=5'b10010 -G DefaultCfg=1 cgn_pkg.sv cgn_seq_pkg.sv cgn_fifo.sv cgn_seq_div.sv cgn_seq_setup.sv cgn_seq_gen.sv cgn_seq_dwgen.sv cgn_seq.sv tiles_formal.sv --top tiles_formal
requests_dflt: read_slang -G Proves=5'b01001 -G Assumes=5'b10110 -G DefaultCfg=1 cgn_pkg.sv cgn_seq_pkg.sv cgn_fifo.sv cgn_seq_div.sv cgn_seq_setup.sv cgn_seq_gen.sv cgn_seq_dwgen.sv cgn_seq.sv tiles_formal.sv --top tiles_formal
cover_tiles:   read_slang -G Proves=5'b00000 -G Assumes=5'b00000 -G CoverCase=1 cgn_pkg.sv cgn_seq_pkg.sv cgn_fifo.sv cgn_seq_div.sv cgn_seq_setup.sv cgn_seq_gen.sv cgn_seq_dwgen.sv cgn_seq.sv tiles_formal.sv --top tiles_formal
cover_params:  read_slang -G Proves=5'b00000 -G Assumes=5'b00000 -G CoverCase=2 cgn_pkg.sv cgn_seq_pkg.sv cgn_fifo.sv cgn_seq_div.sv cgn_seq_setup.sv cgn_seq_gen.sv cgn_seq_dwgen.sv cgn_seq.sv tiles_formal.sv --top tiles_formal
prep -top tiles_formal

[files]
../../rtl/pkg/cgn_pkg.sv
../../rtl/seq/cgn_seq_pkg.sv
../../rtl/lib/cgn_fifo.sv
../../rtl/seq/cgn_seq_div.sv
../../rtl/seq/cgn_seq_setup.sv
../../rtl/seq/cgn_seq_gen.sv
../../rtl/seq/cgn_seq_dwgen.sv
../../rtl/seq/cgn_seq.sv
tiles_formal.sv
