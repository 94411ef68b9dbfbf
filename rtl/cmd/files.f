rtl/cmd/cgn_cmd_fetch.sv
rtl/cmd/cgn_cmd_cpl.sv
rtl/cmd/cgn_cmd_sched.sv
rtl/cmd/cgn_cmd.sv
