// =============================================================================
// cgn_mtab.sv
// Model table with slots, programs and quality tables
// =============================================================================

module cgn_mtab
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                slot_cmd_valid_i,
  input  cgn_slot_cmd_e                       slot_cmd_op_i,
  input  logic             [             7:0] slot_cmd_slot_i,
  input  dram_addr_t                          slot_cmd_addr_i,
  output logic                                slot_cmd_rsp_valid_o,
  output cgn_cmd_result_e                     slot_cmd_rsp_o,
  output cgn_load_result_e                    slot_load_result_o  [Cfg.NumSlots],
  output logic             [      CtxWidth:0] slot_refs_o         [Cfg.NumSlots],
  output logic                                load_busy_o,
  output logic                                evt_slot_done_o,
  output logic                                evt_slot_empty_o,
  output cgn_slot_info_t                      slot_info_o         [Cfg.NumSlots],
  output logic             [Cfg.NumSlots-1:0] slot_ok_o,
  input  logic                                acq_valid_i,
  input  slot_id_t                            acq_slot_i,
  input  logic                                rel_valid_i,
  input  slot_id_t                            rel_slot_i,
  output logic                                load_req_valid_o,
  output cgn_dma_req_t                        load_req_o,
  input  logic                                load_req_ready_i,
  input  logic                                load_rsp_valid_i,
  input  cgn_dma_rdata_t                      load_rsp_i,
  output logic                                load_rsp_ready_o,
  input  logic                                prog_req_valid_i,
  input  slot_id_t                            prog_req_slot_i,
  input  logic             [  LayerWidth-1:0] prog_req_layer_i,
  output logic                                prog_rsp_valid_o,
  output cgn_layer_t                          prog_rsp_o,
  input  logic             [Cfg.NumLanes-1:0] qual_req_valid_i,
  input  slot_id_t                            qual_req_slot_i     [Cfg.NumLanes],
  input  logic             [             7:0] qual_req_index_i    [Cfg.NumLanes],
  output logic             [             7:0] qual_rsp_o          [Cfg.NumLanes]
);

  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned MaxLayers = Cfg.MaxLayers;
  localparam int unsigned ProgAddrWidth = $clog2(MaxLayers);
  localparam int unsigned QualWords = ModelQualBytes / BeatBytes;
  localparam int unsigned QualDepth = NumSlots * QualWords;
  localparam int unsigned QualAddrWidth = $clog2(QualDepth);
  localparam int unsigned QualWordShift = $clog2(QualWords);

  // ---------------------------------------------------------------------------
  // Slot states and references
  // ---------------------------------------------------------------------------
  cgn_slot_state_e  state      [NumSlots];
  logic             verified   [NumSlots];
  logic             eng_start;
  slot_id_t         eng_slot;
  logic             eng_abort;
  logic             eng_busy;
  logic             eng_done;
  cgn_load_result_e eng_result;
  logic             wr_req;
  logic             wr_valid;

  cgn_mtab_slots #(
    .Cfg(Cfg)
  ) u_slots (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cmd_valid_i    (slot_cmd_valid_i),
    .cmd_op_i       (slot_cmd_op_i),
    .cmd_slot_i     (slot_cmd_slot_i),
    .cmd_rsp_valid_o(slot_cmd_rsp_valid_o),
    .cmd_rsp_o      (slot_cmd_rsp_o),
    .acq_valid_i    (acq_valid_i),
    .acq_slot_i     (acq_slot_i),
    .rel_valid_i    (rel_valid_i),
    .rel_slot_i     (rel_slot_i),
    .state_o        (state),
    .verified_o     (verified),
    .load_result_o  (slot_load_result_o),
    .refs_o         (slot_refs_o),
    .slot_ok_o      (slot_ok_o),
    .evt_done_o     (evt_slot_done_o),
    .evt_empty_o    (evt_slot_empty_o),
    .eng_start_o    (eng_start),
    .eng_slot_o     (eng_slot),
    .eng_abort_o    (eng_abort),
    .eng_busy_o     (eng_busy),
    .eng_done_i     (eng_done),
    .eng_result_i   (eng_result),
    .wr_req_i       (wr_req),
    .wr_valid_o     (wr_valid)
  );

  assign load_busy_o = eng_busy;

  // ---------------------------------------------------------------------------
  // Per-slot header and check summary
  // ---------------------------------------------------------------------------
  logic           [           7:0] hdr_layers_q        [NumSlots];
  logic           [          15:0] hdr_input_scale_q   [NumSlots];
  dram_addr_t                      hdr_weight_addr_q   [NumSlots];
  logic           [          31:0] hdr_weight_bytes_q  [NumSlots];
  logic           [          31:0] hdr_weight_crc_q    [NumSlots];
  logic                            prog_ok_q           [NumSlots];
  logic                            prog_crc_ok_q       [NumSlots];
  sample_cnt_t                     max_samples_q       [NumSlots];

  logic                            hdr_we;
  // Magic, array size and CRCs are consumed inside the engine
  /* verilator lint_off UNUSEDSIGNAL */
  cgn_model_hdr_t                  hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            prog_we;
  logic           [LayerWidth-1:0] prog_addr;
  cgn_layer_t                      prog_data;
  logic                            qual_we;
  logic           [           2:0] qual_addr;
  logic           [         255:0] qual_data;
  logic                            summary_we;
  logic                            summary_prog_ok;
  logic                            summary_crc_ok;
  sample_cnt_t                     summary_max_samples;

  // Control-relevant fields are reset so a never-loaded slot reads as zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        prog_ok_q[s]     <= 1'b0;
        prog_crc_ok_q[s] <= 1'b0;
        max_samples_q[s] <= '0;
        hdr_layers_q[s]  <= '0;
      end
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (wr_valid && eng_slot == slot_id_t'(s)) begin
          if (hdr_we) begin
            hdr_layers_q[s] <= hdr.layers;
          end
          if (summary_we) begin
            prog_ok_q[s]     <= summary_prog_ok;
            prog_crc_ok_q[s] <= summary_crc_ok;
            max_samples_q[s] <= summary_max_samples;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (wr_valid && hdr_we && eng_slot == slot_id_t'(s)) begin
        hdr_input_scale_q[s]  <= hdr.input_scale;
        hdr_weight_addr_q[s]  <= hdr.weight_addr[DramAddrWidth-1:0];
        hdr_weight_bytes_q[s] <= hdr.weight_bytes;
        hdr_weight_crc_q[s]   <= hdr.weight_crc;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_info_o[s].state        = state[s];
      slot_info_o[s].verified     = verified[s];
      slot_info_o[s].layers       = (LayerWidth + 1)'(hdr_layers_q[s]);
      slot_info_o[s].input_scale  = hdr_input_scale_q[s];
      slot_info_o[s].weight_addr  = hdr_weight_addr_q[s];
      slot_info_o[s].weight_bytes = hdr_weight_bytes_q[s];
      slot_info_o[s].max_samples  = max_samples_q[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Load and verify engine
  // ---------------------------------------------------------------------------
  slot_id_t   cmd_slot;
  dram_addr_t start_addr;

  assign cmd_slot = slot_cmd_slot_i[SlotWidth-1:0];
  assign start_addr = (slot_cmd_op_i == SlotCmdVerify) ? hdr_weight_addr_q[cmd_slot] : slot_cmd_addr_i;

  cgn_mtab_engine #(
    .Cfg(Cfg)
  ) u_engine (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .start_i              (eng_start),
    .start_verify_i       (slot_cmd_op_i == SlotCmdVerify),
    .start_addr_i         (start_addr),
    .weight_bytes_i       (hdr_weight_bytes_q[cmd_slot]),
    .weight_crc_i         (hdr_weight_crc_q[cmd_slot]),
    .prog_ok_i            (prog_ok_q[cmd_slot]),
    .prog_crc_ok_i        (prog_crc_ok_q[cmd_slot]),
    .abort_i              (eng_abort),
    .done_o               (eng_done),
    .result_o             (eng_result),
    .load_req_valid_o     (load_req_valid_o),
    .load_req_o           (load_req_o),
    .load_req_ready_i     (load_req_ready_i),
    .load_rsp_valid_i     (load_rsp_valid_i),
    .load_rsp_i           (load_rsp_i),
    .load_rsp_ready_o     (load_rsp_ready_o),
    .hdr_we_o             (hdr_we),
    .hdr_o                (hdr),
    .prog_we_o            (prog_we),
    .prog_addr_o          (prog_addr),
    .prog_data_o          (prog_data),
    .qual_we_o            (qual_we),
    .qual_addr_o          (qual_addr),
    .qual_data_o          (qual_data),
    .summary_we_o         (summary_we),
    .summary_prog_ok_o    (summary_prog_ok),
    .summary_crc_ok_o     (summary_crc_ok),
    .summary_max_samples_o(summary_max_samples),
    .wr_req_o             (wr_req)
  );

  // ---------------------------------------------------------------------------
  // Program RAM, one bank per slot
  // ---------------------------------------------------------------------------
  // Separate banks keep the sequencer's reads of a VALID slot clear of the
  // load engine's writes to a LOADING slot, so neither side ever waits.
  logic     [255:0] prog_rdata   [NumSlots];
  logic             prog_valid_q;
  slot_id_t         prog_slot_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_prog
    logic                     write;
    logic                     read;
    logic [ProgAddrWidth-1:0] addr;

    assign write = wr_valid && prog_we && (eng_slot == slot_id_t'(s));
    assign read  = prog_req_valid_i && (prog_req_slot_i == slot_id_t'(s));
    assign addr  = write ? ProgAddrWidth'(prog_addr) : ProgAddrWidth'(prog_req_layer_i);

    cgn_ram_1p #(
      .Width(256),
      .Depth(MaxLayers)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (write || read),
      .we_i   (write),
      .addr_i (addr),
      .wdata_i(prog_data),
      .rdata_o(prog_rdata[s])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_valid_q <= 1'b0;
      prog_slot_q  <= '0;
    end else begin
      prog_valid_q <= prog_req_valid_i;
      if (prog_req_valid_i) begin
        prog_slot_q <= prog_req_slot_i;
      end
    end
  end

  assign prog_rsp_valid_o = prog_valid_q;
  assign prog_rsp_o       = cgn_layer_t'(prog_rdata[prog_slot_q]);

  // ---------------------------------------------------------------------------
  // Quality tables, one copy per lane
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_qual
    logic [QualAddrWidth-1:0] read_addr;
    logic [QualAddrWidth-1:0] write_addr;
    logic [            255:0] word;
    logic [              4:0] byte_q;

    assign read_addr = {
      qual_req_slot_i[lane][QualAddrWidth-QualWordShift-1:0], qual_req_index_i[lane][7:5]
    };
    assign write_addr = {eng_slot[QualAddrWidth-QualWordShift-1:0], qual_addr};

    cgn_ram_1r1w #(
      .Width(256),
      .Depth(QualDepth)
    ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (qual_req_valid_i[lane]),
      .rd_addr_i(read_addr),
      .rd_data_o(word),
      .wr_en_i  (wr_valid && qual_we),
      .wr_addr_i(write_addr),
      .wr_data_i(qual_data)
    );

    always_ff @(posedge clk_i) begin
      if (qual_req_valid_i[lane]) begin
        byte_q <= qual_req_index_i[lane][4:0];
      end
    end

    assign qual_rsp_o[lane] = word[8*byte_q+:8];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert ((1 << ProgAddrWidth) == MaxLayers && MaxLayers <= (1 << LayerWidth))
    else $fatal(1, "cgn_mtab needs a power-of-two layer count up to %0d", 1 << LayerWidth);
    assert ((1 << QualAddrWidth) == QualDepth)
    else $fatal(1, "cgn_mtab needs a power-of-two slot count");
  end

  // Programs and quality tables are read only from slots held by chunks
  a_prog_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prog_req_valid_i |-> state[prog_req_slot_i] == SlotValid ||
                         state[prog_req_slot_i] == SlotRetiring);
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_qual_assert
    a_qual_read_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      qual_req_valid_i[lane] |-> state[qual_req_slot_i[lane]] == SlotValid ||
                                 state[qual_req_slot_i[lane]] == SlotRetiring);
  end
  a_rsp_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_cmd_valid_i |=> slot_cmd_rsp_valid_o);
`endif

endmodule
