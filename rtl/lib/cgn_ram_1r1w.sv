// =============================================================================
// cgn_ram_1r1w.sv
// Two-port RAM wrapper, one read and one write port
// =============================================================================

module cgn_ram_1r1w #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 256
) (
  input  logic                     clk_i,
  input  logic                     rd_en_i,
  input  logic [$clog2(Depth)-1:0] rd_addr_i,
  output logic [Width-1:0]         rd_data_o,
  input  logic                     wr_en_i,
  input  logic [$clog2(Depth)-1:0] wr_addr_i,
  input  logic [Width-1:0]         wr_data_i
);

`ifdef CGN_ASAP7_MACROS
  cgn_ram_1r1w_asap7 #(
    .Width (Width),
    .Depth (Depth)
  ) u_macro (
    .clk_i     (clk_i),
    .rd_en_i   (rd_en_i),
    .rd_addr_i (rd_addr_i),
    .rd_data_o (rd_data_o),
    .wr_en_i   (wr_en_i),
    .wr_addr_i (wr_addr_i),
    .wr_data_i (wr_data_i)
  );
`else
  logic [Width-1:0] mem_q [Depth];
  logic [Width-1:0] rd_data_q;

  // A read of the address being written returns the old word
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  assign rd_data_o = rd_data_q;
`endif

endmodule
