// =============================================================================
// cgn_pkg.sv
// Shared configuration, formats and inter-unit channel types
// =============================================================================

package cgn_pkg;

  // Format constants are shared with software and the testbench, so not every one is used by the RTL
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int unsigned ArrayDim;
    int unsigned SpadBytes;
    int unsigned SpadBanks;
    int unsigned AccDepth;
    int unsigned NumSlots;
    int unsigned MaxLayers;
    int unsigned NumLanes;
    int unsigned MaxBeam;
    int unsigned MaxSamples;
    int unsigned MaxFrames;
    int unsigned RobDepth;
    int unsigned RawAreas;
  } cgn_cfg_t;

  localparam cgn_cfg_t CgnDefaultCfg = '{
    ArrayDim:   64,
    SpadBytes:  1 << 20,
    SpadBanks:  16,
    AccDepth:   512,
    NumSlots:   4,
    MaxLayers:  32,
    NumLanes:   2,
    MaxBeam:    32,
    MaxSamples: 5120,
    MaxFrames:  1024,
    RobDepth:   16,
    RawAreas:   16
  };

  localparam cgn_cfg_t CgnPnrCfg = '{
    ArrayDim:   16,
    SpadBytes:  1 << 16,
    SpadBanks:  16,
    AccDepth:   512,
    NumSlots:   4,
    MaxLayers:  32,
    NumLanes:   2,
    MaxBeam:    32,
    MaxSamples: 5120,
    MaxFrames:  1024,
    RobDepth:   16,
    RawAreas:   2
  };

  // Units synthesized alone take this configuration, so one flag selects the layout build
`ifdef CGN_PNR_BUILD
  localparam cgn_cfg_t CgnBuildCfg = CgnPnrCfg;
`else
  localparam cgn_cfg_t CgnBuildCfg = CgnDefaultCfg;
`endif

  // ---------------------------------------------------------------------------
  // Fixed widths (upper bounds of every legal configuration)
  // ---------------------------------------------------------------------------
  localparam int unsigned CtxWidth      = 4;
  localparam int unsigned SlotWidth     = 2;
  localparam int unsigned LaneWidth     = 1;
  localparam int unsigned LayerWidth    = 5;
  localparam int unsigned SampleWidth   = 13;
  localparam int unsigned FrameWidth    = 11;
  localparam int unsigned BeamWidth     = 6;
  localparam int unsigned SpadAddrWidth = 20;
  localparam int unsigned DramAddrWidth = 40;
  localparam int unsigned BeatsWidth    = 16;
  localparam int unsigned RawAreaWidth  = 4;

  localparam int unsigned BeatBytes      = 32;
  localparam int unsigned RawAreaBytes   = 10240;
  localparam int unsigned Int8AreaBytes  = 6144;
  localparam int unsigned ParamBlockBytes = 8448;
  localparam int unsigned NumClasses     = 5;
  localparam int unsigned LogitWidth     = 16;
  localparam int unsigned LogProbWidth   = 19;

  // Register stages of cgn_vpu_lane, from its accumulator input to its value output
  localparam int unsigned VpuLaneLatency = 6;

  typedef logic [CtxWidth-1:0]      ctx_id_t;
  typedef logic [SlotWidth-1:0]     slot_id_t;
  typedef logic [SampleWidth-1:0]   sample_cnt_t;
  typedef logic [FrameWidth-1:0]    frame_cnt_t;
  typedef logic [SpadAddrWidth-1:0] spad_addr_t;
  typedef logic [DramAddrWidth-1:0] dram_addr_t;

  // ---------------------------------------------------------------------------
  // Statuses and slot states
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    StatusOk    = 3'd0,
    StatusSlot  = 3'd1,
    StatusParam = 3'd2,
    StatusBus   = 3'd3,
    StatusDesc  = 3'd4
  } cgn_status_e;

  typedef enum logic [1:0] {
    SlotEmpty    = 2'd0,
    SlotLoading  = 2'd1,
    SlotValid    = 2'd2,
    SlotRetiring = 2'd3
  } cgn_slot_state_e;

  typedef enum logic [2:0] {
    SlotCmdNone     = 3'd0,
    SlotCmdLoad     = 3'd1,
    SlotCmdVerify   = 3'd2,
    SlotCmdActivate = 3'd3,
    SlotCmdRetire   = 3'd4,
    SlotCmdErase    = 3'd5
  } cgn_slot_cmd_e;

  typedef enum logic [1:0] {
    CmdResultOk      = 2'd0,
    CmdResultRefused = 2'd1,
    CmdResultBusy    = 2'd2,
    CmdResultRange   = 2'd3
  } cgn_cmd_result_e;

  typedef enum logic [2:0] {
    LoadResultNone    = 3'd0,
    LoadResultRunning = 3'd1,
    LoadResultOk      = 3'd2,
    LoadResultBus     = 3'd3,
    LoadResultCrc     = 3'd4,
    LoadResultProgram = 3'd5,
    LoadResultAborted = 3'd6
  } cgn_load_result_e;

  // ---------------------------------------------------------------------------
  // DRAM formats, byte 0 in bits 7:0 of a 256-bit beat
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ModelMagic = 32'h314E_4743;

  typedef struct packed {
    logic [63:0] reserved;
    logic [63:0] result_addr;
    logic [63:0] sample_addr;
    logic [7:0]  flags;
    logic [7:0]  slot;
    logic [15:0] samples;
    logic [31:0] tag;
  } cgn_desc_t;

  typedef struct packed {
    logic [95:0] reserved_hi;
    logic [15:0] mad;
    logic [15:0] median;
    logic [23:0] reserved_lo;
    logic [7:0]  slot;
    logic [15:0] saturations;
    logic [15:0] frames;
    logic [15:0] bases;
    logic [7:0]  flags;
    logic [7:0]  status;
    logic [31:0] tag;
  } cgn_cpl_t;

  localparam int unsigned CplFlagPhase    = 0;
  localparam int unsigned CplFlagFloorHit = 1;

  typedef struct packed {
    logic [63:0] weight_addr;
    logic [31:0] reserved;
    logic [31:0] weight_bytes;
    logic [31:0] weight_crc;
    logic [31:0] prog_crc;
    logic [15:0] input_scale;
    logic [7:0]  array_dim;
    logic [7:0]  layers;
    logic [31:0] magic;
  } cgn_model_hdr_t;

  localparam int unsigned ModelLayerOffset = 32;
  localparam int unsigned ModelQualOffset  = 1056;
  localparam int unsigned ModelQualBytes   = 256;
  localparam int unsigned ModelImageBytes  = 1312;

  localparam int unsigned ResultBaseOffset = 0;
  localparam int unsigned ResultQualOffset = 1024;
  localparam int unsigned ResultMoveOffset = 2048;
  localparam int unsigned ResultAreaBytes  = 2176;

  localparam int unsigned ParamPwOffset    = 0;
  localparam int unsigned ParamTableOffset = 2048;
  localparam int unsigned ParamDwOffset    = 2304;
  localparam int unsigned ParamDwWOffset   = 4352;

  // ---------------------------------------------------------------------------
  // Layer record, one 256-bit program word
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OpConv = 2'd0,
    OpDwpw = 2'd1
  } cgn_op_e;

  typedef enum logic [1:0] {
    ActNone  = 2'd0,
    ActRelu  = 2'd1,
    ActTable = 2'd2
  } cgn_act_e;

  typedef struct packed {
    logic [53:0] reserved;
    logic [31:0] tile_off;
    logic [31:0] param_off;
    logic [19:0] dw_base;
    logic [19:0] res_base;
    logic [19:0] out_base;
    logic [19:0] in_base;
    logic [7:0]  dw_pad;
    logic [3:0]  dw_dilation;
    logic [3:0]  dw_kernel;
    logic [8:0]  cout;
    logic [8:0]  cin;
    logic [7:0]  pad;
    logic [3:0]  dilation;
    logic [2:0]  stride;
    logic [3:0]  kernel;
    logic        residual;
    cgn_act_e    act;
    cgn_op_e     op;
  } cgn_layer_t;

  // ---------------------------------------------------------------------------
  // Slot view, static while a slot is VALID or RETIRING
  // ---------------------------------------------------------------------------
  typedef struct packed {
    cgn_slot_state_e        state;
    logic                   verified;
    logic [LayerWidth:0]    layers;
    logic [15:0]            input_scale;
    dram_addr_t             weight_addr;
    logic [31:0]            weight_bytes;
    sample_cnt_t            max_samples;
  } cgn_slot_info_t;

  // ---------------------------------------------------------------------------
  // Chunk context, snapshot at dispatch and carried with the chunk
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ctx_id_t                 ctx;
    logic [31:0]             tag;
    slot_id_t                slot;
    sample_cnt_t             samples;
    dram_addr_t              sample_addr;
    dram_addr_t              result_addr;
    logic [7:0]              flags;
    logic [BeamWidth-1:0]    beam;
    logic [15:0]             mad_floor;
    logic [15:0]             input_scale;
    logic [RawAreaWidth-1:0] raw_area;
  } cgn_ctx_t;

  typedef struct packed {
    ctx_id_t     ctx;
    logic [15:0] median;
    logic [15:0] mad;
    logic [15:0] saturations;
    logic        floor_hit;
  } cgn_norm_rpt_t;

  typedef struct packed {
    ctx_id_t                ctx;
    cgn_status_e            status;
    logic [FrameWidth-1:0]  bases;
    logic [FrameWidth-1:0]  frames;
  } cgn_lane_done_t;

  typedef struct packed {
    cgn_ctx_t               chunk;
    logic                   bank;
    logic [FrameWidth-1:0]  frames;
  } cgn_lane_start_t;

  typedef struct packed {
    logic [LaneWidth-1:0] lane;
    logic                 bank;
  } cgn_lane_gnt_t;

  // ---------------------------------------------------------------------------
  // DMA client channels
  // ---------------------------------------------------------------------------
  typedef struct packed {
    dram_addr_t            addr;
    logic [BeatsWidth-1:0] beats;
    ctx_id_t               ctx;
  } cgn_dma_req_t;

  typedef struct packed {
    logic [255:0] data;
    logic         last;
    logic         err;
    ctx_id_t      ctx;
  } cgn_dma_rdata_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } cgn_dma_wdata_t;

  typedef struct packed {
    ctx_id_t ctx;
    logic    err;
  } cgn_dma_wrsp_t;

  typedef enum logic [3:0] {
    AxiIdDesc   = 4'd0,
    AxiIdSample = 4'd1,
    AxiIdWeight = 4'd2,
    AxiIdParam  = 4'd3,
    AxiIdLoad   = 4'd4,
    AxiIdResult0 = 4'd8,
    AxiIdResult1 = 4'd9,
    AxiIdCpl    = 4'd10
  } cgn_axi_id_e;

  // ---------------------------------------------------------------------------
  // Compute channels
  // ---------------------------------------------------------------------------
  typedef struct packed {
    spad_addr_t                 base;
    logic signed [21:0]         start;
    logic [15:0]                step;
    logic [9:0]                 count;
    logic [SpadAddrWidth-1:0]   limit;
    logic [8:0]                 width;
  } cgn_win_cmd_t;

  typedef struct packed {
    logic [9:0] count;
    logic       first;
    logic       last;
    ctx_id_t    ctx;
  } cgn_pass_cmd_t;

  typedef struct packed {
    logic [9:0]            count;
    logic [SampleWidth-1:0] t0;
    logic [3:0]            group;
    spad_addr_t            out_base;
    spad_addr_t            res_base;
    logic [8:0]            cout;
    cgn_act_e              act;
    logic                  residual;
    logic                  final_layer;
    logic                  layer_end;
    logic                  pbuf;
    logic [LaneWidth-1:0]  lane;
    logic                  bank;
    ctx_id_t               ctx;
  } cgn_post_cmd_t;

  typedef struct packed {
    logic    pbuf;
    ctx_id_t ctx;
  } cgn_param_cmd_t;

  typedef struct packed {
    spad_addr_t             in_base;
    spad_addr_t             out_base;
    logic [8:0]             channels;
    logic [3:0]             kernel;
    logic [3:0]             dilation;
    logic [7:0]             pad;
    logic [SampleWidth-1:0] t_len;
    logic [SampleWidth-1:0] t0;
    logic [9:0]             count;
    logic [3:0]             group;
    logic                   pbuf;
    ctx_id_t                ctx;
  } cgn_dw_cmd_t;

  // ---------------------------------------------------------------------------
  // Register-side events
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    EvtCompletion = 0,
    EvtErrorCpl   = 1,
    EvtFatal      = 2,
    EvtSlotDone   = 3,
    EvtSlotRefuse = 4,
    EvtSlotEmpty  = 5,
    EvtCount      = 6
  } cgn_event_e;

  /* verilator lint_on UNUSEDPARAM */

endpackage
