// =============================================================================
// cgn_model_chunk.cpp
// Chunk prediction, result check and dump
// =============================================================================

#include <sys/stat.h>

#include <cerrno>
#include <cstdio>
#include <algorithm>
#include <cstring>

#include "cgn_model.h"

namespace cgn {

// -----------------------------------------------------------------------------
// Prediction
// -----------------------------------------------------------------------------
namespace {

void put16(uint8_t* bytes, unsigned value) {
  bytes[0] = uint8_t(value);
  bytes[1] = uint8_t(value >> 8);
}

size_t round_beats(size_t bytes) { return (bytes + kBeatBytes - 1) / kBeatBytes * kBeatBytes; }

}  // namespace

void finish(Prediction& pred) {
  // Completion, with tag, slot and phase left to the caller
  unsigned bases = unsigned(pred.decode.bases.size());
  std::memset(pred.cpl, 0, sizeof(pred.cpl));
  pred.cpl[5] = uint8_t(pred.norm.floor_hit ? 2u : 0u);
  put16(pred.cpl + 6, bases);
  put16(pred.cpl + 8, pred.frames);
  put16(pred.cpl + 10, pred.norm.saturations);
  put16(pred.cpl + 16, pred.norm.median);
  put16(pred.cpl + 18, pred.norm.mad);

  // Result area: whole beats of bases, qualities and moves
  pred.result.assign(kResultAreaBytes, 0);
  pred.written.assign(kResultAreaBytes, 0);
  // A chunk above the slot's sample limit is refused at dispatch; keep its prediction in bounds
  if (pred.frames > kMaxFrames) {
    std::printf("cgn_model: %u frames exceed %u, the chunk is above the slot's sample limit\n",
                pred.frames, kMaxFrames);
  }
  size_t base_bytes = std::min<size_t>(round_beats(bases), kResultQualOffset);
  size_t move_bytes = std::min<size_t>(round_beats((pred.frames + 7) / 8),
                                       kResultAreaBytes - kResultMoveOffset);
  for (size_t i = 0; i < base_bytes; ++i) {
    pred.written[i] = 1;
    pred.written[kResultQualOffset + i] = 1;
    if (i < bases && i < kResultQualOffset) {
      pred.result[i] = uint8_t(pred.decode.bases[i]);
      pred.result[kResultQualOffset + i] = pred.decode.quality[i];
    }
  }
  for (size_t i = 0; i < move_bytes; ++i) pred.written[kResultMoveOffset + i] = 1;
  for (unsigned f = 0; f < pred.frames && f < 8 * move_bytes; ++f) {
    if (pred.decode.moves[f]) pred.result[kResultMoveOffset + f / 8] |= uint8_t(1u << (f % 8));
  }
}

Prediction predict(uint64_t model_addr, uint64_t sample_addr, unsigned n, unsigned beam,
                   unsigned mad_floor, unsigned array_dim) {
  Prediction pred;
  pred.image = model_read(model_addr);
  pred.kind = built_kind(model_addr, pred.image.header);
  pred.model_bytes.resize(kModelImageBytes);
  dram_read(model_addr, pred.model_bytes.data(), kModelImageBytes);
  pred.array_dim = array_dim;
  pred.samples = n;
  pred.beam = beam;
  pred.mad_floor = mad_floor;

  std::vector<uint8_t> raw(size_t(n) * 2);
  dram_read(sample_addr, raw.data(), raw.size());
  pred.raw.resize(n);
  for (unsigned i = 0; i < n; ++i) pred.raw[i] = uint16_t(raw[2 * i] | raw[2 * i + 1] << 8);

  pred.norm = normalize(pred.raw, pred.image.header.input_scale, uint16_t(mad_floor));
  pred.layers = network_run(pred.image, pred.norm.y, array_dim);
  if (!pred.layers.empty()) pred.frames = pred.layers.back().t_out;

  if (!pred.layers.empty()) pred.logits = pred.layers.back().logits;
  pred.decode = decode_chunk(pred.logits, pred.frames, beam, pred.image.quality);

  finish(pred);
  return pred;
}

bool frame_logits(const Prediction& pred, unsigned frame, uint32_t words[3]) {
  words[0] = words[1] = words[2] = 0;
  if (frame >= pred.frames || pred.logits.size() < size_t(pred.frames) * kNumClasses) return false;
  for (unsigned c = 0; c < kNumClasses; ++c) {
    uint32_t value = uint16_t(pred.logits[size_t(frame) * kNumClasses + c]);
    unsigned bit = 16 * c;
    words[bit / 32] |= value << (bit % 32);
  }
  return true;
}

int check_result(const Prediction& pred, uint64_t result_addr) {
  constexpr int kPrintLimit = 16;
  std::vector<uint8_t> seen(kResultAreaBytes);
  dram_read(result_addr, seen.data(), seen.size());

  int mismatches = 0;
  for (unsigned i = 0; i < kResultAreaBytes; ++i) {
    uint8_t expected = 0;
    if (pred.written[i]) {
      expected = pred.result[i];
    } else if (pred.guarded) {
      expected = pred.guard;
    } else {
      continue;
    }
    if (seen[i] == expected) continue;
    if (mismatches < kPrintLimit) {
      const char* part = i < kResultQualOffset ? "base" : i < kResultMoveOffset ? "quality" : "move";
      std::printf("cgn_model: result 0x%010llx +%u (%s): expected 0x%02x observed 0x%02x%s\n",
                  (unsigned long long)result_addr, i, part, expected, seen[i],
                  pred.written[i] ? "" : " (outside the written beats)");
    }
    ++mismatches;
  }
  if (mismatches > 0) {
    std::printf("cgn_model: %d result bytes differ, expected bases \"%s\"\n", mismatches,
                pred.decode.bases.c_str());
  }
  return mismatches;
}

// -----------------------------------------------------------------------------
// Dump for the NumPy checks
// -----------------------------------------------------------------------------
namespace {

template <typename T>
void write_npy(const std::string& path, const char* dtype, const std::vector<T>& data,
               size_t rows, size_t cols) {
  FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) {
    std::printf("cgn_model: cannot write %s\n", path.c_str());
    return;
  }
  char dict[160];
  std::snprintf(dict, sizeof(dict), "{'descr': '%s', 'fortran_order': False, 'shape': (%zu, %zu), }",
                dtype, rows, cols);
  std::string header(dict);
  size_t total = 10 + header.size() + 1;
  header.append((64 - total % 64) % 64, ' ');
  header.push_back('\n');
  uint8_t preamble[10] = {0x93, 'N', 'U', 'M', 'P', 'Y', 1, 0, uint8_t(header.size()),
                          uint8_t(header.size() >> 8)};
  std::fwrite(preamble, 1, sizeof(preamble), file);
  std::fwrite(header.data(), 1, header.size(), file);
  if (!data.empty()) std::fwrite(data.data(), sizeof(T), data.size(), file);
  std::fclose(file);
}

void write_bytes(const std::string& path, const std::vector<uint8_t>& bytes) {
  FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) {
    std::printf("cgn_model: cannot write %s\n", path.c_str());
    return;
  }
  if (!bytes.empty()) std::fwrite(bytes.data(), 1, bytes.size(), file);
  std::fclose(file);
}

void make_dirs(const std::string& dir) {
  for (size_t at = 1; at <= dir.size(); ++at) {
    if (at == dir.size() || dir[at] == '/') {
      std::string part = dir.substr(0, at);
      if (mkdir(part.c_str(), 0755) != 0 && errno != EEXIST) {
        std::printf("cgn_model: cannot create %s\n", part.c_str());
        return;
      }
    }
  }
}

}  // namespace

void dump(const Prediction& pred, const std::string& dir) {
  make_dirs(dir);
  const ModelHeader& header = pred.image.header;

  FILE* meta = std::fopen((dir + "/meta.txt").c_str(), "w");
  if (meta) {
    std::fprintf(meta, "array_dim %u\nlayers %zu\nsamples %u\nframes %u\nbeam %u\nmad_floor %u\n",
                 pred.array_dim, pred.layers.size(), pred.samples, pred.frames, pred.beam,
                 pred.mad_floor);
    std::fprintf(meta, "median %u\nmad %u\nsaturations %u\nbases %zu\n", pred.norm.median,
                 pred.norm.mad, pred.norm.saturations, pred.decode.bases.size());
    if (pred.kind >= 0) std::fprintf(meta, "kind %d\n", pred.kind);
    std::fclose(meta);
  }

  write_bytes(dir + "/model.bin", pred.model_bytes);

  std::vector<uint8_t> weights(header.weight_bytes);
  dram_read(header.weight_addr, weights.data(), weights.size());
  write_bytes(dir + "/weights.bin", weights);

  std::vector<uint16_t> samples(pred.raw);
  write_npy(dir + "/samples.npy", "<u2", samples, samples.size(), 1);
  write_bytes(dir + "/result.bin", pred.result);

  for (size_t l = 0; l < pred.layers.size(); ++l) {
    const LayerRun& run = pred.layers[l];
    std::string stem = dir + "/layer" + std::to_string(l);
    write_npy(stem + "_in.npy", "|i1", run.input, run.t_in, run.rec.cin);
    if (run.rec.op == kOpDwpw) {
      write_npy(stem + "_dwacc.npy", "<i4", run.dw_acc, run.t_in, run.rec.cin);
      write_npy(stem + "_dwout.npy", "|i1", run.dw_out, run.t_in, run.rec.cin);
    }
    write_npy(stem + "_acc.npy", "<i4", run.acc, run.t_out, run.rec.cout);
    if (!run.residual.empty()) {
      write_npy(stem + "_res.npy", "|i1", run.residual, run.t_out, run.rec.cout);
    }
    if (!run.output.empty()) write_npy(stem + "_out.npy", "|i1", run.output, run.t_out, run.rec.cout);
  }
  write_npy(dir + "/logits.npy", "<i2", pred.logits, pred.frames, kNumClasses);

  FILE* bases = std::fopen((dir + "/bases.txt").c_str(), "w");
  if (bases) {
    std::fprintf(bases, "%s\n", pred.decode.bases.c_str());
    std::fclose(bases);
  }
}

}  // namespace cgn
