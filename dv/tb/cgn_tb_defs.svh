// =============================================================================
// cgn_tb_defs.svh
// Testbench register offsets, address plan and shared logs
// =============================================================================

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------
localparam int unsigned RegId = 'h000;
localparam int unsigned RegCfgArray = 'h004;
localparam int unsigned RegCfgSpad = 'h008;
localparam int unsigned RegCfgLimits = 'h00C;
localparam int unsigned RegCfgChunk = 'h010;
localparam int unsigned RegCtrl = 'h014;
localparam int unsigned RegStatus = 'h018;
localparam int unsigned RegCqErrIndex = 'h01C;
localparam int unsigned RegEvents = 'h020;
localparam int unsigned RegEventEn = 'h024;
localparam int unsigned RegCounterClear = 'h028;
localparam int unsigned RegSqBaseLo = 'h030;
localparam int unsigned RegSqBaseHi = 'h034;
localparam int unsigned RegSqSize = 'h038;
localparam int unsigned RegSqTail = 'h03C;
localparam int unsigned RegSqHead = 'h040;
localparam int unsigned RegCqBaseLo = 'h050;
localparam int unsigned RegCqBaseHi = 'h054;
localparam int unsigned RegCqSize = 'h058;
localparam int unsigned RegCqHead = 'h05C;
localparam int unsigned RegCqTail = 'h060;
localparam int unsigned RegSlotCmd = 'h070;
localparam int unsigned RegSlotCmdResult = 'h074;
localparam int unsigned RegSlotModelLo = 'h078;
localparam int unsigned RegSlotModelHi = 'h07C;
localparam int unsigned RegSlotStatus = 'h080;
localparam int unsigned RegBeamWidth = 'h0A0;
localparam int unsigned RegMadFloor = 'h0A4;
localparam int unsigned RegCommit = 'h0A8;
localparam int unsigned RegBeamActive = 'h0AC;
localparam int unsigned RegMadActive = 'h0B0;
localparam int unsigned RegCounters = 'h100;

localparam logic [31:0] IdValue = 32'h4347_4E01;

// Counter indices
localparam int unsigned CntCplOk = 0;
localparam int unsigned CntCplSlot = 1;
localparam int unsigned CntCplParam = 2;
localparam int unsigned CntCplBus = 3;
localparam int unsigned CntCplDesc = 4;
localparam int unsigned CntCmdRefused = 5;
localparam int unsigned CntSaturations = 6;
localparam int unsigned CntFloorHits = 7;
localparam int unsigned CntCycles = 8;
localparam int unsigned CntStridedCycles = 9;
localparam int unsigned CntStridedBusy = 10;
localparam int unsigned CntPwCycles = 11;
localparam int unsigned CntPwBusy = 12;
localparam int unsigned CntDwWait = 13;
localparam int unsigned NumCounters = 14;

// Event bits
localparam int unsigned EvCompletion = 0;
localparam int unsigned EvError = 1;
localparam int unsigned EvFatal = 2;
localparam int unsigned EvSlotDone = 3;
localparam int unsigned EvSlotRefused = 4;
localparam int unsigned EvSlotEmpty = 5;

// -----------------------------------------------------------------------------
// DRAM address plan
// -----------------------------------------------------------------------------
localparam longint unsigned SqBase = 64'h00_0010_0000;
localparam longint unsigned CqBase = 64'h01_0020_0000;
localparam longint unsigned ModelBase = 64'h00_0100_0000;
localparam longint unsigned ModelStride = 64'h00_0001_0000;
localparam longint unsigned WeightBase = 64'h00_0200_0000;
localparam longint unsigned WeightStride = 64'h00_0100_0000;
localparam longint unsigned SampleBase = 64'h00_1000_0000;
localparam longint unsigned SampleStride = 64'h00_0000_4000;
localparam longint unsigned ResultBase = 64'h12_0000_0000;
localparam longint unsigned ResultStride = 64'h00_0000_1000;

// -----------------------------------------------------------------------------
// Pass and failure counts
// -----------------------------------------------------------------------------
longint unsigned now_cycle;
int unsigned num_passed;
int unsigned num_failed;

function automatic void tb_pass();
  num_passed++;
endfunction

function automatic void tb_fail(string message);
  num_failed++;
  $display("[%0d] ERROR %s", now_cycle, message);
endfunction

function automatic void tb_check(bit condition, string message);
  if (condition) num_passed++;
  else tb_fail(message);
endfunction

function automatic void tb_info(string message);
  $display("[%0d] %s", now_cycle, message);
endfunction

// -----------------------------------------------------------------------------
// Logs written by the monitors in tb_top
// -----------------------------------------------------------------------------
typedef struct {
  longint unsigned cycle;
  int unsigned     ctx;
  logic [31:0]     tag;
  int unsigned     slot;
} dispatch_rec_t;

typedef struct {
  int unsigned     lane;
  logic [31:0]     tag;
  int unsigned     frames;
  longint unsigned decode_cycles;
  longint unsigned max_interval;
  longint unsigned done_cycle;
} lane_rec_t;

dispatch_rec_t dispatch_log[$];
lane_rec_t lane_log[$];
logic [31:0] lane_done_tags[$];
logic [31:0] ctx_tag[16];
int unsigned ctx_slot[16];
bit dump_tag[logic [31:0]];
string dump_dir = "";
longint unsigned sum_vectors;
longint unsigned pass_first_cycle;
longint unsigned pass_last_cycle;
longint unsigned cpl_event_cycles[$];

// Weight areas placed outside the address plan, by slot, each WeightStride bytes long
longint unsigned weight_area_moved[int unsigned];
