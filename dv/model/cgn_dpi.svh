// =============================================================================
// cgn_dpi.svh
// DPI-C imports of the C++ reference model
// =============================================================================

`ifndef CGN_DPI_SVH
`define CGN_DPI_SVH

// -----------------------------------------------------------------------------
// Sparse DRAM
// -----------------------------------------------------------------------------
// 40-bit byte addresses, 32-byte beats. Bytes never written read as zero.
import "DPI-C" function void cgn_dram_clear();
import "DPI-C" function void cgn_dram_read_beat(
  input longint addr,
  output bit [255:0] data
);
import "DPI-C" function void cgn_dram_write_beat(
  input longint addr,
  input bit [255:0] data,
  input int unsigned strb
);
import "DPI-C" function void cgn_dram_write32(
  input longint addr,
  input int unsigned data
);
import "DPI-C" function int unsigned cgn_dram_read32(input longint addr);
import "DPI-C" function void cgn_dram_copy(
  input longint from,
  input longint to,
  input longint bytes
);

// -----------------------------------------------------------------------------
// Scenario builders
// -----------------------------------------------------------------------------
// Writes a model image (1,312 B) at model_addr and its weight image at weight_addr, both with
// valid CRCs. Kinds:
//   0  one layer, cin 1 to cout 5, kernel 5
//   1  CONV stack 1-16 k5, 16-64 k5, 64-64 k15 stride 5, 64-5 k1
//   2  reference network: stems 1-16-64 k5, 64-256 k15 s5, eight DWPW 256 blocks, head 256-5
//   3  random CONV shapes from the seed, one to four layers, head cout 5
//   4  small DWPW network: CONV stem to A channels, one DWPW block with residual, head
//   5  CONV stack whose head gives every frame one class of probability 0.9 or more
//   6  event network resembling a trained basecaller on pattern 0 samples: a step detector
//      and level binner (1-2 k6 stride 2, 2-5 k1, head 5-5). About 78 percent of frames
//      have one class of probability 0.9 or more, 12 percent have a second class of 0.2
//      or more (blank against a base, or two bases), and blank runs have a median of 4
//   7  narrow DWPW chain, each DWPW layer with its own depthwise region: stem 1-16 k15 s5,
//      DWPW 16-48, 48-100, 100-100 with residual on A 16, head 100-5. On a 64 KiB
//      scratchpad: stems 1-8 k15 s6 and 8-12 k5 s6, DWPW 12-48, 48-16, 16-16, head 16-5
//   8  kind 7 with stride 2 on its first DWPW layer, which VERIFY refuses with PROGRAM
//   9  level classifier 1-1-5: INT8 input below -75 gives A, -75 to -26 C, -25 to 24 blank,
//      25 to 74 G, 75 and above T, with the others 9 nats or more below at -96, -48, 48
//      and 96, and 13 nats below blank at 0
//  10  MaxLayers layers: stem 1-8 k15 s6, 8-8 CONV layers of kernel 1, 3 and 5 with a DWPW 8
//      layer in every five, head 8-5
//  13  rail network 1-16 k3 s3, head 16-5, with fixed parameters that clamp the stem at both
//      INT8 rails and the logits at both 16-bit rails, and a shift of 0 on channels that
//      clamp and on channels that do not
//  14  read-bound stack 1-64 k5 stride 5, 64-64 k15, 64-5 k1. Short chunks on it are bound by
//      their weight and parameter reads
// Returns the weight image size in bytes, or a negative value when the kind does not fit.
import "DPI-C" function int cgn_net_build(
  input int unsigned seed,
  input int kind,
  input longint model_addr,
  input longint weight_addr,
  input int array_dim,
  input int spad_bytes,
  input int raw_areas,
  input int acc_depth
);

// Expected VERIFY result of the image at model_addr (2 OK, 4 CRC, 5 PROGRAM) under the
// rules of the interface specification, for this configuration
import "DPI-C" function int cgn_program_check(
  input longint model_addr,
  input int array_dim,
  input int spad_bytes,
  input int raw_areas
);

// Rule of the interface specification that the image breaks first, as the model names it,
// "CRC" when every rule holds and a CRC differs, and "" when VERIFY passes
import "DPI-C" function string cgn_program_reason(
  input longint model_addr,
  input int array_dim,
  input int spad_bytes,
  input int raw_areas
);

// Rewrites the program CRC and the weight CRC of the image at model_addr from the bytes in
// DRAM, so an edited header or record breaks no CRC
import "DPI-C" function void cgn_model_seal(input longint model_addr);

// Sample patterns: 0 random walk, 1 all equal, 2 two values, 3 full scale 0/65535, 4 uniform
import "DPI-C" function void cgn_samples_build(
  input int unsigned seed,
  input int pattern,
  input int n,
  input longint addr
);

// -----------------------------------------------------------------------------
// Prediction
// -----------------------------------------------------------------------------
// Predicts a chunk from the DRAM contents and returns a handle. cpl receives the expected
// completion with status OK, and tag, slot and phase left zero for the caller to fill.
import "DPI-C" function int cgn_model_predict(
  input longint model_addr,
  input longint sample_addr,
  input int n,
  input int beam,
  input int mad_floor,
  input int array_dim,
  input int acc_depth,
  output bit [255:0] cpl
);

// Compares the result area in DRAM with the prediction, prints the first mismatches and
// returns the number of bytes that differ.
import "DPI-C" function int cgn_model_check_result(
  input int handle,
  input longint result_addr
);

// Optional: fills the result area with a guard byte, so that the check also finds writes
// outside the expected beats. Call it after predict and before the chunk is posted.
import "DPI-C" function void cgn_model_guard_result(
  input int handle,
  input longint result_addr
);

// Writes the per-layer inputs, weights and logits of a prediction under dir for dv/py.
import "DPI-C" function void cgn_model_dump(
  input int handle,
  input string dir
);
import "DPI-C" function void cgn_model_free(input int handle);

// Normalized INT8 input sample `index` of a prediction (the staging INT8 area contents)
import "DPI-C" function int cgn_model_input(
  input int handle,
  input int index
);

// Prefix hash width of the lane (HashWidth, 8 to 48), for predictions made after the call.
// The block uses 48; unit builds with a narrow hash force collisions.
import "DPI-C" function void cgn_model_hash_width(input int width);

// -----------------------------------------------------------------------------
// Post-processing
// -----------------------------------------------------------------------------
// Output steps of a layer, and for output (step, channel) the requantized value q before
// saturation and the layer's result: the INT8 output of a hidden layer after activation and
// residual, or the logit of the final layer. Out-of-range arguments give 0.
import "DPI-C" function int cgn_model_layer_steps(
  input int handle,
  input int layer
);
import "DPI-C" function longint cgn_model_requant(
  input int handle,
  input int layer,
  input int step,
  input int channel
);
import "DPI-C" function int cgn_model_result(
  input int handle,
  input int layer,
  input int step,
  input int channel
);

// -----------------------------------------------------------------------------
// Lane internals
// -----------------------------------------------------------------------------
// Back-pointer word and stored Q5.13 log-probabilities (class c at [19c +: 19]) of a frame, and
// the frame period 5N + 7 + 5m of the search, for a prediction or a lane handle.
import "DPI-C" function void cgn_model_bp_word(
  input int handle,
  input int frame,
  output bit [255:0] word
);
import "DPI-C" function void cgn_model_logp(
  input int handle,
  input int frame,
  output bit [94:0] logp
);
// Q5.10 logits of the final layer for a frame, class c at [16c +: 16] as on the logit write port
// of a lane (Decoder Lanes Specification, section 4.1), zeros past the last frame
import "DPI-C" function void cgn_model_logits(
  input int handle,
  input int frame,
  output bit [79:0] logits
);
import "DPI-C" function int cgn_model_frame_cycles(
  input int handle,
  input int frame
);

// Lane on its own: push the logits of every frame (class c at [16c +: 16]), then run with a
// 256-byte quality table in DRAM. Returns the base count. The handle then serves
// cgn_model_check_result, cgn_model_dump, the functions above and cgn_model_free.
import "DPI-C" function int cgn_lane_new(input int beam);
import "DPI-C" function void cgn_lane_push(
  input int handle,
  input bit [79:0] logits
);
import "DPI-C" function int cgn_lane_run(
  input int handle,
  input longint quality_addr
);

`endif  // CGN_DPI_SVH
