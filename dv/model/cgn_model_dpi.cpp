// =============================================================================
// cgn_model_dpi.cpp
// DPI-C entry points of the reference model
// =============================================================================

#include <cstdio>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "cgn_model.h"
#include "svdpi.h"

// -----------------------------------------------------------------------------
// DPI-C layer
// -----------------------------------------------------------------------------
namespace {

std::map<int, std::unique_ptr<cgn::Prediction>>& handles() {
  static std::map<int, std::unique_ptr<cgn::Prediction>> map;
  return map;
}

int next_handle = 1;

void to_bits(const uint8_t* bytes, svBitVecVal* bits) {
  for (unsigned w = 0; w < 8; ++w) {
    bits[w] = svBitVecVal(bytes[4 * w]) | svBitVecVal(bytes[4 * w + 1]) << 8 |
              svBitVecVal(bytes[4 * w + 2]) << 16 | svBitVecVal(bytes[4 * w + 3]) << 24;
  }
}

void from_bits(const svBitVecVal* bits, uint8_t* bytes) {
  for (unsigned i = 0; i < 32; ++i) bytes[i] = uint8_t(bits[i / 4] >> (8 * (i % 4)));
}

cgn::Prediction* lookup(int handle) {
  auto found = handles().find(handle);
  if (found == handles().end()) {
    std::printf("cgn_model: unknown prediction handle %d\n", handle);
    return nullptr;
  }
  return found->second.get();
}

}  // namespace

extern "C" {

void cgn_dram_clear() { cgn::dram_clear(); }

void cgn_dram_read_beat(long long addr, svBitVecVal* data) {
  uint8_t bytes[32];
  cgn::dram_read(uint64_t(addr) & ~31ull, bytes, sizeof(bytes));
  to_bits(bytes, data);
}

void cgn_dram_write_beat(long long addr, const svBitVecVal* data, unsigned int strb) {
  uint8_t bytes[32];
  uint8_t old[32];
  uint64_t beat = uint64_t(addr) & ~31ull;
  from_bits(data, bytes);
  cgn::dram_read(beat, old, sizeof(old));
  for (unsigned i = 0; i < 32; ++i) {
    if (!((strb >> i) & 1u)) bytes[i] = old[i];
  }
  cgn::dram_write(beat, bytes, sizeof(bytes));
}

void cgn_dram_write32(long long addr, unsigned int data) { cgn::dram_write32(uint64_t(addr), data); }

void cgn_dram_copy(long long from, long long to, long long bytes) {
  std::vector<uint8_t> data(size_t(bytes > 0 ? bytes : 0));
  cgn::dram_read(uint64_t(from), data.data(), data.size());
  cgn::dram_write(uint64_t(to), data.data(), data.size());
}

unsigned int cgn_dram_read32(long long addr) { return cgn::dram_read32(uint64_t(addr)); }

int cgn_net_build(unsigned int seed, int kind, long long model_addr, long long weight_addr,
                  int array_dim, int spad_bytes, int raw_areas, int acc_depth) {
  cgn::BuildCfg cfg;
  cfg.array_dim = unsigned(array_dim);
  cfg.spad_bytes = unsigned(spad_bytes);
  cfg.raw_areas = unsigned(raw_areas);
  cfg.acc_depth = unsigned(acc_depth);
  return cgn::net_build(seed, kind, uint64_t(model_addr), uint64_t(weight_addr), cfg);
}

int cgn_program_check(long long model_addr, int array_dim, int spad_bytes, int raw_areas) {
  cgn::BuildCfg cfg;
  cfg.array_dim = unsigned(array_dim);
  cfg.spad_bytes = unsigned(spad_bytes);
  cfg.raw_areas = unsigned(raw_areas);
  cgn::VerifyOutcome outcome = cgn::program_check(uint64_t(model_addr), cfg);
  if (outcome.result != cgn::kLoadOk) {
    std::printf("cgn_model: VERIFY of 0x%010llx expected to end %d (layer %d, %s)\n",
                (unsigned long long)model_addr, outcome.result, outcome.layer, outcome.reason.c_str());
  }
  return outcome.result;
}

// Rule that VERIFY breaks first, "CRC" when only a CRC differs, and "" when it passes
const char* cgn_program_reason(long long model_addr, int array_dim, int spad_bytes, int raw_areas) {
  static std::string reason;
  cgn::BuildCfg cfg;
  cfg.array_dim = unsigned(array_dim);
  cfg.spad_bytes = unsigned(spad_bytes);
  cfg.raw_areas = unsigned(raw_areas);
  reason = cgn::program_check(uint64_t(model_addr), cfg).reason;
  return reason.c_str();
}

void cgn_model_seal(long long model_addr) { cgn::model_seal(uint64_t(model_addr)); }

void cgn_samples_build(unsigned int seed, int pattern, int n, long long addr) {
  cgn::samples_build(seed, pattern, unsigned(n), uint64_t(addr));
}

int cgn_model_predict(long long model_addr, long long sample_addr, int n, int beam, int mad_floor,
                      int array_dim, int acc_depth, svBitVecVal* cpl) {
  (void)acc_depth;  // time blocks change the order of sums, never their values
  std::unique_ptr<cgn::Prediction> pred(new cgn::Prediction(
      cgn::predict(uint64_t(model_addr), uint64_t(sample_addr), unsigned(n), unsigned(beam),
                   unsigned(mad_floor), unsigned(array_dim))));
  to_bits(pred->cpl, cpl);
  int handle = next_handle++;
  handles()[handle] = std::move(pred);
  return handle;
}

int cgn_model_check_result(int handle, long long result_addr) {
  cgn::Prediction* pred = lookup(handle);
  if (!pred) return 1;
  return cgn::check_result(*pred, uint64_t(result_addr));
}

void cgn_model_dump(int handle, const char* dir) {
  cgn::Prediction* pred = lookup(handle);
  if (pred) cgn::dump(*pred, dir);
}

void cgn_model_free(int handle) { handles().erase(handle); }

void cgn_model_hash_width(int width) { cgn::set_hash_width(unsigned(width)); }

int cgn_model_input(int handle, int index) {
  cgn::Prediction* pred = lookup(handle);
  if (!pred || index < 0 || size_t(index) >= pred->norm.y.size()) return 0;
  return pred->norm.y[size_t(index)];
}

// -----------------------------------------------------------------------------
// Lane internals of a prediction
// -----------------------------------------------------------------------------
void cgn_model_bp_word(int handle, int frame, svBitVecVal* word) {
  uint8_t bytes[32] = {};
  cgn::Prediction* pred = lookup(handle);
  if (pred && frame >= 0 && unsigned(frame) < pred->frames) {
    std::memcpy(bytes, &pred->decode.back[size_t(frame) * 32], 32);
  }
  to_bits(bytes, word);
}

void cgn_model_logits(int handle, int frame, svBitVecVal* logits) {
  uint32_t words[3] = {};
  cgn::Prediction* pred = lookup(handle);
  if (pred && frame >= 0) cgn::frame_logits(*pred, unsigned(frame), words);
  for (unsigned w = 0; w < 3; ++w) logits[w] = svBitVecVal(words[w]);
}

void cgn_model_logp(int handle, int frame, svBitVecVal* logp) {
  uint64_t words[2] = {};
  cgn::Prediction* pred = lookup(handle);
  if (pred && frame >= 0 && unsigned(frame) < pred->frames) {
    for (unsigned c = 0; c < cgn::kNumClasses; ++c) {
      int32_t y = pred->decode.logp[size_t(frame) * cgn::kNumClasses + c];
      uint64_t value = uint64_t(uint32_t(y) & 0x7FFFFu);
      unsigned bit = 19 * c;
      words[bit / 64] |= value << (bit % 64);
      if (bit % 64 > 45) words[bit / 64 + 1] |= value >> (64 - bit % 64);
    }
  }
  for (unsigned w = 0; w < 3; ++w) logp[w] = svBitVecVal(words[w / 2] >> (32 * (w % 2)));
}

int cgn_model_frame_cycles(int handle, int frame) {
  cgn::Prediction* pred = lookup(handle);
  if (!pred || frame < 0 || unsigned(frame) >= pred->frames) return 0;
  return int(5 * pred->decode.survivors[size_t(frame)] + 7 + 5 * pred->decode.merges[size_t(frame)]);
}

// -----------------------------------------------------------------------------
// Post-processing of a prediction
// -----------------------------------------------------------------------------
int cgn_model_layer_steps(int handle, int layer) {
  cgn::Prediction* pred = lookup(handle);
  if (!pred || layer < 0 || size_t(layer) >= pred->layers.size()) return 0;
  return int(pred->layers[size_t(layer)].t_out);
}

// q before saturation, from the layer's array sum and the channel's parameters
long long cgn_model_requant(int handle, int layer, int step, int channel) {
  cgn::Prediction* pred = lookup(handle);
  if (!pred || layer < 0 || size_t(layer) >= pred->layers.size()) return 0;
  const cgn::LayerRun& run = pred->layers[size_t(layer)];
  if (step < 0 || unsigned(step) >= run.t_out || channel < 0 || unsigned(channel) >= run.rec.cout) return 0;
  // The parameters of the last layer asked for are kept, because tests walk a layer step by step.
  static int cached_handle = 0;
  static int cached_layer = -1;
  static cgn::LayerParams params;
  if (cached_handle != handle || cached_layer != layer) {
    params = cgn::params_read(pred->image.header.weight_addr, run.rec, pred->array_dim);
    cached_handle = handle;
    cached_layer = layer;
  }
  int32_t acc = run.acc[size_t(step) * run.rec.cout + unsigned(channel)];
  return cgn::requant_q(acc, params.pw[unsigned(channel)]);
}

// Output of a hidden layer or logit of the final layer
int cgn_model_result(int handle, int layer, int step, int channel) {
  cgn::Prediction* pred = lookup(handle);
  if (!pred || layer < 0 || size_t(layer) >= pred->layers.size()) return 0;
  const cgn::LayerRun& run = pred->layers[size_t(layer)];
  if (step < 0 || unsigned(step) >= run.t_out || channel < 0 || unsigned(channel) >= run.rec.cout) return 0;
  if (size_t(layer) + 1 == pred->layers.size()) {
    return run.logits[size_t(step) * cgn::kNumClasses + unsigned(channel)];
  }
  return run.output[size_t(step) * run.rec.cout + unsigned(channel)];
}

// -----------------------------------------------------------------------------
// Lane on its own, fed with logits
// -----------------------------------------------------------------------------
int cgn_lane_new(int beam) {
  std::unique_ptr<cgn::Prediction> pred(new cgn::Prediction);
  pred->beam = unsigned(beam);
  int handle = next_handle++;
  handles()[handle] = std::move(pred);
  return handle;
}

void cgn_lane_push(int handle, const svBitVecVal* logits) {
  cgn::Prediction* pred = lookup(handle);
  if (!pred) return;
  for (unsigned c = 0; c < cgn::kNumClasses; ++c) {
    unsigned bit = 16 * c;
    uint32_t value = logits[bit / 32] >> (bit % 32);
    pred->logits.push_back(int16_t(uint16_t(value)));
  }
  pred->frames = unsigned(pred->logits.size() / cgn::kNumClasses);
}

int cgn_lane_run(int handle, long long quality_addr) {
  cgn::Prediction* pred = lookup(handle);
  if (!pred) return -1;
  cgn::dram_read(uint64_t(quality_addr), pred->image.quality, 256);
  pred->decode = cgn::decode_chunk(pred->logits, pred->frames, pred->beam, pred->image.quality);
  cgn::finish(*pred);
  return int(pred->decode.bases.size());
}

void cgn_model_guard_result(int handle, long long result_addr) {
  cgn::Prediction* pred = lookup(handle);
  if (!pred) return;
  pred->guarded = true;
  pred->guard = uint8_t(0xC0u | (unsigned(handle) & 0x3Fu));
  std::vector<uint8_t> fill(cgn::kResultAreaBytes, pred->guard);
  cgn::dram_write(uint64_t(result_addr), fill.data(), fill.size());
}

}  // extern "C"
