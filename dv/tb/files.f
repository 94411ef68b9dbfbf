-Idv/model
-Idv/tb
dv/tb/cgn_tb_if.sv
dv/tb/cgn_tb_pkg.sv
dv/tb/cgn_tb_wgt_mon.sv
dv/tb/cgn_tb_dump_mon.sv
dv/tb/cgn_tb_lane_mon.sv
dv/tb/cgn_tb_slot_mon.sv
dv/tb/cgn_tb_idle_mon.sv
dv/tb/cgn_tb_cpl_mon.sv
dv/tb/cgn_tb_logit_mon.sv
dv/tb/cgn_tb_slot_event_mon.sv
dv/tb/tb_top.sv
