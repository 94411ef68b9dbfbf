// =============================================================================
// cgn_model_verify.cpp
// Expected outcome of VERIFY for a model image
// =============================================================================

#include <algorithm>
#include <vector>

#include "cgn_model.h"

namespace cgn {

unsigned dw_row_bytes(unsigned channels, unsigned array_dim) {
  return (channels + array_dim - 1) / array_dim * array_dim;
}

namespace {

constexpr uint64_t kDramSpan = 1ull << 40;

struct Region {
  bool used = false;
  uint64_t base = 0;
  uint64_t end = 0;
};

Region region(bool used, uint32_t base, uint64_t steps, unsigned row) {
  Region r;
  r.used = used;
  r.base = base;
  r.end = uint64_t(base) + steps * row;
  return r;
}

bool region_fits(const Region& r, unsigned array_dim, uint64_t staging) {
  if (!r.used) return true;
  if (r.base % array_dim != 0) return false;
  return r.end <= staging;
}

bool overlap(const Region& a, const Region& b) {
  return a.used && b.used && a.base < b.end && b.base < a.end;
}

bool reserved_clear(const uint8_t* bytes, unsigned first_bit, unsigned last_bit) {
  for (unsigned bit = first_bit; bit <= last_bit; ++bit) {
    if ((bytes[bit >> 3] >> (bit & 7)) & 1u) return false;
  }
  return true;
}

// weight_bytes can reach 4 GiB in a damaged header, so the image is read in pieces.
uint32_t weight_crc(uint64_t addr, uint64_t bytes) {
  std::vector<uint8_t> piece(64 * 1024);
  uint32_t crc = 0;
  for (uint64_t done = 0; done < bytes; done += piece.size()) {
    size_t count = size_t(std::min<uint64_t>(piece.size(), bytes - done));
    dram_read(addr + done, piece.data(), count);
    crc = crc32(piece.data(), count, crc);
  }
  return crc;
}

// CRC-32 of the layer records followed by the quality table
uint32_t program_crc(const uint8_t* bytes, unsigned layers) {
  const uint8_t* records = bytes + kModelLayerOffset;
  std::vector<uint8_t> program(records, records + 32 * layers);
  program.insert(program.end(), bytes + kModelQualOffset, bytes + kModelQualOffset + 256);
  return crc32(program.data(), program.size());
}

}  // namespace

// A broken rule gives PROGRAM whatever the CRCs, as the block reads no weights then
VerifyOutcome program_check(uint64_t model_addr, const BuildCfg& cfg) {
  VerifyOutcome outcome;
  const unsigned a = cfg.array_dim;
  ModelImage image = model_read(model_addr);
  const ModelHeader& header = image.header;
  uint8_t bytes[kModelImageBytes];
  dram_read(model_addr, bytes, sizeof(bytes));

  auto refuse = [&](unsigned layer, const std::string& why) {
    outcome.result = kLoadProgram;
    outcome.layer = int(layer);
    outcome.reason = why;
    return outcome;
  };

  // Header
  if (header.magic != kModelMagic) return refuse(0, "magic");
  if (header.array_dim != a) return refuse(0, "array_dim");
  if (header.layers < 1 || header.layers > kMaxLayers) return refuse(0, "layer count");
  if (header.weight_bytes % kBeatBytes != 0) return refuse(0, "weight_bytes");
  if (header.weight_addr % kBeatBytes != 0) return refuse(0, "weight_addr alignment");
  if (!reserved_clear(bytes, 24 * 8 + 40, 24 * 8 + 63)) return refuse(0, "weight_addr bits 63:40");
  if (header.weight_addr + header.weight_bytes > kDramSpan) return refuse(0, "image past 2^40");

  // Records
  const uint64_t staging =
      uint64_t(cfg.spad_bytes) - kInt8AreaBytes - uint64_t(cfg.raw_areas) * kRawAreaBytes;
  uint64_t steps = kMaxSamples;
  for (unsigned l = 0; l < header.layers; ++l) {
    const Layer& rec = image.layers[l];
    bool final_layer = l + 1 == header.layers;
    bool dwpw = rec.op == kOpDwpw;

    const uint8_t* record = bytes + kModelLayerOffset + 32 * l;
    if (!reserved_clear(record, 202, 255)) return refuse(l, "reserved bits");
    if (rec.op > kOpDwpw || rec.act > kActTable) return refuse(l, "op or act");
    if (rec.kernel < 1 || rec.kernel > 15) return refuse(l, "kernel");
    if (rec.stride < 1 || rec.stride > 6) return refuse(l, "stride");
    if (rec.dilation < 1 || rec.dilation > 8) return refuse(l, "dilation");
    if (rec.pad > (rec.kernel - 1) * rec.dilation) return refuse(l, "pad");
    if (rec.cin < 1 || rec.cin > 256 || rec.cout < 1 || rec.cout > 256) return refuse(l, "channels");
    if (l == 0 && rec.cin != 1) return refuse(l, "layer 0 cin");
    if (l > 0 && rec.cin != image.layers[l - 1].cout) return refuse(l, "cin chain");
    if (final_layer && rec.cout != kNumClasses) return refuse(l, "final cout");

    // DWPW: any channel count, pointwise part kernel 1 and stride 1
    if (dwpw) {
      if (rec.dw_kernel < 1 || rec.dw_kernel > 15) return refuse(l, "dw_kernel");
      if (rec.dw_dilation < 1 || rec.dw_dilation > 8) return refuse(l, "dw_dilation");
      if (rec.kernel != 1 || rec.stride != 1 || rec.dilation != 1 || rec.pad != 0)
        return refuse(l, "DWPW pointwise shape");
      if (rec.dw_pad > (rec.dw_kernel - 1) * rec.dw_dilation) return refuse(l, "dw_pad");
    }
    if (rec.residual && rec.cout < a) return refuse(l, "residual below ArrayDim");

    // Parameter block and tiles within the weight image
    TileMap map = tile_map(rec, a);
    uint64_t tile_bytes = uint64_t(map.out_groups) * map.row_groups * a * a;
    if (rec.param_off % kBeatBytes != 0) return refuse(l, "param_off alignment");
    if (rec.tile_off % kBeatBytes != 0) return refuse(l, "tile_off alignment");
    if (uint64_t(rec.param_off) + kParamBlockBytes > header.weight_bytes)
      return refuse(l, "parameter block past the image");
    if (uint64_t(rec.tile_off) + tile_bytes > header.weight_bytes) return refuse(l, "tiles past the image");

    // Regions sized for MaxSamples samples
    uint64_t t_out = out_steps(unsigned(steps), rec.stride);
    uint64_t dw_steps = steps <= cfg.acc_depth ? steps : 2 * uint64_t(cfg.acc_depth);
    Region in = region(l > 0, rec.in_base, steps, row_bytes(rec.cin, a));
    Region out = region(!final_layer, rec.out_base, t_out, row_bytes(rec.cout, a));
    Region res = region(!final_layer && rec.residual, rec.res_base, t_out, row_bytes(rec.cout, a));
    Region dw = region(dwpw, rec.dw_base, dw_steps, dw_row_bytes(rec.cin, a));
    if (!region_fits(in, a, staging)) return refuse(l, "input region");
    if (!region_fits(out, a, staging)) return refuse(l, "output region");
    if (!region_fits(res, a, staging)) return refuse(l, "residual region");
    if (!region_fits(dw, a, staging)) return refuse(l, "depthwise region");
    if (overlap(out, in)) return refuse(l, "output overlaps input");
    if (overlap(out, res)) return refuse(l, "output overlaps residual");
    if (overlap(out, dw)) return refuse(l, "output overlaps depthwise");
    if (overlap(dw, in)) return refuse(l, "depthwise overlaps input");
    if (overlap(dw, res)) return refuse(l, "depthwise overlaps residual");
    steps = t_out;
  }

  // CRCs over the program and the weight image
  if (program_crc(bytes, header.layers) != header.prog_crc ||
      weight_crc(header.weight_addr, header.weight_bytes) != header.weight_crc) {
    outcome.result = kLoadCrc;
    outcome.reason = "CRC";
  }
  return outcome;
}

// Raw bytes are kept, so reserved bits set on purpose stay set
void model_seal(uint64_t model_addr) {
  uint8_t bytes[kModelImageBytes];
  dram_read(model_addr, bytes, sizeof(bytes));
  unsigned layers = std::min<unsigned>(bytes[4], kMaxLayers);
  ModelImage image = model_read(model_addr);
  uint32_t crcs[2] = {program_crc(bytes, layers),
                      weight_crc(image.header.weight_addr, image.header.weight_bytes)};
  for (unsigned i = 0; i < 8; ++i) bytes[8 + i] = uint8_t(crcs[i / 4] >> (8 * (i % 4)));
  dram_write(model_addr, bytes, sizeof(bytes));
}

}  // namespace cgn
