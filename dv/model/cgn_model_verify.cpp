// =============================================================================
// cgn_model_verify.cpp
// Expected outcome of VERIFY for a model image
// =============================================================================

#include <vector>

#include "cgn_model.h"

namespace cgn {

unsigned dw_row_bytes(unsigned channels, unsigned array_dim) {
  return (channels + array_dim - 1) / array_dim * array_dim;
}

namespace {

bool region_fits(uint32_t base, uint64_t steps, unsigned row, unsigned array_dim, uint64_t staging) {
  if (base % array_dim != 0) return false;
  return uint64_t(base) + steps * row <= staging;
}

}  // namespace

VerifyOutcome program_check(uint64_t model_addr, const BuildCfg& cfg) {
  VerifyOutcome outcome;
  const unsigned a = cfg.array_dim;
  ModelImage image = model_read(model_addr);
  const ModelHeader& header = image.header;

  // CRCs over the program and the weight image
  uint8_t bytes[kModelImageBytes];
  dram_read(model_addr, bytes, sizeof(bytes));
  unsigned layers = header.layers <= kMaxLayers ? header.layers : kMaxLayers;
  std::vector<uint8_t> program(bytes + kModelLayerOffset, bytes + kModelLayerOffset + 32 * layers);
  program.insert(program.end(), bytes + kModelQualOffset, bytes + kModelQualOffset + 256);
  std::vector<uint8_t> weights(header.weight_bytes);
  dram_read(header.weight_addr, weights.data(), weights.size());
  if (crc32(program.data(), program.size()) != header.prog_crc ||
      crc32(weights.data(), weights.size()) != header.weight_crc) {
    outcome.result = kLoadCrc;
    outcome.reason = "CRC";
    return outcome;
  }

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

  // Records
  const uint64_t staging =
      uint64_t(cfg.spad_bytes) - kInt8AreaBytes - uint64_t(cfg.raw_areas) * kRawAreaBytes;
  uint64_t steps = kMaxSamples;
  for (unsigned l = 0; l < header.layers; ++l) {
    const Layer& rec = image.layers[l];
    bool final_layer = l + 1 == header.layers;
    bool dwpw = rec.op == kOpDwpw;

    if (rec.op > kOpDwpw || rec.act > kActTable) return refuse(l, "op or act");
    if (rec.kernel < 1 || rec.kernel > 15) return refuse(l, "kernel");
    if (rec.stride < 1 || rec.stride > 6) return refuse(l, "stride");
    if (rec.dilation < 1 || rec.dilation > 8) return refuse(l, "dilation");
    if (rec.pad > (rec.kernel - 1) * rec.dilation) return refuse(l, "pad");
    if (rec.cin < 1 || rec.cin > 256 || rec.cout < 1 || rec.cout > 256) return refuse(l, "channels");
    if (rec.dw_kernel < 1 || rec.dw_kernel > 15) return refuse(l, "dw_kernel");
    if (rec.dw_dilation < 1 || rec.dw_dilation > 8) return refuse(l, "dw_dilation");
    if (l == 0 && rec.cin != 1) return refuse(l, "layer 0 cin");
    if (l > 0 && rec.cin != image.layers[l - 1].cout) return refuse(l, "cin chain");
    if (final_layer && rec.cout != kNumClasses) return refuse(l, "final cout");

    // DWPW: any channel count, pointwise part kernel 1 and stride 1
    if (dwpw) {
      if (rec.kernel != 1 || rec.stride != 1 || rec.dilation != 1 || rec.pad != 0)
        return refuse(l, "DWPW pointwise shape");
      if (rec.dw_pad > (rec.dw_kernel - 1) * rec.dw_dilation) return refuse(l, "dw_pad");
    }
    if (rec.residual && rec.cout < a) return refuse(l, "residual below ArrayDim");

    // Regions sized for MaxSamples samples
    uint64_t t_out = out_steps(unsigned(steps), rec.stride);
    if (l > 0 && !region_fits(rec.in_base, steps, row_bytes(rec.cin, a), a, staging))
      return refuse(l, "input region");
    if (!final_layer && !region_fits(rec.out_base, t_out, row_bytes(rec.cout, a), a, staging))
      return refuse(l, "output region");
    if (rec.residual && !region_fits(rec.res_base, t_out, row_bytes(rec.cout, a), a, staging))
      return refuse(l, "residual region");
    uint64_t dw_steps = steps <= cfg.acc_depth ? steps : 2 * uint64_t(cfg.acc_depth);
    if (dwpw && !region_fits(rec.dw_base, dw_steps, dw_row_bytes(rec.cin, a), a, staging))
      return refuse(l, "depthwise region");
    steps = t_out;
  }
  return outcome;
}

}  // namespace cgn
