// =============================================================================
// cgn_mtab_crc.sv
// Pipelined CRC-32 over 32-byte beats
// =============================================================================

module cgn_mtab_crc (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         init_i,
  input  logic         in_valid_i,
  input  logic [255:0] in_data_i,
  output logic         busy_o,
  output logic [ 31:0] crc_o
);

  localparam int unsigned CrcWidth = 32;
  localparam int unsigned DataWidth = 256;
  localparam int unsigned DepWidth = CrcWidth + DataWidth;

  localparam logic [CrcWidth-1:0] Poly = 32'hEDB8_8320;

  typedef logic [CrcWidth-1:0][DepWidth-1:0] dep_matrix_t;

  // Bit-serial reflected CRC run symbolically over one beat. Row i lists the
  // state bits [31:0] and data bits [287:32] that feed state bit i afterwards.
  function automatic dep_matrix_t crc_deps();
    dep_matrix_t                state;
    logic        [DepWidth-1:0] feedback;
    for (int i = 0; i < CrcWidth; i++) begin
      state[i] = DepWidth'(1) << i;
    end
    for (int b = 0; b < DataWidth; b++) begin
      feedback = state[0];
      feedback[CrcWidth+b] = ~feedback[CrcWidth+b];
      for (int i = 0; i < CrcWidth - 1; i++) begin
        state[i] = state[i+1] ^ (Poly[i] ? feedback : '0);
      end
      state[CrcWidth-1] = Poly[CrcWidth-1] ? feedback : '0;
    end
    return state;
  endfunction

  localparam dep_matrix_t Deps = crc_deps();

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                 beat_valid_q;
  logic [DataWidth-1:0] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      beat_q <= in_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Data contribution
  // ---------------------------------------------------------------------------
  logic                contrib_valid_q;
  logic [CrcWidth-1:0] contrib_d;
  logic [CrcWidth-1:0] contrib_q;

  always_comb begin
    for (int i = 0; i < CrcWidth; i++) begin
      contrib_d[i] = ^(Deps[i][DepWidth-1:CrcWidth] & beat_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contrib_valid_q <= 1'b0;
    end else begin
      contrib_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      contrib_q <= contrib_d;
    end
  end

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  logic [CrcWidth-1:0] crc_q;
  logic [CrcWidth-1:0] crc_d;

  always_comb begin
    for (int i = 0; i < CrcWidth; i++) begin
      crc_d[i] = ^(Deps[i][CrcWidth-1:0] & crc_q) ^ contrib_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
    end else if (init_i) begin
      crc_q <= '1;
    end else if (contrib_valid_q) begin
      crc_q <= crc_d;
    end
  end

  assign busy_o = beat_valid_q || contrib_valid_q;
  assign crc_o  = ~crc_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_init_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> !busy_o && !in_valid_i);
`endif

endmodule
