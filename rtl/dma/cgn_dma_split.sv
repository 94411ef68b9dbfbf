// =============================================================================
// cgn_dma_split.sv
// Client request splitter into 4 KiB-safe AXI bursts
// =============================================================================

module cgn_dma_split
  import cgn_pkg::*;
#(
  parameter int unsigned MaxBeats = 16
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               req_valid_i,
  input  cgn_dma_req_t       req_i,
  output logic               req_ready_o,
  output logic               burst_valid_o,
  output dram_addr_t         burst_addr_o,
  output logic         [7:0] burst_beats_o,
  output logic               burst_final_o,
  output ctx_id_t            burst_ctx_o,
  input  logic               burst_take_i,
  output logic               idle_o
);

  // verilog_format: off
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageShift = $clog2(4096);
  // verilog_format: on

  typedef logic [PageShift-BeatShift-1:0] page_beat_t;

  logic                        busy_q;
  dram_addr_t                  addr_q;
  logic       [BeatsWidth-1:0] left_q;
  logic       [           7:0] burst_q;
  ctx_id_t                     ctx_q;

  logic                        accept;
  logic                        take;
  logic                        final_burst;
  logic       [BeatsWidth-1:0] left_next;
  page_beat_t                  page_beat_next;
  logic       [           7:0] first_burst;
  logic       [           7:0] next_burst;

  // Shortest of the request remainder, the page remainder and the burst cap
  function automatic logic [7:0] burst_len(logic [BeatsWidth-1:0] left, page_beat_t page_beat);
    logic [7:0] to_page;
    logic [7:0] len;
    to_page = 8'(PageBeats) - {1'b0, page_beat};
    len     = to_page;
    if (len > 8'(MaxBeats)) begin
      len = 8'(MaxBeats);
    end
    if (left < BeatsWidth'(len)) begin
      len = left[7:0];
    end
    return len;
  endfunction

  // No request is taken while the block is held in reset
  assign req_ready_o    = !busy_q && rst_ni;
  assign accept         = req_valid_i && req_ready_o;
  assign take           = burst_valid_o && burst_take_i;
  assign final_burst    = (BeatsWidth'(burst_q) == left_q);
  assign left_next      = left_q - BeatsWidth'(burst_q);
  assign page_beat_next = addr_q[PageShift-1:BeatShift] + page_beat_t'(burst_q);
  assign first_burst    = burst_len(req_i.beats, req_i.addr[PageShift-1:BeatShift]);
  assign next_burst     = burst_len(left_next, page_beat_next);

  assign burst_valid_o  = busy_q;
  assign burst_addr_o   = addr_q;
  assign burst_beats_o  = burst_q;
  assign burst_final_o  = final_burst;
  assign burst_ctx_o    = ctx_q;
  assign idle_o         = !busy_q;

  // ---------------------------------------------------------------------------
  // Request state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      addr_q  <= '0;
      left_q  <= '0;
      burst_q <= '0;
      ctx_q   <= '0;
    end else if (accept) begin
      busy_q  <= 1'b1;
      addr_q  <= req_i.addr;
      left_q  <= req_i.beats;
      burst_q <= first_burst;
      ctx_q   <= req_i.ctx;
    end else if (take) begin
      busy_q  <= !final_burst;
      addr_q  <= addr_q + (DramAddrWidth'(burst_q) << BeatShift);
      left_q  <= left_next;
      burst_q <= next_burst;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (MaxBeats >= 1 && MaxBeats <= PageBeats)
    else $fatal(1, "cgn_dma_split burst cap out of range");
  end

  // Stability helpers, so every check below is a single expression
  logic         req_hold_q;
  cgn_dma_req_t req_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hold_q <= 1'b0;
      req_prev_q <= '0;
    end else begin
      req_hold_q <= req_valid_i && !req_ready_o;
      req_prev_q <= req_i;
    end
  end

  a_req_stable :
  assert property (@(posedge clk_i) !rst_ni || !req_hold_q || (req_valid_i && req_i == req_prev_q));

  a_req_beats :
  assert property (@(posedge clk_i) !rst_ni || !req_valid_i || req_i.beats != '0);

  a_req_align :
  assert property (@(posedge clk_i) !rst_ni || !req_valid_i || req_i.addr[BeatShift-1:0] == '0);

  a_burst_len :
  assert property (@(posedge clk_i)
    !rst_ni || !busy_q || (burst_q != '0 && burst_q <= 8'(MaxBeats) && BeatsWidth'(burst_q) <= left_q));

  a_burst_page :
  assert property (@(posedge clk_i)
    !rst_ni || !busy_q || ({1'b0, addr_q[PageShift-1:BeatShift]} + 8'(burst_q)) <= 8'(PageBeats));
`endif

endmodule
