rtl/mtab/cgn_mtab_crc.sv
rtl/mtab/cgn_mtab_check.sv
rtl/mtab/cgn_mtab_slots.sv
rtl/mtab/cgn_mtab_engine.sv
rtl/mtab/cgn_mtab.sv
