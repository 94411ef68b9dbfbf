// =============================================================================
// cgn_top.sv
// Caragana-NPU basecalling accelerator top level
// =============================================================================

module cgn_top
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg       = CgnDefaultCfg,
  parameter type      axi_req_t = cgn_axi_pkg::cgn_axi_req_t,
  parameter type      axi_rsp_t = cgn_axi_pkg::cgn_axi_rsp_t,
  parameter type      reg_req_t = cgn_axi_pkg::cgn_lite_req_t,
  parameter type      reg_rsp_t = cgn_axi_pkg::cgn_lite_rsp_t
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  output axi_req_t axi_req_o,
  input  axi_rsp_t axi_rsp_i,
  input  reg_req_t reg_req_i,
  output reg_rsp_t reg_rsp_o,
  output logic     irq_o
);

  localparam int unsigned VecWidth = Cfg.ArrayDim * 8;
  localparam int unsigned SumWidth = Cfg.ArrayDim * 32;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumSlots = Cfg.NumSlots;

  logic rst_n;

  cgn_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ---------------------------------------------------------------------------
  // Inter-unit nets
  // ---------------------------------------------------------------------------

  // regs and cmd
  logic              enable;
  dram_addr_t        sq_base;
  logic [15:0]       sq_size;
  logic [15:0]       sq_tail;
  logic              sq_reset;
  dram_addr_t        cq_base;
  logic [15:0]       cq_size;
  logic [15:0]       cq_head;
  logic              cq_reset;
  logic [BeamWidth-1:0] active_beam;
  logic [15:0]       active_mad_floor;
  logic [15:0]       sq_head;
  logic [15:0]       cq_tail;
  logic              cmd_halted;
  logic [15:0]       cmd_err_index;
  logic              cmd_busy;
  logic              cpl_event_valid;
  cgn_cpl_t          cpl_event;
  logic              fatal_event;

  // regs and mtab
  logic              slot_cmd_valid;
  cgn_slot_cmd_e     slot_cmd_op;
  logic [7:0]        slot_cmd_slot;
  dram_addr_t        slot_cmd_addr;
  logic              slot_cmd_rsp_valid;
  cgn_cmd_result_e   slot_cmd_rsp;
  cgn_load_result_e  slot_load_result [NumSlots];
  logic [CtxWidth:0] slot_refs        [NumSlots];
  logic              load_busy;
  logic              evt_slot_done;
  logic              evt_slot_empty;

  // slot views
  cgn_slot_info_t    slot_info [NumSlots];
  logic [NumSlots-1:0] slot_ok;

  // slot references
  logic              acq_valid;
  slot_id_t          acq_slot;
  logic              rel_valid;
  slot_id_t          rel_slot;

  // cmd and sig
  logic              chunk_valid;
  cgn_ctx_t          chunk;
  logic              chunk_ready;
  logic              norm_valid;
  cgn_norm_rpt_t     norm;
  logic              raw_free_valid;
  logic [RawAreaWidth-1:0] raw_free_area;

  // sig and seq
  logic              in_valid;
  cgn_ctx_t          in_chunk;
  logic              in_ready;
  logic              in_consumed;

  // lane scheduling
  logic              lane_req_valid;
  ctx_id_t           lane_req_ctx;
  logic              lane_req_ready;
  cgn_lane_gnt_t     lane_gnt;
  logic [NumLanes-1:0] lane_start_valid;
  logic [NumLanes-1:0] lane_start_ready;
  cgn_lane_start_t   lane_start;
  logic [NumLanes-1:0] bank_free_valid;
  logic [NumLanes-1:0] bank_free_bank;
  logic [NumLanes-1:0] lane_done_valid;
  cgn_lane_done_t    lane_done [NumLanes];

  // dma clients
  logic              desc_req_valid;
  cgn_dma_req_t      desc_req;
  logic              desc_req_ready;
  logic              desc_rsp_valid;
  cgn_dma_rdata_t    desc_rsp;
  logic              desc_rsp_ready;

  logic              smp_req_valid;
  cgn_dma_req_t      smp_req;
  logic              smp_req_ready;
  logic              smp_rsp_valid;
  cgn_dma_rdata_t    smp_rsp;
  logic              smp_rsp_ready;

  logic              load_req_valid;
  cgn_dma_req_t      load_req;
  logic              load_req_ready;
  logic              load_rsp_valid;
  cgn_dma_rdata_t    load_rsp;
  logic              load_rsp_ready;

  logic              prm_req_valid;
  cgn_dma_req_t      prm_req;
  logic              prm_req_ready;
  logic              prm_rsp_valid;
  cgn_dma_rdata_t    prm_rsp;
  logic              prm_rsp_ready;

  logic              wgt_req_valid;
  cgn_dma_req_t      wgt_req;
  logic              wgt_req_ready;
  logic              tile_row_valid;
  logic [VecWidth-1:0] tile_row;
  logic              tile_row_ready;

  logic              cpl_req_valid;
  cgn_dma_req_t      cpl_req;
  logic              cpl_req_ready;
  logic              cpl_wdat_valid;
  cgn_dma_wdata_t    cpl_wdat;
  logic              cpl_wdat_ready;
  logic              cpl_wrsp_valid;
  cgn_dma_wrsp_t     cpl_wrsp;
  logic              cpl_wrsp_ready;

  logic [NumLanes-1:0] res_req_valid;
  cgn_dma_req_t      res_req [NumLanes];
  logic [NumLanes-1:0] res_req_ready;
  logic [NumLanes-1:0] res_wdat_valid;
  cgn_dma_wdata_t    res_wdat [NumLanes];
  logic [NumLanes-1:0] res_wdat_ready;
  logic [NumLanes-1:0] res_wrsp_valid;
  cgn_dma_wrsp_t     res_wrsp [NumLanes];
  logic [NumLanes-1:0] res_wrsp_ready;

  logic              dma_idle;

  // chunk bus errors
  logic              bus_err_valid;
  ctx_id_t           bus_err_ctx;
  logic [Cfg.RobDepth-1:0] ctx_err;

  // program and quality reads
  logic              prog_req_valid;
  slot_id_t          prog_req_slot;
  logic [LayerWidth-1:0] prog_req_layer;
  logic              prog_rsp_valid;
  cgn_layer_t        prog_rsp;
  logic [NumLanes-1:0] qual_req_valid;
  slot_id_t          qual_req_slot  [NumLanes];
  logic [7:0]        qual_req_index [NumLanes];
  logic [7:0]        qual_rsp       [NumLanes];

  // scratchpad streams
  logic              win_cmd_valid;
  cgn_win_cmd_t      win_cmd;
  logic              win_cmd_ready;
  logic              win_vec_valid;
  logic [VecWidth-1:0] win_vec;
  logic              win_vec_ready;

  logic              pw_req_valid;
  logic              pw_req_ready;
  spad_addr_t        pw_req_addr;
  logic [VecWidth-1:0] pw_req_wdata;

  logic              rr_req_valid;
  logic              rr_req_ready;
  spad_addr_t        rr_req_addr;
  logic              rr_rsp_valid;
  logic [VecWidth-1:0] rr_rsp_rdata;

  logic              dw_req_valid;
  logic              dw_req_ready;
  spad_addr_t        dw_req_addr;
  logic              dw_rsp_valid;
  logic [VecWidth-1:0] dw_rsp_rdata;

  logic              dw_wr_valid;
  logic              dw_wr_ready;
  spad_addr_t        dw_wr_addr;
  logic [VecWidth-1:0] dw_wr_wdata;

  logic              sg_req_valid;
  logic              sg_req_ready;
  logic              sg_req_we;
  spad_addr_t        sg_req_addr;
  logic [VecWidth-1:0] sg_req_wdata;
  logic              sg_rsp_valid;
  logic [VecWidth-1:0] sg_rsp_rdata;

  logic              spad_wr_empty;

  // array and post-processing
  logic              pass_valid;
  cgn_pass_cmd_t     pass;
  logic              pass_ready;
  logic              sum_valid;
  logic [SumWidth-1:0] sum;
  logic              sum_ready;
  logic              mxu_busy;
  logic              mxu_idle;

  logic              post_valid;
  cgn_post_cmd_t     post;
  logic              post_ready;
  logic              post_done;
  logic              param_valid;
  cgn_param_cmd_t    param;
  logic              param_ready;
  logic              param_done;
  logic              dw_valid;
  cgn_dw_cmd_t       dw;
  logic              dw_ready;
  logic              dw_done;
  logic              vpu_idle;

  // logits to the lanes
  logic              logit_valid;
  logic [LaneWidth-1:0] logit_lane;
  logic              logit_bank;
  logic [FrameWidth-2:0] logit_frame;
  logic [NumClasses*LogitWidth-1:0] logit_data;

  // sequencer status
  logic              seq_idle;
  logic [1:0]        perf_class;
  logic              perf_dw_wait;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  cgn_regs #(
    .Cfg       (Cfg),
    .reg_req_t (reg_req_t),
    .reg_rsp_t (reg_rsp_t)
  ) u_regs (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .reg_req_i            (reg_req_i),
    .reg_rsp_o            (reg_rsp_o),
    .irq_o                (irq_o),
    .enable_o             (enable),
    .sq_base_o            (sq_base),
    .sq_size_o            (sq_size),
    .sq_tail_o            (sq_tail),
    .sq_reset_o           (sq_reset),
    .cq_base_o            (cq_base),
    .cq_size_o            (cq_size),
    .cq_head_o            (cq_head),
    .cq_reset_o           (cq_reset),
    .beam_o               (active_beam),
    .mad_floor_o          (active_mad_floor),
    .sq_head_i            (sq_head),
    .cq_tail_i            (cq_tail),
    .halted_i             (cmd_halted),
    .err_index_i          (cmd_err_index),
    .cmd_busy_i           (cmd_busy),
    .dma_idle_i           (dma_idle),
    .cpl_valid_i          (cpl_event_valid),
    .cpl_i                (cpl_event),
    .fatal_i              (fatal_event),
    .slot_cmd_valid_o     (slot_cmd_valid),
    .slot_cmd_op_o        (slot_cmd_op),
    .slot_cmd_slot_o      (slot_cmd_slot),
    .slot_cmd_addr_o      (slot_cmd_addr),
    .slot_cmd_rsp_valid_i (slot_cmd_rsp_valid),
    .slot_cmd_rsp_i       (slot_cmd_rsp),
    .slot_info_i          (slot_info),
    .slot_load_result_i   (slot_load_result),
    .slot_refs_i          (slot_refs),
    .load_busy_i          (load_busy),
    .evt_slot_done_i      (evt_slot_done),
    .evt_slot_empty_i     (evt_slot_empty),
    .seq_idle_i           (seq_idle),
    .perf_mxu_busy_i      (mxu_busy),
    .perf_class_i         (perf_class),
    .perf_dw_wait_i       (perf_dw_wait)
  );

  // ---------------------------------------------------------------------------
  // Model table
  // ---------------------------------------------------------------------------
  cgn_mtab #(
    .Cfg (Cfg)
  ) u_mtab (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .slot_cmd_valid_i     (slot_cmd_valid),
    .slot_cmd_op_i        (slot_cmd_op),
    .slot_cmd_slot_i      (slot_cmd_slot),
    .slot_cmd_addr_i      (slot_cmd_addr),
    .slot_cmd_rsp_valid_o (slot_cmd_rsp_valid),
    .slot_cmd_rsp_o       (slot_cmd_rsp),
    .slot_load_result_o   (slot_load_result),
    .slot_refs_o          (slot_refs),
    .load_busy_o          (load_busy),
    .evt_slot_done_o      (evt_slot_done),
    .evt_slot_empty_o     (evt_slot_empty),
    .slot_info_o          (slot_info),
    .slot_ok_o            (slot_ok),
    .acq_valid_i          (acq_valid),
    .acq_slot_i           (acq_slot),
    .rel_valid_i          (rel_valid),
    .rel_slot_i           (rel_slot),
    .load_req_valid_o     (load_req_valid),
    .load_req_o           (load_req),
    .load_req_ready_i     (load_req_ready),
    .load_rsp_valid_i     (load_rsp_valid),
    .load_rsp_i           (load_rsp),
    .load_rsp_ready_o     (load_rsp_ready),
    .prog_req_valid_i     (prog_req_valid),
    .prog_req_slot_i      (prog_req_slot),
    .prog_req_layer_i     (prog_req_layer),
    .prog_rsp_valid_o     (prog_rsp_valid),
    .prog_rsp_o           (prog_rsp),
    .qual_req_valid_i     (qual_req_valid),
    .qual_req_slot_i      (qual_req_slot),
    .qual_req_index_i     (qual_req_index),
    .qual_rsp_o           (qual_rsp)
  );

  // ---------------------------------------------------------------------------
  // Command unit
  // ---------------------------------------------------------------------------
  cgn_cmd #(
    .Cfg (Cfg)
  ) u_cmd (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .enable_i          (enable),
    .sq_base_i         (sq_base),
    .sq_size_i         (sq_size),
    .sq_tail_i         (sq_tail),
    .sq_reset_i        (sq_reset),
    .cq_base_i         (cq_base),
    .cq_size_i         (cq_size),
    .cq_head_i         (cq_head),
    .cq_reset_i        (cq_reset),
    .beam_i            (active_beam),
    .mad_floor_i       (active_mad_floor),
    .sq_head_o         (sq_head),
    .cq_tail_o         (cq_tail),
    .halted_o          (cmd_halted),
    .err_index_o       (cmd_err_index),
    .busy_o            (cmd_busy),
    .cpl_event_valid_o (cpl_event_valid),
    .cpl_event_o       (cpl_event),
    .fatal_o           (fatal_event),
    .slot_info_i       (slot_info),
    .slot_ok_i         (slot_ok),
    .acq_valid_o       (acq_valid),
    .acq_slot_o        (acq_slot),
    .rel_valid_o       (rel_valid),
    .rel_slot_o        (rel_slot),
    .desc_req_valid_o  (desc_req_valid),
    .desc_req_o        (desc_req),
    .desc_req_ready_i  (desc_req_ready),
    .desc_rsp_valid_i  (desc_rsp_valid),
    .desc_rsp_i        (desc_rsp),
    .desc_rsp_ready_o  (desc_rsp_ready),
    .cpl_req_valid_o   (cpl_req_valid),
    .cpl_req_o         (cpl_req),
    .cpl_req_ready_i   (cpl_req_ready),
    .cpl_wdat_valid_o  (cpl_wdat_valid),
    .cpl_wdat_o        (cpl_wdat),
    .cpl_wdat_ready_i  (cpl_wdat_ready),
    .cpl_wrsp_valid_i  (cpl_wrsp_valid),
    .cpl_wrsp_i        (cpl_wrsp),
    .cpl_wrsp_ready_o  (cpl_wrsp_ready),
    .bus_err_valid_i   (bus_err_valid),
    .bus_err_ctx_i     (bus_err_ctx),
    .dma_idle_i        (dma_idle),
    .chunk_valid_o     (chunk_valid),
    .chunk_o           (chunk),
    .chunk_ready_i     (chunk_ready),
    .norm_valid_i      (norm_valid),
    .norm_i            (norm),
    .raw_free_valid_i  (raw_free_valid),
    .raw_free_area_i   (raw_free_area),
    .lane_req_valid_i  (lane_req_valid),
    .lane_req_ctx_i    (lane_req_ctx),
    .lane_req_ready_o  (lane_req_ready),
    .lane_gnt_o        (lane_gnt),
    .bank_free_valid_i (bank_free_valid),
    .bank_free_bank_i  (bank_free_bank),
    .lane_done_valid_i (lane_done_valid),
    .lane_done_i       (lane_done),
    .ctx_err_o         (ctx_err)
  );

  // ---------------------------------------------------------------------------
  // DMA
  // ---------------------------------------------------------------------------
  cgn_dma #(
    .Cfg       (Cfg),
    .axi_req_t (axi_req_t),
    .axi_rsp_t (axi_rsp_t)
  ) u_dma (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .axi_req_o        (axi_req_o),
    .axi_rsp_i        (axi_rsp_i),
    .desc_req_valid_i (desc_req_valid),
    .desc_req_i       (desc_req),
    .desc_req_ready_o (desc_req_ready),
    .desc_rsp_valid_o (desc_rsp_valid),
    .desc_rsp_o       (desc_rsp),
    .desc_rsp_ready_i (desc_rsp_ready),
    .smp_req_valid_i  (smp_req_valid),
    .smp_req_i        (smp_req),
    .smp_req_ready_o  (smp_req_ready),
    .smp_rsp_valid_o  (smp_rsp_valid),
    .smp_rsp_o        (smp_rsp),
    .smp_rsp_ready_i  (smp_rsp_ready),
    .load_req_valid_i (load_req_valid),
    .load_req_i       (load_req),
    .load_req_ready_o (load_req_ready),
    .load_rsp_valid_o (load_rsp_valid),
    .load_rsp_o       (load_rsp),
    .load_rsp_ready_i (load_rsp_ready),
    .prm_req_valid_i  (prm_req_valid),
    .prm_req_i        (prm_req),
    .prm_req_ready_o  (prm_req_ready),
    .prm_rsp_valid_o  (prm_rsp_valid),
    .prm_rsp_o        (prm_rsp),
    .prm_rsp_ready_i  (prm_rsp_ready),
    .wgt_req_valid_i  (wgt_req_valid),
    .wgt_req_i        (wgt_req),
    .wgt_req_ready_o  (wgt_req_ready),
    .tile_row_valid_o (tile_row_valid),
    .tile_row_o       (tile_row),
    .tile_row_ready_i (tile_row_ready),
    .cpl_req_valid_i  (cpl_req_valid),
    .cpl_req_i        (cpl_req),
    .cpl_req_ready_o  (cpl_req_ready),
    .cpl_wdat_valid_i (cpl_wdat_valid),
    .cpl_wdat_i       (cpl_wdat),
    .cpl_wdat_ready_o (cpl_wdat_ready),
    .cpl_wrsp_valid_o (cpl_wrsp_valid),
    .cpl_wrsp_o       (cpl_wrsp),
    .cpl_wrsp_ready_i (cpl_wrsp_ready),
    .res_req_valid_i  (res_req_valid),
    .res_req_i        (res_req),
    .res_req_ready_o  (res_req_ready),
    .res_wdat_valid_i (res_wdat_valid),
    .res_wdat_i       (res_wdat),
    .res_wdat_ready_o (res_wdat_ready),
    .res_wrsp_valid_o (res_wrsp_valid),
    .res_wrsp_o       (res_wrsp),
    .res_wrsp_ready_i (res_wrsp_ready),
    .bus_err_valid_o  (bus_err_valid),
    .bus_err_ctx_o    (bus_err_ctx),
    .idle_o           (dma_idle)
  );

  // ---------------------------------------------------------------------------
  // Signal normalization
  // ---------------------------------------------------------------------------
  cgn_sig #(
    .Cfg (Cfg)
  ) u_sig (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .chunk_valid_i    (chunk_valid),
    .chunk_i          (chunk),
    .chunk_ready_o    (chunk_ready),
    .norm_valid_o     (norm_valid),
    .norm_o           (norm),
    .raw_free_valid_o (raw_free_valid),
    .raw_free_area_o  (raw_free_area),
    .smp_req_valid_o  (smp_req_valid),
    .smp_req_o        (smp_req),
    .smp_req_ready_i  (smp_req_ready),
    .smp_rsp_valid_i  (smp_rsp_valid),
    .smp_rsp_i        (smp_rsp),
    .smp_rsp_ready_o  (smp_rsp_ready),
    .sp_req_valid_o   (sg_req_valid),
    .sp_req_ready_i   (sg_req_ready),
    .sp_req_we_o      (sg_req_we),
    .sp_req_addr_o    (sg_req_addr),
    .sp_req_wdata_o   (sg_req_wdata),
    .sp_rsp_valid_i   (sg_rsp_valid),
    .sp_rsp_rdata_i   (sg_rsp_rdata),
    .in_valid_o       (in_valid),
    .in_chunk_o       (in_chunk),
    .in_ready_i       (in_ready),
    .in_consumed_i    (in_consumed)
  );

  // ---------------------------------------------------------------------------
  // Scratchpad
  // ---------------------------------------------------------------------------
  cgn_spad #(
    .Cfg (Cfg)
  ) u_spad (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .win_cmd_valid_i (win_cmd_valid),
    .win_cmd_i       (win_cmd),
    .win_cmd_ready_o (win_cmd_ready),
    .win_vec_valid_o (win_vec_valid),
    .win_vec_o       (win_vec),
    .win_vec_ready_i (win_vec_ready),
    .pw_req_valid_i  (pw_req_valid),
    .pw_req_ready_o  (pw_req_ready),
    .pw_req_addr_i   (pw_req_addr),
    .pw_req_wdata_i  (pw_req_wdata),
    .rr_req_valid_i  (rr_req_valid),
    .rr_req_ready_o  (rr_req_ready),
    .rr_req_addr_i   (rr_req_addr),
    .rr_rsp_valid_o  (rr_rsp_valid),
    .rr_rsp_rdata_o  (rr_rsp_rdata),
    .dw_req_valid_i  (dw_req_valid),
    .dw_req_ready_o  (dw_req_ready),
    .dw_req_addr_i   (dw_req_addr),
    .dw_rsp_valid_o  (dw_rsp_valid),
    .dw_rsp_rdata_o  (dw_rsp_rdata),
    .dw_wr_valid_i   (dw_wr_valid),
    .dw_wr_ready_o   (dw_wr_ready),
    .dw_wr_addr_i    (dw_wr_addr),
    .dw_wr_wdata_i   (dw_wr_wdata),
    .sg_req_valid_i  (sg_req_valid),
    .sg_req_ready_o  (sg_req_ready),
    .sg_req_we_i     (sg_req_we),
    .sg_req_addr_i   (sg_req_addr),
    .sg_req_wdata_i  (sg_req_wdata),
    .sg_rsp_valid_o  (sg_rsp_valid),
    .sg_rsp_rdata_o  (sg_rsp_rdata),
    .wr_empty_o      (spad_wr_empty)
  );

  // ---------------------------------------------------------------------------
  // Layer sequencer
  // ---------------------------------------------------------------------------
  cgn_seq #(
    .Cfg (Cfg)
  ) u_seq (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .in_valid_i       (in_valid),
    .in_chunk_i       (in_chunk),
    .in_ready_o       (in_ready),
    .in_consumed_o    (in_consumed),
    .slot_info_i      (slot_info),
    .prog_req_valid_o (prog_req_valid),
    .prog_req_slot_o  (prog_req_slot),
    .prog_req_layer_o (prog_req_layer),
    .prog_rsp_valid_i (prog_rsp_valid),
    .prog_rsp_i       (prog_rsp),
    .wgt_req_valid_o  (wgt_req_valid),
    .wgt_req_o        (wgt_req),
    .wgt_req_ready_i  (wgt_req_ready),
    .prm_req_valid_o  (prm_req_valid),
    .prm_req_o        (prm_req),
    .prm_req_ready_i  (prm_req_ready),
    .win_cmd_valid_o  (win_cmd_valid),
    .win_cmd_o        (win_cmd),
    .win_cmd_ready_i  (win_cmd_ready),
    .spad_wr_empty_i  (spad_wr_empty),
    .pass_valid_o     (pass_valid),
    .pass_o           (pass),
    .pass_ready_i     (pass_ready),
    .mxu_idle_i       (mxu_idle),
    .mxu_busy_i       (mxu_busy),
    .post_valid_o     (post_valid),
    .post_o           (post),
    .post_ready_i     (post_ready),
    .post_done_i      (post_done),
    .param_valid_o    (param_valid),
    .param_o          (param),
    .param_ready_i    (param_ready),
    .param_done_i     (param_done),
    .dw_valid_o       (dw_valid),
    .dw_o             (dw),
    .dw_ready_i       (dw_ready),
    .dw_done_i        (dw_done),
    .vpu_idle_i       (vpu_idle),
    .lane_req_valid_o (lane_req_valid),
    .lane_req_ctx_o   (lane_req_ctx),
    .lane_req_ready_i (lane_req_ready),
    .lane_gnt_i       (lane_gnt),
    .lane_start_valid_o (lane_start_valid),
    .lane_start_o     (lane_start),
    .lane_start_ready_i (lane_start_ready),
    .perf_class_o     (perf_class),
    .perf_dw_wait_o   (perf_dw_wait),
    .idle_o           (seq_idle)
  );

  // ---------------------------------------------------------------------------
  // Systolic array
  // ---------------------------------------------------------------------------
  cgn_mxu #(
    .Cfg (Cfg)
  ) u_mxu (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .pass_valid_i     (pass_valid),
    .pass_i           (pass),
    .pass_ready_o     (pass_ready),
    .vec_valid_i      (win_vec_valid),
    .vec_i            (win_vec),
    .vec_ready_o      (win_vec_ready),
    .tile_row_valid_i (tile_row_valid),
    .tile_row_i       (tile_row),
    .tile_row_ready_o (tile_row_ready),
    .sum_valid_o      (sum_valid),
    .sum_o            (sum),
    .sum_ready_i      (sum_ready),
    .busy_o           (mxu_busy),
    .idle_o           (mxu_idle)
  );

  // ---------------------------------------------------------------------------
  // Vector unit
  // ---------------------------------------------------------------------------
  cgn_vpu #(
    .Cfg (Cfg)
  ) u_vpu (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .post_valid_i     (post_valid),
    .post_i           (post),
    .post_ready_o     (post_ready),
    .post_done_o      (post_done),
    .param_valid_i    (param_valid),
    .param_i          (param),
    .param_ready_o    (param_ready),
    .param_done_o     (param_done),
    .dw_valid_i       (dw_valid),
    .dw_i             (dw),
    .dw_ready_o       (dw_ready),
    .dw_done_o        (dw_done),
    .idle_o           (vpu_idle),
    .sum_valid_i      (sum_valid),
    .sum_i            (sum),
    .sum_ready_o      (sum_ready),
    .prm_rsp_valid_i  (prm_rsp_valid),
    .prm_rsp_i        (prm_rsp),
    .prm_rsp_ready_o  (prm_rsp_ready),
    .pw_req_valid_o   (pw_req_valid),
    .pw_req_ready_i   (pw_req_ready),
    .pw_req_addr_o    (pw_req_addr),
    .pw_req_wdata_o   (pw_req_wdata),
    .rr_req_valid_o   (rr_req_valid),
    .rr_req_ready_i   (rr_req_ready),
    .rr_req_addr_o    (rr_req_addr),
    .rr_rsp_valid_i   (rr_rsp_valid),
    .rr_rsp_rdata_i   (rr_rsp_rdata),
    .dw_req_valid_o   (dw_req_valid),
    .dw_req_ready_i   (dw_req_ready),
    .dw_req_addr_o    (dw_req_addr),
    .dw_rsp_valid_i   (dw_rsp_valid),
    .dw_rsp_rdata_i   (dw_rsp_rdata),
    .dw_wr_valid_o    (dw_wr_valid),
    .dw_wr_ready_i    (dw_wr_ready),
    .dw_wr_addr_o     (dw_wr_addr),
    .dw_wr_wdata_o    (dw_wr_wdata),
    .logit_valid_o    (logit_valid),
    .logit_lane_o     (logit_lane),
    .logit_bank_o     (logit_bank),
    .logit_frame_o    (logit_frame),
    .logit_data_o     (logit_data)
  );

  // ---------------------------------------------------------------------------
  // Decoder lanes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic                 bp_we;
    logic                 bp_bank;
    logic [FrameWidth-2:0] bp_frame;
    logic [255:0]         bp_data;
    logic                 dec_done_valid;
    logic                 dec_done_ready;
    cgn_lane_start_t      dec_done_chunk;
    logic [4:0]           dec_done_best;
    logic                 bp_free_valid;
    logic                 bp_free_bank;
    logic                 lp_rd_valid;
    logic                 lp_rd_bank;
    logic [FrameWidth-2:0] lp_rd_frame;
    logic [2:0]           lp_rd_class;
    logic [LogProbWidth-1:0] lp_rd_data;

    cgn_beam #(
      .Cfg (Cfg)
    ) u_beam (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .logit_valid_i    (logit_valid && (logit_lane == LaneWidth'(unsigned'(lane)))),
      .logit_bank_i     (logit_bank),
      .logit_frame_i    (logit_frame),
      .logit_data_i     (logit_data),
      .start_valid_i    (lane_start_valid[lane]),
      .start_i          (lane_start),
      .start_ready_o    (lane_start_ready[lane]),
      .bp_we_o          (bp_we),
      .bp_bank_o        (bp_bank),
      .bp_frame_o       (bp_frame),
      .bp_data_o        (bp_data),
      .bp_free_valid_i  (bp_free_valid),
      .bp_free_bank_i   (bp_free_bank),
      .dec_done_valid_o (dec_done_valid),
      .dec_done_chunk_o (dec_done_chunk),
      .dec_done_best_o  (dec_done_best),
      .dec_done_ready_i (dec_done_ready),
      .lp_rd_valid_i    (lp_rd_valid),
      .lp_rd_bank_i     (lp_rd_bank),
      .lp_rd_frame_i    (lp_rd_frame),
      .lp_rd_class_i    (lp_rd_class),
      .lp_rd_data_o     (lp_rd_data)
    );

    cgn_trace #(
      .Cfg (Cfg)
    ) u_trace (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .bp_we_i           (bp_we),
      .bp_bank_i         (bp_bank),
      .bp_frame_i        (bp_frame),
      .bp_data_i         (bp_data),
      .bp_free_valid_o   (bp_free_valid),
      .bp_free_bank_o    (bp_free_bank),
      .dec_done_valid_i  (dec_done_valid),
      .dec_done_chunk_i  (dec_done_chunk),
      .dec_done_best_i   (dec_done_best),
      .dec_done_ready_o  (dec_done_ready),
      .lp_rd_valid_o     (lp_rd_valid),
      .lp_rd_bank_o      (lp_rd_bank),
      .lp_rd_frame_o     (lp_rd_frame),
      .lp_rd_class_o     (lp_rd_class),
      .lp_rd_data_i      (lp_rd_data),
      .qual_req_valid_o  (qual_req_valid[lane]),
      .qual_req_slot_o   (qual_req_slot[lane]),
      .qual_req_index_o  (qual_req_index[lane]),
      .qual_rsp_i        (qual_rsp[lane]),
      .ctx_err_i         (ctx_err),
      .res_req_valid_o   (res_req_valid[lane]),
      .res_req_o         (res_req[lane]),
      .res_req_ready_i   (res_req_ready[lane]),
      .res_wdat_valid_o  (res_wdat_valid[lane]),
      .res_wdat_o        (res_wdat[lane]),
      .res_wdat_ready_i  (res_wdat_ready[lane]),
      .res_wrsp_valid_i  (res_wrsp_valid[lane]),
      .res_wrsp_i        (res_wrsp[lane]),
      .res_wrsp_ready_o  (res_wrsp_ready[lane]),
      .bank_free_valid_o (bank_free_valid[lane]),
      .bank_free_bank_o  (bank_free_bank[lane]),
      .done_valid_o      (lane_done_valid[lane]),
      .done_o            (lane_done[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic sig_handoff_stalled;

  cgn_sig_handoff_check #(
    .Cfg (Cfg)
  ) u_sig_handoff_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .in_valid_i        (in_valid),
    .in_ready_i        (in_ready),
    .in_samples_i      (in_chunk.samples),
    .sp_req_valid_i    (sg_req_valid),
    .sp_req_ready_i    (sg_req_ready),
    .sp_req_we_i       (sg_req_we),
    .sp_req_addr_i     (sg_req_addr),
    .stalled_handoff_o (sig_handoff_stalled)
  );

  cp_top_sig_handoff_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_n) sig_handoff_stalled);
`endif

endmodule
