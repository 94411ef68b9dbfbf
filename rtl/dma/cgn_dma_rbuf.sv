// =============================================================================
// cgn_dma_rbuf.sv
// Read response buffer with burst space reservation
// =============================================================================

module cgn_dma_rbuf #(
  parameter int unsigned Depth = 64,
  parameter type         T     = logic
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       reserve_i,
  input  logic [7:0] reserve_beats_i,
  output logic [8:0] free_o,
  input  logic       push_i,
  input  T           push_data_i,
  output logic       out_valid_o,
  input  logic       out_ready_i,
  output T           out_data_o
);

  // verilog_format: off
  localparam int unsigned PtrWidth      = $clog2(Depth);
  localparam int unsigned CountWidth    = $clog2(Depth + 1);
  localparam int unsigned FreeWidth     = 9;
  localparam int unsigned OutDepth      = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  // verilog_format: on

  logic [    FreeWidth-1:0] free_q;
  logic [   CountWidth-1:0] stored_q;
  logic [     PtrWidth-1:0] write_ptr_q;
  logic [     PtrWidth-1:0] read_ptr_q;
  logic                     inflight_q;
  logic                     read_en;
  logic                     pop;
  logic [OutCountWidth-1:0] out_count;
  logic                     out_in_ready;
  T                         ram_rdata;

  assign pop     = out_valid_o && out_ready_i;
  assign read_en = (stored_q != '0) && ((OutCountWidth'(inflight_q) + out_count) < OutCountWidth'(OutDepth));
  assign free_o  = free_q;

  // ---------------------------------------------------------------------------
  // Space reservation and pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q      <= FreeWidth'(Depth);
      stored_q    <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      inflight_q  <= 1'b0;
    end else begin
      free_q <= free_q - (reserve_i ? FreeWidth'(reserve_beats_i) : '0) + FreeWidth'(pop);
      if (push_i && !read_en) begin
        stored_q <= stored_q + 1'b1;
      end else if (read_en && !push_i) begin
        stored_q <= stored_q - 1'b1;
      end
      if (push_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_en) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      inflight_q <= read_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage and output stage
  // ---------------------------------------------------------------------------
  cgn_ram_1r1w #(
    .Width($bits(T)),
    .Depth(Depth)
  ) u_ram (
    .clk_i    (clk_i),
    .rd_en_i  (read_en),
    .rd_addr_i(read_ptr_q),
    .rd_data_o(ram_rdata),
    .wr_en_i  (push_i),
    .wr_addr_i(write_ptr_q),
    .wr_data_i(push_data_i)
  );

  cgn_fifo #(
    .T    (T),
    .Depth(OutDepth)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (inflight_q),
    .in_ready_o (out_in_ready),
    .in_data_i  (ram_rdata),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (out_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 4 && Depth <= 256 && (1 << PtrWidth) == Depth)
    else $fatal(1, "cgn_dma_rbuf depth must be a power of two");
  end

  // Stability helpers, so every check below is a single expression
  logic out_hold_q;
  T     out_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_hold_q <= 1'b0;
      out_prev_q <= '0;
    end else begin
      out_hold_q <= out_valid_o && !out_ready_i;
      out_prev_q <= out_data_o;
    end
  end

  a_reserve_room :
  assert property (@(posedge clk_i) !rst_ni || !reserve_i || FreeWidth'(reserve_beats_i) <= free_q);

  a_push_room :
  assert property (@(posedge clk_i) !rst_ni || !push_i || stored_q != CountWidth'(Depth));

  a_out_room :
  assert property (@(posedge clk_i) !rst_ni || !inflight_q || out_in_ready);

  a_free_bound :
  assert property (@(posedge clk_i) !rst_ni || free_q <= FreeWidth'(Depth));

  a_out_stable :
  assert property (@(posedge clk_i) !rst_ni || !out_hold_q || (out_valid_o && out_data_o == out_prev_q));
`endif

endmodule
