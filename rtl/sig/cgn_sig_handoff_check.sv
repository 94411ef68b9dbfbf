// =============================================================================
// cgn_sig_handoff_check.sv
// INT8 writes complete before the chunk hand-off
// =============================================================================

`ifndef SYNTHESIS
module cgn_sig_handoff_check
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        in_valid_i,
  input  logic        in_ready_i,
  input  sample_cnt_t in_samples_i,
  input  logic        sp_req_valid_i,
  input  logic        sp_req_ready_i,
  input  logic        sp_req_we_i,
  input  spad_addr_t  sp_req_addr_i,
  output logic        stalled_handoff_o
);

  localparam int unsigned Int8BaseWord = (Cfg.SpadBytes - Int8AreaBytes) / Cfg.ArrayDim;
  localparam int unsigned WordsWidth   = SampleWidth + 1;

  // ---------------------------------------------------------------------------
  // INT8 words accepted since the last hand-off
  // ---------------------------------------------------------------------------
  logic                  handoff;
  logic                  int8_write;
  logic                  int8_accept;
  logic                  int8_stall;
  logic [WordsWidth-1:0] chunk_words;
  logic [WordsWidth-1:0] int8_words_q;
  logic                  int8_stalled_q;

  assign handoff     = in_valid_i && in_ready_i;
  assign int8_write  = sp_req_valid_i && sp_req_we_i && (sp_req_addr_i >= spad_addr_t'(Int8BaseWord));
  assign int8_accept = int8_write && sp_req_ready_i;
  assign int8_stall  = int8_write && !sp_req_ready_i;
  assign chunk_words = (WordsWidth'(in_samples_i) + WordsWidth'(Cfg.ArrayDim - 1))
      >> $clog2(Cfg.ArrayDim);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int8_words_q   <= '0;
      int8_stalled_q <= 1'b0;
    end else if (handoff) begin
      int8_words_q   <= WordsWidth'(int8_accept);
      int8_stalled_q <= int8_stall;
    end else begin
      int8_words_q   <= int8_words_q + WordsWidth'(int8_accept);
      int8_stalled_q <= int8_stalled_q || int8_stall;
    end
  end

  assign stalled_handoff_o = handoff && int8_stalled_q;

  // ---------------------------------------------------------------------------
  // Assertion
  // ---------------------------------------------------------------------------
  // cgn_seq counts a chunk's input as landed at the first empty scratchpad
  // write buffer after the hand-off, so every INT8 word of the chunk, the
  // last partial one included, must be accepted by then.
  a_sig_handoff_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handoff |-> int8_words_q == chunk_words && !int8_write);

endmodule
`endif
