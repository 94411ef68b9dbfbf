// =============================================================================
// cgn_mxu_acc.sv
// Accumulator and output buffer for one lane group
// =============================================================================

module cgn_mxu_acc
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg       = CgnBuildCfg,
  parameter int unsigned Lanes     = 4,
  parameter int unsigned PsumWidth = $clog2(Cfg.ArrayDim) + 16,
  parameter int unsigned OutDepth  = 2 * Cfg.ArrayDim + 16
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            tag_valid_i,
  input  logic                            tag_first_i,
  input  logic                            tag_last_i,
  input  logic [$clog2(Cfg.AccDepth)-1:0] tag_addr_i,
  input  logic [     Lanes*PsumWidth-1:0] psum_i,
  input  logic                            sum_ready_i,
  output logic                            sum_valid_o,
  output logic [            Lanes*32-1:0] sum_o,
  output logic                            write_valid_o,
  output logic [  $clog2(OutDepth+1)-1:0] count_o
);

  localparam int unsigned SumWidth = Lanes * 32;
  localparam int unsigned AccDepth = Cfg.AccDepth;
  localparam int unsigned AccAddrWidth = $clog2(AccDepth);
  localparam int unsigned OutPtrWidth = $clog2(OutDepth);
  localparam int unsigned OutCntWidth = $clog2(OutDepth + 1);

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic [AccAddrWidth-1:0] addr;
  } step_tag_t;

  // ---------------------------------------------------------------------------
  // Accumulator: read, add, write
  // ---------------------------------------------------------------------------
  step_tag_t                    read_tag_q;
  step_tag_t                    add_tag_q;
  logic                         write_valid_q;
  logic                         write_last_q;
  logic      [AccAddrWidth-1:0] write_addr_q;
  logic                         add_fwd_write_q;
  logic                         add_fwd_old_q;
  logic      [    SumWidth-1:0] acc_rdata;
  logic      [    SumWidth-1:0] acc_prev;
  logic      [    SumWidth-1:0] acc_sum;
  logic      [    SumWidth-1:0] write_sum_q;
  logic      [    SumWidth-1:0] old_sum_q;
  logic                         fwd_write;
  logic                         fwd_old;
  logic                         acc_write;
  logic                         out_push;

  // A read in the cycle of the write to the same row returns the old word,
  // and the row in the add stage is not written yet, so both are forwarded.
  assign fwd_write = add_tag_q.valid && !add_tag_q.last && (add_tag_q.addr == read_tag_q.addr);
  assign fwd_old   = write_valid_q && !write_last_q && (write_addr_q == read_tag_q.addr);

  assign acc_write = write_valid_q && !write_last_q;
  assign out_push  = write_valid_q && write_last_q;

  cgn_ram_1r1w #(
    .Width(SumWidth),
    .Depth(AccDepth)
  ) u_acc_ram (
    .clk_i    (clk_i),
    .rd_en_i  (read_tag_q.valid && !read_tag_q.first),
    .rd_addr_i(read_tag_q.addr),
    .rd_data_o(acc_rdata),
    .wr_en_i  (acc_write),
    .wr_addr_i(write_addr_q),
    .wr_data_i(write_sum_q)
  );

  // Every lane group holds its own copy of these registers, so the address
  // and enable of a RAM bank never fan out across the whole array width. The
  // keep attribute stops synthesis from merging the copies back into one.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q      <= '0;
      add_tag_q       <= '0;
      write_valid_q   <= 1'b0;
      write_last_q    <= 1'b0;
      write_addr_q    <= '0;
      add_fwd_write_q <= 1'b0;
      add_fwd_old_q   <= 1'b0;
    end else begin
      read_tag_q <= '{
        valid: tag_valid_i,
        first: tag_first_i,
        last: tag_last_i,
        addr: tag_addr_i
      };
      add_tag_q       <= read_tag_q;
      write_valid_q   <= add_tag_q.valid;
      write_last_q    <= add_tag_q.last;
      write_addr_q    <= add_tag_q.addr;
      add_fwd_write_q <= fwd_write;
      add_fwd_old_q   <= fwd_old;
    end
  end

  always_comb begin
    if (add_tag_q.first) begin
      acc_prev = '0;
    end else if (add_fwd_write_q) begin
      acc_prev = write_sum_q;
    end else if (add_fwd_old_q) begin
      acc_prev = old_sum_q;
    end else begin
      acc_prev = acc_rdata;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_add
    logic signed [PsumWidth-1:0] partial;

    assign partial              = psum_i[PsumWidth*lane+:PsumWidth];
    assign acc_sum[32*lane+:32] = acc_prev[32*lane+:32] + 32'(partial);
  end

  always_ff @(posedge clk_i) begin
    write_sum_q <= acc_sum;
    old_sum_q   <= write_sum_q;
  end

  assign write_valid_o = write_valid_q;

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  logic [OutPtrWidth-1:0] out_wr_ptr_q;
  logic [OutPtrWidth-1:0] out_rd_ptr_q;
  logic [OutCntWidth-1:0] out_count_q;
  logic                   out_shown_q;
  logic                   out_read;

  function automatic logic [OutPtrWidth-1:0] next_out_ptr(logic [OutPtrWidth-1:0] ptr);
    if (ptr == OutPtrWidth'(OutDepth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  assign out_read = (out_count_q != '0) && (!out_shown_q || sum_ready_i);

  cgn_ram_1r1w #(
    .Width(SumWidth),
    .Depth(OutDepth)
  ) u_out_ram (
    .clk_i    (clk_i),
    .rd_en_i  (out_read),
    .rd_addr_i(out_rd_ptr_q),
    .rd_data_o(sum_o),
    .wr_en_i  (out_push),
    .wr_addr_i(out_wr_ptr_q),
    .wr_data_i(write_sum_q)
  );

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
      out_count_q  <= '0;
      out_shown_q  <= 1'b0;
    end else begin
      if (out_push) begin
        out_wr_ptr_q <= next_out_ptr(out_wr_ptr_q);
      end
      if (out_read) begin
        out_rd_ptr_q <= next_out_ptr(out_rd_ptr_q);
      end
      case ({
        out_push, out_read
      })
        2'b10:   out_count_q <= out_count_q + 1'b1;
        2'b01:   out_count_q <= out_count_q - 1'b1;
        default: out_count_q <= out_count_q;
      endcase
      if (out_read) begin
        out_shown_q <= 1'b1;
      end else if (out_shown_q && sum_ready_i) begin
        out_shown_q <= 1'b0;
      end
    end
  end

  assign sum_valid_o = out_shown_q;
  assign count_o     = out_count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (AccDepth == (1 << AccAddrWidth))
    else $fatal(1, "cgn_mxu_acc accumulator depth must be a power of two");
  end

  a_out_bound :
  assert property (@(posedge clk_i) !rst_ni || (out_count_q <= OutCntWidth'(OutDepth)));

  a_out_not_full_on_push :
  assert property (@(posedge clk_i)
    !rst_ni || !out_push || (out_count_q < OutCntWidth'(OutDepth)) || out_read);

  a_sum_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid_o && !sum_ready_i |=> sum_valid_o && $stable(
    sum_o
  ));
`endif

endmodule
