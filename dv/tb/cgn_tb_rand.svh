// =============================================================================
// cgn_tb_rand.svh
// Constrained-random transactions of the top-level tests
// =============================================================================

// -----------------------------------------------------------------------------
// Named choices
// -----------------------------------------------------------------------------
typedef enum int {
  LenShort    = 0,
  LenBoundary = 1,
  LenMaximum  = 2,
  LenAny      = 3,
  LenOver     = 4
} cgn_len_kind_e;

typedef enum int {
  PickLoaded = 0,
  PickAny    = 1,
  PickBad    = 2
} cgn_slot_pick_e;

typedef enum int {
  AddrAligned      = 0,
  AddrSampleOdd    = 1,
  AddrResultOdd    = 2,
  AddrHighBits     = 3,
  AddrBadFlags     = 4,
  AddrBadReserved  = 5
} cgn_addr_kind_e;

// Model image variants a LOAD may point at, with the outcome the slot must report
typedef enum int {
  ImageGood        = 0,
  ImageBadProgCrc  = 1,
  ImageBadWgtCrc   = 2,
  ImageBadDim      = 3,
  ImageLoadSlverr  = 4,
  ImageLoadDecerr  = 5,
  ImageVerifyBus   = 6
} cgn_image_kind_e;

localparam int unsigned NumImageKinds = 7;

typedef enum int {
  FaultNone   = 0,
  FaultSlverr = 1,
  FaultDecerr = 2
} cgn_fault_e;

// -----------------------------------------------------------------------------
// Descriptor
// -----------------------------------------------------------------------------
class cgn_tb_rand_desc;

  int unsigned           num_slots   = 4;
  int unsigned           max_samples = 5120;
  logic           [ 7:0] loaded_mask;
  int unsigned           slot_limit  [4];

  rand cgn_slot_pick_e   pick;
  rand bit        [ 7:0] slot;
  rand cgn_len_kind_e    len_kind;
  rand cgn_addr_kind_e   addr_kind;
  rand bit        [ 2:0] pattern;
  rand cgn_fault_e       fault;

  int unsigned           samples;
  int unsigned           offsets     [];
  int unsigned           fault_beat;

  constraint c_pick {
    pick dist {PickLoaded := 80, PickAny := 15, PickBad := 5};
    loaded_mask == 0 -> pick != PickLoaded;
  }

  constraint c_slot {
    pick == PickBad -> slot >= 8'(num_slots);
    pick != PickBad -> slot < 8'(num_slots);
    pick == PickLoaded -> ((loaded_mask >> slot) & 8'h1) == 8'h1;
  }

  constraint c_len {len_kind dist {LenShort := 20, LenBoundary := 15, LenMaximum := 15,
                                   LenAny := 45, LenOver := 5};}

  constraint c_addr {addr_kind dist {AddrAligned := 90, AddrSampleOdd := 2, AddrResultOdd := 2,
                                     AddrHighBits := 2, AddrBadFlags := 2, AddrBadReserved := 2};}

  constraint c_pattern {pattern <= 3'd4;}

  constraint c_fault {fault dist {FaultNone := 88, FaultSlverr := 6, FaultDecerr := 6};}

  // Chunk lengths follow the named slot's limit, which is a run-time array.
  function void post_randomize();
    int unsigned limit = (slot < 8'(num_slots)) ? slot_limit[slot] : 64;
    int unsigned edges[$];
    if (limit == 0) limit = 64;
    edges = '{1, 2, 3, 16, 511, 512, 513, limit - 1, limit};
    case (len_kind)
      LenShort:    samples = $urandom_range(16, 1);
      LenBoundary: samples = edges[$urandom_range(edges.size() - 1, 0)];
      LenMaximum:  samples = limit;
      LenOver:     samples = ($urandom_range(1, 0) == 0) ? limit + 1 : max_samples + 1;
      default:     samples = $urandom_range(limit, 1);
    endcase
    if (samples == 0) samples = 1;
    fault_beat = $urandom_range((2 * samples - 1) / 32, 0);

    // Byte offsets added to a misaligned address, one per address disturbed
    offsets = new[(addr_kind == AddrSampleOdd || addr_kind == AddrResultOdd) ? 1 : 0];
    foreach (offsets[i]) offsets[i] = 32'($urandom_range(31, 1));
  endfunction

  function logic [1:0] fault_resp();
    return (fault == FaultDecerr) ? AxiRespDecerr : AxiRespSlverr;
  endfunction

  function void apply(ref cgn_desc_t desc);
    case (addr_kind)
      AddrSampleOdd:   desc.sample_addr += 64'(offsets[0]);
      AddrResultOdd:   desc.result_addr += 64'(offsets[0]);
      AddrHighBits:    desc.result_addr[40+$urandom_range(23, 0)] = 1'b1;
      AddrBadFlags:    desc.flags = 8'(1 << $urandom_range(7, 0));
      AddrBadReserved: desc.reserved = 64'(1) << $urandom_range(63, 0);
      default:         ;
    endcase
  endfunction

endclass

// -----------------------------------------------------------------------------
// Slot command
// -----------------------------------------------------------------------------
class cgn_tb_rand_slot_cmd;

  int unsigned              num_slots = 4;

  rand bit           [ 2:0] code;
  rand bit           [ 7:0] slot;
  rand cgn_image_kind_e     image;
  rand int unsigned         gap;
  rand bit                  at_dispatch;

  constraint c_code {
    code dist {3'd1 := 25, 3'd2 := 20, 3'd3 := 20, 3'd4 := 14, 3'd5 := 12, 3'd0 := 3, [3'd6 : 3'd7] :/ 3};
  }

  constraint c_slot {
    slot dist {[0 : 3] :/ 96, [4 : 255] :/ 4};
  }

  constraint c_image {
    image dist {ImageGood := 55, ImageBadProgCrc := 8, ImageBadWgtCrc := 8, ImageBadDim := 8,
                ImageLoadSlverr := 7, ImageLoadDecerr := 7, ImageVerifyBus := 7};
  }

  constraint c_gap {gap dist {0 := 10, [1 : 64] :/ 35, [65 : 4000] :/ 55};}

  constraint c_dispatch {at_dispatch dist {1 := 25, 0 := 75};}

endclass

// -----------------------------------------------------------------------------
// Staged register writes
// -----------------------------------------------------------------------------
class cgn_tb_rand_regs;

  int unsigned            max_beam = 32;

  rand bit          [5:0] beam;
  rand bit         [15:0] mad_floor;
  rand bit                commit;
  rand int unsigned       count;

  logic            [31:0] offsets [];
  logic            [31:0] values  [];

  constraint c_beam {beam dist {6'd0 := 3, 6'd1 := 15, [6'd2 : 6'd31] :/ 50, 6'd32 := 15, [6'd33 : 6'd63] :/ 3};}
  constraint c_floor {mad_floor dist {16'd0 := 3, 16'd1 := 60, [16'd2 : 16'd5000] :/ 30, 16'd65535 := 7};}
  constraint c_commit {commit dist {1 := 90, 0 := 10};}
  constraint c_count {count inside {[0 : 3]};}

  // Extra writes to the event flags and enables, which never disturb a chunk
  function void post_randomize();
    offsets = new[count];
    values  = new[count];
    foreach (offsets[i]) begin
      offsets[i] = ($urandom_range(1, 0) == 0) ? RegEventEn : RegEvents;
      values[i]  = $urandom;
    end
  endfunction

  function bit beam_ok();
    return beam >= 1 && 32'(beam) <= max_beam;
  endfunction

  function bit floor_ok();
    return mad_floor >= 1;
  endfunction

endclass

// -----------------------------------------------------------------------------
// DRAM behaviour
// -----------------------------------------------------------------------------
class cgn_tb_rand_dram;

  rand int unsigned min_latency;
  rand int unsigned max_latency;
  rand int unsigned ready_percent;
  rand int unsigned valid_percent;
  rand bit          interleave;

  constraint c_latency {
    min_latency inside {[1 : 8]};
    max_latency dist {[8 : 40] :/ 40, [41 : 200] :/ 45, [201 : 400] :/ 15};
    min_latency <= max_latency;
  }

  constraint c_handshake {
    ready_percent dist {[20 : 60] :/ 40, [61 : 100] :/ 60};
    valid_percent dist {[30 : 70] :/ 40, [71 : 100] :/ 60};
  }

  constraint c_interleave {interleave dist {1 := 80, 0 := 20};}

  function void apply(cgn_tb_dram dram);
    dram.min_latency   = min_latency;
    dram.max_latency   = max_latency;
    dram.ready_percent = ready_percent;
    dram.valid_percent = valid_percent;
    dram.interleave    = interleave;
    tb_info($sformatf("DRAM latency %0d..%0d, ready %0d%%, valid %0d%%, interleave %0d",
                      min_latency, max_latency, ready_percent, valid_percent, interleave));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Ring sizes
// -----------------------------------------------------------------------------
class cgn_tb_rand_rings;

  rand int unsigned sq_entries;
  rand int unsigned cq_entries;

  constraint c_size {
    sq_entries dist {2 := 15, [3 : 8] :/ 35, [9 : 32] :/ 40, 64 := 10};
    cq_entries dist {2 := 15, [3 : 8] :/ 35, [9 : 32] :/ 40, 64 := 10};
  }

endclass
