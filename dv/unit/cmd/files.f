rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/cmd/cgn_cmd_fetch.sv
rtl/cmd/cgn_cmd_cpl.sv
rtl/cmd/cgn_cmd_sched.sv
rtl/cmd/cgn_cmd.sv
dv/unit/cmd/tb_cgn_cmd.sv
