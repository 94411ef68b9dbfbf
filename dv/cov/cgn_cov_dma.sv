// =============================================================================
// cgn_cov_dma.sv
// DMA cover points
// =============================================================================

module cgn_cov_dma
  import cgn_pkg::*;
  import cgn_axi_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    ar_valid,
    input logic                    ar_ready,
    input logic [             3:0] ar_id,
    input logic [            11:5] ar_addr,
    input logic [             7:0] ar_len,
    input logic                    aw_valid,
    input logic                    aw_ready,
    input logic [            11:5] aw_addr,
    input logic [             7:0] aw_len,
    input logic                    r_valid,
    input logic                    r_ready,
    input logic [             3:0] r_id,
    input logic                    r_error,
    input logic                    r_last,
    input logic                    b_valid,
    input logic                    b_ready,
    input logic                    b_error,
    input logic                    w_valid,
    input logic                    w_ready,
    input logic                    cpl_req_valid_i,
    input logic [Cfg.NumLanes-1:0] res_req_valid_i,
    input logic                    bus_err_valid_o
);

  localparam int unsigned MaxReads = 16;
  localparam int unsigned MaxWrites = 8;
  localparam int unsigned MaxLoads = 4;
  localparam int unsigned BurstBeats = 4096 / 32;

  logic       ar_fire;
  logic       aw_fire;
  logic       r_fire;
  logic       b_fire;
  logic [5:0] reads_q;
  logic [5:0] writes_q;
  logic [3:0] loads_q;
  logic       in_burst_q;
  logic [3:0] burst_id_q;

  assign ar_fire = ar_valid && ar_ready;
  assign aw_fire = aw_valid && aw_ready;
  assign r_fire  = r_valid && r_ready;
  assign b_fire  = b_valid && b_ready;

  // Outstanding transactions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q    <= '0;
      writes_q   <= '0;
      loads_q    <= '0;
      in_burst_q <= 1'b0;
      burst_id_q <= '0;
    end else begin
      reads_q <= reads_q + 6'(ar_fire) - 6'(r_fire && r_last);
      writes_q <= writes_q + 6'(aw_fire) - 6'(b_fire);
      loads_q  <= loads_q + 4'(ar_fire && ar_id == AxiIdLoad) - 4'(r_fire && r_last && r_id == AxiIdLoad);
      if (r_fire) begin
        in_burst_q <= !r_last;
        burst_id_q <= r_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_dma_reads_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reads_q == 6'(MaxReads));
  cp_dma_writes_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) writes_q == 6'(MaxWrites));
  cp_dma_loads_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) loads_q == 4'(MaxLoads));
  cp_dma_read_ends_at_4k :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire && 32'(ar_addr) + 32'(ar_len) + 1 == BurstBeats);
  cp_dma_write_ends_at_4k :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire && 32'(aw_addr) + 32'(aw_len) + 1 == BurstBeats);
  cp_dma_read_interleave :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire && in_burst_q && r_id != burst_id_q);
  cp_dma_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && r_error);
  cp_dma_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_fire && b_error);
  cp_dma_w_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) w_valid && !w_ready);
  cp_dma_cpl_with_results :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_req_valid_i && |res_req_valid_i);
  cp_dma_results_both_lanes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &res_req_valid_i);
  cp_dma_chunk_bus_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bus_err_valid_o);

endmodule

bind cgn_dma cgn_cov_dma #(
    .Cfg(Cfg)
) u_cov_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ar_valid       (axi_req_o.ar_valid),
    .ar_ready       (axi_rsp_i.ar_ready),
    .ar_id          (axi_req_o.ar.id),
    .ar_addr        (axi_req_o.ar.addr[11:5]),
    .ar_len         (axi_req_o.ar.len),
    .aw_valid       (axi_req_o.aw_valid),
    .aw_ready       (axi_rsp_i.aw_ready),
    .aw_addr        (axi_req_o.aw.addr[11:5]),
    .aw_len         (axi_req_o.aw.len),
    .r_valid        (axi_rsp_i.r_valid),
    .r_ready        (axi_req_o.r_ready),
    .r_id           (axi_rsp_i.r.id),
    .r_error        (axi_rsp_i.r.resp[1]),
    .r_last         (axi_rsp_i.r.last),
    .b_valid        (axi_rsp_i.b_valid),
    .b_ready        (axi_req_o.b_ready),
    .b_error        (axi_rsp_i.b.resp[1]),
    .w_valid        (axi_req_o.w_valid),
    .w_ready        (axi_rsp_i.w_ready),
    .cpl_req_valid_i(cpl_req_valid_i),
    .res_req_valid_i(res_req_valid_i),
    .bus_err_valid_o(bus_err_valid_o)
);
