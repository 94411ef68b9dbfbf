[tasks]
prove
prove_full
bmc

[options]
prove: mode prove
prove_full: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
prove_full: abc pdr
bmc: smtbmc yices

[script]
prove: read_slang --no-synthesis-define cgn_pkg.sv cgn_mtab_slots.sv cgn_mtab_refs_formal.sv --top cgn_mtab_refs_formal
bmc: read_slang --no-synthesis-define cgn_pkg.sv cgn_mtab_slots.sv cgn_mtab_refs_formal.sv --top cgn_mtab_refs_formal
prove_full: read_slang --no-synthesis-define -G RobDepth=16 cgn_pkg.sv cgn_mtab_slots.sv cgn_mtab_refs_formal.sv --top cgn_mtab_refs_formal
prep -top cgn_mtab_refs_formal

[files]
../../rtl/pkg/cgn_pkg.sv
../../rtl/mtab/cgn_mtab_slots.sv
cgn_mtab_refs_formal.sv
