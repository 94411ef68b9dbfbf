// =============================================================================
// tb_cgn_ram_asap7.sv
// Macro-mapped RAMs against flop reference models
// =============================================================================

module tb_cgn_ram_asap7;

  localparam int unsigned Cycles = 20000;

  logic clk;
  int   errors;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Single-port shapes
  // ---------------------------------------------------------------------------
  localparam int unsigned NumShapes1p = 5;
  localparam int unsigned Width1p[NumShapes1p] = '{256, 128, 100, 512, 8};
  localparam int unsigned Depth1p[NumShapes1p] = '{32, 256, 1000, 1024, 100};

  for (genvar s = 0; s < NumShapes1p; s++) begin : g_1p
    localparam int unsigned Width = Width1p[s];
    localparam int unsigned Depth = Depth1p[s];

    logic                     req;
    logic                     we;
    logic [$clog2(Depth)-1:0] addr;
    logic [        Width-1:0] wdata;
    logic [        Width-1:0] rdata;
    logic [        Width-1:0] model    [Depth];
    logic                     written  [Depth];
    logic [        Width-1:0] expected;
    logic                     check;
    // Filled in whole words, so the bits past Width go unused
    // verilator lint_off UNUSEDSIGNAL
    logic [       Width+31:0] fill;
    // verilator lint_on UNUSEDSIGNAL

    cgn_ram_1p_asap7 #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i  (clk),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    initial begin
      check = 1'b0;
      for (int i = 0; i < Depth; i++) begin
        written[i] = 1'b0;
      end
      req   = 1'b0;
      we    = 1'b0;
      addr  = '0;
      wdata = '0;
      for (int cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);
        checks += int'(check);
        if (check && rdata !== expected) begin
          $error("1p %0dx%0d: read %h, expected %h", Width, Depth, rdata, expected);
          errors++;
        end
        req  = ($urandom_range(3) != 0);
        we   = ($urandom_range(1) != 0);
        addr = $clog2(Depth)'($urandom_range(Depth - 1));
        for (int b = 0; b < Width; b += 32) begin
          fill[b+:32] = $urandom;
        end
        wdata = fill[Width-1:0];
        @(posedge clk);
        if (req && we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end else if (req) begin
          check    = written[addr];
          expected = model[addr];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Two-port shapes
  // ---------------------------------------------------------------------------
  localparam int unsigned NumShapes2p = 7;
  localparam int unsigned Width2p[NumShapes2p] = '{256, 80, 262, 262, 512, 100, 3};
  localparam int unsigned Depth2p[NumShapes2p] = '{1024, 1024, 64, 16, 48, 1000, 1024};

  for (genvar s = 0; s < NumShapes2p; s++) begin : g_2p
    localparam int unsigned Width = Width2p[s];
    localparam int unsigned Depth = Depth2p[s];

    logic                     rd_en;
    logic [$clog2(Depth)-1:0] rd_addr;
    logic [        Width-1:0] rd_data;
    logic                     wr_en;
    logic [$clog2(Depth)-1:0] wr_addr;
    logic [        Width-1:0] wr_data;
    logic [        Width-1:0] model    [Depth];
    logic                     written  [Depth];
    logic [        Width-1:0] expected;
    logic                     check;
    // Filled in whole words, so the bits past Width go unused
    // verilator lint_off UNUSEDSIGNAL
    logic [       Width+31:0] fill;
    // verilator lint_on UNUSEDSIGNAL

    cgn_ram_1r1w_asap7 #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i    (clk),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );

    initial begin
      check = 1'b0;
      for (int i = 0; i < Depth; i++) begin
        written[i] = 1'b0;
      end
      rd_en   = 1'b0;
      wr_en   = 1'b0;
      rd_addr = '0;
      wr_addr = '0;
      wr_data = '0;
      for (int cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);
        checks += int'(check);
        if (check && rd_data !== expected) begin
          $error("1r1w %0dx%0d: read %h, expected %h", Width, Depth, rd_data, expected);
          errors++;
        end
        rd_en   = ($urandom_range(2) != 0);
        wr_en   = ($urandom_range(2) != 0);
        rd_addr = $clog2(Depth)'($urandom_range(Depth - 1));
        // Same-address traffic exercises the old-word rule
        wr_addr = ($urandom_range(3) == 0) ? rd_addr : $clog2(Depth)'($urandom_range(Depth - 1));
        for (int b = 0; b < Width; b += 32) begin
          fill[b+:32] = $urandom;
        end
        wr_data = fill[Width-1:0];
        @(posedge clk);
        if (rd_en) begin
          check    = written[rd_addr];
          expected = model[rd_addr];
        end
        if (wr_en) begin
          model[wr_addr]   = wr_data;
          written[wr_addr] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    checks = 0;
    repeat (Cycles + 4) @(posedge clk);
    if (errors == 0) begin
      $display("PASS tb_cgn_ram_asap7: %0d reads checked at %0t", checks, $time);
    end else begin
      $display("FAIL tb_cgn_ram_asap7: %0d errors", errors);
    end
    $finish;
  end

endmodule
