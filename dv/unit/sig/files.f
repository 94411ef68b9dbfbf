-Irtl/pkg
rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/sig/cgn_sig_hist.sv
rtl/sig/cgn_sig_recip.sv
rtl/sig/cgn_sig_norm.sv
rtl/sig/cgn_sig.sv
rtl/sig/cgn_sig_handoff_check.sv
dv/unit/sig/tb_cgn_sig_env.sv
dv/unit/sig/tb_cgn_sig.sv
