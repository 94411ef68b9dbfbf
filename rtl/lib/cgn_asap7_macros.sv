// =============================================================================
// cgn_asap7_macros.sv
// ASAP7 fakeram and fakeregfile macro declarations
// =============================================================================

// Port names follow the Liberty views. The flow blackboxes these modules by
// name, so the bodies are simulation models only. A single-port macro updates
// rd_out on a read and holds it otherwise. A regfile read of the word being
// written returns the old word, and wmask_in bits are active high.

// Module names are fixed by the platform macros, not by this file name
/* verilator lint_off DECLFILENAME */

// -----------------------------------------------------------------------------
// fakeram7_256x256
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

`ifndef SYNTHESIS
  logic [255:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeram7_64x256
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_64x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  5:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

`ifndef SYNTHESIS
  logic [255:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeram7_128x64
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_128x64 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 6:0] addr_in,
  input  logic [63:0] wd_in,
  output logic [63:0] rd_out
);

`ifndef SYNTHESIS
  logic [63:0] mem[128];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeram7_256x32
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_256x32 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [31:0] wd_in,
  output logic [31:0] rd_out
);

`ifndef SYNTHESIS
  logic [31:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeram7_256x34
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_256x34 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [33:0] wd_in,
  output logic [33:0] rd_out
);

`ifndef SYNTHESIS
  logic [33:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeram7_2048x39
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_2048x39 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

`ifndef SYNTHESIS
  logic [38:0] mem[2048];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeram7_64x21
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_64x21 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [20:0] wd_in,
  output logic [20:0] rd_out
);

`ifndef SYNTHESIS
  logic [20:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeram7_64x25
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_64x25 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [24:0] wd_in,
  output logic [24:0] rd_out
);

`ifndef SYNTHESIS
  logic [24:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeram7_64x28
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeram7_64x28 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [27:0] wd_in,
  output logic [27:0] rd_out
);

`ifndef SYNTHESIS
  logic [27:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeregfile_128x64
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeregfile_128x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

`ifndef SYNTHESIS
  logic [63:0] mem[128];

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeregfile_64x64
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

`ifndef SYNTHESIS
  logic [63:0] mem[64];

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// fakeregfile_32x46
// -----------------------------------------------------------------------------
(* blackbox *)
module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 4:0] raddr_in,
  output logic [45:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 4:0] waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in
);

`ifndef SYNTHESIS
  logic [45:0] mem[32];

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end
`endif

endmodule

/* verilator lint_on DECLFILENAME */
