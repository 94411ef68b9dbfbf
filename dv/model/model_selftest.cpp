// =============================================================================
// model_selftest.cpp
// Stand-alone checks of the reference model
// =============================================================================

// Built only with -DCGN_MODEL_SELFTEST, so that the simulator build can take every
// source of this folder without a second main:
//   g++ -std=c++17 -O2 -DCGN_MODEL_SELFTEST -Idv/model dv/model/cgn_model_core.cpp
//       dv/model/cgn_model_dram.cpp dv/model/cgn_model_decode.cpp dv/model/cgn_model_build.cpp
//       dv/model/cgn_model_chunk.cpp dv/model/model_selftest.cpp -o build/model/model_selftest
// With "--dump DIR COUNT [KIND [HASH_WIDTH [BEAM]]]" it writes generated chunks for dv/py
// instead. A KIND or BEAM of -1 takes the mix of kinds or widths.

#ifdef CGN_MODEL_SELFTEST

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "cgn_model.h"

using namespace cgn;

namespace {

int passed = 0;
int failed = 0;

void expect(bool ok, const std::string& what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

void expect_eq(long long observed, long long expected, const std::string& what) {
  expect(observed == expected, what + ": expected " + std::to_string(expected) + ", observed " +
                                   std::to_string(observed));
}

int16_t q510(double probability) {
  if (probability <= 0.0) return -32768;
  return int16_t(std::lround(std::log(probability) * 1024.0));
}

// -----------------------------------------------------------------------------
// Numeric rules
// -----------------------------------------------------------------------------
void test_numeric() {
  const char* text = "123456789";
  expect_eq(crc32(reinterpret_cast<const uint8_t*>(text), 9), 0xCBF43926, "crc32 check value");

  struct Case {
    int64_t p;
    unsigned k;
    int64_t q;
  };
  const Case cases[] = {{3, 1, 2},  {-3, 1, -2}, {1, 1, 1},   {-1, 1, -1}, {5, 2, 1},
                        {6, 2, 2},  {-6, 2, -2}, {-5, 2, -1}, {7, 0, 7},   {-7, 0, -7},
                        {0, 5, 0},  {-2, 2, -1}, {2, 2, 1},   {-4, 3, -1}, {4, 3, 1},
                        {(int64_t(1) << 62), 63, 1}, {-(int64_t(1) << 62) + 1, 63, 0}};
  for (const Case& c : cases) {
    expect_eq(rhaz(c.p, c.k), c.q, "rhaz(" + std::to_string(c.p) + ", " + std::to_string(c.k) + ")");
  }
  expect_eq(sat8(128), 127, "sat8 high");
  expect_eq(sat8(-129), -128, "sat8 low");
  expect_eq(sat16(40000), 32767, "sat16 high");
  expect_eq(sat16(-40000), -32768, "sat16 low");
}

void test_normalize() {
  Norm odd = normalize({5, 1, 3}, 0x100, 1);
  expect_eq(odd.median, 3, "median of 5 1 3");
  expect_eq(odd.mad, 2, "MAD of 5 1 3");

  Norm even = normalize({4, 1, 3, 2}, 0x100, 1);
  expect_eq(even.median, 2, "lower median of 4 1 3 2");
  expect_eq(even.mad, 1, "MAD of 4 1 3 2");

  Norm single = normalize({7}, 0x100, 1);
  expect_eq(single.median, 7, "median of one sample");
  expect_eq(single.mad, 0, "MAD of one sample");
  expect(single.floor_hit, "floor hit on one sample");
  expect_eq(single.y[0], 0, "one sample maps to 0");

  // MAD 4 at scale 1.0: S = 16384, so a deviation of 2 is exactly one half
  Norm tie = normalize({10, 14, 18, 12, 16, 6, 8}, 0x100, 1);
  expect_eq(tie.median, 12, "median of tie case");
  expect_eq(tie.mad, 4, "MAD of tie case");
  expect_eq(tie.scale, 16384, "scale of tie case");
  expect_eq(tie.y[0], -1, "rhaz tie -0.5");
  expect_eq(tie.y[1], 1, "rhaz tie +0.5");
  expect_eq(tie.y[2], 2, "deviation 6 is 1.5");
  expect(!tie.floor_hit, "no floor hit");

  // Full-scale chunk saturates, and a floor above the MAD is taken
  Norm clip = normalize({0, 65535, 0, 65535, 0}, 0x1000, 1);
  expect_eq(clip.median, 0, "median of full-scale chunk");
  expect_eq(clip.mad, 0, "MAD of full-scale chunk");
  expect_eq(clip.saturations, 2, "saturations of full-scale chunk");
  Norm floor = normalize({100, 101, 102, 103, 104}, 0x100, 8);
  expect_eq(floor.mad, 1, "MAD below floor");
  expect(floor.floor_hit, "floor hit with floor 8");
  expect_eq(floor.recip, (1u << 24) / 8, "reciprocal uses the floor");
}

// -----------------------------------------------------------------------------
// Convolution by hand on a 16 x 16 array
// -----------------------------------------------------------------------------
void write_param(uint64_t addr, int32_t bias, uint16_t mult, uint8_t shift) {
  uint8_t bytes[8] = {uint8_t(bias), uint8_t(bias >> 8), uint8_t(bias >> 16), uint8_t(bias >> 24),
                      uint8_t(mult), uint8_t(mult >> 8), shift, 0};
  dram_write(addr, bytes, 8);
}

void test_convolution() {
  dram_clear();
  const uint64_t weights = 0x100000;
  ModelImage image;
  image.header.array_dim = 16;
  image.header.input_scale = 0x100;
  image.header.weight_addr = weights;
  Layer layer;
  layer.cin = 1;
  layer.cout = 2;
  layer.kernel = 3;
  layer.stride = 2;
  layer.pad = 1;
  layer.param_off = 0;
  layer.tile_off = kParamBlockBytes;
  image.layers.push_back(layer);

  // cin 1 packs all three taps into row group 0, row r = tap r
  const int8_t w0[3] = {1, 0, -1};
  const int8_t w1[3] = {2, 1, 1};
  for (unsigned r = 0; r < 3; ++r) {
    uint8_t pair[2] = {uint8_t(w0[r]), uint8_t(w1[r])};
    dram_write(weights + layer.tile_off + r * 16, pair, 2);
  }
  write_param(weights, 0, 1, 0);
  write_param(weights + 8, 3, 3, 1);

  std::vector<LayerRun> runs = network_run(image, {1, 2, 3, 4}, 16);
  expect_eq(runs[0].t_out, 2, "conv output length");
  expect_eq(runs[0].acc[0], -2, "conv t0 o0");
  expect_eq(runs[0].acc[1], 3, "conv t0 o1");
  expect_eq(runs[0].acc[2], -2, "conv t1 o0");
  expect_eq(runs[0].acc[3], 11, "conv t1 o1");
  expect_eq(runs[0].logits[0], -2, "logit t0 c0 (unit scale)");
  expect_eq(runs[0].logits[1], 9, "logit t0 c1 = rhaz((3 + 3) * 3, 1)");
  expect_eq(runs[0].logits[6], 21, "logit t1 c1 = rhaz((11 + 3) * 3, 1)");

  // Dilation 2 puts one tap per row group; tap 1 is in group 1
  layer.dilation = 2;
  layer.pad = 2;
  image.layers[0] = layer;
  std::vector<uint8_t> tile(3 * 256, 0);
  for (unsigned j = 0; j < 3; ++j) {
    tile[j * 256 + 0] = uint8_t(w0[j]);
    tile[j * 256 + 1] = uint8_t(w1[j]);
  }
  dram_write(weights + layer.tile_off, tile.data(), tile.size());
  runs = network_run(image, {1, 2, 3, 4}, 16);
  // t0: x[-2], x[0], x[2] = 0, 1, 3; t1: x[0], x[2], x[4] = 1, 3, 0
  expect_eq(runs[0].acc[0], -3, "dilated conv t0 o0");
  expect_eq(runs[0].acc[1], 4, "dilated conv t0 o1");
  expect_eq(runs[0].acc[2], 1, "dilated conv t1 o0");
  expect_eq(runs[0].acc[3], 5, "dilated conv t1 o1");
}

// Row groups of wide inputs and of packed taps
void test_tile_rows() {
  dram_clear();
  const uint64_t weights = 0x200000;
  Layer layer;
  layer.kernel = 2;
  layer.cin = 1;
  layer.cout = 1;
  layer.tile_off = kParamBlockBytes;
  write_param(weights, 0, 1, 0);

  // cin 32 on A 16: two channel groups per tap, so tap 1, channel 20 is group 3, row 4
  layer.cin = 32;
  TileMap wide = tile_map(layer, 16);
  expect_eq(wide.row_groups, 4, "row groups of cin 32, k 2");
  uint8_t three = 3;
  dram_write(weights + layer.tile_off + 3 * 256 + 4 * 16, &three, 1);
  LayerParams params = params_read(weights, layer, 16);
  expect_eq(params.weight[(1 * 32 + 20) * 1 + 0], 3, "wide weight gathered from tile 3 row 4");

  // cin 5 on A 16: three taps per group, so tap 2 is group 0 row 10 + i, tap 3 is group 1
  std::vector<uint8_t> zero(4 * 256, 0);
  dram_write(weights + layer.tile_off, zero.data(), zero.size());
  layer.cin = 5;
  layer.kernel = 4;
  TileMap packed = tile_map(layer, 16);
  expect_eq(packed.row_groups, 2, "row groups of cin 5, k 4");
  uint8_t seven = 7;
  uint8_t minus_two = uint8_t(-2);
  dram_write(weights + layer.tile_off + 11 * 16, &seven, 1);
  dram_write(weights + layer.tile_off + 256 + 4 * 16, &minus_two, 1);
  params = params_read(weights, layer, 16);
  expect_eq(params.weight[(2 * 5 + 1) * 1], 7, "packed weight tap 2 channel 1");
  expect_eq(params.weight[(3 * 5 + 4) * 1], -2, "packed weight tap 3 channel 4");
  int nonzero = 0;
  for (int8_t w : params.weight) nonzero += w != 0;
  expect_eq(nonzero, 2, "no other packed weight");
}

// Result area beats: 33 bases take two beats each, 300 frames take two move beats
void test_result_area() {
  Prediction pred;
  pred.frames = 300;
  pred.decode.moves.assign(300, 0);
  for (unsigned i = 0; i < 33; ++i) {
    pred.decode.bases.push_back("ACGT"[i % 4]);
    pred.decode.quality.push_back(uint8_t(10 + i));
    pred.decode.moves[i * 9] = 1;
  }
  finish(pred);
  unsigned base_beats = 0;
  unsigned quality_beats = 0;
  unsigned move_beats = 0;
  for (unsigned i = 0; i < kResultAreaBytes; i += 32) {
    if (!pred.written[i]) continue;
    if (i < kResultQualOffset) {
      ++base_beats;
    } else if (i < kResultMoveOffset) {
      ++quality_beats;
    } else {
      ++move_beats;
    }
  }
  expect_eq(base_beats, 2, "base beats for 33 bases");
  expect_eq(quality_beats, 2, "quality beats for 33 bases");
  expect_eq(move_beats, 2, "move beats for 300 frames");
  expect_eq(pred.result[32], 'A', "base 32");
  expect_eq(pred.result[33], 0, "pad after the last base");
  expect_eq(pred.result[kResultQualOffset + 32], 42, "quality 32");
  expect_eq(pred.result[kResultMoveOffset + 36], 1, "move bit of frame 288");
  expect_eq(pred.result[kResultMoveOffset + 37], 0, "no move bits past the frames");
  expect_eq(pred.cpl[6] | pred.cpl[7] << 8, 33, "completion bases");
  expect_eq(pred.cpl[8] | pred.cpl[9] << 8, 300, "completion frames");
}

// -----------------------------------------------------------------------------
// Log-softmax against the largest logit (Decoder Lanes Specification, section 2.4)
// -----------------------------------------------------------------------------
// The rule written out again from section 2.4, with its own table, so that expectations do not
// come from the function under test
namespace spec {

constexpr int32_t kLz13 = -262144;
constexpr int32_t kTop13 = 262143;

int32_t sat13(int64_t x) { return int32_t(x < kLz13 ? kLz13 : x > kTop13 ? kTop13 : x); }

int32_t table_u(unsigned j) {
  return j >= 256 ? 0 : int32_t(std::floor(8192.0 * std::log(1.0 + std::exp(-double(j) / 32.0)) + 0.5));
}

int32_t logadd13(int32_t a, int32_t b) {
  const int32_t hi = a > b ? a : b;
  const int32_t lo = a > b ? b : a;
  if (lo == kLz13) return hi;
  const int64_t d = int64_t(hi) - lo;
  if (d >= 65536) return hi;
  const unsigned i = unsigned(d / 256);
  const int64_t r = d % 256;
  const int64_t step = table_u(i) - table_u(i + 1);
  // The numerator is never negative, so integer division is the floor
  return sat13(int64_t(hi) + table_u(i) - (step * r + 128) / 256);
}

// w[c] = 8 l[c]; m = max w; d[c] = LZ13 if w[c] = LZ13 else sat13(w[c] - m), except that a frame of
// five LZ13 (m = LZ13) is five equal logits, d[c] = 0; s = left fold of logadd13 over d;
// y[c] = LZ13 if d[c] = LZ13 else sat13(d[c] - s)
int32_t log_softmax(const int16_t l[kNumClasses], int32_t y[kNumClasses]) {
  int32_t w[kNumClasses];
  int32_t m = kLz13;
  for (unsigned c = 0; c < kNumClasses; ++c) {
    w[c] = 8 * int32_t(l[c]);
    if (w[c] > m) m = w[c];
  }
  int32_t d[kNumClasses];
  for (unsigned c = 0; c < kNumClasses; ++c) {
    if (m == kLz13) {
      d[c] = 0;
    } else {
      d[c] = w[c] == kLz13 ? kLz13 : sat13(int64_t(w[c]) - m);
    }
  }
  const int32_t s = logadd13(logadd13(logadd13(logadd13(d[0], d[1]), d[2]), d[3]), d[4]);
  for (unsigned c = 0; c < kNumClasses; ++c) y[c] = d[c] == kLz13 ? kLz13 : sat13(int64_t(d[c]) - s);
  return s;
}

}  // namespace spec

void test_log_softmax_edges() {
  const int32_t lz = spec::kLz13;
  // Normalizers of k equal offsets of 0 and the other classes at log zero, from the fold itself
  const int32_t s2 = spec::logadd13(0, 0);
  const int32_t s3 = spec::logadd13(s2, 0);
  const int32_t s4 = spec::logadd13(s3, 0);
  const int32_t s5 = spec::logadd13(s4, 0);
  expect_eq(s2, 5678, "spec logadd13(0, 0)");
  expect_eq(s5, 13185, "spec fold of five offsets of 0");

  struct Case {
    const char* what;
    int16_t l[kNumClasses];
    int32_t s;                // normalizer, 0 to 13,185
    int32_t y[kNumClasses];   // log-probabilities by the rule of section 2.4
  };
  // The old rule (y = sat13(w - s) with s folded over w) differs from y on every case but the two
  // marked "same under the old rule": there the normalizer does not saturate and no widened logit
  // lies below it, so the two rules agree (the offset by m cancels)
  const Case cases[] = {
      {"two logits at +32767", {32767, 32767, -32768, -32768, -32768}, s2,
       {-s2, -s2, lz, lz, lz}},
      {"two logits at +32767 apart, one at 0", {-32768, 32767, 0, -32768, 32767}, s2,
       {lz, -s2, lz, lz, -s2}},
      {"three logits at +32767", {32767, -32768, 32767, 32767, -32768}, s3,
       {-s3, lz, -s3, -s3, lz}},
      {"four logits at +32767", {-32768, 32767, 32767, 32767, 32767}, s4,
       {lz, -s4, -s4, -s4, -s4}},
      {"five logits at +32767", {32767, 32767, 32767, 32767, 32767}, s5,
       {-s5, -s5, -s5, -s5, -s5}},
      {"one logit at +32767 (same under the old rule)", {32767, -32768, -32768, -32768, -32768}, 0,
       {0, lz, lz, lz, lz}},
      {"one logit at +32767 among -32768 (same under the old rule)", {-32768, -32768, -32768, 32767, -32768}, 0,
       {lz, lz, lz, 0, lz}},
      {"one logit at -100 among -32768", {-32768, -100, -32768, -32768, -32768}, 0,
       {lz, 0, lz, lz, lz}},
      {"one logit at -32767 among -32768", {-32768, -32768, -32768, -32768, -32767}, 0,
       {lz, lz, lz, lz, 0}},
      {"five logits at -32768", {-32768, -32768, -32768, -32768, -32768}, s5,
       {-s5, -s5, -s5, -s5, -s5}},
      // -1 is exactly 32 nats (262,144) below +32767, so d = sat13(-262,144) = LZ13; 0 is one
      // Q5.10 step above it and saturates only in y
      {"a logit exactly 32 nats below two at +32767", {32767, 32767, -1, 0, -32768}, s2,
       {-s2, -s2, lz, lz, lz}},
      // -32767 is 32,766 Q5.10 steps (31.998 nats) below a top of -1, so it stays above LZ13
      {"a logit 31.998 nats below a top of -1", {-1, -32767, -32768, -32768, -32768}, 0,
       {0, -262128, lz, lz, lz}},
      {"mixed, tops at +32767 and a logit 32 nats below", {32767, 32000, -32768, -1, 32767}, 7417,
       {-7417, -13553, lz, lz, -7417}},
      {"mixed negative with one logit at -32767", {-20000, -32768, -20500, -32767, -19000}, 3890,
       {-11890, lz, -15890, -114026, -3890}},
  };
  for (const Case& c : cases) {
    int32_t expected[kNumClasses];
    const int32_t s = spec::log_softmax(c.l, expected);
    expect_eq(s, c.s, std::string("spec normalizer of ") + c.what);
    int32_t observed[kNumClasses];
    log_softmax_q(c.l, observed);
    for (unsigned k = 0; k < kNumClasses; ++k) {
      const std::string where = std::string("log-softmax of ") + c.what + ", class " + std::to_string(k);
      expect_eq(expected[k], c.y[k], "spec " + where);
      expect_eq(observed[k], c.y[k], where);
    }
  }

  // Random frames with the logits drawn from the edges and the whole range, against the rule
  const int16_t edges[] = {-32768, -32767, -32766, -1, 0, 1, 32000, 32766, 32767};
  uint32_t state = 0x2545F491u;
  auto next = [&state]() {
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  };
  unsigned mismatches = 0;
  const unsigned frames = 200000;
  for (unsigned f = 0; f < frames; ++f) {
    int16_t l[kNumClasses];
    const int16_t top = int16_t(int32_t(next() % 65536u) - 32768);
    for (unsigned c = 0; c < kNumClasses; ++c) {
      const uint32_t pick = next();
      switch (pick % 4u) {
        case 0: l[c] = edges[(pick >> 8) % (sizeof(edges) / sizeof(edges[0]))]; break;
        case 1: l[c] = top; break;
        case 2: l[c] = int16_t(std::max<int32_t>(-32768, int32_t(top) - int32_t((pick >> 8) % 33000u))); break;
        default: l[c] = int16_t(int32_t((pick >> 8) % 65536u) - 32768); break;
      }
    }
    int32_t expected[kNumClasses];
    int32_t observed[kNumClasses];
    const int32_t s = spec::log_softmax(l, expected);
    log_softmax_q(l, observed);
    bool above = false;
    for (unsigned c = 0; c < kNumClasses; ++c) {
      if (observed[c] != expected[c] || observed[c] > 0) ++mismatches;
      above |= observed[c] > lz;
    }
    if (s < 0 || s > 13185 || !above) ++mismatches;
  }
  expect_eq(mismatches, 0, "log-softmax of " + std::to_string(frames) +
                               " random frames against section 2.4, s in 0 to 13,185, a class above LZ13");
}

// -----------------------------------------------------------------------------
// Decoder by hand
// -----------------------------------------------------------------------------
std::vector<int16_t> frames_of(const std::vector<std::vector<double>>& probabilities) {
  std::vector<int16_t> logits;
  for (const auto& frame : probabilities) {
    for (double p : frame) logits.push_back(q510(p));
  }
  return logits;
}

void test_decoder() {
  const int32_t lz = -262144;
  expect_eq(log_add_entry(0), 5678, "log-add table entry 0");
  expect_eq(log_add_entry(1), 5551, "log-add table entry 1");
  expect_eq(log_add_entry(255), 3, "log-add table entry 255");
  expect_eq(log_add_entry(256), 0, "log-add table entry 256");
  expect_eq(log_add(lz, 100), 100, "log-add with log zero");
  expect_eq(log_add(0, 0), 5678, "log-add of equal values");
  expect_eq(log_add(-5, -5), 5673, "log-add of equal negative values");
  expect_eq(log_add(0, -300), 5530, "log-add interpolated between entries 1 and 2");
  expect_eq(log_add(0, -65280), 3, "log-add at entry 255");
  expect_eq(log_add(1000, 1000 - 65535), 1000, "log-add at the last interpolated step");
  expect_eq(log_add(0, -65536), 0, "log-add past the table");
  expect_eq(log_add(262143, 262000), 262143, "log-add saturates");
  const int32_t score_zero = -2097152;
  expect_eq(score_log_add_entry(0), 45426, "score log-add table entry 0");
  expect_eq(score_log_add_entry(1), 44410, "score log-add table entry 1");
  expect_eq(score_log_add_entry(384), 0, "score log-add table entry 384");
  expect_eq(score_log_add(score_zero, 100), 100, "score log-add with log zero");
  expect_eq(score_log_add(0, 0), 45426, "score log-add of equal values");
  expect_eq(score_log_add(0, -3072), 43910, "score log-add interpolated between entries 1 and 2");
  expect_eq(score_log_add(1000, 1000 - 786431), 1000, "score log-add at the last interpolated step");
  expect_eq(score_log_add(0, -786432), 0, "score log-add past the table");
  expect_eq(score_log_add(2097151, 2097000), 2097151, "score log-add saturates");

  // Widened logits: five equal classes, one class at log zero
  int32_t y[kNumClasses];
  const int16_t flat[kNumClasses] = {0, 0, 0, 0, 0};
  log_softmax_q(flat, y);
  expect_eq(y[3], -13185, "log-softmax of five equal logits");
  const int16_t one_lz[kNumClasses] = {-32768, 0, 0, 0, 0};
  log_softmax_q(one_lz, y);
  expect_eq(y[0], lz, "log-softmax of a logit at -32768 saturates to log zero");
  expect_eq(y[1], -11357, "log-softmax of four equal logits");

  test_log_softmax_edges();
  uint8_t table[256];
  for (unsigned i = 0; i < 256; ++i) table[i] = uint8_t(i);

  // After a confident "A", blank 0.34, A 0.30, C 0.36 keeps "A" at width 1
  std::vector<int16_t> logits = frames_of({{0.001, 0.996, 0.001, 0.001, 0.001},
                                           {0.34, 0.30, 0.36, 0.0, 0.0}});
  Decode one = decode_chunk(logits, 2, 1, table);
  expect(one.bases == "A", "width 1 keeps A, observed \"" + one.bases + "\"");
  expect(one.moves == std::vector<uint8_t>({1, 0}), "width 1 moves");
  // Logits -7074 and -4 (A): offsets -56560 and 0 give a normalizer of 32, so y = -32 and the index is 1
  int32_t logp[kNumClasses];
  log_softmax_q(&logits[0], logp);
  expect_eq(logp[1], -32, "log-probability of A");
  expect_eq(logp[0], -56592, "log-probability of blank");
  expect_eq(one.quality[0], 1, "quality index of A");

  // A at 0.6: logits -2358 and -523 (A), offsets -14680 and 0, normalizer 4185, y = -4185, index 130
  Decode middle = decode_chunk(frames_of({{0.1, 0.6, 0.1, 0.1, 0.1}}), 1, 1, table);
  expect(middle.bases == "A", "width 1 emits A at 0.6, observed \"" + middle.bases + "\"");
  expect_eq(middle.logp[1], -4185, "log-probability of A at 0.6");
  expect_eq(middle.logp[0], -18865, "log-probability of blank at 0.1");
  if (!middle.quality.empty()) expect_eq(middle.quality[0], 130, "quality index of A at 0.6");

  // Repeats collapse, and a blank between them splits them
  Decode repeat = decode_chunk(frames_of({{0.01, 0.96, 0.01, 0.01, 0.01},
                                          {0.01, 0.96, 0.01, 0.01, 0.01},
                                          {0.96, 0.01, 0.01, 0.01, 0.01},
                                          {0.01, 0.96, 0.01, 0.01, 0.01},
                                          {0.01, 0.01, 0.01, 0.01, 0.96}}),
                               5, 4, table);
  expect(repeat.bases == "AAT", "repeat split by blank, observed \"" + repeat.bases + "\"");
  expect(repeat.moves == std::vector<uint8_t>({1, 0, 0, 1, 1}), "repeat moves");

  Decode blank = decode_chunk(frames_of({{0.9, 0.025, 0.025, 0.025, 0.025},
                                         {0.9, 0.025, 0.025, 0.025, 0.025}}),
                              2, 8, table);
  expect(blank.bases.empty(), "all-blank chunk gives no bases");

  // A base first emitted by the extension at frame 10 is traced to frame 10, not to frame 0,
  // because the fold takes the back-pointer of the larger contribution
  std::vector<std::vector<double>> fold_frames(14, {0.96, 0.01, 0.01, 0.01, 0.01});
  fold_frames[10] = {0.01, 0.96, 0.01, 0.01, 0.01};
  Decode fold = decode_chunk(frames_of(fold_frames), 14, 32, table);
  std::vector<uint8_t> fold_moves(14, 0);
  fold_moves[10] = 1;
  expect(fold.bases == "A", "fold case bases, observed \"" + fold.bases + "\"");
  expect(fold.moves == fold_moves, "fold case moves only at frame 10");
  if (!fold.quality.empty()) {
    const int32_t y_a = fold.logp[10 * kNumClasses + 1];
    expect_eq(fold.quality[0], y_a >= 0 ? 0 : std::min(255, -y_a / 32), "fold case quality from frame 10");
    expect(y_a > -1024, "fold case quality taken from a confident frame");
  }

  // Two paths to "C" beat the single best path "A" at width 4
  Decode merge = decode_chunk(frames_of({{0.35, 0.0, 0.25, 0.0, 0.4},
                                         {0.35, 0.0, 0.25, 0.0, 0.4}}),
                              2, 4, table);
  expect(merge.bases == "T" || merge.bases == "C", "prefix merge, observed \"" + merge.bases + "\"");
}

// -----------------------------------------------------------------------------
// Builders
// -----------------------------------------------------------------------------
bool image_crcs_valid(uint64_t model_addr) {
  ModelImage image = model_read(model_addr);
  std::vector<uint8_t> program(32 * image.header.layers + 256);
  dram_read(model_addr + kModelLayerOffset, program.data(), 32 * image.header.layers);
  dram_read(model_addr + kModelQualOffset, program.data() + 32 * image.header.layers, 256);
  std::vector<uint8_t> weights(image.header.weight_bytes);
  dram_read(image.header.weight_addr, weights.data(), weights.size());
  return image.header.magic == kModelMagic &&
         crc32(program.data(), program.size()) == image.header.prog_crc &&
         crc32(weights.data(), weights.size()) == image.header.weight_crc &&
         image.header.weight_bytes % 32 == 0;
}

// The words of frame_logits (the DPI function cgn_model_logits) for every frame of a prediction:
// each 16-bit field read back as a signed value is the final layer's logit of its class, bits 80
// to 95 are zero, the log-probabilities that the lane decoded are the log-softmax of the fields,
// and a frame past the last gives zeros. rails[0] and rails[1] count the fields at -32768 and 32767.
void check_frame_logits(const Prediction& pred, const std::string& name, unsigned rails[2]) {
  const std::vector<int16_t>& logits = pred.layers.back().logits;
  unsigned wrong = 0;
  rails[0] = rails[1] = 0;
  unsigned wrong_logp = 0;
  expect_eq(logits.size(), size_t(pred.frames) * kNumClasses, name + " final-layer logits per frame");
  for (unsigned f = 0; f < pred.frames; ++f) {
    uint32_t words[3];
    bool inside = frame_logits(pred, f, words);
    int16_t field[kNumClasses];
    for (unsigned c = 0; c < kNumClasses; ++c) {
      unsigned bit = 16 * c;
      field[c] = int16_t(uint16_t(words[bit / 32] >> (bit % 32)));
      wrong += !inside || field[c] != logits[size_t(f) * kNumClasses + c];
      rails[0] += field[c] == -32768;
      rails[1] += field[c] == 32767;
    }
    wrong += words[2] >> 16 != 0;
    int32_t logp[kNumClasses];
    log_softmax_q(field, logp);
    for (unsigned c = 0; c < kNumClasses; ++c) {
      wrong_logp += logp[c] != pred.decode.logp[size_t(f) * kNumClasses + c];
    }
  }
  expect_eq(wrong, 0, name + " frame_logits fields against the final layer");
  expect_eq(wrong_logp, 0, name + " decoded log-probabilities from the frame_logits fields");
  uint32_t past[3] = {1, 1, 1};
  bool outside = frame_logits(pred, pred.frames, past);
  expect(!outside && past[0] == 0 && past[1] == 0 && past[2] == 0, name + " frame_logits past the last frame");
}

void test_builders() {
  const BuildCfg configs[3] = {{64, 1u << 20, 16, 512}, {16, 1u << 16, 2, 512}, {16, 1u << 20, 16, 512}};
  const uint64_t model_addr = 0x10000000;
  const uint64_t weight_addr = 0x20000000;
  const uint64_t sample_addr = 0x30000000;
  for (const BuildCfg& cfg : configs) {
    for (int kind = 0; kind <= 14; ++kind) {
      std::string name = "kind " + std::to_string(kind) + " A " + std::to_string(cfg.array_dim) +
                         " spad " + std::to_string(cfg.spad_bytes >> 10) + " KiB";
      dram_clear();
      auto start = std::chrono::steady_clock::now();
      int bytes = net_build(11 + unsigned(kind), kind, model_addr, weight_addr, cfg);
      double seconds =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
      bool small_spad = cfg.spad_bytes < kSpadSpan;
      if (small_spad && (kind == 1 || kind == 2 || kind == 4 || kind == 14)) {
        expect(bytes < 0, name + " does not fit a 64 KiB scratchpad");
        continue;
      }
      expect(bytes > 0, name + " builds");
      if (bytes <= 0) continue;
      expect(image_crcs_valid(model_addr), name + " CRCs");
      VerifyOutcome verify = program_check(model_addr, cfg);
      expect_eq(verify.result, kind == 8 ? kLoadProgram : kLoadOk,
                name + " VERIFY result (" + verify.reason + ")");

      // Kind 8 breaks the stride rule and no other
      if (kind == 8) {
        expect(verify.reason == "DWPW pointwise shape", name + " refused for its stride (" + verify.reason + ")");
        ModelImage strided = model_read(model_addr);
        for (Layer& layer : strided.layers) {
          if (layer.op == kOpDwpw) layer.stride = 1;
        }
        model_write(model_addr, strided);
        VerifyOutcome restored = program_check(model_addr, cfg);
        expect_eq(restored.result, kLoadOk, name + " at stride 1 (" + restored.reason + ")");
        continue;
      }

      ModelImage image = model_read(model_addr);
      unsigned product = 1;
      for (const Layer& layer : image.layers) product *= layer.stride;
      unsigned n = std::min<unsigned>(kMaxSamples, kMaxFrames * product);
      samples_build(5, 0, n, sample_addr);
      start = std::chrono::steady_clock::now();
      Prediction pred = predict(model_addr, sample_addr, n, 8, 1, cfg.array_dim);
      double predict_seconds =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
      std::printf("  %s: %u layers, %d weight bytes, %u samples, %u frames, %zu bases, "
                  "%u saturations, built in %.2f s, predicted in %.2f s\n",
                  name.c_str(), image.header.layers, bytes, n, pred.frames,
                  pred.decode.bases.size(), pred.norm.saturations, seconds, predict_seconds);
      expect(pred.decode.bases.size() > 0 || kind == 9, name + " emits bases");
      unsigned logit_rails[2];
      check_frame_logits(pred, name, logit_rails);

      // Narrow DWPW chain: a DWPW layer below ArrayDim or off its multiples, and two
      // consecutive DWPW layers with their own depthwise bases and row bytes
      if (kind == 7) {
        bool off_multiple = false;
        bool distinct = false;
        for (size_t l = 0; l < image.layers.size(); ++l) {
          const Layer& layer = image.layers[l];
          if (layer.op != kOpDwpw) continue;
          off_multiple |= layer.cin % cfg.array_dim != 0;
          if (l > 0 && image.layers[l - 1].op == kOpDwpw) {
            const Layer& before = image.layers[l - 1];
            distinct |= before.dw_base != layer.dw_base &&
                        dw_row_bytes(before.cin, cfg.array_dim) != dw_row_bytes(layer.cin, cfg.array_dim);
          }
        }
        expect(off_multiple, name + " has a DWPW layer off the ArrayDim multiples");
        expect(distinct, name + " has consecutive DWPW layers with their own bases and rows");
        expect_eq(n, kMaxSamples, name + " takes MaxSamples samples");
      }
      expect(pred.decode.bases.size() < pred.frames, name + " is not all bases");

      if (kind == 5) {
        unsigned peaked = 0;
        const std::vector<int16_t>& logits = pred.layers.back().logits;
        for (unsigned f = 0; f < pred.frames; ++f) {
          int32_t logp[kNumClasses];
          log_softmax_q(&logits[size_t(f) * kNumClasses], logp);
          int32_t best = *std::max_element(logp, logp + kNumClasses);
          if (std::exp(best / 8192.0) >= 0.9) ++peaked;
        }
        expect_eq(peaked, pred.frames, name + " peaked frames");
        Decode greedy_width = decode_chunk(logits, pred.frames, 1, image.quality);
        std::string greedy;
        unsigned previous = 0;
        for (unsigned f = 0; f < pred.frames; ++f) {
          const int16_t* l = &logits[size_t(f) * kNumClasses];
          unsigned best = unsigned(std::max_element(l, l + kNumClasses) - l);
          if (best != 0 && best != previous) greedy.push_back("-ACGT"[best]);
          previous = best;
        }
        expect(greedy_width.bases == greedy, name + " width 1 equals greedy");
      }

      // Level classifier: equal samples give a blank chunk even at the widest beam
      if (kind == 9) {
        samples_build(6, 1, n, sample_addr);
        Prediction blank = predict(model_addr, sample_addr, n, 32, 1, cfg.array_dim);
        expect(blank.decode.bases.empty() && blank.frames == n,
               name + " equal samples decode to no base at width 32");
      }

      // Rail network: both rails of the stem and of the logits, and zero shifts that clamp and
      // that do not
      if (kind == 13) {
        unsigned high[2] = {0, 0};
        unsigned low[2] = {0, 0};
        unsigned zero_clamped = 0;
        unsigned zero_inside = 0;
        for (size_t l = 0; l < pred.layers.size(); ++l) {
          const LayerRun& run = pred.layers[l];
          bool final_layer = l + 1 == pred.layers.size();
          int64_t top = final_layer ? 32767 : 127;
          LayerParams params = params_read(image.header.weight_addr, run.rec, cfg.array_dim);
          for (size_t e = 0; e < run.acc.size(); ++e) {
            unsigned c = unsigned(e % run.rec.cout);
            int64_t q = requant_q(run.acc[e], params.pw[c]);
            bool clamped = q > top || q < -top - 1;
            high[final_layer] += q > top;
            low[final_layer] += q < -top - 1;
            if (l == 0 && params.pw[c].shift == 0) {
              zero_clamped += clamped;
              zero_inside += !clamped;
            }
          }
        }
        std::printf("  %s: stem %u above and %u below, logits %u above and %u below, shift 0 %u clamped "
                    "and %u inside\n", name.c_str(), high[0], low[0], high[1], low[1], zero_clamped,
                    zero_inside);
        expect(high[0] > 0 && low[0] > 0, name + " stem past both INT8 rails");
        expect(high[1] > 0 && low[1] > 0, name + " logits past both 16-bit rails");
        expect(logit_rails[0] >= low[1] && logit_rails[1] >= high[1],
               name + " frame_logits carries the logits clamped at both 16-bit rails");
        expect(zero_clamped > 0 && zero_inside > 0, name + " stem shift 0 clamped and inside");
      }

      // Event network: mostly confident frames, with a share of two competing classes
      if (kind == 6) {
        unsigned confident = 0;
        unsigned competing = 0;
        const std::vector<int16_t>& logits = pred.layers.back().logits;
        for (unsigned f = 0; f < pred.frames; ++f) {
          int32_t logp[kNumClasses];
          log_softmax_q(&logits[size_t(f) * kNumClasses], logp);
          std::sort(logp, logp + kNumClasses);
          if (std::exp(logp[kNumClasses - 1] / 8192.0) >= 0.9) ++confident;
          if (std::exp(logp[kNumClasses - 2] / 8192.0) >= 0.2) ++competing;
        }
        double frames = double(std::max(1u, pred.frames));
        std::printf("  %s: %.2f of frames confident, %.2f competing\n", name.c_str(),
                    confident / frames, competing / frames);
        expect(confident >= 0.6 * frames, name + " mostly confident frames");
        expect(competing >= 0.05 * frames && competing <= 0.3 * frames,
               name + " share of competing frames");
      }
    }
  }
}

// -----------------------------------------------------------------------------
// VERIFY rules on edited records of the narrow DWPW network
// -----------------------------------------------------------------------------
void test_verify() {
  const BuildCfg cfg = {64, 1u << 20, 16, 512};
  const uint64_t model_addr = 0x10000000;
  const uint64_t weight_addr = 0x20000000;
  dram_clear();
  expect(net_build(3, 7, model_addr, weight_addr, cfg) > 0, "narrow DWPW network builds");
  const ModelImage built = model_read(model_addr);
  expect_eq(program_check(model_addr, cfg).result, kLoadOk, "DWPW with cin 16 and 48 on A 64 passes");

  struct Edit {
    const char* what;
    unsigned layer;
    void (*apply)(Layer&);
    int result;
  };
  const Edit edits[] = {
      {"DWPW stride 2", 1, [](Layer& l) { l.stride = 2; }, kLoadProgram},
      {"DWPW stride 6", 2, [](Layer& l) { l.stride = 6; }, kLoadProgram},
      {"DWPW pointwise kernel 3", 1, [](Layer& l) { l.kernel = 3; }, kLoadProgram},
      {"DWPW pointwise pad 1", 2, [](Layer& l) { l.pad = 1; }, kLoadProgram},
      {"DWPW dw_pad above the reach", 1, [](Layer& l) { l.dw_pad = 9; }, kLoadProgram},
      {"DWPW dw_pad at the reach", 1, [](Layer& l) { l.dw_pad = 8; }, kLoadOk},
      {"residual on 48 channels", 1, [](Layer& l) { l.residual = 1; }, kLoadProgram},
      {"depthwise base off ArrayDim", 2, [](Layer& l) { l.dw_base += 16; }, kLoadProgram},
      {"depthwise region past the staging area", 3, [](Layer& l) { l.dw_base = 0xD0000; },
       kLoadProgram},
      {"CONV stride 6 stays legal", 0, [](Layer& l) { l.stride = 6; }, kLoadOk},
  };
  for (const Edit& edit : edits) {
    ModelImage image = built;
    edit.apply(image.layers[edit.layer]);
    model_write(model_addr, image);
    VerifyOutcome outcome = program_check(model_addr, cfg);
    expect_eq(outcome.result, edit.result, std::string(edit.what) + " (" + outcome.reason + ")");
  }

  // A program CRC that no longer matches
  ModelImage image = built;
  model_write(model_addr, image);
  uint8_t flip = 0;
  dram_read(model_addr + kModelQualOffset, &flip, 1);
  flip ^= 1;
  dram_write(model_addr + kModelQualOffset, &flip, 1);
  expect_eq(program_check(model_addr, cfg).result, kLoadCrc, "quality table changed after the CRC");

  // A broken rule outranks a CRC that differs as well
  image = built;
  image.layers[1].stride = 2;
  model_write(model_addr, image);
  dram_write(model_addr + kModelQualOffset, &flip, 1);
  expect_eq(program_check(model_addr, cfg).result, kLoadProgram, "broken rule and CRC differ");

  // Reserved bits of a record and of weight_addr, with the program CRC written after the edit
  struct Bit {
    const char* what;
    unsigned byte;
    uint8_t mask;
  };
  const Bit bits[] = {
      {"record bit 202", kModelLayerOffset + 32 * 2 + 25, 0x04},
      {"record bit 255", kModelLayerOffset + 32 * 0 + 31, 0x80},
      {"weight_addr bit 40", 29, 0x01},
      {"weight_addr bit 63", 31, 0x80},
  };
  for (const Bit& bit : bits) {
    image = built;
    model_write(model_addr, image);
    uint8_t bytes[kModelImageBytes];
    dram_read(model_addr, bytes, sizeof(bytes));
    bytes[bit.byte] |= bit.mask;
    std::vector<uint8_t> program(bytes + kModelLayerOffset,
                                 bytes + kModelLayerOffset + 32 * image.header.layers);
    program.insert(program.end(), bytes + kModelQualOffset, bytes + kModelQualOffset + 256);
    uint32_t crc = crc32(program.data(), program.size());
    for (unsigned i = 0; i < 4; ++i) bytes[8 + i] = uint8_t(crc >> (8 * i));
    dram_write(model_addr, bytes, sizeof(bytes));
    VerifyOutcome outcome = program_check(model_addr, cfg);
    expect_eq(outcome.result, kLoadProgram, std::string(bit.what) + " set (" + outcome.reason + ")");
  }
}

// -----------------------------------------------------------------------------
// VERIFY region overlaps within one layer
// -----------------------------------------------------------------------------
Layer test_layer(unsigned op, unsigned cin, unsigned cout, unsigned stride, unsigned residual) {
  Layer layer;
  layer.op = op;
  layer.cin = cin;
  layer.cout = cout;
  layer.stride = stride;
  layer.residual = residual;
  layer.dw_kernel = 3;
  layer.dw_dilation = 1;
  layer.dw_pad = 1;
  return layer;
}

// Layer 0 takes MaxSamples to 1,707 steps of 3 channels at stride 3, so a packed map of 3 channels
// is 5,121 bytes and ends one byte into the next word at both array sizes
VerifyOutcome overlap_case(const BuildCfg& cfg, Layer middle, uint32_t l0_in, uint32_t l0_out,
                           uint32_t final_out, unsigned l0_stride = 3) {
  const uint64_t model_addr = 0x10000000;
  ModelImage image;
  image.header.array_dim = cfg.array_dim;
  image.header.weight_addr = 0x20000000;
  Layer first = test_layer(kOpConv, 1, 3, l0_stride, 0);
  first.in_base = l0_in;
  first.out_base = l0_out;
  Layer last = test_layer(kOpConv, middle.cout, kNumClasses, 1, 0);
  last.in_base = middle.out_base;
  last.out_base = final_out;
  image.layers = {first, middle, last};

  // Every layer shares one parameter block and one tile area at offset 0
  uint64_t bytes = kParamBlockBytes;
  for (const Layer& layer : image.layers) {
    TileMap map = tile_map(layer, cfg.array_dim);
    bytes = std::max<uint64_t>(bytes, uint64_t(map.out_groups) * map.row_groups * cfg.array_dim * cfg.array_dim);
  }
  image.header.weight_bytes = uint32_t(bytes);
  model_write(model_addr, image);
  model_seal(model_addr);
  return program_check(model_addr, cfg);
}

void test_verify_regions() {
  const BuildCfg configs[2] = {{64, 1u << 20, 16, 512}, {16, 1u << 16, 2, 512}};
  for (const BuildCfg& cfg : configs) {
    const unsigned a = cfg.array_dim;
    auto up = [a](uint64_t bytes) { return uint32_t((bytes + a - 1) / a * a); };
    const uint32_t packed = 3 * 1707;
    const uint32_t wide = a * 1707;
    const uint32_t strided = a * 854;
    const uint32_t depthwise = a * 1024;
    const std::string name = " (A " + std::to_string(a) + ")";

    struct Case {
      const char* what;
      Layer layer;
      const char* reason;
    };
    std::vector<Case> cases;
    Layer layer = test_layer(kOpConv, 3, a, 1, 0);
    layer.in_base = 0;
    layer.out_base = packed - 1;
    layer.out_base -= layer.out_base % a;
    cases.push_back({"output one byte into input", layer, "output overlaps input"});
    layer.out_base = 0;
    layer.in_base = wide;
    cases.push_back({"output ending at input", layer, ""});

    layer = test_layer(kOpConv, 3, a, 2, 1);
    layer.res_base = 0;
    layer.out_base = strided - a;
    layer.in_base = up(2 * strided);
    cases.push_back({"output one word into residual", layer, "output overlaps residual"});
    layer.out_base = strided;
    cases.push_back({"output starting at residual end", layer, ""});
    layer.out_base = 0;
    layer.res_base = strided;
    cases.push_back({"output ending at residual", layer, ""});
    layer.in_base = strided;
    layer.res_base = strided;
    cases.push_back({"residual on the input", layer, ""});

    layer = test_layer(kOpDwpw, 3, 3, 1, 0);
    layer.out_base = 0;
    layer.dw_base = packed - packed % a;
    layer.in_base = up(packed) + depthwise;
    cases.push_back({"depthwise one byte into output", layer, "output overlaps depthwise"});
    layer.dw_base = 0;
    layer.out_base = depthwise;
    layer.in_base = depthwise + up(packed);
    cases.push_back({"depthwise ending at output", layer, ""});

    layer.in_base = 0;
    layer.dw_base = packed - packed % a;
    layer.out_base = up(packed) + depthwise;
    cases.push_back({"input one byte into depthwise", layer, "depthwise overlaps input"});
    layer.dw_base = 0;
    layer.in_base = depthwise;
    layer.out_base = depthwise + up(packed);
    cases.push_back({"depthwise ending at input", layer, ""});

    for (const Case& c : cases) {
      VerifyOutcome outcome = overlap_case(cfg, c.layer, 0, c.layer.in_base, c.layer.in_base);
      expect_eq(outcome.result, c.reason[0] ? kLoadProgram : kLoadOk,
                std::string(c.what) + name + " (" + outcome.reason + ")");
      if (c.reason[0]) {
        expect(outcome.reason == c.reason, std::string(c.what) + name + " reason " + outcome.reason);
      }
    }

    // DWPW with residual after a stride-6 layer 0 (854 steps). At A = 16 its residual, depthwise and
    // output regions need 43,712 bytes against 38,912 below the staging area, so these run at A = 64
    std::vector<Case> dw_cases;
    const uint32_t res_bytes = a * 854;
    layer = test_layer(kOpDwpw, 3, a, 1, 1);
    layer.res_base = 0;
    layer.in_base = 0;
    layer.dw_base = res_bytes - a;
    layer.out_base = layer.dw_base + depthwise;
    dw_cases.push_back({"depthwise one word into residual", layer, "depthwise overlaps residual"});
    layer.residual = 0;
    dw_cases.push_back({"depthwise on an unused residual region", layer, ""});
    layer.residual = 1;
    layer.dw_base = res_bytes;
    layer.out_base = layer.dw_base + depthwise;
    dw_cases.push_back({"depthwise starting at residual end", layer, ""});
    layer.dw_base = 0;
    layer.res_base = depthwise - a;
    layer.in_base = layer.res_base + res_bytes;
    layer.out_base = layer.in_base + up(3 * 854);
    dw_cases.push_back({"residual one word into depthwise", layer, "depthwise overlaps residual"});
    layer.res_base = depthwise;
    layer.in_base = depthwise;
    layer.out_base = depthwise + res_bytes;
    dw_cases.push_back({"residual starting at depthwise end", layer, ""});
    for (const Case& c : dw_cases) {
      if (a < 64) break;
      VerifyOutcome outcome = overlap_case(cfg, c.layer, 0, c.layer.in_base, c.layer.in_base, 6);
      expect_eq(outcome.result, c.reason[0] ? kLoadProgram : kLoadOk,
                std::string(c.what) + name + " (" + outcome.reason + ")");
      if (c.reason[0]) {
        expect(outcome.reason == c.reason, std::string(c.what) + name + " reason " + outcome.reason);
      }
    }

    // Layer 0 input and final output are never checked, so both may sit on other regions
    layer = test_layer(kOpConv, 3, a, 1, 0);
    layer.out_base = 0;
    layer.in_base = wide;
    VerifyOutcome outcome = overlap_case(cfg, layer, wide, wide, 0);
    expect_eq(outcome.result, kLoadOk, "layer 0 input and final output ignored" + name + " (" +
                                           outcome.reason + ")");
  }
}

// -----------------------------------------------------------------------------
// VERIFY bounds of the weight image
// -----------------------------------------------------------------------------
struct BoundsLayer {
  Layer layer;
  unsigned out_groups;
  unsigned row_groups;
};

// One layer of each row-group case after a stride-6 stem (854 steps). The channel counts
// give P = 2 at both array sizes, so a dilated layer of kernel 4 has 4 row groups against 2
// by the undilated rule.
std::vector<BoundsLayer> bounds_layers(unsigned a) {
  const unsigned narrow = a / 2 - 1;
  const unsigned wide = 3 * a / 2;
  std::vector<BoundsLayer> layers;
  Layer layer = test_layer(kOpConv, 1, narrow, 6, 0);
  layer.kernel = 15;
  layer.pad = 7;
  layers.push_back({layer, 1, 1});
  layer = test_layer(kOpConv, narrow, wide, 1, 0);
  layer.kernel = 5;
  layer.pad = 2;
  layers.push_back({layer, 2, 3});
  layer = test_layer(kOpConv, wide, narrow, 1, 0);
  layer.kernel = 3;
  layer.pad = 1;
  layers.push_back({layer, 1, 6});
  layer = test_layer(kOpConv, narrow, kNumClasses, 1, 0);
  layer.kernel = 4;
  layer.dilation = 3;
  layer.pad = 4;
  layers.push_back({layer, 1, 4});

  // Regions in two ping-pong areas
  uint32_t second = uint32_t((854 * narrow + a - 1) / a * a);
  for (size_t l = 0; l < layers.size(); ++l) {
    layers[l].layer.in_base = l % 2 ? 0 : second;
    layers[l].layer.out_base = l % 2 ? second : 0;
  }
  layers[0].layer.in_base = 0;
  return layers;
}

// Parameter blocks first, then the tiles of each layer in turn, so the final layer's tiles
// end the image
ModelImage bounds_image(const std::vector<BoundsLayer>& layers, unsigned a) {
  ModelImage image;
  image.header.array_dim = a;
  image.header.weight_addr = 0x20000000;
  uint64_t cursor = uint64_t(kParamBlockBytes) * layers.size();
  for (size_t l = 0; l < layers.size(); ++l) {
    Layer layer = layers[l].layer;
    layer.param_off = uint32_t(kParamBlockBytes * l);
    layer.tile_off = uint32_t(cursor);
    cursor += uint64_t(layers[l].out_groups) * layers[l].row_groups * a * a;
    image.layers.push_back(layer);
  }
  image.header.weight_bytes = uint32_t(cursor);
  return image;
}

void test_verify_bounds() {
  const BuildCfg configs[2] = {{64, 1u << 20, 16, 512}, {16, 1u << 16, 2, 512}};
  const uint64_t model_addr = 0x10000000;
  const uint64_t top = 1ull << 40;
  for (const BuildCfg& cfg : configs) {
    const unsigned a = cfg.array_dim;
    const std::string name = " (A " + std::to_string(a) + ")";
    const std::vector<BoundsLayer> layers = bounds_layers(a);
    const ModelImage base = bounds_image(layers, a);
    const uint32_t end = base.header.weight_bytes;
    dram_clear();

    auto check = [&](ModelImage image, int result, const char* reason, int layer, const std::string& what) {
      model_write(model_addr, image);
      model_seal(model_addr);
      VerifyOutcome outcome = program_check(model_addr, cfg);
      expect_eq(outcome.result, result, what + name + " (" + outcome.reason + ")");
      if (result == kLoadProgram) {
        expect(outcome.reason == reason && outcome.layer == layer,
               what + name + " reason " + outcome.reason + " in layer " + std::to_string(outcome.layer));
      }
    };

    check(base, kLoadOk, "", -1, "tiles of the final layer end the image");

    // Tiles of each row-group case, at the image end and one beat past it
    for (size_t l = 0; l < layers.size(); ++l) {
      const uint32_t tiles = layers[l].out_groups * layers[l].row_groups * a * a;
      const std::string group = " of layer " + std::to_string(l) + ", " + std::to_string(layers[l].out_groups) +
                                " x " + std::to_string(layers[l].row_groups) + " tiles";
      TileMap map = tile_map(layers[l].layer, a);
      expect(map.out_groups == layers[l].out_groups && map.row_groups == layers[l].row_groups,
             "tile map" + group + name);
      ModelImage image = base;
      image.layers[l].tile_off = end - tiles;
      check(image, kLoadOk, "", -1, "tiles at the image end" + group);
      image.layers[l].tile_off = end - tiles + kBeatBytes;
      check(image, kLoadProgram, "tiles past the image", int(l), "tiles one beat past the image end" + group);
    }
    ModelImage image = base;
    image.header.weight_bytes = end - kBeatBytes;
    check(image, kLoadProgram, "tiles past the image", 3, "weight_bytes one beat short of the final tiles");
    image = base;
    image.layers[1].tile_off = 0xFFFFFFE0u;
    check(image, kLoadProgram, "tiles past the image", 1, "tile_off at the top of its range");

    // Parameter block at the image end and one beat past it
    image = base;
    image.layers[2].param_off = end - kParamBlockBytes;
    check(image, kLoadOk, "", -1, "parameter block at the image end");
    image.layers[2].param_off += kBeatBytes;
    check(image, kLoadProgram, "parameter block past the image", 2, "parameter block one beat past the image end");
    image.layers[2].param_off = 0xFFFFFFE0u;
    check(image, kLoadProgram, "parameter block past the image", 2, "param_off at the top of its range");

    // Offsets off the 32-byte grid, inside the image
    const struct {
      const char* what;
      unsigned layer;
      unsigned param_step;
      unsigned tile_step;
      const char* reason;
    } steps[] = {
        {"param_off one beat up", 1, 32, 0, ""},
        {"param_off 16 bytes up", 1, 16, 0, "param_off alignment"},
        {"param_off one byte up", 1, 1, 0, "param_off alignment"},
        {"tile_off one beat up", 0, 0, 32, ""},
        {"tile_off 16 bytes up", 0, 0, 16, "tile_off alignment"},
        {"tile_off 8 bytes up", 2, 0, 8, "tile_off alignment"},
    };
    for (const auto& step : steps) {
      image = base;
      image.layers[step.layer].param_off += step.param_step;
      image.layers[step.layer].tile_off += step.tile_step;
      check(image, step.reason[0] ? kLoadProgram : kLoadOk, step.reason, int(step.layer), step.what);
    }

    // The image against the top of the 40-bit address space
    image = base;
    image.header.weight_addr = top - end;
    check(image, kLoadOk, "", -1, "image ending at 2^40");
    image.header.weight_addr += kBeatBytes;
    check(image, kLoadProgram, "image past 2^40", 0, "image one beat past 2^40");
    image.header.weight_addr = top - kBeatBytes;
    check(image, kLoadProgram, "image past 2^40", 0, "image starting in the last beat below 2^40");
    image = base;
    image.header.weight_addr = top - end - kBeatBytes;
    image.header.weight_bytes = end + kBeatBytes;
    check(image, kLoadOk, "", -1, "image one beat longer ending at 2^40");
    image.header.weight_bytes += kBeatBytes;
    check(image, kLoadProgram, "image past 2^40", 0, "image two beats longer past 2^40");

    // The first broken layer is reported, and a broken rule outranks a weight CRC that differs
    image = base;
    image.layers[3].tile_off = end;
    image.layers[1].param_off = end;
    check(image, kLoadProgram, "parameter block past the image", 1, "layers 1 and 3 past the image end");
    image = base;
    image.layers[0].tile_off = end;
    model_write(model_addr, image);
    model_seal(model_addr);
    dram_write32(model_addr + 12, dram_read32(model_addr + 12) ^ 1u);
    expect_eq(program_check(model_addr, cfg).result, kLoadProgram, "tiles past the image and weight CRC differ" + name);
    image = base;
    model_write(model_addr, image);
    model_seal(model_addr);
    dram_write32(model_addr + 12, dram_read32(model_addr + 12) ^ 1u);
    expect_eq(program_check(model_addr, cfg).result, kLoadCrc, "weight CRC differs within the bounds" + name);
  }
}

// -----------------------------------------------------------------------------
// Dump of generated chunks for the NumPy checks
// -----------------------------------------------------------------------------
int dump_chunks(const std::string& dir, unsigned count, int only_kind, int only_beam) {
  const BuildCfg cfg = {64, 1u << 20, 16, 512};
  const uint64_t model_addr = 0x10000000;
  const uint64_t weight_addr = 0x20000000;
  const uint64_t sample_addr = 0x30000000;
  static const int kKinds[] = {3, 3, 1, 0, 4, 3, 5, 3};
  for (unsigned i = 0; i < count; ++i) {
    dram_clear();
    int kind = only_kind >= 0 ? only_kind : kKinds[i % 8];
    if (net_build(100 + i, kind, model_addr, weight_addr, cfg) < 0) continue;
    ModelImage image = model_read(model_addr);
    unsigned product = 1;
    for (const Layer& layer : image.layers) product *= layer.stride;
    unsigned limit = std::min<unsigned>(kMaxSamples, kMaxFrames * product);
    unsigned n = 1 + (i * 7919u) % limit;
    // The event network is built for the random walk, so it never sees uniform noise
    samples_build(200 + i, int(i % 3 == 2 && kind != 6 ? 4 : 0), n, sample_addr);
    unsigned beam = only_beam >= 0 ? unsigned(only_beam) : 1 + (i * 13u) % 32;
    Prediction pred = predict(model_addr, sample_addr, n, beam, 1, cfg.array_dim);
    char name[32];
    std::snprintf(name, sizeof(name), "/chunk%04u", i);
    dump(pred, dir + name);
  }
  std::printf("dumped %u chunks under %s\n", count, dir.c_str());
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc >= 3 && std::string(argv[1]) == "--dump") {
    unsigned count = argc >= 4 ? unsigned(std::atoi(argv[3])) : 16;
    if (argc >= 6) set_hash_width(unsigned(std::atoi(argv[5])));
    return dump_chunks(argv[2], count, argc >= 5 ? std::atoi(argv[4]) : -1,
                       argc >= 7 ? std::atoi(argv[6]) : -1);
  }
  test_numeric();
  test_normalize();
  test_convolution();
  test_tile_rows();
  test_result_area();
  test_decoder();
  test_verify();
  test_verify_regions();
  test_verify_bounds();
  test_builders();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

#endif  // CGN_MODEL_SELFTEST
