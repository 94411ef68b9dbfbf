// =============================================================================
// split_formal.sv
// Burst splitter proof harness
// =============================================================================

module split_formal
  import cgn_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         req_valid_i,
  input cgn_dma_req_t req_i,
  input logic         burst_take_i
);
  logic first_q = 1'b1;
  logic rst_n;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_n = rst_ni && !first_q;

  logic         req_ready;
  logic         burst_valid;
  dram_addr_t   burst_addr;
  logic [7:0]   burst_beats;
  logic         burst_final;
  ctx_id_t      burst_ctx;
  logic         idle;

  cgn_dma_split #(.MaxBeats (16)) u_split (
    .clk_i (clk_i), .rst_ni (rst_n), .req_valid_i (req_valid_i), .req_i (req_i),
    .req_ready_o (req_ready), .burst_valid_o (burst_valid), .burst_addr_o (burst_addr),
    .burst_beats_o (burst_beats), .burst_final_o (burst_final), .burst_ctx_o (burst_ctx),
    .burst_take_i (burst_take_i), .idle_o (idle));

  // Requests are aligned and non-empty, and held until taken
  logic         hold_q;
  cgn_dma_req_t prev_q;
  always_ff @(posedge clk_i) begin
    hold_q <= rst_n && req_valid_i && !req_ready;
    prev_q <= req_i;
  end
  m_beats: assume property (@(posedge clk_i) !req_valid_i || req_i.beats != '0);
  m_align: assume property (@(posedge clk_i) !req_valid_i || req_i.addr[4:0] == '0);
  m_hold:  assume property (@(posedge clk_i) !hold_q || (req_valid_i && req_i == prev_q));

  // Bursts cover the request exactly: beats issued so far plus beats left equal the request
  logic [16:0] issued_q;
  logic [15:0] total_q;
  dram_addr_t  next_q;
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      issued_q <= '0;
      total_q  <= '0;
      next_q   <= '0;
    end else if (req_valid_i && req_ready) begin
      issued_q <= '0;
      total_q  <= req_i.beats;
      next_q   <= req_i.addr;
    end else if (burst_valid && burst_take_i) begin
      issued_q <= issued_q + 17'(burst_beats);
      next_q   <= next_q + (40'(burst_beats) << 5);
    end
  end
  p_addr:  assert property (@(posedge clk_i) !rst_n || !burst_valid || burst_addr == next_q);
  p_cover: assert property (@(posedge clk_i) !rst_n || !burst_valid || (issued_q + 17'(u_split.left_q)) == 17'(total_q));
  p_final: assert property (@(posedge clk_i) !rst_n || !burst_valid || !burst_final || (issued_q + 17'(burst_beats)) == 17'(total_q));
  p_page:  assert property (@(posedge clk_i) !rst_n || !burst_valid || ({1'b0, burst_addr[11:5]} + burst_beats) <= 8'd128);
endmodule
