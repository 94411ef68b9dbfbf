// =============================================================================
// cgn_axi_pkg.sv
// AXI4 master and AXI4-Lite slave channel structs
// =============================================================================

package cgn_axi_pkg;

  // Protocol constants are listed whole, so not every one is used by the RTL
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // AXI4 master, 256-bit data, 40-bit address
  // ---------------------------------------------------------------------------
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth   = 4;
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize32B   = 3'd5;

  localparam logic [1:0] AxiRespOkay   = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  typedef logic [AxiAddrWidth-1:0] axi_addr_t;
  typedef logic [AxiDataWidth-1:0] axi_data_t;
  typedef logic [AxiStrbWidth-1:0] axi_strb_t;
  typedef logic [AxiIdWidth-1:0]   axi_id_t;

  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } cgn_axi_ax_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } cgn_axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } cgn_axi_b_t;

  typedef struct packed {
    axi_id_t    id;
    axi_data_t  data;
    logic [1:0] resp;
    logic       last;
  } cgn_axi_r_t;

  typedef struct packed {
    cgn_axi_ax_t aw;
    logic        aw_valid;
    cgn_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    cgn_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } cgn_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    cgn_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    cgn_axi_r_t r;
    logic       r_valid;
  } cgn_axi_rsp_t;

  // ---------------------------------------------------------------------------
  // AXI4-Lite slave, 32-bit data
  // ---------------------------------------------------------------------------
  localparam int unsigned LiteAddrWidth = 32;
  localparam int unsigned LiteDataWidth = 32;

  typedef struct packed {
    logic [LiteAddrWidth-1:0] addr;
    logic [2:0]               prot;
  } cgn_lite_ax_t;

  typedef struct packed {
    logic [LiteDataWidth-1:0]   data;
    logic [LiteDataWidth/8-1:0] strb;
  } cgn_lite_w_t;

  typedef struct packed {
    logic [LiteDataWidth-1:0] data;
    logic [1:0]               resp;
  } cgn_lite_r_t;

  typedef struct packed {
    cgn_lite_ax_t aw;
    logic         aw_valid;
    cgn_lite_w_t  w;
    logic         w_valid;
    logic         b_ready;
    cgn_lite_ax_t ar;
    logic         ar_valid;
    logic         r_ready;
  } cgn_lite_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    logic [1:0]  b_resp;
    logic        b_valid;
    logic        ar_ready;
    cgn_lite_r_t r;
    logic        r_valid;
  } cgn_lite_rsp_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
