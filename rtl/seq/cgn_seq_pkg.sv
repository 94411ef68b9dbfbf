// =============================================================================
// cgn_seq_pkg.sv
// Layer sequencer internal types
// =============================================================================

package cgn_seq_pkg;

  import cgn_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned StepWidth = SampleWidth;
  localparam int unsigned CountWidth = 10;
  localparam int unsigned ChanWidth = 9;
  localparam int unsigned RowBytesWidth = 10;
  localparam int unsigned OffsetWidth = 22;
  localparam int unsigned StrideWidth = 16;
  localparam int unsigned GroupWidth = 5;
  localparam int unsigned TapGroupWidth = 4;
  localparam int unsigned WinWidthWidth = 9;
  localparam int unsigned LayerCntWidth = LayerWidth + 1;
  localparam int unsigned DwCntWidth = 16;
  localparam int unsigned PostIdxWidth = 16;
  localparam int unsigned LayerSeqWidth = 8;

  // Progress counters run across chunks and wrap, so needs are compared by
  // the sign of the difference
  function automatic logic post_reached(input logic [PostIdxWidth-1:0] count,
                                        input logic [PostIdxWidth-1:0] need);
    logic [PostIdxWidth-1:0] diff;
    diff = count - need;
    return !diff[PostIdxWidth-1];
  endfunction

  function automatic logic dw_reached(input logic [DwCntWidth-1:0] count,
                                      input logic [DwCntWidth-1:0] need);
    logic [DwCntWidth-1:0] diff;
    diff = count - need;
    return !diff[DwCntWidth-1];
  endfunction

  function automatic logic seq_reached(input logic [LayerSeqWidth-1:0] count,
                                       input logic [LayerSeqWidth-1:0] need);
    logic [LayerSeqWidth-1:0] diff;
    diff = count - need;
    return !diff[LayerSeqWidth-1];
  endfunction

  typedef logic signed [OffsetWidth-1:0] offset_t;

  // Array counter class, one flag per counter pair. A layer of kernel 1 and
  // stride above 1 counts in both.
  typedef struct packed {
    logic pointwise;
    logic strided;
  } cgn_perf_class_t;

  // Reach of the depthwise input past the end of a block, in blocks of the
  // previous layer's output
  typedef enum logic [1:0] {
    HaloNone = 2'd0,
    HaloNext = 2'd1,
    HaloAll  = 2'd2
  } cgn_halo_e;

  // ---------------------------------------------------------------------------
  // Layer geometry, computed once per layer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ctx_id_t                  ctx;
    logic [LayerWidth-1:0]    layer;
    logic [LayerSeqWidth-1:0] seq;
    logic                     final_layer;
    logic                     dwpw;
    cgn_perf_class_t          perf_class;
    spad_addr_t               in_base;
    spad_addr_t               dw_in_base;
    spad_addr_t               half_bytes;
    spad_addr_t               out_base;
    spad_addr_t               res_base;
    logic [ChanWidth-1:0]     cout;
    cgn_act_e                 act;
    logic                     residual;
    logic [StepWidth-1:0]     t_out;
    logic [CountWidth-1:0]    blk_len;
    logic [StepWidth-1:0]     blk_last;
    logic [GroupWidth-1:0]    og_last;
    logic [GroupWidth-1:0]    cg_last;
    logic [TapGroupWidth-1:0] jg_last;
    offset_t                  blk_base;
    offset_t                  blk_stride;
    offset_t                  tap_stride;
    logic [StrideWidth-1:0]   step;
    spad_addr_t               limit;
    spad_addr_t               limit_last;
    logic [WinWidthWidth-1:0] width_full;
    logic [WinWidthWidth-1:0] width_last;
    dram_addr_t               tile_base;
    logic [StepWidth-1:0]     t_in;
    logic [ChanWidth-1:0]     cin;
    logic [3:0]               dw_kernel;
    logic [3:0]               dw_dilation;
    logic [7:0]               dw_pad;
    cgn_halo_e                halo;
    logic                     in_fixed;
    logic                     in_held;
    logic [StepWidth-1:0]     in_blk;
    logic [PostIdxWidth-1:0]  post_base;
    logic [PostIdxWidth-1:0]  first_need;
    logic [PostIdxWidth-1:0]  in_need;
    logic [PostIdxWidth-1:0]  half_need_even;
    logic [PostIdxWidth-1:0]  half_need_odd;
  } cgn_seq_layer_t;

  typedef struct packed {
    dram_addr_t               addr;
    logic [LayerSeqWidth-1:0] seq;
    ctx_id_t                  ctx;
  } cgn_seq_param_t;

  // ---------------------------------------------------------------------------
  // Command queue entries
  // ---------------------------------------------------------------------------
  // A gated window is the first of a convolution layer, which waits until
  // post_need posts have landed (the chunk input for layer 0), or the first
  // of a channel group of a pointwise block, which waits until dw_need
  // depthwise commands have.
  typedef struct packed {
    cgn_win_cmd_t            cmd;
    logic                    gate;
    logic                    input_gate;
    logic                    post_gate;
    logic                    dw_gate;
    logic [PostIdxWidth-1:0] post_need;
    logic [DwCntWidth-1:0]   dw_need;
  } cgn_seq_win_t;

  typedef struct packed {
    cgn_pass_cmd_t   cmd;
    cgn_perf_class_t perf_class;
  } cgn_seq_pass_t;

  // The first post of a layer also waits until post_need posts have landed
  typedef struct packed {
    cgn_post_cmd_t            cmd;
    logic [LayerSeqWidth-1:0] seq;
    logic                     first_layer;
    logic                     gate;
    logic [PostIdxWidth-1:0]  post_need;
  } cgn_seq_post_t;

  // A depthwise command waits until need posts have landed in the
  // scratchpad, and in layer 0 also for the chunk input.
  typedef struct packed {
    cgn_dw_cmd_t              cmd;
    logic [PostIdxWidth-1:0]  need;
    logic                     input_gate;
    logic [LayerSeqWidth-1:0] seq;
  } cgn_seq_dw_t;

endpackage
