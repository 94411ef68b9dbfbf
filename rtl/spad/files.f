rtl/spad/cgn_spad_win.sv
rtl/spad/cgn_spad.sv
