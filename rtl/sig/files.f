rtl/sig/cgn_sig_hist.sv
rtl/sig/cgn_sig_recip.sv
rtl/sig/cgn_sig_norm.sv
rtl/sig/cgn_sig.sv
rtl/sig/cgn_sig_handoff_check.sv
