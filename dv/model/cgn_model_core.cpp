// =============================================================================
// cgn_model_core.cpp
// Numeric rules, model image parsing and network run
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "cgn_model.h"

namespace cgn {

// -----------------------------------------------------------------------------
// Numeric rules
// -----------------------------------------------------------------------------
uint32_t crc32(const uint8_t* data, size_t bytes, uint32_t crc) {
  crc = ~crc;
  for (size_t i = 0; i < bytes; ++i) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

int64_t rhaz(int64_t p, unsigned k) {
  if (k == 0) return p;
  uint64_t half = uint64_t(1) << (k - 1);
  if (p >= 0) return int64_t((uint64_t(p) + half) >> k);
  return -int64_t((uint64_t(0) - uint64_t(p) + half) >> k);
}

int sat8(int64_t v) { return int(std::min<int64_t>(127, std::max<int64_t>(-128, v))); }

int sat16(int64_t v) { return int(std::min<int64_t>(32767, std::max<int64_t>(-32768, v))); }

Norm normalize(const std::vector<uint16_t>& x, uint16_t input_scale, uint16_t mad_floor) {
  Norm norm;
  if (x.empty()) return norm;
  size_t rank = (x.size() - 1) >> 1;

  std::vector<uint16_t> sorted(x);
  std::nth_element(sorted.begin(), sorted.begin() + rank, sorted.end());
  norm.median = sorted[rank];

  std::vector<uint16_t> dev(x.size());
  for (size_t i = 0; i < x.size(); ++i) {
    int d = int(x[i]) - int(norm.median);
    dev[i] = uint16_t(d < 0 ? -d : d);
  }
  std::nth_element(dev.begin(), dev.begin() + rank, dev.end());
  norm.mad = dev[rank];

  unsigned floor_value = mad_floor;
  unsigned d = std::max<unsigned>(norm.mad, floor_value);
  norm.floor_hit = norm.mad < floor_value;
  if (d == 0) d = 1;  // a zero floor is refused by the registers; keep the model defined
  norm.recip = uint32_t((1u << 24) / d);
  norm.scale = uint32_t((uint64_t(input_scale) * norm.recip) >> 16);

  norm.y.resize(x.size());
  for (size_t i = 0; i < x.size(); ++i) {
    int64_t q = rhaz((int64_t(x[i]) - int64_t(norm.median)) * int64_t(norm.scale), 16);
    int y = sat8(q);
    if (y != q) ++norm.saturations;
    norm.y[i] = int8_t(y);
  }
  return norm;
}

// -----------------------------------------------------------------------------
// Layer record bit fields
// -----------------------------------------------------------------------------
namespace {

struct Field {
  unsigned lsb;
  unsigned width;
};

constexpr Field kFieldOp         = {0, 2};
constexpr Field kFieldAct        = {2, 2};
constexpr Field kFieldResidual   = {4, 1};
constexpr Field kFieldKernel     = {5, 4};
constexpr Field kFieldStride     = {9, 3};
constexpr Field kFieldDilation   = {12, 4};
constexpr Field kFieldPad        = {16, 8};
constexpr Field kFieldCin        = {24, 9};
constexpr Field kFieldCout       = {33, 9};
constexpr Field kFieldDwKernel   = {42, 4};
constexpr Field kFieldDwDilation = {46, 4};
constexpr Field kFieldDwPad      = {50, 8};
constexpr Field kFieldInBase     = {58, 20};
constexpr Field kFieldOutBase    = {78, 20};
constexpr Field kFieldResBase    = {98, 20};
constexpr Field kFieldDwBase     = {118, 20};
constexpr Field kFieldParamOff   = {138, 32};
constexpr Field kFieldTileOff    = {170, 32};

uint64_t get_bits(const uint8_t* bytes, Field field) {
  uint64_t value = 0;
  for (unsigned i = 0; i < field.width; ++i) {
    unsigned bit = field.lsb + i;
    value |= uint64_t((bytes[bit >> 3] >> (bit & 7)) & 1u) << i;
  }
  return value;
}

void set_bits(uint8_t* bytes, Field field, uint64_t value) {
  for (unsigned i = 0; i < field.width; ++i) {
    unsigned bit = field.lsb + i;
    uint8_t mask = uint8_t(1u << (bit & 7));
    if ((value >> i) & 1u) {
      bytes[bit >> 3] |= mask;
    } else {
      bytes[bit >> 3] &= uint8_t(~mask);
    }
  }
}

uint64_t get_le(const uint8_t* bytes, unsigned count) {
  uint64_t value = 0;
  for (unsigned i = 0; i < count; ++i) value |= uint64_t(bytes[i]) << (8 * i);
  return value;
}

void set_le(uint8_t* bytes, unsigned count, uint64_t value) {
  for (unsigned i = 0; i < count; ++i) bytes[i] = uint8_t(value >> (8 * i));
}

}  // namespace

void layer_pack(const Layer& layer, uint8_t record[32]) {
  std::memset(record, 0, 32);
  set_bits(record, kFieldOp, layer.op);
  set_bits(record, kFieldAct, layer.act);
  set_bits(record, kFieldResidual, layer.residual);
  set_bits(record, kFieldKernel, layer.kernel);
  set_bits(record, kFieldStride, layer.stride);
  set_bits(record, kFieldDilation, layer.dilation);
  set_bits(record, kFieldPad, layer.pad);
  set_bits(record, kFieldCin, layer.cin);
  set_bits(record, kFieldCout, layer.cout);
  set_bits(record, kFieldDwKernel, layer.dw_kernel);
  set_bits(record, kFieldDwDilation, layer.dw_dilation);
  set_bits(record, kFieldDwPad, layer.dw_pad);
  set_bits(record, kFieldInBase, layer.in_base);
  set_bits(record, kFieldOutBase, layer.out_base);
  set_bits(record, kFieldResBase, layer.res_base);
  set_bits(record, kFieldDwBase, layer.dw_base);
  set_bits(record, kFieldParamOff, layer.param_off);
  set_bits(record, kFieldTileOff, layer.tile_off);
}

Layer layer_unpack(const uint8_t record[32]) {
  Layer layer;
  layer.op = unsigned(get_bits(record, kFieldOp));
  layer.act = unsigned(get_bits(record, kFieldAct));
  layer.residual = unsigned(get_bits(record, kFieldResidual));
  layer.kernel = unsigned(get_bits(record, kFieldKernel));
  layer.stride = unsigned(get_bits(record, kFieldStride));
  layer.dilation = unsigned(get_bits(record, kFieldDilation));
  layer.pad = unsigned(get_bits(record, kFieldPad));
  layer.cin = unsigned(get_bits(record, kFieldCin));
  layer.cout = unsigned(get_bits(record, kFieldCout));
  layer.dw_kernel = unsigned(get_bits(record, kFieldDwKernel));
  layer.dw_dilation = unsigned(get_bits(record, kFieldDwDilation));
  layer.dw_pad = unsigned(get_bits(record, kFieldDwPad));
  layer.in_base = uint32_t(get_bits(record, kFieldInBase));
  layer.out_base = uint32_t(get_bits(record, kFieldOutBase));
  layer.res_base = uint32_t(get_bits(record, kFieldResBase));
  layer.dw_base = uint32_t(get_bits(record, kFieldDwBase));
  layer.param_off = uint32_t(get_bits(record, kFieldParamOff));
  layer.tile_off = uint32_t(get_bits(record, kFieldTileOff));
  return layer;
}

// -----------------------------------------------------------------------------
// Model image
// -----------------------------------------------------------------------------
ModelImage model_read(uint64_t model_addr) {
  uint8_t bytes[kModelImageBytes];
  dram_read(model_addr, bytes, sizeof(bytes));

  ModelImage image;
  image.header.magic = uint32_t(get_le(bytes + 0, 4));
  image.header.layers = bytes[4];
  image.header.array_dim = bytes[5];
  image.header.input_scale = uint16_t(get_le(bytes + 6, 2));
  image.header.prog_crc = uint32_t(get_le(bytes + 8, 4));
  image.header.weight_crc = uint32_t(get_le(bytes + 12, 4));
  image.header.weight_bytes = uint32_t(get_le(bytes + 16, 4));
  image.header.weight_addr = get_le(bytes + 24, 8) & ((1ull << 40) - 1);

  unsigned count = std::min<unsigned>(image.header.layers, kMaxLayers);
  for (unsigned l = 0; l < count; ++l) {
    image.layers.push_back(layer_unpack(bytes + kModelLayerOffset + 32 * l));
  }
  std::memcpy(image.quality, bytes + kModelQualOffset, 256);
  return image;
}

// Fills in the layer count and program CRC before writing
void model_write(uint64_t model_addr, ModelImage& image) {
  uint8_t bytes[kModelImageBytes] = {};
  image.header.layers = unsigned(image.layers.size());
  for (size_t l = 0; l < image.layers.size(); ++l) {
    layer_pack(image.layers[l], bytes + kModelLayerOffset + 32 * l);
  }
  std::memcpy(bytes + kModelQualOffset, image.quality, 256);

  std::vector<uint8_t> program(bytes + kModelLayerOffset,
                               bytes + kModelLayerOffset + 32 * image.layers.size());
  program.insert(program.end(), image.quality, image.quality + 256);
  image.header.prog_crc = crc32(program.data(), program.size());

  set_le(bytes + 0, 4, image.header.magic);
  bytes[4] = uint8_t(image.header.layers);
  bytes[5] = uint8_t(image.header.array_dim);
  set_le(bytes + 6, 2, image.header.input_scale);
  set_le(bytes + 8, 4, image.header.prog_crc);
  set_le(bytes + 12, 4, image.header.weight_crc);
  set_le(bytes + 16, 4, image.header.weight_bytes);
  set_le(bytes + 24, 8, image.header.weight_addr);
  dram_write(model_addr, bytes, sizeof(bytes));
}

// -----------------------------------------------------------------------------
// Tile geometry
// -----------------------------------------------------------------------------
unsigned out_steps(unsigned t_in, unsigned stride) { return (t_in + stride - 1) / stride; }

unsigned row_bytes(unsigned channels, unsigned array_dim) {
  if (channels >= array_dim) return (channels + array_dim - 1) / array_dim * array_dim;
  return channels;
}

TileMap tile_map(const Layer& layer, unsigned array_dim) {
  TileMap map;
  unsigned kernel = layer.op == kOpDwpw ? 1 : layer.kernel;
  unsigned dilation = layer.op == kOpDwpw ? 1 : layer.dilation;
  map.out_groups = (layer.cout + array_dim - 1) / array_dim;
  if (layer.cin >= array_dim) {
    map.row_groups = kernel * ((layer.cin + array_dim - 1) / array_dim);
  } else if (dilation == 1) {
    unsigned per_group = array_dim / layer.cin;
    map.row_groups = (kernel + per_group - 1) / per_group;
  } else {
    map.row_groups = kernel;
  }
  return map;
}

bool tile_row(const Layer& layer, unsigned array_dim, unsigned tap, unsigned channel,
              unsigned& group, unsigned& row) {
  unsigned dilation = layer.op == kOpDwpw ? 1 : layer.dilation;
  if (layer.cin == 0 || channel >= layer.cin) return false;
  if (layer.cin >= array_dim) {
    unsigned channel_groups = (layer.cin + array_dim - 1) / array_dim;
    group = tap * channel_groups + channel / array_dim;
    row = channel % array_dim;
  } else if (dilation == 1) {
    unsigned per_group = array_dim / layer.cin;
    group = tap / per_group;
    row = (tap % per_group) * layer.cin + channel;
  } else {
    group = tap;
    row = channel;
  }
  return row < array_dim;
}

// -----------------------------------------------------------------------------
// Parameters
// -----------------------------------------------------------------------------
namespace {

ChannelParam channel_param(const uint8_t* bytes) {
  ChannelParam param;
  param.bias = int32_t(uint32_t(get_le(bytes, 4)));
  param.mult = uint16_t(get_le(bytes + 4, 2));
  param.shift = bytes[6];
  return param;
}

}  // namespace

LayerParams params_read(uint64_t weight_addr, const Layer& layer, unsigned array_dim) {
  LayerParams params;
  std::vector<uint8_t> block(kParamBlockBytes);
  dram_read(weight_addr + layer.param_off, block.data(), block.size());

  for (unsigned c = 0; c < layer.cout; ++c) params.pw.push_back(channel_param(&block[8 * c]));
  std::memcpy(params.table, &block[kParamTableOffset], 256);
  if (layer.op == kOpDwpw) {
    for (unsigned c = 0; c < layer.cin; ++c) {
      params.dw.push_back(channel_param(&block[kParamDwOffset + 8 * c]));
      for (unsigned j = 0; j < 16; ++j) {
        params.dw_weight.push_back(int8_t(block[kParamDwWOffset + 16 * c + j]));
      }
    }
  }

  // Weights are gathered through the row mapping, never by copying tiles
  unsigned kernel = layer.op == kOpDwpw ? 1 : layer.kernel;
  TileMap map = tile_map(layer, array_dim);
  size_t tile_bytes = size_t(array_dim) * array_dim;
  std::vector<uint8_t> tiles(tile_bytes * map.row_groups * map.out_groups);
  dram_read(weight_addr + layer.tile_off, tiles.data(), tiles.size());

  params.weight.assign(size_t(kernel) * layer.cin * layer.cout, 0);
  for (unsigned j = 0; j < kernel; ++j) {
    for (unsigned i = 0; i < layer.cin; ++i) {
      unsigned group = 0;
      unsigned row = 0;
      if (!tile_row(layer, array_dim, j, i, group, row)) continue;
      for (unsigned o = 0; o < layer.cout; ++o) {
        unsigned out_group = o / array_dim;
        size_t at = (size_t(out_group) * map.row_groups + group) * tile_bytes +
                    size_t(row) * array_dim + o % array_dim;
        params.weight[(size_t(j) * layer.cin + i) * layer.cout + o] = int8_t(tiles[at]);
      }
    }
  }
  return params;
}

int64_t requant_q(int64_t acc, const ChannelParam& param) {
  int64_t v = acc + int64_t(param.bias);
  int64_t p = v * int64_t(param.mult);
  return rhaz(p, param.shift);
}

int requant(int64_t acc, const ChannelParam& param) { return sat8(requant_q(acc, param)); }

// -----------------------------------------------------------------------------
// Network run on a simulated scratchpad
// -----------------------------------------------------------------------------
namespace {

struct Spad {
  std::vector<uint8_t> bytes = std::vector<uint8_t>(kSpadSpan, 0);

  uint8_t& at(uint64_t addr) { return bytes[addr & (kSpadSpan - 1)]; }

  std::vector<int8_t> read_map(uint32_t base, unsigned channels, unsigned steps, unsigned a) {
    std::vector<int8_t> map(size_t(steps) * channels);
    unsigned stride = row_bytes(channels, a);
    for (unsigned t = 0; t < steps; ++t) {
      for (unsigned i = 0; i < channels; ++i) {
        map[size_t(t) * channels + i] = int8_t(at(uint64_t(base) + uint64_t(t) * stride + i));
      }
    }
    return map;
  }

  void write_map(uint32_t base, unsigned channels, unsigned steps, unsigned a,
                 const std::vector<int8_t>& map) {
    unsigned stride = row_bytes(channels, a);
    uint64_t end = uint64_t(base) + uint64_t(steps) * stride;
    if (channels < a) end = (end + a - 1) / a * a;
    for (uint64_t addr = base; addr < end; ++addr) at(addr) = 0;
    for (unsigned t = 0; t < steps; ++t) {
      for (unsigned i = 0; i < channels; ++i) {
        at(uint64_t(base) + uint64_t(t) * stride + i) = uint8_t(map[size_t(t) * channels + i]);
      }
    }
  }
};

void convolve(const std::vector<int8_t>& x, unsigned t_in, unsigned cin, unsigned cout,
              unsigned kernel, unsigned stride, unsigned dilation, unsigned pad,
              const std::vector<int8_t>& weight, std::vector<int32_t>& acc, unsigned t_out) {
  acc.assign(size_t(t_out) * cout, 0);
  std::vector<int32_t> sum(cout);
  for (unsigned t = 0; t < t_out; ++t) {
    std::fill(sum.begin(), sum.end(), 0);
    for (unsigned j = 0; j < kernel; ++j) {
      int64_t src = int64_t(t) * stride + int64_t(j) * dilation - int64_t(pad);
      if (src < 0 || src >= int64_t(t_in)) continue;
      for (unsigned i = 0; i < cin; ++i) {
        int32_t xv = x[size_t(src) * cin + i];
        if (xv == 0) continue;
        const int8_t* w = &weight[(size_t(j) * cin + i) * cout];
        for (unsigned o = 0; o < cout; ++o) sum[o] += xv * int32_t(w[o]);
      }
    }
    std::copy(sum.begin(), sum.end(), acc.begin() + size_t(t) * cout);
  }
}

}  // namespace

std::vector<LayerRun> network_run(const ModelImage& image, const std::vector<int8_t>& input,
                                  unsigned array_dim) {
  std::vector<LayerRun> runs;
  Spad spad;
  unsigned steps = unsigned(input.size());

  for (size_t l = 0; l < image.layers.size(); ++l) {
    LayerRun run;
    run.rec = image.layers[l];
    const Layer& rec = run.rec;
    bool final_layer = l + 1 == image.layers.size();
    LayerParams params = params_read(image.header.weight_addr, rec, array_dim);

    // Layer input: the first layer reads the INT8 staging area (one channel)
    run.t_in = steps;
    if (l == 0) {
      run.input.assign(size_t(steps) * rec.cin, 0);
      for (unsigned t = 0; t < steps; ++t) run.input[size_t(t) * rec.cin] = input[t];
    } else {
      run.input = spad.read_map(rec.in_base, rec.cin, steps, array_dim);
    }

    // Depthwise stage
    const std::vector<int8_t>* conv_in = &run.input;
    unsigned kernel = rec.kernel;
    unsigned stride = rec.stride;
    unsigned dilation = rec.dilation;
    unsigned pad = rec.pad;
    if (rec.op == kOpDwpw) {
      run.dw_acc.assign(size_t(steps) * rec.cin, 0);
      run.dw_out.assign(size_t(steps) * rec.cin, 0);
      for (unsigned t = 0; t < steps; ++t) {
        for (unsigned c = 0; c < rec.cin; ++c) {
          int32_t sum = 0;
          for (unsigned j = 0; j < rec.dw_kernel; ++j) {
            int64_t src = int64_t(t) + int64_t(j) * rec.dw_dilation - int64_t(rec.dw_pad);
            if (src < 0 || src >= int64_t(steps)) continue;
            sum += int32_t(params.dw_weight[16 * c + j]) * run.input[size_t(src) * rec.cin + c];
          }
          run.dw_acc[size_t(t) * rec.cin + c] = sum;
          run.dw_out[size_t(t) * rec.cin + c] = int8_t(requant(sum, params.dw[c]));
        }
      }
      conv_in = &run.dw_out;
      kernel = 1;
      stride = 1;
      dilation = 1;
      pad = 0;
    }

    // Array sums
    run.t_out = out_steps(steps, stride);
    convolve(*conv_in, steps, rec.cin, rec.cout, kernel, stride, dilation, pad, params.weight,
             run.acc, run.t_out);

    // Post-processing
    size_t elements = size_t(run.t_out) * rec.cout;
    if (final_layer) {
      run.logits.assign(size_t(run.t_out) * kNumClasses, 0);
      for (unsigned t = 0; t < run.t_out; ++t) {
        for (unsigned c = 0; c < rec.cout && c < kNumClasses; ++c) {
          int64_t q = requant_q(run.acc[size_t(t) * rec.cout + c], params.pw[c]);
          run.logits[size_t(t) * kNumClasses + c] = int16_t(sat16(q));
        }
      }
    } else {
      if (rec.residual) run.residual = spad.read_map(rec.res_base, rec.cout, run.t_out, array_dim);
      run.output.resize(elements);
      for (size_t e = 0; e < elements; ++e) {
        int y = requant(run.acc[e], params.pw[e % rec.cout]);
        if (rec.act == kActRelu) {
          y = std::max(y, 0);
        } else if (rec.act == kActTable) {
          y = params.table[y + 128];
        }
        if (rec.residual) y = sat8(int64_t(y) + run.residual[e]);
        run.output[e] = int8_t(y);
      }
      spad.write_map(rec.out_base, rec.cout, run.t_out, array_dim, run.output);
    }

    steps = run.t_out;
    runs.push_back(std::move(run));
  }
  return runs;
}

}  // namespace cgn
