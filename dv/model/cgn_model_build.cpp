// =============================================================================
// cgn_model_build.cpp
// Scenario builders for networks, weight images and samples
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <map>

#include "cgn_model.h"

namespace cgn {

namespace {

// -----------------------------------------------------------------------------
// Builder kind of each model address, for the dumps
// -----------------------------------------------------------------------------
struct BuiltKind {
  int kind = -1;
  uint64_t weight_addr = 0;
  uint32_t weight_crc = 0;
};

std::map<uint64_t, BuiltKind>& built_kinds() {
  static std::map<uint64_t, BuiltKind> kinds;
  return kinds;
}

// -----------------------------------------------------------------------------
// Deterministic random numbers
// -----------------------------------------------------------------------------
struct Rng {
  uint64_t state;

  explicit Rng(uint64_t seed) : state(seed) {}

  uint64_t next() {
    state += 0x9E3779B97F4A7C15ull;
    uint64_t z = state;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }

  unsigned below(unsigned n) { return n == 0 ? 0 : unsigned(next() % n); }
  int range(int lo, int hi) { return lo + int(below(unsigned(hi - lo + 1))); }
  double unit() { return double(next() >> 11) / double(1ull << 53); }
  bool chance(double p) { return unit() < p; }
};

constexpr uint16_t kInputScale = 0x1000;  // 16.0 in Q8.8: one MAD maps to 16

// Peaked head, indexed by class: the quantized feature value that selects the class, and a
// small bias offset per class so that no two losing classes tie exactly
constexpr int kPeakCenter[kNumClasses] = {0, -100, -50, 50, 100};
constexpr int kPeakOffset[kNumClasses] = {150, 0, 60, 100, 30};
constexpr int kPeakWeight = 80;

// Triangular bins of the peaked and level heads: 127 at the centre, 0 from kBinWidth away
constexpr int kBinWidth = 50;
constexpr int kBinTop = 127;

// Level classifier: the input is clamped to +-100 and binned around the five levels. A
// blank frame leaves the bases 13 nats below it, so a 1,024-frame blank chunk has no base.
constexpr int kLevelClamp = 100;
constexpr int kLevelWeight = 105;

// Head range on the calibration chunk, and the standard deviation a calibrated head aims at
constexpr double kHeadLimit = 16384.0;
constexpr double kHeadSigma = 4000.0;
constexpr double kHeadMargin = 0.97;

// Tie head: four times the standard deviation of a calibrated head, so most logits saturate
// and classes tie at either end of the range
constexpr double kTieSigma = 16000.0;

// Event head: a triangle of half-width kBumpWidth turns the step size into a stay level and
// the level after the step into four overlapping base bins centred on kBinCenter
constexpr int kBumpWidth = 85;
constexpr int kBinCenter[kNumClasses - 1] = {-128, -43, 43, 127};
constexpr int kEventTaps = 6;
constexpr int kEventWeight = 16;

// Event head in tenths of a nat per feature step of 127, scaled to Q5.10 by kHeadMult
constexpr int kHeadBlank = 60;
constexpr int kHeadBin = 60;
constexpr int kHeadStay = 50;
constexpr int kHeadBaseBias = -1270;
constexpr uint16_t kHeadMult = 52838;  // 1024 / 1270 in 0.16
constexpr uint8_t kHeadShift = 16;

// Rail stem, per channel. Over every INT8 input, channels 0, 4, 6 and 15 give q above 127,
// channels 1, 5 and 7 below -128, channels 2, 8, 10 and 14 stay in range, and channels 3, 9,
// 11, 12 and 13 clamp on some steps only. Channel 3 gives 9y, which clamps at |y| >= 15.
constexpr unsigned kRailChannels = 16;

struct RailChannel {
  int tap[3];
  int32_t bias;
  uint16_t mult;
  uint8_t shift;
};

constexpr RailChannel kRailStem[kRailChannels] = {
    {{1, 2, 1}, 1000, 1, 0},
    {{-1, 1, -1}, -1000, 1, 0},
    {{0, 1, 0}, 0, 1, 0},
    {{0, 9, 0}, 0, 1, 0},
    {{5, 7, 3}, 20000, 40000, 8},
    {{3, -7, 5}, -20000, 40000, 8},
    {{127, 127, 127}, 2147483647, 65535, 0},
    {{-128, -128, -128}, -2147483647 - 1, 65535, 0},
    {{0, 1, 0}, 0, 1, 1},
    {{1, 1, 1}, 0, 1, 0},
    {{1, 1, 1}, 0, 21845, 16},
    {{40, 40, 40}, 0, 65535, 20},
    {{0, 2, 0}, 100, 1, 0},
    {{0, -2, 0}, -100, 1, 0},
    {{127, 127, 127}, 2147483647, 65535, 63},
    {{127, 127, 127}, 2147483647, 65535, 40},
};

constexpr unsigned kRailIdentity = 2;
constexpr unsigned kRailMix = 3;

// Rail head: blank, A, C and G read 75 x channel 3 and a share of channel 2 at multiplier 4
// and shift 0. T reads every other channel with weight 1 at multiplier 8 and shift 1.
constexpr int kRailMixWeight = 75;
constexpr int kRailIdWeight[kNumClasses] = {0, 20, 15, -10, 0};
constexpr int32_t kRailHeadBias[kNumClasses] = {0, -4000, -3250, -1500, -7500};

// -----------------------------------------------------------------------------
// Network shapes
// -----------------------------------------------------------------------------
Layer conv(unsigned cin, unsigned cout, unsigned kernel, unsigned stride, unsigned dilation,
           unsigned pad, unsigned act) {
  Layer layer;
  layer.op = kOpConv;
  layer.act = act;
  layer.kernel = kernel;
  layer.stride = stride;
  layer.dilation = dilation;
  layer.pad = pad;
  layer.cin = cin;
  layer.cout = cout;
  // Unused depthwise fields hold legal values, so a range check of every record passes
  layer.dw_kernel = 1;
  layer.dw_dilation = 1;
  return layer;
}

Layer dwpw(unsigned channels, unsigned dw_kernel, unsigned dw_dilation, unsigned dw_pad,
           unsigned act, bool residual, unsigned cout = 0) {
  Layer layer = conv(channels, cout == 0 ? channels : cout, 1, 1, 1, 0, act);
  layer.op = kOpDwpw;
  layer.residual = residual ? 1 : 0;
  layer.dw_kernel = dw_kernel;
  layer.dw_dilation = dw_dilation;
  layer.dw_pad = dw_pad;
  return layer;
}

unsigned pick_channels(Rng& rng, unsigned array_dim, unsigned limit) {
  unsigned choice = rng.below(5);
  unsigned channels;
  if (choice == 0) {
    channels = 1 + rng.below(std::max(1u, array_dim - 1));
  } else if (choice == 1) {
    channels = array_dim;
  } else if (choice == 2) {
    channels = array_dim * (1 + rng.below(4));
  } else {
    channels = 1 + rng.below(256);
  }
  return std::max(1u, std::min({channels, limit, 256u}));
}

std::vector<Layer> random_shapes(Rng& rng, unsigned array_dim, unsigned channel_limit) {
  std::vector<Layer> layers;
  unsigned count = 1 + rng.below(4);
  unsigned stride_room = 6;
  unsigned cin = 1;
  for (unsigned l = 0; l < count; ++l) {
    bool final_layer = l + 1 == count;
    unsigned cout = final_layer ? kNumClasses : pick_channels(rng, array_dim, channel_limit);
    unsigned kernel = 1 + rng.below(15);
    unsigned stride = 1;
    if (stride_room > 1 && rng.chance(0.4)) {
      stride = 1 + rng.below(stride_room);
      stride_room /= stride;
    }
    unsigned dilation = rng.chance(0.5) ? 1 : 2 + rng.below(7);
    unsigned reach = (kernel - 1) * dilation;
    unsigned pad = rng.chance(0.6) ? reach / 2 : rng.below(reach + 1);
    unsigned act = rng.below(3);
    Layer layer = conv(cin, cout, kernel, stride, dilation, pad, act);
    if (!final_layer && l > 0 && stride == 1 && cin == cout && cout >= array_dim && rng.chance(0.5)) {
      layer.residual = 1;
    }
    layers.push_back(layer);
    cin = cout;
  }
  return layers;
}

// Narrow DWPW chain: 16, 48 and 100 channels, so consecutive DWPW layers differ in their
// depthwise row bytes. The 64 KiB scratchpad takes a stride-36 stem and 12, 48 and 16 channels.
std::vector<Layer> narrow_dwpw(unsigned array_dim, bool small_spad) {
  std::vector<Layer> layers;
  if (small_spad) {
    layers.push_back(conv(1, 8, 15, 6, 1, 7, kActRelu));
    layers.push_back(conv(8, 12, 5, 6, 1, 2, kActRelu));
    layers.push_back(dwpw(12, 9, 1, 4, kActTable, false, 48));
    layers.push_back(dwpw(48, 5, 2, 4, kActRelu, false, 16));
    layers.push_back(dwpw(16, 3, 3, 3, kActTable, 16 >= array_dim, 16));
    layers.push_back(conv(16, 5, 1, 1, 1, 0, kActNone));
  } else {
    layers.push_back(conv(1, 16, 15, 5, 1, 7, kActRelu));
    layers.push_back(dwpw(16, 9, 1, 4, kActTable, false, 48));
    layers.push_back(dwpw(48, 5, 2, 4, kActRelu, false, 100));
    layers.push_back(dwpw(100, 3, 3, 3, kActTable, 100 >= array_dim, 100));
    layers.push_back(conv(100, 5, 1, 1, 1, 0, kActNone));
  }
  return layers;
}

std::vector<Layer> shapes(int kind, Rng& rng, unsigned array_dim, unsigned channel_limit,
                          bool small_spad) {
  std::vector<Layer> layers;
  switch (kind) {
    case 0:
      layers.push_back(conv(1, 5, 5, 1, 1, 2, kActNone));
      break;
    case 1:
      layers.push_back(conv(1, 16, 5, 1, 1, 2, kActRelu));
      layers.push_back(conv(16, 64, 5, 1, 1, 2, kActRelu));
      layers.push_back(conv(64, 64, 15, 5, 1, 7, kActRelu));
      layers.push_back(conv(64, 5, 1, 1, 1, 0, kActNone));
      break;
    case 2:
      layers.push_back(conv(1, 16, 5, 1, 1, 2, kActRelu));
      layers.push_back(conv(16, 64, 5, 1, 1, 2, kActRelu));
      layers.push_back(conv(64, 256, 15, 5, 1, 7, kActRelu));
      for (unsigned b = 0; b < 8; ++b) {
        layers.push_back(dwpw(256, 15, 1, 7, b % 2 ? kActRelu : kActTable, true));
      }
      layers.push_back(conv(256, 5, 1, 1, 1, 0, kActNone));
      break;
    case 3:
      layers = random_shapes(rng, array_dim, channel_limit);
      break;
    case 4:
      layers.push_back(conv(1, array_dim, 7, 3, 1, 3, kActRelu));
      layers.push_back(dwpw(array_dim, 9, 2, 8, kActTable, true));
      layers.push_back(conv(array_dim, 5, 1, 1, 1, 0, kActNone));
      break;
    case 5:
      layers.push_back(conv(1, 4, 5, 1, 1, 2, kActNone));
      layers.push_back(conv(4, 1, 3, 1, 1, 1, kActTable));
      layers.push_back(conv(1, 5, 1, 1, 1, 0, kActTable));
      layers.push_back(conv(5, 5, 1, 1, 1, 0, kActNone));
      break;
    // Event network: a step detector and a level binner in place of a trained basecaller
    case 6:
      layers.push_back(conv(1, 2, kEventTaps, 2, 1, 2, kActNone));
      layers.push_back(conv(2, 5, 1, 1, 1, 0, kActTable));
      layers.push_back(conv(5, 5, 1, 1, 1, 0, kActNone));
      break;
    case 7:
    case 8:
      layers = narrow_dwpw(array_dim, small_spad);
      break;
    // Level classifier: the class follows the INT8 input level alone
    case 9:
      layers.push_back(conv(1, 1, 1, 1, 1, 0, kActTable));
      layers.push_back(conv(1, 5, 1, 1, 1, 0, kActTable));
      layers.push_back(conv(5, 5, 1, 1, 1, 0, kActNone));
      break;
    // MaxLayers layers: a stride-6 stem, narrow CONV layers with a DWPW layer in every five, head
    case 10:
      layers.push_back(conv(1, 8, 15, 6, 1, 7, kActRelu));
      for (unsigned l = 1; l + 1 < kMaxLayers; ++l) {
        if (l % 5 == 0) {
          layers.push_back(dwpw(8, 3, 1 + l % 3, 1, l % 2 ? kActRelu : kActTable, false));
        } else {
          layers.push_back(conv(8, 8, 1 + 2 * (l % 3), 1, 1, l % 3, l % 3 == 0 ? kActTable : kActRelu));
        }
      }
      layers.push_back(conv(8, 5, 1, 1, 1, 0, kActNone));
      break;
    // A narrow map of two time blocks whose boundary falls inside a word, made by a layer of
    // nine row groups and read by a DWPW layer whose depthwise reaches no step past its block
    case 11:
      layers.push_back(conv(1, 16, 15, 6, 1, 7, kActRelu));
      layers.push_back(conv(16, 8, 9, 1, 1, 4, kActRelu));
      layers.push_back(dwpw(8, 3, 1, 2, kActTable, false));
      layers.push_back(conv(8, 5, 1, 1, 1, 0, kActNone));
      break;
    case 12:
      layers.push_back(conv(1, 5, 5, 1, 1, 2, kActNone));
      break;
    // Rail network: a stem whose channels clamp by construction, and a head that clamps on
    // strong input levels
    case 13:
      layers.push_back(conv(1, kRailChannels, 3, 3, 1, 1, kActNone));
      layers.push_back(conv(kRailChannels, 5, 1, 1, 1, 0, kActNone));
      break;
    // Read-bound stack for short chunks
    case 14:
      layers.push_back(conv(1, 64, 5, 5, 1, 2, kActRelu));
      layers.push_back(conv(64, 64, 15, 1, 1, 7, kActRelu));
      layers.push_back(conv(64, 5, 1, 1, 1, 0, kActNone));
      break;
    default:
      break;
  }
  return layers;
}

// -----------------------------------------------------------------------------
// Region placement for MaxSamples samples
// -----------------------------------------------------------------------------
uint32_t round_up(uint64_t value, uint64_t step) { return uint32_t((value + step - 1) / step * step); }

bool place_regions(std::vector<Layer>& layers, const BuildCfg& cfg, bool separate_dw) {
  const unsigned a = cfg.array_dim;
  uint64_t staging = uint64_t(cfg.spad_bytes) - kInt8AreaBytes - uint64_t(cfg.raw_areas) * kRawAreaBytes;
  if (int64_t(staging) <= 0) return false;

  // Ping-pong: even layers write region 0, odd layers region 1
  uint64_t size[2] = {0, 0};
  uint64_t dw_size = 0;
  std::vector<uint64_t> dw_sizes(layers.size(), 0);
  unsigned steps = kMaxSamples;
  for (size_t l = 0; l < layers.size(); ++l) {
    const Layer& layer = layers[l];
    if (layer.op == kOpDwpw) {
      // One time block uses the first half only, longer maps both halves of AccDepth steps
      uint64_t rows = steps <= cfg.acc_depth ? steps : 2 * uint64_t(cfg.acc_depth);
      dw_sizes[l] = round_up(rows * dw_row_bytes(layer.cin, a), a);
      dw_size = std::max<uint64_t>(dw_size, dw_sizes[l]);
    }
    steps = out_steps(steps, layer.stride);
    if (l + 1 < layers.size()) {
      uint64_t bytes = round_up(uint64_t(steps) * row_bytes(layer.cout, a), a);
      size[l % 2] = std::max(size[l % 2], bytes);
    }
  }
  uint32_t base[2] = {0, round_up(size[0], a)};
  uint64_t dw_base = round_up(uint64_t(base[1]) + size[1], a);
  if (!separate_dw && dw_base + dw_size > staging) return false;

  // Separate depthwise regions follow one another
  for (size_t l = 0; l < layers.size(); ++l) {
    Layer& layer = layers[l];
    layer.in_base = l == 0 ? 0 : base[(l - 1) % 2];
    layer.out_base = l + 1 < layers.size() ? base[l % 2] : 0;
    layer.res_base = layer.residual ? layer.in_base : 0;
    layer.dw_base = 0;
    if (layer.op != kOpDwpw) continue;
    layer.dw_base = uint32_t(dw_base);
    if (separate_dw) {
      if (dw_base + dw_sizes[l] > staging) return false;
      dw_base = round_up(dw_base + dw_sizes[l], a);
    }
  }
  return true;
}

unsigned stride_product(const std::vector<Layer>& layers) {
  unsigned product = 1;
  for (const Layer& layer : layers) product *= layer.stride;
  return product;
}

// -----------------------------------------------------------------------------
// Weight image
// -----------------------------------------------------------------------------
class Builder {
 public:
  Builder(const BuildCfg& cfg, uint64_t model_addr, uint64_t weight_addr, Rng& rng)
      : cfg_(cfg), model_addr_(model_addr), weight_addr_(weight_addr), rng_(rng) {}

  void layout(std::vector<Layer>& layers) {
    const unsigned a = cfg_.array_dim;
    uint32_t cursor = 0;
    for (Layer& layer : layers) {
      layer.param_off = round_up(cursor, kBeatBytes);
      cursor = layer.param_off + kParamBlockBytes;
      TileMap map = tile_map(layer, a);
      layer.tile_off = round_up(cursor, uint64_t(a) * a);
      cursor = layer.tile_off + map.row_groups * map.out_groups * a * a;
    }
    image_.assign(round_up(cursor, kBeatBytes), 0);
    layers_ = layers;
  }

  void set_weight(const Layer& layer, unsigned tap, unsigned channel, unsigned out, int8_t value) {
    const unsigned a = cfg_.array_dim;
    unsigned group = 0;
    unsigned row = 0;
    if (!tile_row(layer, a, tap, channel, group, row)) return;
    TileMap map = tile_map(layer, a);
    size_t at = layer.tile_off + (size_t(out / a) * map.row_groups + group) * a * a + size_t(row) * a +
                out % a;
    image_[at] = uint8_t(value);
  }

  void random_weights(const Layer& layer) {
    unsigned kernel = layer.op == kOpDwpw ? 1 : layer.kernel;
    static const int kRanges[] = {127, 64, 24};
    int limit = kRanges[rng_.below(3)];
    for (unsigned j = 0; j < kernel; ++j) {
      for (unsigned i = 0; i < layer.cin; ++i) {
        for (unsigned o = 0; o < layer.cout; ++o) {
          int value = rng_.range(-limit, limit);
          if (limit == 127 && rng_.chance(0.01)) value = -128;
          set_weight(layer, j, i, o, int8_t(value));
        }
      }
    }
    if (layer.op == kOpDwpw) {
      for (unsigned c = 0; c < layer.cin; ++c) {
        for (unsigned j = 0; j < layer.dw_kernel; ++j) {
          image_[layer.param_off + kParamDwWOffset + 16 * c + j] = uint8_t(rng_.range(-127, 127));
        }
      }
    }
  }

  void set_table(const Layer& layer, const int8_t table[256]) {
    std::memcpy(&image_[layer.param_off + kParamTableOffset], table, 256);
  }

  void set_param(uint32_t offset, const ChannelParam& param) {
    uint32_t bias = uint32_t(param.bias);
    for (unsigned b = 0; b < 4; ++b) image_[offset + b] = uint8_t(bias >> (8 * b));
    image_[offset + 4] = uint8_t(param.mult);
    image_[offset + 5] = uint8_t(param.mult >> 8);
    image_[offset + 6] = param.shift;
    image_[offset + 7] = 0;
  }

  void set_pw(const Layer& layer, unsigned channel, const ChannelParam& param) {
    set_param(layer.param_off + 8 * channel, param);
  }

  void set_dw(const Layer& layer, unsigned channel, const ChannelParam& param) {
    set_param(layer.param_off + kParamDwOffset + 8 * channel, param);
  }

  // Writes the first `count` layers as a complete image with valid CRCs
  ModelImage flush(size_t count, uint16_t input_scale, const uint8_t quality[256]) {
    dram_write(weight_addr_, image_.data(), image_.size());
    ModelImage model;
    model.header.array_dim = cfg_.array_dim;
    model.header.input_scale = input_scale;
    model.header.weight_bytes = uint32_t(image_.size());
    model.header.weight_crc = crc32(image_.data(), image_.size());
    model.header.weight_addr = weight_addr_;
    model.layers.assign(layers_.begin(), layers_.begin() + long(count));
    std::memcpy(model.quality, quality, 256);
    model_write(model_addr_, model);
    return model;
  }

  size_t bytes() const { return image_.size(); }

  void set_layers(const std::vector<Layer>& layers) { layers_ = layers; }

 private:
  BuildCfg cfg_;
  uint64_t model_addr_;
  uint64_t weight_addr_;
  Rng& rng_;
  std::vector<uint8_t> image_;
  std::vector<Layer> layers_;
};

// -----------------------------------------------------------------------------
// Calibration
// -----------------------------------------------------------------------------
// Scale g as mult / 2^shift, with a random lower shift now and then to vary rounding
ChannelParam encode_scale(double gain, double offset, Rng& rng) {
  ChannelParam param;
  if (!(gain > 0.0)) gain = 1.0 / 64.0;
  int shift = int(std::floor(std::log2(65535.0 / gain)));
  shift = std::max(0, std::min(63, shift));
  if (shift > 6 && rng.chance(0.3)) shift -= int(rng.below(6));
  double mult = std::round(gain * std::ldexp(1.0, shift));
  param.mult = uint16_t(std::max(1.0, std::min(65535.0, mult)));
  param.shift = uint8_t(shift);
  double bias = std::round(offset);
  param.bias = int32_t(std::max(-2147483648.0, std::min(2147483647.0, bias)));
  return param;
}

struct Stats {
  double mean = 0.0;
  double sigma = 0.0;
};

Stats channel_stats(const std::vector<int32_t>& values, unsigned channels, unsigned channel) {
  Stats stats;
  size_t count = values.size() / channels;
  if (count == 0) return stats;
  double sum = 0.0;
  double squares = 0.0;
  for (size_t t = 0; t < count; ++t) {
    double v = values[t * channels + channel];
    sum += v;
    squares += v * v;
  }
  stats.mean = sum / double(count);
  stats.sigma = std::sqrt(std::max(0.0, squares / double(count) - stats.mean * stats.mean));
  return stats;
}

ChannelParam calibrate(const Stats& stats, double target_sigma, double target_mean, Rng& rng) {
  if (stats.sigma < 0.5) return encode_scale(1.0 / 64.0, -stats.mean, rng);
  double gain = target_sigma / stats.sigma;
  return encode_scale(gain, target_mean / gain - stats.mean, rng);
}

// Largest distance of a channel's sums from their mean
double channel_reach(const std::vector<int32_t>& values, unsigned channels, unsigned channel, double mean) {
  double reach = 0.0;
  for (size_t t = channel; t < values.size(); t += channels) {
    reach = std::max(reach, std::abs(values[t] - mean));
  }
  return reach;
}

// Calibrated head: kHeadSigma when the calibration logits stay within kHeadLimit, a lower
// gain otherwise. The margin covers the rounding of the multiplier, bias and shift.
ChannelParam calibrate_head(const Stats& stats, double reach, double target_mean, Rng& rng) {
  if (stats.sigma < 0.5) return encode_scale(1.0 / 64.0, -stats.mean, rng);
  double gain = kHeadSigma / stats.sigma;
  if (reach > 0.0) gain = std::min(gain, (kHeadLimit * kHeadMargin - std::abs(target_mean)) / reach);
  return encode_scale(gain, target_mean / gain - stats.mean, rng);
}

void make_table(Rng& rng, int8_t table[256]) {
  unsigned shape = rng.below(3);
  for (int i = 0; i < 256; ++i) {
    double y = i - 128;
    double value;
    if (shape == 0) {
      value = y >= 0 ? y : y / 4.0;
    } else if (shape == 1) {
      value = 127.0 * std::tanh(y / 48.0);
    } else {
      value = y / (1.0 + std::exp(-y / 12.0));
    }
    table[i] = int8_t(sat8(int64_t(std::lround(value))));
  }
}

void make_quantizer(int8_t table[256]) {
  for (int i = 0; i < 256; ++i) {
    int y = i - 128;
    unsigned cls = y < -75 ? 1 : y < -25 ? 2 : y < 25 ? 0 : y < 75 ? 3 : 4;
    table[i] = int8_t(kPeakCenter[cls]);
  }
}

void make_bins(int8_t table[256]) {
  for (int i = 0; i < 256; ++i) {
    int distance = std::abs(i - 128);
    table[i] = int8_t(std::max(0, (kBinTop * (kBinWidth - distance) + kBinWidth / 2) / kBinWidth));
  }
}

void make_clamp(int8_t table[256]) {
  for (int i = 0; i < 256; ++i) table[i] = int8_t(std::max(-kLevelClamp, std::min(kLevelClamp, i - 128)));
}

void make_bump(int8_t table[256]) {
  for (int i = 0; i < 256; ++i) {
    int distance = std::abs(i - 128);
    table[i] = int8_t(std::max(0, 127 * (kBumpWidth - distance) / kBumpWidth));
  }
}

void make_quality(Rng& rng, uint8_t quality[256]) {
  for (unsigned q = 0; q < 256; ++q) {
    double error = 1.0 - std::exp(-(4.0 * q + 2.0) / 1024.0);
    double phred = -10.0 * std::log10(std::max(error, 1e-9));
    int value = int(std::lround(phred)) + int(rng.below(3));
    quality[q] = uint8_t(std::max(1, std::min(93, value)));
  }
}

// Event network: layer 0 takes the step size and the level after the step, layer 1 the stay
// and bin features, layer 2 the logits. Only layer 0 is calibrated.
void event_weights(Builder& builder, const Layer& layer, size_t index, Rng& rng) {
  ChannelParam param;
  param.mult = 1;
  if (index == 0) {
    for (int j = 0; j < kEventTaps; ++j) {
      bool after = j >= kEventTaps / 2;
      builder.set_weight(layer, unsigned(j), 0, 0, int8_t(after ? kEventWeight : -kEventWeight));
      builder.set_weight(layer, unsigned(j), 0, 1, int8_t(after ? kEventWeight : 0));
    }
  } else if (index == 1) {
    builder.set_weight(layer, 0, 0, 0, 1);
    builder.set_pw(layer, 0, param);
    for (unsigned c = 1; c < kNumClasses; ++c) {
      builder.set_weight(layer, 0, 1, c, 1);
      param.bias = -kBinCenter[c - 1];
      builder.set_pw(layer, c, param);
    }
  } else {
    param.mult = kHeadMult;
    param.shift = kHeadShift;
    for (unsigned c = 0; c < kNumClasses; ++c) {
      if (c == 0) {
        builder.set_weight(layer, 0, 0, 0, int8_t(kHeadBlank));
        param.bias = 0;
      } else {
        builder.set_weight(layer, 0, 0, c, int8_t(-kHeadStay));
        builder.set_weight(layer, 0, c, c, int8_t(kHeadBin));
        param.bias = kHeadBaseBias;
      }
      // Small offsets per class keep two bins from tying exactly at their crossing
      param.bias += rng.range(-60, 60);
      builder.set_pw(layer, c, param);
    }
  }
}

// Rail network: fixed weights and parameters, no calibration
void rail_weights(Builder& builder, const Layer& layer, size_t index) {
  if (index == 0) {
    for (unsigned c = 0; c < kRailChannels; ++c) {
      const RailChannel& rail = kRailStem[c];
      for (unsigned j = 0; j < 3; ++j) builder.set_weight(layer, j, 0, c, int8_t(rail.tap[j]));
      ChannelParam param;
      param.bias = rail.bias;
      param.mult = rail.mult;
      param.shift = rail.shift;
      builder.set_pw(layer, c, param);
    }
    return;
  }
  for (unsigned c = 0; c < kNumClasses; ++c) {
    ChannelParam param;
    param.bias = kRailHeadBias[c];
    if (c + 1 < kNumClasses) {
      builder.set_weight(layer, 0, kRailMix, c, int8_t(kRailMixWeight));
      if (kRailIdWeight[c] != 0) builder.set_weight(layer, 0, kRailIdentity, c, int8_t(kRailIdWeight[c]));
      param.mult = 4;
      param.shift = 0;
    } else {
      for (unsigned i = 0; i < kRailChannels; ++i) {
        if (i != kRailMix && i != kRailIdentity) builder.set_weight(layer, 0, i, c, 1);
      }
      param.mult = 8;
      param.shift = 1;
    }
    builder.set_pw(layer, c, param);
  }
}

}  // namespace

// -----------------------------------------------------------------------------
// Network builder
// -----------------------------------------------------------------------------
// Kinds 0 to 4, 7, 10, 11 and 14 have random weights and give near-uniform outputs. Kind 5 makes every
// frame peaked. Kind 8 is kind 7 with stride 2 on its first DWPW layer, which VERIFY refuses.
// Kind 12 is kind 0 with a saturating head, so classes tie at the top of the range.
// Kind 13 has fixed parameters that drive the requantizer past both rails of its INT8 stem
// and of its logits, with a shift of 0 on channels that clamp and on channels that do not.
// Kind 9 classifies each input level on its own (blank near the median). Kind 6 behaves like a trained basecaller on the random-walk samples (pattern 0).
// Its layer 0 (kernel 6, stride 2) forms the step across the middle of its window and the
// level after it. Layer 1 turns the step into a stay feature, high when the signal is flat,
// and the level into four overlapping triangular bins, one per base. The head makes flat
// frames a confident blank and steps a confident base, so blank runs follow the dwell times
// of the signal (median 4 frames). Small steps give frames where blank and a base compete,
// and levels between two bin centres give frames where two bases compete. On pattern 0
// about 78 percent of frames have one class of 0.9 or more and 12 percent have a second
// class of 0.2 or more.
int net_build(uint32_t seed, int kind, uint64_t model_addr, uint64_t weight_addr,
              const BuildCfg& cfg) {
  const unsigned a = cfg.array_dim;
  if (kind < 0 || kind > 14 || a == 0 || a > 256 || (weight_addr & 31u) != 0) return -1;
  Rng rng(uint64_t(seed) * 0x100000001B3ull + uint64_t(kind) * 0x9E37ull + 1);

  // Random shapes shrink their channel limit until the regions fit below the staging area
  std::vector<Layer> layers;
  unsigned channel_limit = 256;
  for (unsigned attempt = 0; attempt < 24; ++attempt) {
    layers = shapes(kind, rng, a, channel_limit, cfg.spad_bytes < kSpadSpan);
    if (layers.empty()) return -1;
    if (place_regions(layers, cfg, kind == 7 || kind == 8)) break;
    layers.clear();
    if (kind != 3) return -2;
    channel_limit = std::max(1u, channel_limit * 2 / 3);
  }
  if (layers.empty()) return -2;

  uint16_t input_scale = kind == 3 ? uint16_t(rng.range(0x0400, 0x2000)) : kInputScale;
  uint8_t quality[256];
  make_quality(rng, quality);

  Builder builder(cfg, model_addr, weight_addr, rng);
  builder.layout(layers);
  for (size_t l = 0; l < layers.size(); ++l) {
    const Layer& layer = layers[l];
    int8_t table[256];
    if (kind == 5 && l == 1) {
      make_quantizer(table);
    } else if ((kind == 5 && l == 2) || (kind == 9 && l == 1)) {
      make_bins(table);
    } else if (kind == 9 && l == 0) {
      make_clamp(table);
    } else if (kind == 6 && l == 1) {
      make_bump(table);
    } else {
      make_table(rng, table);
    }
    builder.set_table(layer, table);
    if (kind == 6) {
      event_weights(builder, layer, l, rng);
    } else if (kind == 13) {
      rail_weights(builder, layer, l);
    } else if (kind == 9 && l == 0) {
      ChannelParam unit;
      unit.mult = 1;
      builder.set_weight(layer, 0, 0, 0, 1);
      builder.set_pw(layer, 0, unit);
    } else if ((kind == 5 && l == 2) || (kind == 9 && l == 1)) {
      for (unsigned c = 0; c < kNumClasses; ++c) {
        builder.set_weight(layer, 0, 0, c, 1);
        ChannelParam param;
        param.bias = -kPeakCenter[c];
        param.mult = 1;
        builder.set_pw(layer, c, param);
      }
    } else if ((kind == 5 && l == 3) || (kind == 9 && l == 2)) {
      int weight = kind == 5 ? kPeakWeight : kLevelWeight;
      for (unsigned c = 0; c < kNumClasses; ++c) {
        builder.set_weight(layer, 0, c, c, int8_t(weight));
        ChannelParam param;
        param.bias = -weight * kBinTop / 2 + kPeakOffset[c];
        param.mult = 1;
        builder.set_pw(layer, c, param);
      }
    } else {
      builder.random_weights(layer);
    }
  }

  // Calibration input: a random-walk chunk within the slot's sample limit
  unsigned limit = std::min<unsigned>(kMaxSamples, kMaxFrames * stride_product(layers));
  unsigned cal_samples = std::min(limit, kind == 2 ? 700u : 1200u);
  std::vector<uint16_t> x = sample_values(seed ^ 0xC0FFEEu, 0, cal_samples);
  std::vector<int8_t> input = normalize(x, input_scale, 1).y;

  // Layer by layer: set the depthwise scale, then the post scale, from the measured sums
  for (size_t l = 0; l < layers.size(); ++l) {
    const Layer& layer = layers[l];
    bool final_layer = l + 1 == layers.size();
    if ((kind == 5 && l >= 2) || kind == 9 || kind == 13) continue;
    if (kind == 6 && l > 0) continue;

    ChannelParam unit;
    unit.mult = 1;
    for (unsigned c = 0; c < layer.cout; ++c) builder.set_pw(layer, c, unit);
    if (layer.op == kOpDwpw) {
      for (unsigned c = 0; c < layer.cin; ++c) builder.set_dw(layer, c, unit);
      ModelImage model = builder.flush(l + 1, input_scale, quality);
      std::vector<LayerRun> runs = network_run(model, input, a);
      for (unsigned c = 0; c < layer.cin; ++c) {
        Stats stats = channel_stats(runs.back().dw_acc, layer.cin, c);
        builder.set_dw(layer, c, calibrate(stats, 32.0, 0.0, rng));
      }
    }

    ModelImage model = builder.flush(l + 1, input_scale, quality);
    std::vector<LayerRun> runs = network_run(model, input, a);
    for (unsigned c = 0; c < layer.cout; ++c) {
      const std::vector<int32_t>& acc = runs.back().acc;
      Stats stats = channel_stats(acc, layer.cout, c);
      ChannelParam param;
      if (final_layer) {
        double mean = c == 0 ? 3072.0 : (rng.unit() - 0.5) * 1200.0;
        if (kind == 12) {
          param = calibrate(stats, kTieSigma, mean, rng);
        } else {
          param = calibrate_head(stats, channel_reach(acc, layer.cout, c, stats.mean), mean, rng);
        }
      } else if (kind == 5) {
        param = calibrate(stats, 50.0, 0.0, rng);
      } else if (kind == 6) {
        param = calibrate(stats, c == 0 ? 64.0 : 96.0, 0.0, rng);
      } else {
        double sigma = layer.residual ? 20.0 : 36.0;
        param = calibrate(stats, sigma, sigma * (rng.unit() * 0.6 - 0.2), rng);
      }
      builder.set_pw(layer, c, param);
    }
  }

  // Head range on the calibration chunk
  if (kind != 12 && kind != 13) {
    ModelImage model = builder.flush(layers.size(), input_scale, quality);
    std::vector<LayerRun> runs = network_run(model, input, a);
    for (int16_t logit : runs.back().logits) {
      if (std::abs(int(logit)) > int(kHeadLimit)) {
        std::printf("cgn_model: kind %d seed %u: calibration logit %d beyond the head range\n", kind, seed,
                    int(logit));
        return -3;
      }
    }
  }

  // The strided DWPW layer is written after calibration, which runs every DWPW layer at stride 1
  if (kind == 8) {
    for (Layer& layer : layers) {
      if (layer.op != kOpDwpw) continue;
      layer.stride = 2;
      break;
    }
    builder.set_layers(layers);
  }

  ModelImage model = builder.flush(layers.size(), input_scale, quality);
  built_kinds()[model_addr] = {kind, model.header.weight_addr, model.header.weight_crc};
  return int(builder.bytes());
}

int built_kind(uint64_t model_addr, const ModelHeader& header) {
  auto found = built_kinds().find(model_addr);
  if (found == built_kinds().end()) return -1;
  const BuiltKind& built = found->second;
  if (built.weight_addr != header.weight_addr || built.weight_crc != header.weight_crc) return -1;
  return built.kind;
}

// -----------------------------------------------------------------------------
// Samples
// -----------------------------------------------------------------------------
std::vector<uint16_t> sample_values(uint32_t seed, int pattern, unsigned n) {
  Rng rng(uint64_t(seed) * 0x2545F4914F6CDD1Dull + uint64_t(pattern) + 7);
  std::vector<uint16_t> values(n);
  int level = 20000 + rng.range(0, 20000);
  unsigned dwell = 0;
  uint16_t first = uint16_t(rng.next());
  uint16_t second = uint16_t(rng.next());
  for (unsigned i = 0; i < n; ++i) {
    uint16_t value = 0;
    switch (pattern) {
      case 0: {
        if (dwell == 0) {
          level = std::max(2000, std::min(63000, level + rng.range(-3000, 3000)));
          dwell = 4 + rng.below(11);
        }
        --dwell;
        value = uint16_t(std::max(0, std::min(65535, level + rng.range(-400, 400))));
        break;
      }
      case 1:
        value = first;
        break;
      case 2:
        value = rng.chance(0.5) ? first : second;
        break;
      case 3:
        value = rng.chance(0.5) ? 0 : 65535;
        break;
      default:
        value = uint16_t(rng.next());
        break;
    }
    values[i] = value;
  }
  return values;
}

void samples_build(uint32_t seed, int pattern, unsigned n, uint64_t addr) {
  std::vector<uint16_t> values = sample_values(seed, pattern, n);
  std::vector<uint8_t> bytes(size_t(n) * 2);
  for (unsigned i = 0; i < n; ++i) {
    bytes[2 * i] = uint8_t(values[i]);
    bytes[2 * i + 1] = uint8_t(values[i] >> 8);
  }
  dram_write(addr, bytes.data(), bytes.size());
}

}  // namespace cgn
