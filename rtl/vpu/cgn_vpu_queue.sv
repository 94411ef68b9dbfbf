// =============================================================================
// cgn_vpu_queue.sv
// RAM-backed queue with the read register as head
// =============================================================================

module cgn_vpu_queue #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 16
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       in_valid_i,
  output logic                       in_ready_o,
  input  logic [          Width-1:0] in_data_i,
  output logic                       out_valid_o,
  input  logic                       out_ready_i,
  output logic [          Width-1:0] out_data_o,
  output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] stored_q;
  logic [CountWidth-1:0] count_q;
  logic                  shown_q;
  logic                  push;
  logic                  pop;
  logic                  fetch;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    if (ptr == PtrWidth'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // The head word stays in the RAM read register until it is taken, and the
  // entry behind it is fetched in the cycle of the pop.
  assign in_ready_o  = (count_q != CountWidth'(Depth));
  assign push        = in_valid_i && in_ready_o;
  assign out_valid_o = shown_q;
  assign pop         = shown_q && out_ready_i;
  assign fetch       = (stored_q != '0) && (!shown_q || out_ready_i);
  assign count_o     = count_q;

  cgn_ram_1r1w #(
    .Width(Width),
    .Depth(Depth)
  ) u_ram (
    .clk_i    (clk_i),
    .rd_en_i  (fetch),
    .rd_addr_i(read_ptr_q),
    .rd_data_o(out_data_o),
    .wr_en_i  (push),
    .wr_addr_i(write_ptr_q),
    .wr_data_i(in_data_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      count_q     <= '0;
      shown_q     <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (fetch) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      case ({
        push, fetch
      })
        2'b10:   stored_q <= stored_q + 1'b1;
        2'b01:   stored_q <= stored_q - 1'b1;
        default: stored_q <= stored_q;
      endcase
      case ({
        push, pop
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
      if (fetch) begin
        shown_q <= 1'b1;
      end else if (pop) begin
        shown_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk_i) !rst_ni || (count_q <= CountWidth'(Depth)));

  a_count_split :
  assert property (@(posedge clk_i) !rst_ni || (count_q == stored_q + CountWidth'(shown_q)));

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
    out_data_o
  ));
`endif

endmodule
