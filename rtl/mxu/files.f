rtl/mxu/cgn_mxu_row.sv
rtl/mxu/cgn_mxu_array.sv
rtl/mxu/cgn_mxu_acc.sv
rtl/mxu/cgn_mxu.sv
