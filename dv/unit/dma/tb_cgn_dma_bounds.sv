// =============================================================================
// tb_cgn_dma_bounds.sv
// Address-top and counter-bound cases of cgn_dma
// =============================================================================

module tb_cgn_dma_bounds;
  import cgn_pkg::*;
  import cgn_axi_pkg::*;

  // verilog_format: off
  localparam cgn_cfg_t    Cfg       = CgnDefaultCfg;
  localparam int unsigned Dim       = Cfg.ArrayDim;
  localparam int unsigned VecWidth  = Dim * 8;
  localparam int unsigned TileBeats = Dim * Dim / BeatBytes;
  localparam int unsigned NumLanes  = Cfg.NumLanes;
  localparam int unsigned WrClients = 1 + NumLanes;
  localparam logic [40:0] Top       = 41'h100_0000_0000;
  // verilog_format: on

  // Read clients of the testbench, in port order
  localparam int unsigned CDesc   = 0;
  localparam int unsigned CSample = 1;
  localparam int unsigned CLoad   = 2;
  localparam int unsigned CParam  = 3;
  localparam int unsigned RdBuf   = 4;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;

  cgn_axi_req_t                  axi_req;
  cgn_axi_rsp_t                  axi_rsp;

  logic                          rd_req_valid [    RdBuf];
  cgn_dma_req_t                  rd_req       [    RdBuf];
  logic                          rd_req_ready [    RdBuf];
  logic                          rd_rsp_valid [    RdBuf];
  cgn_dma_rdata_t                rd_rsp       [    RdBuf];
  logic                          rd_rsp_ready [    RdBuf];

  logic                          wgt_req_valid;
  cgn_dma_req_t                  wgt_req;
  logic                          wgt_req_ready;
  logic                          tile_row_valid;
  logic           [VecWidth-1:0] tile_row;
  logic                          tile_row_ready;

  logic                          wr_req_valid [WrClients];
  cgn_dma_req_t                  wr_req       [WrClients];
  logic                          wr_req_ready [WrClients];
  logic                          wr_wdat_valid[WrClients];
  cgn_dma_wdata_t                wr_wdat      [WrClients];
  logic                          wr_wdat_ready[WrClients];
  logic                          wr_wrsp_valid[WrClients];
  cgn_dma_wrsp_t                 wr_wrsp      [WrClients];
  logic                          wr_wrsp_ready[WrClients];

  logic           [NumLanes-1:0] res_req_valid;
  cgn_dma_req_t                  res_req      [ NumLanes];
  logic           [NumLanes-1:0] res_req_ready;
  logic           [NumLanes-1:0] res_wdat_valid;
  cgn_dma_wdata_t                res_wdat     [ NumLanes];
  logic           [NumLanes-1:0] res_wdat_ready;
  logic           [NumLanes-1:0] res_wrsp_valid;
  cgn_dma_wrsp_t                 res_wrsp     [ NumLanes];
  logic           [NumLanes-1:0] res_wrsp_ready;

  logic                          bus_err_valid;
  ctx_id_t                       bus_err_ctx;
  logic                          idle;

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
    .cpl_req_valid_i (wr_req_valid[0]),
    .cpl_req_i       (wr_req[0]),
    .cpl_req_ready_o (wr_req_ready[0]),
    .cpl_wdat_valid_i(wr_wdat_valid[0]),
    .cpl_wdat_i      (wr_wdat[0]),
    .cpl_wdat_ready_o(wr_wdat_ready[0]),
    .cpl_wrsp_valid_o(wr_wrsp_valid[0]),
    .cpl_wrsp_o      (wr_wrsp[0]),
    .cpl_wrsp_ready_i(wr_wrsp_ready[0]),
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
  // Scoreboard
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DRAM contents
  // ---------------------------------------------------------------------------
  `include "tb_cgn_dma_mem.svh"

  function automatic logic [VecWidth-1:0] tile_row_at(logic [39:0] addr, int unsigned row);
    logic [VecWidth-1:0] bytes;
    for (int b = 0; b < int'(Dim); b++) begin
      bytes[8*b+:8] = mem_byte(addr + 40'(row * Dim + b));
    end
    return bytes;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus queues, AXI slave and monitors
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int unsigned len;
  } ax_rec_t;

  cgn_dma_req_t        rd_reqs   [RdBuf]    [$];
  cgn_dma_req_t        wgt_reqs  [$];
  cgn_dma_req_t        wr_reqs   [WrClients][$];
  cgn_dma_wdata_t      wr_beats  [WrClients][$];

  cgn_dma_rdata_t      rd_got    [RdBuf]    [$];
  logic [VecWidth-1:0] rows_got  [$];
  cgn_dma_wrsp_t       wrsp_got  [WrClients][$];
  ctx_id_t             bus_errs  [$];

  ax_rec_t             ar_seen   [$];
  ax_rec_t             aw_seen   [$];
  cgn_axi_r_t          r_beats   [$];
  cgn_axi_b_t          b_rsps    [$];
  logic [255:0]        wmem      [logic [39:0]];
  int unsigned         w_count;
  int unsigned         w_bad_last;
  bit                  r_hold;

  // Every read burst taken is answered in AR order with OKAY beats
  task automatic queue_burst(ax_rec_t ar);
    for (int k = 0; k <= int'(ar.len); k++) begin
      cgn_axi_r_t r;
      r.id   = axi_id_t'(ar.id);
      r.data = mem_beat(ar.addr + 40'(32 * k));
      r.resp = AxiRespOkay;
      r.last = (k == int'(ar.len));
      r_beats.push_back(r);
    end
  endtask

  // One clock: offer what is queued, record what is taken
  task automatic step();
    bit rd_took[RdBuf];
    bit wgt_took;
    bit wr_took[WrClients];
    bit wd_took[WrClients];
    bit r_took;
    bit b_took;

    for (int c = 0; c < int'(RdBuf); c++) begin
      rd_req_valid[c] = rd_reqs[c].size() != 0;
      rd_req[c]       = rd_req_valid[c] ? rd_reqs[c][0] : '0;
    end
    wgt_req_valid = wgt_reqs.size() != 0;
    wgt_req       = wgt_req_valid ? wgt_reqs[0] : '0;
    for (int c = 0; c < int'(WrClients); c++) begin
      wr_req_valid[c]  = wr_reqs[c].size() != 0;
      wr_req[c]        = wr_req_valid[c] ? wr_reqs[c][0] : '0;
      wr_wdat_valid[c] = wr_beats[c].size() != 0;
      wr_wdat[c]       = wr_wdat_valid[c] ? wr_beats[c][0] : '0;
    end
    axi_rsp.ar_ready = 1'b1;
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready  = 1'b1;
    axi_rsp.r_valid  = !r_hold && r_beats.size() != 0;
    axi_rsp.r        = axi_rsp.r_valid ? r_beats[0] : '0;
    axi_rsp.b_valid  = b_rsps.size() != 0;
    axi_rsp.b        = axi_rsp.b_valid ? b_rsps[0] : '0;
    #1;

    for (int c = 0; c < int'(RdBuf); c++) begin
      rd_took[c] = rd_req_valid[c] && rd_req_ready[c];
      if (rd_rsp_valid[c] && rd_rsp_ready[c]) rd_got[c].push_back(rd_rsp[c]);
    end
    wgt_took = wgt_req_valid && wgt_req_ready;
    for (int c = 0; c < int'(WrClients); c++) begin
      wr_took[c] = wr_req_valid[c] && wr_req_ready[c];
      wd_took[c] = wr_wdat_valid[c] && wr_wdat_ready[c];
      if (wr_wrsp_valid[c] && wr_wrsp_ready[c]) wrsp_got[c].push_back(wr_wrsp[c]);
    end
    r_took = axi_rsp.r_valid && axi_req.r_ready;
    b_took = axi_rsp.b_valid && axi_req.b_ready;
    if (axi_req.ar_valid) begin
      ax_rec_t ar;
      ar = '{id: axi_req.ar.id, addr: axi_req.ar.addr, len: 32'(axi_req.ar.len)};
      ar_seen.push_back(ar);
      queue_burst(ar);
    end
    if (axi_req.aw_valid) begin
      aw_seen.push_back('{id: axi_req.aw.id, addr: axi_req.aw.addr, len: 32'(axi_req.aw.len)});
    end

    // Write beats land in AW order
    if (axi_req.w_valid) begin
      int unsigned first;
      first = 0;
      foreach (aw_seen[i]) begin
        if (w_count < first + aw_seen[i].len + 1) begin
          int unsigned offset;
          logic [39:0] addr;
          offset     = 32 * (w_count - first);
          addr       = aw_seen[i].addr + 40'(offset);
          wmem[addr] = axi_req.w.data;
          w_bad_last += (axi_req.w.last != (w_count == first + aw_seen[i].len));
          if (axi_req.w.last) b_rsps.push_back('{id: axi_id_t'(aw_seen[i].id), resp: AxiRespOkay});
          break;
        end
        first += aw_seen[i].len + 1;
      end
      w_count++;
    end
    if (tile_row_valid && tile_row_ready) rows_got.push_back(tile_row);
    if (bus_err_valid) bus_errs.push_back(bus_err_ctx);

    @(negedge clk);
    cycle++;
    for (int c = 0; c < int'(RdBuf); c++) begin
      if (rd_took[c]) void'(rd_reqs[c].pop_front());
    end
    if (wgt_took) void'(wgt_reqs.pop_front());
    for (int c = 0; c < int'(WrClients); c++) begin
      if (wr_took[c]) void'(wr_reqs[c].pop_front());
      if (wd_took[c]) void'(wr_beats[c].pop_front());
    end
    if (r_took) void'(r_beats.pop_front());
    if (b_took) void'(b_rsps.pop_front());
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic run_to_idle(int unsigned limit);
    int unsigned quiet;
    quiet = 0;
    for (int k = 0; k < int'(limit) && quiet < 8; k++) begin
      step();
      quiet = idle ? quiet + 1 : 0;
    end
    check(quiet == 8, "idle at the end");
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    for (int c = 0; c < int'(RdBuf); c++) begin
      rd_reqs[c].delete();
      rd_got[c].delete();
      rd_req_valid[c] = 1'b0;
      rd_req[c]       = '0;
      rd_rsp_ready[c] = 1'b1;
    end
    for (int c = 0; c < int'(WrClients); c++) begin
      wr_reqs[c].delete();
      wr_beats[c].delete();
      wrsp_got[c].delete();
      wr_req_valid[c]  = 1'b0;
      wr_req[c]        = '0;
      wr_wdat_valid[c] = 1'b0;
      wr_wdat[c]       = '0;
      wr_wrsp_ready[c] = 1'b1;
    end
    wgt_reqs.delete();
    rows_got.delete();
    bus_errs.delete();
    ar_seen.delete();
    aw_seen.delete();
    r_beats.delete();
    b_rsps.delete();
    wmem.delete();
    wgt_req_valid  = 1'b0;
    wgt_req        = '0;
    tile_row_ready = 1'b1;
    w_count        = 0;
    w_bad_last     = 0;
    r_hold         = 1'b0;
    axi_rsp        = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic string burst_list(ax_rec_t list[$]);
    string text;
    text = "";
    foreach (list[i]) text = {text, $sformatf(" %h+%0d", list[i].addr, list[i].len + 1)};
    return text;
  endfunction

  // Bursts that cover the request exactly, in order, the last one ending at 2^40
  function automatic bit covers_to_top(ax_rec_t list[$], logic [39:0] addr, int unsigned beats);
    logic [40:0] next;
    int unsigned total;
    next  = {1'b0, addr};
    total = 0;
    foreach (list[i]) begin
      int unsigned bytes;
      if ({1'b0, list[i].addr} != next) return 1'b0;
      bytes = 32 * (list[i].len + 1);
      next  = next + 41'(bytes);
      total = total + list[i].len + 1;
    end
    return (total == beats) && (next == Top);
  endfunction

  // ---------------------------------------------------------------------------
  // Address-top cases
  // ---------------------------------------------------------------------------
  // A request of the given beats that ends at 2^40, or one beat past it
  function automatic logic [39:0] top_addr(int unsigned beats, bit past);
    return 40'(Top - 41'(32 * beats) + (past ? 41'd32 : 41'd0));
  endfunction

  task automatic read_top(string name, int unsigned client, int unsigned beats, bit past);
    logic [39:0] addr;
    bit          data_ok;

    addr = top_addr(beats, past);
    reset_block();
    rd_reqs[client].push_back('{addr: addr, beats: BeatsWidth'(beats), ctx: ctx_id_t'(5)});
    for (int k = 0; k < 4000 && rd_got[client].size() < beats; k++) step();
    $display("%s: %0d beats at %h, AR%s", name, beats, addr, burst_list(ar_seen));
    check(rd_reqs[client].size() == 0, $sformatf("%s: request taken", name));
    check(rd_got[client].size() == beats, $sformatf("%s: %0d of %0d beats returned", name, rd_got[client].size(), beats));
    if (!past) begin
      check(covers_to_top(ar_seen, addr, beats), $sformatf("%s: bursts cover the request up to 2^40", name));
      data_ok = rd_got[client].size() == beats;
      for (int k = 0; k < int'(beats) && data_ok; k++) begin
        data_ok = rd_got[client][k].data == mem_beat(addr + 40'(32 * k)) && !rd_got[client][k].err &&
                  rd_got[client][k].last == (k == int'(beats) - 1) && rd_got[client][k].ctx == ctx_id_t'(5);
      end
      check(data_ok, $sformatf("%s: every beat in order with its data, last on the final beat", name));
    end
    run_to_idle(200);
  endtask

  task automatic weight_top(string name, bit past);
    logic [39:0] addr;
    bit          rows_ok;

    addr = top_addr(TileBeats, past);
    reset_block();
    wgt_reqs.push_back('{addr: addr, beats: BeatsWidth'(TileBeats), ctx: ctx_id_t'(6)});
    for (int k = 0; k < 4000 && rows_got.size() < Dim; k++) step();
    $display("%s: tile at %h, AR%s", name, addr, burst_list(ar_seen));
    check(wgt_reqs.size() == 0, $sformatf("%s: request taken", name));
    check(rows_got.size() == Dim, $sformatf("%s: %0d of %0d rows streamed", name, rows_got.size(), Dim));
    if (!past) begin
      check(covers_to_top(ar_seen, addr, TileBeats), $sformatf("%s: bursts cover the tile up to 2^40", name));
      rows_ok = rows_got.size() == Dim;
      for (int row = 0; row < int'(Dim) && rows_ok; row++) rows_ok = rows_got[row] == tile_row_at(addr, row);
      check(rows_ok, $sformatf("%s: every row with its bytes", name));
    end
    check(bus_errs.size() == 0, $sformatf("%s: no bus error", name));
    run_to_idle(200);
  endtask

  task automatic write_top(string name, int unsigned client, int unsigned beats, bit past);
    logic [39:0] addr;
    bit          data_ok;

    addr = top_addr(beats, past);
    reset_block();
    wr_reqs[client].push_back('{addr: addr, beats: BeatsWidth'(beats), ctx: ctx_id_t'(7)});
    for (int k = 0; k < int'(beats); k++) begin
      cgn_dma_wdata_t beat;
      beat.data = mem_beat(addr + 40'(32 * k));
      beat.strb = '1;
      beat.last = (k == int'(beats) - 1);
      wr_beats[client].push_back(beat);
    end
    for (int k = 0; k < 4000 && wrsp_got[client].size() == 0; k++) step();
    $display("%s: %0d beats at %h, AW%s", name, beats, addr, burst_list(aw_seen));
    check(wr_reqs[client].size() == 0 && wr_beats[client].size() == 0, $sformatf("%s: request and data taken", name));
    check(wrsp_got[client].size() == 1, $sformatf("%s: one response", name));
    if (!past) begin
      check(covers_to_top(aw_seen, addr, beats), $sformatf("%s: bursts cover the request up to 2^40", name));
      check(w_count == beats && w_bad_last == 0, $sformatf("%s: %0d W beats, WLAST per burst", name, w_count));
      data_ok = wmem.size() == beats;
      for (int k = 0; k < int'(beats) && data_ok; k++) begin
        data_ok = wmem.exists(addr + 40'(32 * k)) && wmem[addr+40'(32*k)] == mem_beat(addr + 40'(32 * k));
      end
      check(data_ok, $sformatf("%s: every beat written at its address", name));
      check(wrsp_got[client].size() == 1 && !wrsp_got[client][0].err && wrsp_got[client][0].ctx == ctx_id_t'(7),
            $sformatf("%s: response OK with its context", name));
    end
    run_to_idle(200);
  endtask

  // ---------------------------------------------------------------------------
  // Counter-bound cases
  // ---------------------------------------------------------------------------
  // The slave holds read data until 16 reads are open, and a 17th waits
  task automatic reads_max();
    reset_block();
    r_hold = 1'b1;
    for (int n = 0; n < 17; n++) begin
      rd_reqs[CSample].push_back('{addr: 40'h10_0000_0000 + 40'(n * 64), beats: 1, ctx: ctx_id_t'(1)});
    end
    run(200);
    check(ar_seen.size() == 16, $sformatf("reads_max: %0d reads open, want 16", ar_seen.size()));
    check(u_dut.reads_q == 5'd16, "reads_max: read count at its bound");
    r_hold = 1'b0;
    for (int k = 0; k < 400 && rd_got[CSample].size() < 17; k++) step();
    check(ar_seen.size() == 17 && rd_got[CSample].size() == 17, "reads_max: the 17th read issued after data returned");
    run_to_idle(200);
  endtask

  // A held sample read keeps the load under its share rule, one read per 256 cycles up to four
  task automatic load_max();
    reset_block();
    r_hold = 1'b1;
    rd_reqs[CSample].push_back('{addr: 40'h20_0001_0000, beats: 1, ctx: ctx_id_t'(1)});
    for (int n = 0; n < 6; n++) begin
      rd_reqs[CLoad].push_back('{addr: 40'h20_0000_0000 + 40'(n * 64), beats: 1, ctx: '0});
    end
    run(1200);
    check(ar_seen.size() == 5, $sformatf("load_max: %0d reads open, want 4 load reads and the sample read", ar_seen.size()));
    check(u_dut.load_reads_q == 3'd4, "load_max: load read count at its bound");
    r_hold = 1'b0;
    for (int k = 0; k < 400 && rd_got[CLoad].size() < 6; k++) step();
    check(ar_seen.size() == 7 && rd_got[CLoad].size() == 6, "load_max: every load read issued after data returned");
    run_to_idle(200);
  endtask

  // The sample buffer reserves all 64 beats, then a 65th waits for a pop
  task automatic free_full();
    reset_block();
    rd_rsp_ready[CSample] = 1'b0;
    rd_reqs[CSample].push_back('{addr: 40'h30_0000_0000, beats: 64, ctx: ctx_id_t'(2)});
    rd_reqs[CSample].push_back('{addr: 40'h30_0000_1000, beats: 1, ctx: ctx_id_t'(2)});
    run(300);
    check(ar_seen.size() == 4 && r_beats.size() == 0, $sformatf("free_full: %0d bursts with the buffer full", ar_seen.size()));
    check(u_dut.g_rd[2].g_buf.free == 9'd0, "free_full: no free space left");
    rd_rsp_ready[CSample] = 1'b1;
    for (int k = 0; k < 400 && rd_got[CSample].size() < 65; k++) step();
    check(ar_seen.size() == 5 && rd_got[CSample].size() == 65, "free_full: the 65th beat read after a pop");
    run_to_idle(200);
    check(u_dut.g_rd[2].g_buf.free == 9'd64, "free_full: all 64 beats free again");
  endtask

  // Two tiles held while rows wait, a third request waits for a free half
  task automatic alloc_max();
    bit rows_ok;

    reset_block();
    tile_row_ready = 1'b0;
    for (int n = 0; n < 3; n++) begin
      wgt_reqs.push_back('{addr: 40'h40_0000_0000 + 40'(n * 8192), beats: BeatsWidth'(TileBeats), ctx: ctx_id_t'(3)});
    end
    run(600);
    check(wgt_reqs.size() == 1 && ar_seen.size() == 2, "alloc_max: two tiles taken, the third waits");
    check(u_dut.u_tile.alloc_count_q == 2'd2, "alloc_max: tile count at its bound");
    tile_row_ready = 1'b1;
    for (int k = 0; k < 2000 && rows_got.size() < 3 * Dim; k++) step();
    rows_ok = rows_got.size() == 3 * Dim;
    for (int row = 0; row < int'(3 * Dim) && rows_ok; row++) begin
      int unsigned offset;
      offset  = (row / Dim) * 8192;
      rows_ok = rows_got[row] == tile_row_at(40'h40_0000_0000 + 40'(offset), row % Dim);
    end
    check(rows_ok, "alloc_max: three tiles streamed with their bytes");
    run_to_idle(200);
  endtask

  // An R beat with RLAST that no AR asked for, on an ID no client uses
  task automatic reads_extra();
    reset_block();
    r_beats.push_back('{id: axi_id_t'(5), data: '0, resp: AxiRespOkay, last: 1'b1});
    run(20);
    check(r_beats.size() == 0, "reads_extra: stray beat taken");
  endtask

  // An R beat with RLAST on the load ID, no load read open
  task automatic load_extra();
    reset_block();
    r_beats.push_back('{id: axi_id_t'(AxiIdLoad), data: '0, resp: AxiRespOkay, last: 1'b1});
    run(20);
    check(r_beats.size() == 0, "load_extra: stray beat taken");
  endtask

  // An R beat on the sample ID that no reservation covers, popped at once
  task automatic free_extra();
    reset_block();
    r_beats.push_back('{id: axi_id_t'(AxiIdSample), data: '0, resp: AxiRespOkay, last: 1'b0});
    run(20);
    check(r_beats.size() == 0 && rd_got[CSample].size() == 1, "free_extra: stray beat taken and delivered");
  endtask

  // One weight request of two tiles, which the tile buffer counts as one
  task automatic alloc_extra();
    reset_block();
    wgt_reqs.push_back('{addr: 40'h50_0000_0000, beats: BeatsWidth'(2 * TileBeats), ctx: ctx_id_t'(4)});
    for (int k = 0; k < 2000 && rows_got.size() < 2 * Dim; k++) step();
    run(20);
    check(rows_got.size() == 2 * Dim, $sformatf("alloc_extra: %0d rows streamed", rows_got.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Clock and case selection
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    string name;

    passed = 0;
    failed = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    if (!$value$plusargs("case=%s", name)) begin
      $fatal(1, "no +case given");
    end

    case (name)
      "desc_top":    read_top(name, CDesc, 2, 1'b0);
      "desc_past":   read_top(name, CDesc, 2, 1'b1);
      "smp_top":     read_top(name, CSample, 80, 1'b0);
      "smp_past":    read_top(name, CSample, 80, 1'b1);
      "load_top":    read_top(name, CLoad, 48, 1'b0);
      "load_past":   read_top(name, CLoad, 48, 1'b1);
      "prm_top":     read_top(name, CParam, ParamBlockBytes / 32, 1'b0);
      "prm_past":    read_top(name, CParam, ParamBlockBytes / 32, 1'b1);
      "wgt_top":     weight_top(name, 1'b0);
      "wgt_past":    weight_top(name, 1'b1);
      "cpl_top":     write_top(name, 0, 2, 1'b0);
      "cpl_past":    write_top(name, 0, 2, 1'b1);
      "reads_max":   reads_max();
      "reads_extra": reads_extra();
      "load_max":    load_max();
      "load_extra":  load_extra();
      "free_full":   free_full();
      "free_extra":  free_extra();
      "alloc_max":   alloc_max();
      "alloc_extra": alloc_extra();
      default: begin
        bit found;
        found = 1'b0;
        for (int lane = 0; lane < int'(NumLanes); lane++) begin
          if (name == $sformatf("res%0d_top", lane) || name == $sformatf("res%0d_past", lane)) begin
            write_top(name, 1 + lane, 70, name == $sformatf("res%0d_past", lane));
            found = 1'b1;
          end
        end
        if (!found) begin
          $fatal(1, "unknown case %s", name);
        end
      end
    endcase

    $display("case %s done after %0d cycles", name, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "dma bounds case failed");
    end
    $finish;
  end

endmodule
