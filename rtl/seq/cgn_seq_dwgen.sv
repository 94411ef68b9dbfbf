// =============================================================================
// cgn_seq_dwgen.sv
// Depthwise command loop for DWPW layers
// =============================================================================

module cgn_seq_dwgen
  import cgn_pkg::*;
  import cgn_seq_pkg::*;
#(
  parameter int unsigned CmdDepth = 4
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           lay_valid_i,
  input  cgn_seq_layer_t lay_i,
  output logic           lay_ready_o,
  output logic           busy_o,
  output logic           dw_valid_o,
  output cgn_seq_dw_t    dw_o,
  input  logic           dw_ready_i
);

  typedef enum logic {
    DwIdle,
    DwRun
  } dw_state_e;

  dw_state_e                         state_q;
  // Only the depthwise fields of the layer are read here
  /* verilator lint_off UNUSEDSIGNAL */
  cgn_seq_layer_t                    lay_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [   StepWidth-1:0] blk_q;
  logic           [  GroupWidth-1:0] cg_q;
  logic           [   StepWidth-1:0] t0_q;
  logic           [   StepWidth-1:0] left_q;
  logic           [   StepWidth-1:0] in_blk_q;
  logic           [PostIdxWidth-1:0] in_base_q;
  logic           [PostIdxWidth-1:0] in_cur_q;
  logic           [PostIdxWidth-1:0] half_q;

  logic                              last_cg;
  logic                              last_blk;
  logic                              in_step;
  logic           [PostIdxWidth-1:0] in_base_next;
  logic                              in_ready;
  logic                              advance;
  logic                              load;
  cgn_seq_dw_t                       entry;

  // Loop ends
  assign last_cg      = (cg_q == lay_q.cg_last);
  assign last_blk     = (blk_q == lay_q.blk_last);
  assign advance      = (state_q == DwRun) && in_ready;
  assign load         = (state_q == DwIdle) && lay_valid_i;

  // The input block of the previous layer moves on with every block unless
  // the halo already reaches its last block.
  assign in_step      = !lay_q.in_held && (lay_q.halo != HaloAll) && (in_blk_q != lay_q.blk_last);
  assign in_base_next = in_step ? in_base_q + PostIdxWidth'(lay_q.cg_last) + 1'b1 : in_base_q;

  // ---------------------------------------------------------------------------
  // Block and channel group loop
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DwIdle;
      blk_q   <= '0;
      cg_q    <= '0;
    end else if (load) begin
      state_q <= DwRun;
      blk_q   <= '0;
      cg_q    <= '0;
    end else if (advance) begin
      if (!last_cg) begin
        cg_q <= cg_q + 1'b1;
      end else begin
        cg_q <= '0;
        if (!last_blk) begin
          blk_q <= blk_q + 1'b1;
        end else begin
          state_q <= DwIdle;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      lay_q  <= lay_i;
      t0_q   <= '0;
      left_q <= lay_i.t_out;
    end else if (advance && last_cg) begin
      t0_q   <= t0_q + StepWidth'(lay_q.blk_len);
      left_q <= left_q - StepWidth'(lay_q.blk_len);
    end
  end

  // ---------------------------------------------------------------------------
  // Posts that must land before a command
  // ---------------------------------------------------------------------------
  // Group g of block b reads output group g of the previous layer up to the
  // block that holds its halo, and writes half b & 1, whose last readers are
  // the pointwise passes of block b - 2 or of the previous layer. A layer that
  // does not read the previous output in place holds its need at the whole
  // previous layer.
  always_ff @(posedge clk_i) begin
    if (load) begin
      in_blk_q  <= lay_i.in_blk;
      in_base_q <= lay_i.in_need;
      in_cur_q  <= lay_i.in_need;
      half_q    <= lay_i.half_need_even;
    end else if (advance) begin
      if (!last_cg) begin
        in_cur_q <= lay_q.in_held ? in_cur_q : in_cur_q + 1'b1;
      end else begin
        in_blk_q  <= in_step ? in_blk_q + 1'b1 : in_blk_q;
        in_base_q <= in_base_next;
        in_cur_q  <= in_base_next;
        if (blk_q == '0) begin
          half_q <= lay_q.half_need_odd;
        end else if (blk_q == StepWidth'(1)) begin
          half_q <= lay_q.post_base + PostIdxWidth'(lay_q.og_last) + 1'b1;
        end else begin
          half_q <= half_q + PostIdxWidth'(lay_q.og_last) + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command entry
  // ---------------------------------------------------------------------------
  always_comb begin
    entry              = '0;
    entry.cmd.in_base  = lay_q.dw_in_base;
    entry.cmd.out_base = blk_q[0] ? lay_q.in_base + lay_q.half_bytes : lay_q.in_base;
    entry.cmd.channels = lay_q.cin;
    entry.cmd.kernel   = lay_q.dw_kernel;
    entry.cmd.dilation = lay_q.dw_dilation;
    entry.cmd.pad      = lay_q.dw_pad;
    entry.cmd.t_len    = lay_q.t_in;
    entry.cmd.t0       = t0_q;
    entry.cmd.count    = (left_q < StepWidth'(lay_q.blk_len)) ? CountWidth'(left_q) : lay_q.blk_len;
    entry.cmd.group    = 4'(cg_q);
    entry.cmd.pbuf     = lay_q.seq[0];
    entry.cmd.ctx      = lay_q.ctx;
    entry.need         = post_reached(in_cur_q, half_q) ? in_cur_q : half_q;
    entry.input_gate   = lay_q.in_fixed;
    entry.seq          = lay_q.seq;
  end

  cgn_fifo #(
    .T    (cgn_seq_dw_t),
    .Depth(CmdDepth)
  ) u_dw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (advance),
    .in_ready_o (in_ready),
    .in_data_i  (entry),
    .out_valid_o(dw_valid_o),
    .out_ready_i(dw_ready_i),
    .out_data_o (dw_o),
    // Occupancy is unused, the queue only needs its full flag
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign lay_ready_o = (state_q == DwIdle);
  assign busy_o      = (state_q != DwIdle) || dw_valid_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_dwpw_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> lay_i.dwpw);

  a_dw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dw_valid_o && !dw_ready_i |=> dw_valid_o && $stable(
      dw_o
  ));

  a_count_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance |-> entry.cmd.count != '0);
`endif

endmodule
