// =============================================================================
// cgn_tb_dump_mon.sv
// Sum stream and post command dump per chunk
// =============================================================================
//
// Dump layout, read by dv/py/check_conv.py and dv/py/beam_check.py. The dump
// root is given by +dump=<dir>; every dumped chunk has its own directory
// <dir>/chunk<tag as 8 hex digits>/, which also receives the model's own files
// (cgn_model_dump) and the testbench's chunk.txt. All numbers are decimal.
//
//   posts.txt  one line per post command accepted by cgn_vpu:
//              layer t0 count group cout act residual final_layer layer_end
//   sums.txt   one line per sum vector accepted by cgn_vpu, paired with the
//              post commands in order:
//              layer group t s_0 s_1 ... s_(A-1)
//              s_c is the signed 32-bit sum of lane c, which is output channel
//              group*A + c at output step t of program layer `layer`.
//   chunk.txt  "key value" lines: tag, slot, samples, beam, mad_floor,
//              array_dim, status, frames, nbases, and "bases <ACGT string>"
//              read back from the result area.
//
// `layer` counts the post commands with layer_end seen for the chunk, so it is
// the index of the layer record (a DWPW record is one layer; its sums are the
// pointwise sums).

// Monitors look at a few fields of the wide channel structs.
// verilator lint_off UNUSEDSIGNAL
module cgn_tb_dump_mon
  import cgn_pkg::*;
  import cgn_tb_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                chunk_valid_i,
    input logic                                chunk_ready_i,
    input cgn_ctx_t                            chunk_i,
    input logic                                post_valid_i,
    input logic                                post_ready_i,
    input cgn_post_cmd_t                       post_i,
    input logic                                sum_valid_i,
    input logic                                sum_ready_i,
    input logic          [Cfg.ArrayDim*32-1:0] sum_i
);

  localparam int unsigned NumCtx = 1 << CtxWidth;
  localparam int unsigned Lanes = Cfg.ArrayDim;
  localparam int unsigned SumWidth = Cfg.ArrayDim * 32;

  typedef struct {
    cgn_post_cmd_t cmd;
    int unsigned   layer;
    int unsigned   used;
  } post_rec_t;

  post_rec_t                  posts      [     $];
  logic        [SumWidth-1:0] sums       [     $];
  int unsigned                layer_count[NumCtx];
  int                         sum_fd     [NumCtx];
  int                         post_fd    [NumCtx];

  function automatic void close_ctx(int unsigned ctx);
    if (sum_fd[ctx] != 0) $fclose(sum_fd[ctx]);
    if (post_fd[ctx] != 0) $fclose(post_fd[ctx]);
    sum_fd[ctx]  = 0;
    post_fd[ctx] = 0;
  endfunction

  function automatic void open_ctx(cgn_ctx_t chunk);
    string dir;
    close_ctx(32'(chunk.ctx));
    layer_count[chunk.ctx] = 0;
    if (dump_dir == "" || !dump_tag.exists(chunk.tag) || !dump_tag[chunk.tag]) return;
    dir = $sformatf("%s/chunk%08h", dump_dir, chunk.tag);
    void'($system({"mkdir -p ", dir}));
    sum_fd[chunk.ctx]  = $fopen({dir, "/sums.txt"}, "w");
    post_fd[chunk.ctx] = $fopen({dir, "/posts.txt"}, "w");
  endfunction

  function automatic void write_sum(post_rec_t rec, logic [SumWidth-1:0] vector);
    int fd = sum_fd[rec.cmd.ctx];
    if (fd == 0) return;
    $fwrite(fd, "%0d %0d %0d", rec.layer, rec.cmd.group, 32'(rec.cmd.t0) + rec.used);
    for (int unsigned c = 0; c < Lanes; c++) begin
      $fwrite(fd, " %0d", $signed(vector[32*c+:32]));
    end
    $fwrite(fd, "\n");
  endfunction

  // ---------------------------------------------------------------------------
  // Pairing of sums with post commands
  // ---------------------------------------------------------------------------
  initial begin
    foreach (sum_fd[c]) sum_fd[c] = 0;
    foreach (post_fd[c]) post_fd[c] = 0;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        posts.delete();
        sums.delete();
        for (int unsigned c = 0; c < NumCtx; c++) close_ctx(c);
      end else begin
        if (chunk_valid_i && chunk_ready_i) open_ctx(chunk_i);

        if (post_valid_i && post_ready_i) begin
          post_rec_t rec;
          rec.cmd   = post_i;
          rec.layer = layer_count[post_i.ctx];
          rec.used  = 0;
          if (post_i.layer_end) layer_count[post_i.ctx]++;
          if (post_fd[post_i.ctx] != 0) begin
            $fdisplay(post_fd[post_i.ctx], "%0d %0d %0d %0d %0d %0d %0d %0d %0d", rec.layer,
                      post_i.t0, post_i.count, post_i.group, post_i.cout, post_i.act,
                      post_i.residual, post_i.final_layer, post_i.layer_end);
          end
          posts.push_back(rec);
        end

        if (sum_valid_i && sum_ready_i) begin
          sums.push_back(sum_i);
          sum_vectors++;
        end

        while (posts.size() > 0 && (sums.size() > 0 || posts[0].used == 32'(posts[0].cmd.count))) begin
          if (posts[0].used < 32'(posts[0].cmd.count)) begin
            write_sum(posts[0], sums.pop_front());
            posts[0].used++;
          end
          if (posts[0].used == 32'(posts[0].cmd.count)) begin
            if (posts[0].cmd.final_layer && posts[0].cmd.layer_end)
              close_ctx(32'(posts[0].cmd.ctx));
            void'(posts.pop_front());
          end
        end
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
