// =============================================================================
// tb_cgn_dma.sv
// Unit testbench for the DMA engine
// =============================================================================

module tb_cgn_dma;
  import cgn_pkg::*;
  import cgn_axi_pkg::*;

`ifdef TB_PNR_CFG
  localparam cgn_cfg_t Cfg = CgnPnrCfg;
`else
  localparam cgn_cfg_t Cfg = CgnDefaultCfg;
`endif

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned VecWidth = Dim * 8;
  localparam int unsigned TileBeats = Dim * Dim / 32;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned WrClients = 1 + NumLanes;
  localparam int unsigned Watchdog = 400000;

  // Read clients of the testbench, in port order
  localparam int unsigned CDesc = 0;
  localparam int unsigned CSample = 1;
  localparam int unsigned CLoad = 2;
  localparam int unsigned CParam = 3;
  localparam int unsigned RdBuf = 4;

  localparam int unsigned NumReads[RdBuf] = '{600, 360, 270, 120};
  localparam int unsigned MaxBeats[RdBuf] = '{2, 80, 48, 264};
  localparam int unsigned NumTiles = 180;
  localparam int unsigned NumWrites = 360;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;

  cgn_axi_req_t                  axi_req;
  cgn_axi_rsp_t                  axi_rsp;

  logic                          rd_req_valid   [   RdBuf];
  cgn_dma_req_t                  rd_req         [   RdBuf];
  logic                          rd_req_ready   [   RdBuf];
  logic                          rd_rsp_valid   [   RdBuf];
  cgn_dma_rdata_t                rd_rsp         [   RdBuf];
  logic                          rd_rsp_ready   [   RdBuf];

  logic                          wgt_req_valid;
  cgn_dma_req_t                  wgt_req;
  logic                          wgt_req_ready;
  logic                          tile_row_valid;
  logic           [VecWidth-1:0] tile_row;
  logic                          tile_row_ready;

  logic                          cpl_req_valid;
  cgn_dma_req_t                  cpl_req;
  logic                          cpl_req_ready;
  logic                          cpl_wdat_valid;
  cgn_dma_wdata_t                cpl_wdat;
  logic                          cpl_wdat_ready;
  logic                          cpl_wrsp_valid;
  cgn_dma_wrsp_t                 cpl_wrsp;
  logic                          cpl_wrsp_ready;

  logic           [NumLanes-1:0] res_req_valid;
  cgn_dma_req_t                  res_req        [NumLanes];
  logic           [NumLanes-1:0] res_req_ready;
  logic           [NumLanes-1:0] res_wdat_valid;
  cgn_dma_wdata_t                res_wdat       [NumLanes];
  logic           [NumLanes-1:0] res_wdat_ready;
  logic           [NumLanes-1:0] res_wrsp_valid;
  cgn_dma_wrsp_t                 res_wrsp       [NumLanes];
  logic           [NumLanes-1:0] res_wrsp_ready;

  logic                          bus_err_valid;
  ctx_id_t                       bus_err_ctx;
  logic                          idle;

  cgn_dma #(
    .Cfg      (Cfg),
    .axi_req_t(cgn_axi_req_t),
    .axi_rsp_t(cgn_axi_rsp_t)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .axi_req_o       (axi_req),
    .axi_rsp_i       (axi_rsp),
    .desc_req_valid_i(rd_req_valid[CDesc]),
    .desc_req_i      (rd_req[CDesc]),
    .desc_req_ready_o(rd_req_ready[CDesc]),
    .desc_rsp_valid_o(rd_rsp_valid[CDesc]),
    .desc_rsp_o      (rd_rsp[CDesc]),
    .desc_rsp_ready_i(rd_rsp_ready[CDesc]),
    .smp_req_valid_i (rd_req_valid[CSample]),
    .smp_req_i       (rd_req[CSample]),
    .smp_req_ready_o (rd_req_ready[CSample]),
    .smp_rsp_valid_o (rd_rsp_valid[CSample]),
    .smp_rsp_o       (rd_rsp[CSample]),
    .smp_rsp_ready_i (rd_rsp_ready[CSample]),
    .load_req_valid_i(rd_req_valid[CLoad]),
    .load_req_i      (rd_req[CLoad]),
    .load_req_ready_o(rd_req_ready[CLoad]),
    .load_rsp_valid_o(rd_rsp_valid[CLoad]),
    .load_rsp_o      (rd_rsp[CLoad]),
    .load_rsp_ready_i(rd_rsp_ready[CLoad]),
    .prm_req_valid_i (rd_req_valid[CParam]),
    .prm_req_i       (rd_req[CParam]),
    .prm_req_ready_o (rd_req_ready[CParam]),
    .prm_rsp_valid_o (rd_rsp_valid[CParam]),
    .prm_rsp_o       (rd_rsp[CParam]),
    .prm_rsp_ready_i (rd_rsp_ready[CParam]),
    .wgt_req_valid_i (wgt_req_valid),
    .wgt_req_i       (wgt_req),
    .wgt_req_ready_o (wgt_req_ready),
    .tile_row_valid_o(tile_row_valid),
    .tile_row_o      (tile_row),
    .tile_row_ready_i(tile_row_ready),
    .cpl_req_valid_i (cpl_req_valid),
    .cpl_req_i       (cpl_req),
    .cpl_req_ready_o (cpl_req_ready),
    .cpl_wdat_valid_i(cpl_wdat_valid),
    .cpl_wdat_i      (cpl_wdat),
    .cpl_wdat_ready_o(cpl_wdat_ready),
    .cpl_wrsp_valid_o(cpl_wrsp_valid),
    .cpl_wrsp_o      (cpl_wrsp),
    .cpl_wrsp_ready_i(cpl_wrsp_ready),
    .res_req_valid_i (res_req_valid),
    .res_req_i       (res_req),
    .res_req_ready_o (res_req_ready),
    .res_wdat_valid_i(res_wdat_valid),
    .res_wdat_i      (res_wdat),
    .res_wdat_ready_o(res_wdat_ready),
    .res_wrsp_valid_o(res_wrsp_valid),
    .res_wrsp_o      (res_wrsp),
    .res_wrsp_ready_i(res_wrsp_ready),
    .bus_err_valid_o (bus_err_valid),
    .bus_err_ctx_o   (bus_err_ctx),
    .idle_o          (idle)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard and random source
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned seed_state;

  function automatic int unsigned rnd(int unsigned range);
    seed_state = seed_state ^ (seed_state << 13);
    seed_state = seed_state ^ (seed_state >> 17);
    seed_state = seed_state ^ (seed_state << 5);
    return (range == 0) ? 0 : (seed_state % range);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("[%0d] FAIL %s", cycle, what);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // DRAM contents and error map
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] mix(logic [39:0] addr);
    logic [63:0] x;
    x = {24'd0, addr} * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x[63:32] ^ x[31:0];
  endfunction

  function automatic logic [255:0] mem_beat(logic [39:0] addr);
    logic [255:0] beat;
    for (int i = 0; i < 8; i++) begin
      beat[32*i+:32] = mix({addr[39:5], 5'd0} + 40'(4 * i));
    end
    return beat;
  endfunction

  function automatic logic [7:0] mem_byte(logic [39:0] addr);
    logic [255:0] beat;
    beat = mem_beat(addr);
    return beat[8*addr[4:0]+:8];
  endfunction

  function automatic logic [1:0] page_resp(logic [39:0] addr);
    int unsigned page;
    page = int'(addr[35:12]) % 23;
    if (page == 5) begin
      return AxiRespSlverr;
    end
    if (page == 14) begin
      return AxiRespDecerr;
    end
    return AxiRespOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // Client stimulus
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    ctx_id_t     ctx;
  } req_rec_t;

  req_rec_t                      rd_list        [                RdBuf] [$];
  int unsigned                   rd_next        [                RdBuf];
  cgn_dma_rdata_t                rd_exp         [                RdBuf] [$];
  logic           [        39:0] cursor         [RdBuf + 1 + WrClients];

  req_rec_t                      tile_list      [                    $];
  int unsigned                   tile_next;
  logic           [VecWidth-1:0] row_exp        [                    $];
  int unsigned                   rows_seen;
  int unsigned                   wgt_beats_sent;

  req_rec_t                      wr_list        [            WrClients] [$];
  int unsigned                   wr_next        [            WrClients];
  cgn_dma_wdata_t                wr_data        [            WrClients] [$];
  cgn_dma_wrsp_t                 wr_exp         [            WrClients] [$];
  int unsigned                   wr_beats_total;
  int unsigned                   wr_beats_seen;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
  } wbeat_t;

  wbeat_t wmem_exp[logic [39:0]];

  // Next request address, often close to a 4 KiB boundary
  function automatic logic [39:0] next_addr(int unsigned index, int unsigned beats);
    logic [39:0] addr;
    logic [39:0] near_end;
    addr     = cursor[index] + 40'(32 * (1 + rnd(16)));
    near_end = {addr[39:12] + 28'd1, 12'd0} - 40'(32 * (1 + rnd(beats + 2)));
    if (chance(50) && near_end > addr) begin
      addr = near_end;
    end
    addr[4:0]     = '0;
    cursor[index] = addr + 40'(32 * beats);
    return addr;
  endfunction

  function automatic cgn_dma_wdata_t wr_beat_of(logic [39:0] addr, int unsigned index, int unsigned count);
    cgn_dma_wdata_t beat;
    for (int i = 0; i < 8; i++) begin
      beat.data[32*i+:32] = $urandom();
    end
    beat.strb = chance(80) ? 32'hFFFF_FFFF : $urandom();
    beat.last = (index == count - 1);
    wmem_exp[addr] = '{data: beat.data, strb: beat.strb};
    return beat;
  endfunction

  task automatic build_stimulus();
    for (int c = 0; c < RdBuf; c++) begin
      for (int n = 0; n < int'(NumReads[c]); n++) begin
        req_rec_t r;
        r.beats = 1 + rnd(MaxBeats[c]);
        if (c == int'(CParam) && chance(50)) begin
          r.beats = ParamBlockBytes / 32;
        end
        r.addr = next_addr(c, r.beats);
        r.ctx  = ctx_id_t'(rnd(16));
        page_crossings += (r.addr[39:12] != (r.addr + 40'(32 * r.beats - 1)) >> 12);
        rd_list[c].push_back(r);
      end
      rd_next[c] = 0;
    end
    for (int n = 0; n < int'(NumTiles); n++) begin
      req_rec_t r;
      r.beats = TileBeats;
      r.addr  = next_addr(RdBuf, r.beats);
      r.ctx   = ctx_id_t'(rnd(16));
      tile_list.push_back(r);
      for (int row = 0; row < int'(Dim); row++) begin
        logic [VecWidth-1:0] bytes;
        for (int b = 0; b < int'(Dim); b++) begin
          bytes[8*b+:8] = mem_byte(r.addr + 40'(row * Dim + b));
        end
        row_exp.push_back(bytes);
      end
    end
    tile_next = 0;
    wr_beats_total = 0;
    for (int c = 0; c < int'(WrClients); c++) begin
      for (int n = 0; n < int'(NumWrites); n++) begin
        req_rec_t r;
        r.beats = (c == 0) ? 1 + rnd(2) : 1 + rnd(70);
        r.addr  = next_addr(RdBuf + 1 + c, r.beats);
        r.ctx   = ctx_id_t'(rnd(16));
        wr_list[c].push_back(r);
        wr_beats_total += r.beats;
      end
      wr_next[c] = 0;
    end
  endtask

  // Owner of a read burst, for the expected bus error context
  function automatic ctx_id_t owner_ctx(int unsigned id, logic [39:0] addr);
    req_rec_t list[$];
    case (id)
      AxiIdSample: list = rd_list[CSample];
      AxiIdParam:  list = rd_list[CParam];
      default:     list = tile_list;
    endcase
    foreach (list[i]) begin
      if (addr >= list[i].addr && addr < list[i].addr + 40'(32 * list[i].beats)) begin
        return list[i].ctx;
      end
    end
    return 'x;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI slave model
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [39:0] addr;
    int unsigned len;
    int unsigned beat;
    int unsigned due;
    int unsigned id;
    logic [1:0]  resp;
  } burst_t;

  burst_t      rd_bursts      [16] [$];
  burst_t      aw_queue       [ $];
  burst_t      b_queue        [16] [$];
  int unsigned reads_out;
  int unsigned load_out;
  int unsigned writes_out;
  ctx_id_t     bus_err_exp    [ $];
  int unsigned r_id_sent;
  bit          r_sent;
  int unsigned b_id_sent;
  int unsigned last_r_id;

  // Coverage of the interesting cases
  int unsigned max_reads_out;
  int unsigned max_load_out;
  int unsigned max_writes_out;
  int unsigned bus_errs_seen;
  int unsigned wrsp_errs_seen;
  int unsigned page_crossings;
  int unsigned interleaves;
  int unsigned rd_errs_seen[RdBuf];
  int unsigned wgt_errs_seen;
  int unsigned wr_errs_seen[WrClients];
  bit          b_sent;

  function automatic int unsigned latency();
    return chance(10) ? 100 + rnd(150) : 3 + rnd(40);
  endfunction

  function automatic bit legal_burst(cgn_axi_ax_t ax);
    return (ax.size == AxiSize32B) && (ax.burst == AxiBurstIncr) && (ax.addr[4:0] == '0) &&
           ((int'(ax.addr[11:5]) + int'(ax.len)) < 128);
  endfunction

  task automatic slave_drive();
    int unsigned ids[$];
    axi_rsp.ar_ready = chance(70);
    axi_rsp.aw_ready = chance(70);
    axi_rsp.w_ready  = (aw_queue.size() != 0) && chance(75);

    // Read data, interleaved across IDs, in order within one
    r_sent           = 1'b0;
    axi_rsp.r_valid  = 1'b0;
    axi_rsp.r        = '0;
    for (int id = 0; id < 16; id++) begin
      if (rd_bursts[id].size() != 0 && rd_bursts[id][0].due <= cycle) begin
        ids.push_back(id);
      end
    end
    if (ids.size() != 0 && chance(85)) begin
      int unsigned id;
      id              = ids[rnd(ids.size())];
      axi_rsp.r_valid = 1'b1;
      axi_rsp.r.id    = axi_id_t'(id);
      axi_rsp.r.data  = mem_beat(rd_bursts[id][0].addr + 40'(32 * rd_bursts[id][0].beat));
      axi_rsp.r.resp  = rd_bursts[id][0].resp;
      axi_rsp.r.last  = (rd_bursts[id][0].beat == rd_bursts[id][0].len);
      r_sent          = 1'b1;
      r_id_sent       = id;
    end

    // Write responses, any order across IDs
    ids.delete();
    b_sent          = 1'b0;
    axi_rsp.b_valid = 1'b0;
    axi_rsp.b       = '0;
    for (int id = 0; id < 16; id++) begin
      if (b_queue[id].size() != 0 && b_queue[id][0].due <= cycle) begin
        ids.push_back(id);
      end
    end
    if (ids.size() != 0 && chance(80)) begin
      int unsigned id;
      id              = ids[rnd(ids.size())];
      axi_rsp.b_valid = 1'b1;
      axi_rsp.b.id    = axi_id_t'(id);
      axi_rsp.b.resp  = b_queue[id][0].resp;
      b_sent          = 1'b1;
      b_id_sent       = id;
    end
  endtask

  task automatic slave_sample();
    // Read address
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      burst_t b;
      check(legal_burst(axi_req.ar), $sformatf(
            "legal read burst at %h len %0d", axi_req.ar.addr, axi_req.ar.len));
      b.addr = axi_req.ar.addr;
      b.len  = axi_req.ar.len;
      b.beat = 0;
      b.due  = cycle + latency();
      b.id   = axi_req.ar.id;
      b.resp = page_resp(axi_req.ar.addr);
      rd_bursts[axi_req.ar.id].push_back(b);
      reads_out++;
      check(reads_out <= 16, "at most 16 reads outstanding");
      max_reads_out = (reads_out > max_reads_out) ? reads_out : max_reads_out;
      if (axi_req.ar.id == AxiIdLoad) begin
        load_out++;
        check(load_out <= 4, "at most 4 load reads outstanding");
        max_load_out = (load_out > max_load_out) ? load_out : max_load_out;
      end
    end

    // Read data
    if (r_sent) begin
      burst_t b;
      check(axi_req.r_ready, "r_ready high");
      b = rd_bursts[r_id_sent][0];
      if (b.beat != 0 && r_id_sent != last_r_id) begin
        interleaves++;
      end
      last_r_id = r_id_sent;
      if (r_id_sent == AxiIdWeight) begin
        wgt_beats_sent++;
      end
      if (b.beat == b.len) begin
        void'(rd_bursts[r_id_sent].pop_front());
        reads_out--;
        if (r_id_sent == AxiIdLoad) begin
          load_out--;
        end
        if (b.resp != AxiRespOkay &&
            (r_id_sent == AxiIdSample || r_id_sent == AxiIdWeight || r_id_sent == AxiIdParam)) begin
          bus_err_exp.push_back(owner_ctx(r_id_sent, b.addr));
          wgt_errs_seen += (r_id_sent == AxiIdWeight);
        end
      end else begin
        rd_bursts[r_id_sent][0].beat++;
      end
    end

    // Write address
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      burst_t b;
      check(legal_burst(axi_req.aw), $sformatf(
            "legal write burst at %h len %0d", axi_req.aw.addr, axi_req.aw.len));
      b.addr = axi_req.aw.addr;
      b.len  = axi_req.aw.len;
      b.beat = 0;
      b.due  = 0;
      b.id   = axi_req.aw.id;
      b.resp = page_resp(axi_req.aw.addr);
      aw_queue.push_back(b);
      writes_out++;
      check(writes_out <= 8, "at most 8 writes outstanding");
      max_writes_out = (writes_out > max_writes_out) ? writes_out : max_writes_out;
    end

    // Write data, matched against the address order
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      logic        [39:0] addr;
      int unsigned        k;
      burst_t             b;
      b    = aw_queue[0];
      k    = b.beat;
      addr = b.addr + 40'(32 * k);
      if (wmem_exp.exists(addr)) begin
        check(wmem_exp[addr].data == axi_req.w.data && wmem_exp[addr].strb == axi_req.w.strb, $sformatf(
              "write data at %h", addr));
        wmem_exp.delete(addr);
      end else begin
        check(1'b0, $sformatf("write beat at %h expected", addr));
      end
      check(axi_req.w.last == (k == b.len), "wlast on the last beat of a burst");
      wr_beats_seen++;
      if (k == b.len) begin
        burst_t rsp;
        void'(aw_queue.pop_front());
        rsp     = b;
        rsp.due = cycle + latency();
        b_queue[b.id].push_back(rsp);
      end else begin
        aw_queue[0].beat = k + 1;
      end
    end

    // Write response
    if (b_sent) begin
      check(axi_req.b_ready, "b_ready high");
      void'(b_queue[b_id_sent].pop_front());
      writes_out--;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Client drivers and monitors
  // ---------------------------------------------------------------------------
  bit             rd_fired     [    RdBuf];
  bit             wgt_fired;
  bit             wr_fired     [WrClients];
  bit             wd_fired     [WrClients];

  logic           wr_req_valid [WrClients];
  cgn_dma_req_t   wr_req       [WrClients];
  logic           wr_req_ready [WrClients];
  logic           wr_wdat_valid[WrClients];
  cgn_dma_wdata_t wr_wdat      [WrClients];
  logic           wr_wdat_ready[WrClients];
  logic           wr_wrsp_valid[WrClients];
  cgn_dma_wrsp_t  wr_wrsp      [WrClients];
  logic           wr_wrsp_ready[WrClients];

  assign cpl_req_valid    = wr_req_valid[0];
  assign cpl_req          = wr_req[0];
  assign cpl_wdat_valid   = wr_wdat_valid[0];
  assign cpl_wdat         = wr_wdat[0];
  assign cpl_wrsp_ready   = wr_wrsp_ready[0];
  assign wr_req_ready[0]  = cpl_req_ready;
  assign wr_wdat_ready[0] = cpl_wdat_ready;
  assign wr_wrsp_valid[0] = cpl_wrsp_valid;
  assign wr_wrsp[0]       = cpl_wrsp;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    assign res_req_valid[lane]   = wr_req_valid[1+lane];
    assign res_req[lane]         = wr_req[1+lane];
    assign res_wdat_valid[lane]  = wr_wdat_valid[1+lane];
    assign res_wdat[lane]        = wr_wdat[1+lane];
    assign res_wrsp_ready[lane]  = wr_wrsp_ready[1+lane];
    assign wr_req_ready[1+lane]  = res_req_ready[lane];
    assign wr_wdat_ready[1+lane] = res_wdat_ready[lane];
    assign wr_wrsp_valid[1+lane] = res_wrsp_valid[lane];
    assign wr_wrsp[1+lane]       = res_wrsp[lane];
  end

  function automatic bit request_fails(req_rec_t r);
    for (int k = 0; k < int'(r.beats); k++) begin
      if (page_resp(r.addr + 40'(32 * k)) != AxiRespOkay) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic clients_drive();
    // Read requests
    for (int c = 0; c < RdBuf; c++) begin
      if (rd_fired[c]) begin
        rd_req_valid[c] = 1'b0;
        rd_next[c]++;
      end
      if (!rd_req_valid[c] && rd_next[c] < rd_list[c].size() && chance(40)) begin
        req_rec_t r;
        r               = rd_list[c][rd_next[c]];
        rd_req_valid[c] = 1'b1;
        rd_req[c]       = '{addr: r.addr, beats: BeatsWidth'(r.beats), ctx: r.ctx};
      end
      rd_rsp_ready[c] = chance(70);
    end

    // Tile requests
    if (wgt_fired) begin
      wgt_req_valid = 1'b0;
      tile_next++;
    end
    if (!wgt_req_valid && tile_next < tile_list.size() && chance(50)) begin
      wgt_req_valid = 1'b1;
      wgt_req = '{
          addr: tile_list[tile_next].addr,
          beats: BeatsWidth'(TileBeats),
          ctx: tile_list[tile_next].ctx
      };
    end
    tile_row_ready = chance(80);

    // Write requests and data
    for (int c = 0; c < int'(WrClients); c++) begin
      if (wr_fired[c]) begin
        req_rec_t r;
        r = wr_list[c][wr_next[c]];
        wr_req_valid[c] = 1'b0;
        wr_next[c]++;
        for (int k = 0; k < int'(r.beats); k++) begin
          wr_data[c].push_back(wr_beat_of(r.addr + 40'(32 * k), k, r.beats));
        end
        wr_exp[c].push_back('{ctx: r.ctx, err: request_fails(r)});
      end
      if (!wr_req_valid[c] && wr_next[c] < wr_list[c].size() && chance(30)) begin
        req_rec_t r;
        r               = wr_list[c][wr_next[c]];
        wr_req_valid[c] = 1'b1;
        wr_req[c]       = '{addr: r.addr, beats: BeatsWidth'(r.beats), ctx: r.ctx};
      end
      if (wd_fired[c]) begin
        wr_wdat_valid[c] = 1'b0;
      end
      if (!wr_wdat_valid[c] && wr_data[c].size() != 0 && chance(75)) begin
        wr_wdat_valid[c] = 1'b1;
        wr_wdat[c]       = wr_data[c].pop_front();
      end
      wr_wrsp_ready[c] = chance(70);
    end
  endtask

  task automatic clients_sample();
    for (int c = 0; c < RdBuf; c++) begin
      rd_fired[c] = rd_req_valid[c] && rd_req_ready[c];
      if (rd_fired[c]) begin
        req_rec_t r;
        r = rd_list[c][rd_next[c]];
        for (int k = 0; k < int'(r.beats); k++) begin
          cgn_dma_rdata_t beat;
          beat.data = mem_beat(r.addr + 40'(32 * k));
          beat.last = (k == int'(r.beats) - 1);
          beat.err  = page_resp(r.addr + 40'(32 * k)) != AxiRespOkay;
          beat.ctx  = r.ctx;
          rd_exp[c].push_back(beat);
        end
      end
      if (rd_rsp_valid[c] && rd_rsp_ready[c]) begin
        if (rd_exp[c].size() == 0) begin
          check(1'b0, $sformatf("client %0d beat expected", c));
        end else begin
          cgn_dma_rdata_t exp;
          exp = rd_exp[c].pop_front();
          rd_errs_seen[c] += exp.err;
          check(rd_rsp[c] == exp, $sformatf(
                "client %0d read beat, got last %0b err %0b ctx %0d, want %0b %0b %0d",
                c,
                rd_rsp[c].last,
                rd_rsp[c].err,
                rd_rsp[c].ctx,
                exp.last,
                exp.err,
                exp.ctx
                ));
        end
      end
    end

    wgt_fired = wgt_req_valid && wgt_req_ready;
    if (tile_row_valid && tile_row_ready) begin
      if (rows_seen % Dim == 0) begin
        check(wgt_beats_sent >= (rows_seen / Dim + 1) * TileBeats, "tile streams only when complete");
      end
      if (row_exp.size() == 0) begin
        check(1'b0, "tile row expected");
      end else begin
        check(tile_row == row_exp.pop_front(), $sformatf("tile row %0d", rows_seen));
      end
      rows_seen++;
    end

    if (bus_err_valid) begin
      if (bus_err_exp.size() == 0) begin
        check(1'b0, "bus error expected");
      end else begin
        check(bus_err_ctx == bus_err_exp.pop_front(), "bus error context");
        bus_errs_seen++;
      end
    end

    for (int c = 0; c < int'(WrClients); c++) begin
      wr_fired[c] = wr_req_valid[c] && wr_req_ready[c];
      wd_fired[c] = wr_wdat_valid[c] && wr_wdat_ready[c];
      if (wr_wrsp_valid[c] && wr_wrsp_ready[c]) begin
        if (wr_exp[c].size() == 0) begin
          check(1'b0, $sformatf("write client %0d response expected", c));
        end else begin
          wrsp_errs_seen += wr_wrsp[c].err;
          wr_errs_seen[c] += wr_wrsp[c].err;
          check(wr_wrsp[c] == wr_exp[c].pop_front(), $sformatf("write client %0d response", c));
        end
      end
    end

    if (reads_out != 0 || writes_out != 0 || aw_queue.size() != 0) begin
      if (idle) begin
        check(1'b0, "idle low while transactions are outstanding");
      end
    end
  endtask

  function automatic bit all_done();
    bit done;
    done = (tile_next == tile_list.size()) && (row_exp.size() == 0) && (bus_err_exp.size() == 0) &&
           (reads_out == 0) && (writes_out == 0);
    for (int c = 0; c < RdBuf; c++) begin
      done = done && (rd_next[c] == rd_list[c].size()) && (rd_exp[c].size() == 0);
    end
    for (int c = 0; c < int'(WrClients); c++) begin
      done = done && (wr_next[c] == wr_list[c].size()) && (wr_exp[c].size() == 0) &&
             (wr_data[c].size() == 0) && !wr_wdat_valid[c];
    end
    return done;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and main loop
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Every client and slave queue is emptied, as the DRAM model is reset with the block
  task automatic clear_state();
    for (int c = 0; c < RdBuf; c++) begin
      rd_list[c].delete();
      rd_exp[c].delete();
      rd_next[c]      = 0;
      rd_req_valid[c] = 1'b0;
      rd_req[c]       = '0;
      rd_rsp_ready[c] = 1'b0;
      rd_fired[c]     = 1'b0;
    end
    tile_list.delete();
    row_exp.delete();
    tile_next      = 0;
    rows_seen      = 0;
    wgt_beats_sent = 0;
    wgt_req_valid  = 1'b0;
    wgt_req        = '0;
    wgt_fired      = 1'b0;
    tile_row_ready = 1'b0;
    for (int c = 0; c < int'(WrClients); c++) begin
      wr_list[c].delete();
      wr_data[c].delete();
      wr_exp[c].delete();
      wr_next[c]       = 0;
      wr_req_valid[c]  = 1'b0;
      wr_req[c]        = '0;
      wr_wdat_valid[c] = 1'b0;
      wr_wdat[c]       = '0;
      wr_wrsp_ready[c] = 1'b0;
      wr_fired[c]      = 1'b0;
      wd_fired[c]      = 1'b0;
    end
    wmem_exp.delete();
    wr_beats_total = 0;
    wr_beats_seen  = 0;
    for (int id = 0; id < 16; id++) begin
      rd_bursts[id].delete();
      b_queue[id].delete();
    end
    aw_queue.delete();
    bus_err_exp.delete();
    reads_out  = 0;
    load_out   = 0;
    writes_out = 0;
    r_sent     = 1'b0;
    b_sent     = 1'b0;
    axi_rsp    = '0;
  endtask

  // Nothing is offered or taken while reset is held
  task automatic check_quiet();
    bit quiet;
    quiet = !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid && !axi_req.r_ready &&
            !axi_req.b_ready && !tile_row_valid && !wgt_req_ready && !bus_err_valid;
    for (int c = 0; c < RdBuf; c++) begin
      quiet = quiet && !rd_req_ready[c] && !rd_rsp_valid[c];
    end
    for (int c = 0; c < int'(WrClients); c++) begin
      quiet = quiet && !wr_req_ready[c] && !wr_wdat_ready[c] && !wr_wrsp_valid[c];
    end
    check(quiet, "ports quiet in reset");
  endtask

  // One clock of traffic; returns when the run is complete
  task automatic step(ref int unsigned idle_wait);
    @(negedge clk);
    cycle++;
    if (cycle > Watchdog) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
    slave_drive();
    clients_drive();
    #1;
    slave_sample();
    clients_sample();
    idle_wait = all_done() ? idle_wait + 1 : 0;
  endtask

  initial begin
    int unsigned idle_wait;
    int unsigned reset_at;
    seed_state = 32'h1234_5678;
    if ($value$plusargs("seed=%d", seed_state)) begin
      seed_state = (seed_state << 1) | 1;
    end
    void'($urandom(seed_state));
    passed         = 0;
    failed         = 0;
    max_reads_out  = 0;
    max_load_out   = 0;
    max_writes_out = 0;
    bus_errs_seen  = 0;
    wrsp_errs_seen = 0;
    page_crossings = 0;
    interleaves    = 0;
    wgt_errs_seen  = 0;
    for (int c = 0; c < RdBuf; c++) begin
      rd_errs_seen[c] = 0;
    end
    for (int c = 0; c < int'(WrClients); c++) begin
      wr_errs_seen[c] = 0;
    end
    last_r_id      = 0;
    cycle          = 0;
    rst_n          = 1'b0;
    for (int c = 0; c < RdBuf + 1 + WrClients; c++) begin
      cursor[c] = {4'(c + 1), 36'h0_1234_5000};
    end

    // First run, cut short by a reset under traffic
    clear_state();
    build_stimulus();
    repeat (5) @(negedge clk);
    rst_n     = 1'b1;
    idle_wait = 0;
    reset_at  = 3000 + rnd(2000);
    while (cycle < reset_at) begin
      step(idle_wait);
    end
    check(!idle, "busy when reset hits");
    @(negedge clk);
    rst_n = 1'b0;
    clear_state();
    repeat (4) begin
      @(negedge clk);
      #1;
      check_quiet();
    end

    // Second run to completion from reset
    build_stimulus();
    rst_n     = 1'b1;
    idle_wait = 0;
    while (idle_wait < 50) begin
      step(idle_wait);
    end

    check(idle, "idle at the end");
    check(wr_beats_seen == wr_beats_total, $sformatf("write beats %0d of %0d", wr_beats_seen, wr_beats_total
          ));
    check(wmem_exp.size() == 0, "every write beat reached memory");
    check(rows_seen == NumTiles * Dim, "every tile row streamed");
    $display("dma test done after %0d cycles, reset at %0d", cycle, reset_at);
    $display("max reads %0d, load reads %0d, writes %0d outstanding", max_reads_out, max_load_out,
             max_writes_out);
    $display("%0d bus errors, %0d failed writes, %0d page crossings, %0d interleaved beats", bus_errs_seen,
             wrsp_errs_seen, page_crossings, interleaves);
    check(max_reads_out == 16 && max_load_out == 4 && max_writes_out == 8, "outstanding limits reached");
    check(bus_errs_seen != 0 && wrsp_errs_seen != 0 && page_crossings != 0 && interleaves != 0,
          "errors, page crossings and interleaving covered");
    for (int c = 0; c < RdBuf; c++) begin
      check(rd_errs_seen[c] != 0, $sformatf("error beats seen on read client %0d", c));
    end
    for (int c = 0; c < int'(WrClients); c++) begin
      check(wr_errs_seen[c] != 0, $sformatf("failed write seen on write client %0d", c));
    end
    check(wgt_errs_seen != 0, "weight bus error seen");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "dma test failed");
    end
    $finish;
  end

endmodule
