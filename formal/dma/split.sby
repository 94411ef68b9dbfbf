[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 20

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc yices

[script]
read_slang --no-synthesis-define cgn_pkg.sv cgn_dma_split.sv split_formal.sv --top split_formal
prep -top split_formal

[files]
../../rtl/pkg/cgn_pkg.sv
../../rtl/dma/cgn_dma_split.sv
split_formal.sv
