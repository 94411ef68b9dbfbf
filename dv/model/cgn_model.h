// =============================================================================
// cgn_model.h
// Reference model types and entry points
// =============================================================================

#ifndef CGN_MODEL_H
#define CGN_MODEL_H

#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace cgn {

// -----------------------------------------------------------------------------
// Fixed formats
// -----------------------------------------------------------------------------
constexpr uint32_t kModelMagic       = 0x314E4743u;
constexpr unsigned kBeatBytes        = 32;
constexpr unsigned kModelLayerOffset = 32;
constexpr unsigned kModelQualOffset  = 1056;
constexpr unsigned kModelImageBytes  = 1312;
constexpr unsigned kParamBlockBytes  = 8448;
constexpr unsigned kParamTableOffset = 2048;
constexpr unsigned kParamDwOffset    = 2304;
constexpr unsigned kParamDwWOffset   = 4352;
constexpr unsigned kResultQualOffset = 1024;
constexpr unsigned kResultMoveOffset = 2048;
constexpr unsigned kResultAreaBytes  = 2176;
constexpr unsigned kRawAreaBytes     = 10240;
constexpr unsigned kInt8AreaBytes    = 6144;
constexpr unsigned kNumClasses       = 5;
constexpr unsigned kMaxSamples       = 5120;
constexpr unsigned kMaxFrames        = 1024;
constexpr unsigned kMaxLayers        = 32;
constexpr unsigned kSpadSpan         = 1u << 20;

enum Op : unsigned { kOpConv = 0, kOpDwpw = 1 };
enum Act : unsigned { kActNone = 0, kActRelu = 1, kActTable = 2 };

// -----------------------------------------------------------------------------
// Sparse DRAM
// -----------------------------------------------------------------------------
void dram_clear();
void dram_read(uint64_t addr, uint8_t* data, size_t bytes);
void dram_write(uint64_t addr, const uint8_t* data, size_t bytes);
uint32_t dram_read32(uint64_t addr);
void dram_write32(uint64_t addr, uint32_t value);

// -----------------------------------------------------------------------------
// Numeric rules
// -----------------------------------------------------------------------------
uint32_t crc32(const uint8_t* data, size_t bytes, uint32_t crc = 0);
int64_t rhaz(int64_t p, unsigned k);
int sat8(int64_t v);
int sat16(int64_t v);

struct Norm {
  uint16_t median = 0;
  uint16_t mad = 0;
  bool floor_hit = false;
  uint32_t recip = 0;
  uint32_t scale = 0;
  uint32_t saturations = 0;
  std::vector<int8_t> y;
};

Norm normalize(const std::vector<uint16_t>& x, uint16_t input_scale, uint16_t mad_floor);

// -----------------------------------------------------------------------------
// Model image
// -----------------------------------------------------------------------------
struct Layer {
  unsigned op = kOpConv;
  unsigned act = kActNone;
  unsigned residual = 0;
  unsigned kernel = 1;
  unsigned stride = 1;
  unsigned dilation = 1;
  unsigned pad = 0;
  unsigned cin = 1;
  unsigned cout = 1;
  unsigned dw_kernel = 0;
  unsigned dw_dilation = 0;
  unsigned dw_pad = 0;
  uint32_t in_base = 0;
  uint32_t out_base = 0;
  uint32_t res_base = 0;
  uint32_t dw_base = 0;
  uint32_t param_off = 0;
  uint32_t tile_off = 0;
};

void layer_pack(const Layer& layer, uint8_t record[32]);
Layer layer_unpack(const uint8_t record[32]);

struct ModelHeader {
  uint32_t magic = kModelMagic;
  unsigned layers = 0;
  unsigned array_dim = 0;
  uint16_t input_scale = 0;
  uint32_t prog_crc = 0;
  uint32_t weight_crc = 0;
  uint32_t weight_bytes = 0;
  uint64_t weight_addr = 0;
};

struct ModelImage {
  ModelHeader header;
  std::vector<Layer> layers;
  uint8_t quality[256] = {};
};

ModelImage model_read(uint64_t model_addr);
void model_write(uint64_t model_addr, ModelImage& image);

// Tile geometry of one convolution on an A x A array
struct TileMap {
  unsigned row_groups = 0;
  unsigned out_groups = 0;
};

TileMap tile_map(const Layer& layer, unsigned array_dim);
// Returns false when (tap, channel) has no row, which cannot happen for a legal layer
bool tile_row(const Layer& layer, unsigned array_dim, unsigned tap, unsigned channel,
              unsigned& group, unsigned& row);
unsigned out_steps(unsigned t_in, unsigned stride);
unsigned row_bytes(unsigned channels, unsigned array_dim);
// Depthwise region rows are whole words for every channel count
unsigned dw_row_bytes(unsigned channels, unsigned array_dim);

// -----------------------------------------------------------------------------
// Parameters of one layer, as read from the weight image
// -----------------------------------------------------------------------------
struct ChannelParam {
  int32_t bias = 0;
  uint16_t mult = 0;
  uint8_t shift = 0;
};

struct LayerParams {
  std::vector<ChannelParam> pw;
  int8_t table[256] = {};
  std::vector<ChannelParam> dw;
  std::vector<int8_t> dw_weight;  // [channel][tap], 16 per channel
  std::vector<int8_t> weight;     // [tap][cin][cout]
};

LayerParams params_read(uint64_t weight_addr, const Layer& layer, unsigned array_dim);
// q = rhaz((acc + bias) * mult, shift), and its sat8
int64_t requant_q(int64_t acc, const ChannelParam& param);
int requant(int64_t acc, const ChannelParam& param);

// -----------------------------------------------------------------------------
// Network run
// -----------------------------------------------------------------------------
struct LayerRun {
  Layer rec;
  unsigned t_in = 0;
  unsigned t_out = 0;
  std::vector<int8_t> input;     // [t_in][cin]
  std::vector<int32_t> dw_acc;   // [t_in][cin], DWPW only
  std::vector<int8_t> dw_out;    // [t_in][cin], DWPW only
  std::vector<int32_t> acc;      // [t_out][cout], sum stream of the array
  std::vector<int8_t> residual;  // [t_out][cout], residual layers only
  std::vector<int8_t> output;    // [t_out][cout], hidden layers
  std::vector<int16_t> logits;   // [t_out][5], final layer
};

std::vector<LayerRun> network_run(const ModelImage& image, const std::vector<int8_t>& input,
                                  unsigned array_dim);

// -----------------------------------------------------------------------------
// Decoder lane
// -----------------------------------------------------------------------------
struct Decode {
  std::string bases;
  std::vector<uint8_t> quality;
  std::vector<uint8_t> moves;      // one byte per frame, 1 when the frame emitted a base
  std::vector<uint8_t> back;       // [frame][32], back-pointer words
  std::vector<int32_t> logp;       // [frame][5], Q5.13 log-probabilities in the logit bank
  std::vector<unsigned> survivors; // per frame, survivors the frame started from
  std::vector<unsigned> merges;    // per frame, hash merges in the queue
};

// Prefix hash width of the lane, 48 in the block; narrower builds force collisions
void set_hash_width(unsigned width);

Decode decode_chunk(const std::vector<int16_t>& logits, unsigned frames, unsigned beam,
                    const uint8_t quality_table[256]);

// Q5.13 log-add and log-softmax of one frame (Q5.10 logits in), as the lane computes them
int32_t log_add(int32_t a, int32_t b);
int32_t log_add_entry(unsigned index);  // 0 to 256, 0 past the table
void log_softmax_q(const int16_t logit[kNumClasses], int32_t logp[kNumClasses]);

// Q5.16 log-add of the search
int32_t score_log_add(int32_t a, int32_t b);
int32_t score_log_add_entry(unsigned index);  // 0 to 384, 0 past the table

// -----------------------------------------------------------------------------
// Prediction of one chunk
// -----------------------------------------------------------------------------
struct Prediction {
  ModelImage image;
  std::vector<uint8_t> model_bytes;
  unsigned array_dim = 0;
  unsigned samples = 0;
  unsigned beam = 0;
  unsigned mad_floor = 0;
  std::vector<uint16_t> raw;
  Norm norm;
  std::vector<LayerRun> layers;
  std::vector<int16_t> logits;  // [frame][5]
  unsigned frames = 0;
  Decode decode;
  uint8_t cpl[32] = {};
  std::vector<uint8_t> result;  // expected bytes of the result area
  std::vector<uint8_t> written; // 1 where the block writes the byte
  int kind = -1;  // builder kind of the network, -1 when unknown
  bool guarded = false;
  uint8_t guard = 0;
};

Prediction predict(uint64_t model_addr, uint64_t sample_addr, unsigned n, unsigned beam,
                   unsigned mad_floor, unsigned array_dim);
// Completion fields and result area from a finished decode
void finish(Prediction& pred);
int check_result(const Prediction& pred, uint64_t result_addr);
// Final-layer logits of one frame as the lane's logit write port carries them (Decoder Lanes
// Specification, section 4.1): the Q5.10 logit of class c, two's complement, at bits [16c +: 16]
// of the 80-bit word words[0..2], bits 80 to 95 zero. A frame at or past pred.frames gives zeros
// and returns false. The DPI function cgn_model_logits returns these words.
bool frame_logits(const Prediction& pred, unsigned frame, uint32_t words[3]);
void dump(const Prediction& pred, const std::string& dir);

// -----------------------------------------------------------------------------
// Scenario builders
// -----------------------------------------------------------------------------
struct BuildCfg {
  unsigned array_dim = 64;
  unsigned spad_bytes = 1u << 20;
  unsigned raw_areas = 16;
  unsigned acc_depth = 512;
};

int net_build(uint32_t seed, int kind, uint64_t model_addr, uint64_t weight_addr,
              const BuildCfg& cfg);
// Kind of the last build at model_addr, or -1 when the image there no longer matches it
int built_kind(uint64_t model_addr, const ModelHeader& header);
// -----------------------------------------------------------------------------
// VERIFY
// -----------------------------------------------------------------------------
enum LoadResult : int { kLoadOk = 2, kLoadCrc = 4, kLoadProgram = 5 };

struct VerifyOutcome {
  int result = kLoadOk;
  int layer = -1;
  std::string reason;
};

VerifyOutcome program_check(uint64_t model_addr, const BuildCfg& cfg);
// Rewrites both CRCs of the image at model_addr after an edit
void model_seal(uint64_t model_addr);

std::vector<uint16_t> sample_values(uint32_t seed, int pattern, unsigned n);
void samples_build(uint32_t seed, int pattern, unsigned n, uint64_t addr);

}  // namespace cgn

#endif  // CGN_MODEL_H
