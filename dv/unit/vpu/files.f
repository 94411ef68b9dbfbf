-Irtl/pkg
-Idv/unit/vpu
rtl/pkg/cgn_axi_pkg.sv
rtl/pkg/cgn_pkg.sv
rtl/lib/cgn_fifo.sv
rtl/lib/cgn_ram_1r1w.sv
rtl/vpu/cgn_vpu_queue.sv
rtl/vpu/cgn_vpu_prefetch.sv
rtl/vpu/cgn_vpu_stage.sv
rtl/vpu/cgn_vpu_param.sv
rtl/vpu/cgn_vpu_lane.sv
rtl/vpu/cgn_vpu_dw_fetch.sv
rtl/vpu/cgn_vpu_dw_lane.sv
rtl/vpu/cgn_vpu_dw_out.sv
rtl/vpu/cgn_vpu_dw.sv
rtl/vpu/cgn_vpu.sv
dv/unit/vpu/tb_cgn_vpu_env.sv
dv/unit/vpu/tb_cgn_vpu_lane_edges.sv
dv/unit/vpu/tb_cgn_vpu_rate.sv
dv/unit/vpu/tb_cgn_vpu.sv
