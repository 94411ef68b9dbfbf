// =============================================================================
// cgn_vpu_dw_fetch.sv
// Depthwise input reads and step unpacking
// =============================================================================

module cgn_vpu_dw_fetch
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  start_i,
  input  spad_addr_t                            first_word_i,
  input  spad_addr_t                            word_stride_i,
  input  logic       [                    15:0] words_i,
  input  logic       [                    15:0] steps_i,
  input  logic       [$clog2(Cfg.ArrayDim)-1:0] first_byte_i,
  input  logic       [  $clog2(Cfg.ArrayDim):0] step_bytes_i,
  output logic                                  read_valid_o,
  output spad_addr_t                            read_addr_o,
  input  logic                                  read_take_i,
  input  logic                                  rsp_valid_i,
  input  logic       [      Cfg.ArrayDim*8-1:0] rsp_rdata_i,
  output logic                                  step_valid_o,
  input  logic                                  step_ready_i,
  output logic       [      Cfg.ArrayDim*8-1:0] step_data_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned VecWidth = Dim * 8;
  localparam int unsigned ByteWidth = $clog2(Dim);
  // Sixteen words of sixteen lanes are 2,048 bits, which the RAM wrapper keeps
  // in flops, so narrow arrays get a queue deep enough for regfile macros
  localparam int unsigned QueueDepth = (Dim > 16) ? 16 : 64;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);

  // ---------------------------------------------------------------------------
  // Word reads, limited by room in the word queue
  // ---------------------------------------------------------------------------
  logic       [          15:0] words_left_q;
  spad_addr_t                  read_addr_q;
  spad_addr_t                  stride_q;
  logic       [CountWidth-1:0] held_q;
  logic                        word_pop;

  assign read_valid_o = (words_left_q != '0) && (held_q != CountWidth'(QueueDepth));
  assign read_addr_o  = read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_left_q <= '0;
      read_addr_q  <= '0;
      stride_q     <= '0;
    end else if (start_i) begin
      words_left_q <= words_i;
      read_addr_q  <= first_word_i;
      stride_q     <= word_stride_i;
    end else if (read_take_i) begin
      words_left_q <= words_left_q - 1'b1;
      read_addr_q  <= read_addr_q + stride_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountWidth'(read_take_i) - CountWidth'(word_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Word queue
  // ---------------------------------------------------------------------------
  logic                head_valid;
  logic [VecWidth-1:0] head_data;

  cgn_vpu_queue #(
    .Width(VecWidth),
    .Depth(QueueDepth)
  ) u_words (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rsp_valid_i),
    // verilator lint_off PINCONNECTEMPTY
    // Reads are issued only with room for their words
    .in_ready_o (),
    .count_o    (),
    // verilator lint_on PINCONNECTEMPTY
    .in_data_i  (rsp_rdata_i),
    .out_valid_o(head_valid),
    .out_ready_i(word_pop),
    .out_data_o (head_data)
  );

  // ---------------------------------------------------------------------------
  // Unpacking, one step per cycle
  // ---------------------------------------------------------------------------
  // A packed step may straddle the current word and the queue head. Wide
  // inputs use a step width of one word, so every step reloads the current word.
  logic [ VecWidth-1:0] current_q;
  logic                 current_valid_q;
  logic [ByteWidth-1:0] byte_q;
  logic [  ByteWidth:0] step_bytes_q;
  logic [         15:0] steps_left_q;
  logic [  ByteWidth:0] next_byte;
  logic                 straddle;
  logic                 step_go;
  logic                 word_done;
  logic                 load;

  assign next_byte    = {1'b0, byte_q} + step_bytes_q;
  assign straddle     = next_byte > (ByteWidth + 1)'(Dim);
  assign step_valid_o = (steps_left_q != '0) && current_valid_q && (!straddle || head_valid);
  assign step_go      = step_valid_o && step_ready_i;
  assign word_done    = step_go && (next_byte >= (ByteWidth + 1)'(Dim));
  assign load         = head_valid && (!current_valid_q || word_done);
  assign word_pop     = load;
  assign step_data_o  = VecWidth'({head_data, current_q} >> {byte_q, 3'b000});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      byte_q          <= '0;
      step_bytes_q    <= '0;
      steps_left_q    <= '0;
    end else if (start_i) begin
      current_valid_q <= 1'b0;
      byte_q          <= first_byte_i;
      step_bytes_q    <= step_bytes_i;
      steps_left_q    <= steps_i;
    end else begin
      if (load) begin
        current_valid_q <= 1'b1;
      end else if (word_done) begin
        current_valid_q <= 1'b0;
      end
      if (step_go) begin
        byte_q       <= ByteWidth'(next_byte);
        steps_left_q <= steps_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      current_q <= head_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= CountWidth'(QueueDepth));

  a_no_stray_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (held_q == '0));

  a_step_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (step_bytes_i != '0) && (step_bytes_i <= (ByteWidth + 1)'(Dim)));
`endif

endmodule
