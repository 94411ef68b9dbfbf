rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_ram_1p.sv
rtl/lib/cgn_ram_1r1w.sv
rtl/mtab/cgn_mtab_crc.sv
rtl/mtab/cgn_mtab_check.sv
rtl/mtab/cgn_mtab_slots.sv
rtl/mtab/cgn_mtab_engine.sv
rtl/mtab/cgn_mtab.sv
dv/unit/mtab/tb_cgn_mtab.sv
