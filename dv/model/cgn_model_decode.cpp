// =============================================================================
// cgn_model_decode.cpp
// Decoder lane: log-softmax, prefix beam search, traceback
// =============================================================================

#include <algorithm>
#include <cmath>

#include "cgn_model.h"

namespace cgn {

namespace {

constexpr int32_t kLogZero = -262144;
constexpr int32_t kLogMax = 262143;
constexpr uint64_t kHashPoly = 0x800000300001ull;
constexpr uint64_t kHashInit = 0x9E3779B97F4Aull;
unsigned hash_width = 48;
constexpr unsigned kMaxBeam = 32;
constexpr unsigned kTableEntries = 257;
constexpr uint32_t kLogAddSpan = 65536;

// Search state in Q5.16
constexpr int32_t kScoreZero = -2097152;
constexpr int32_t kScoreMax = 2097151;
constexpr unsigned kScoreTableEntries = 385;
constexpr uint32_t kScoreLogAddSpan = 786432;
constexpr int64_t kScoreScale = 8;

int32_t sat(int64_t v) { return int32_t(std::min<int64_t>(kLogMax, std::max<int64_t>(kLogZero, v))); }

int32_t sat_score(int64_t v) {
  return int32_t(std::min<int64_t>(kScoreMax, std::max<int64_t>(kScoreZero, v)));
}

// Entry 256 closes the last interval and is 0 by rule, not by the formula
const int32_t* logadd_table() {
  static int32_t table[kTableEntries];
  static bool ready = false;
  if (!ready) {
    for (unsigned j = 0; j < 256; ++j) {
      table[j] = int32_t(std::floor(8192.0 * std::log1p(std::exp(-double(j) / 32.0)) + 0.5));
    }
    table[256] = 0;
    ready = true;
  }
  return table;
}

// Entry 384 closes the last interval and is 0 by rule
const int32_t* score_logadd_table() {
  static int32_t table[kScoreTableEntries];
  static bool ready = false;
  if (!ready) {
    for (unsigned j = 0; j + 1 < kScoreTableEntries; ++j) {
      table[j] = int32_t(std::floor(65536.0 * std::log1p(std::exp(-double(j) / 32.0)) + 0.5));
    }
    table[kScoreTableEntries - 1] = 0;
    ready = true;
  }
  return table;
}

// Q5.16 score plus Q5.13 log-probability
int32_t add(int32_t a, int32_t y) {
  if (a == kScoreZero || y == kLogZero) return kScoreZero;
  return sat_score(int64_t(a) + kScoreScale * y);
}

int32_t logadd(int32_t a, int32_t b) {
  int32_t hi = std::max(a, b);
  int32_t lo = std::min(a, b);
  if (lo == kLogZero) return hi;
  uint32_t d = uint32_t(hi - lo);
  if (d >= kLogAddSpan) return hi;
  const int32_t* table = logadd_table();
  uint32_t i = d >> 8;
  int32_t r = int32_t(d & 255u);
  int32_t step = ((table[i] - table[i + 1]) * r + 128) >> 8;
  return sat(int64_t(hi) + table[i] - step);
}

int32_t score_logadd(int32_t a, int32_t b) {
  int32_t hi = std::max(a, b);
  int32_t lo = std::min(a, b);
  if (lo == kScoreZero) return hi;
  uint32_t d = uint32_t(hi - lo);
  if (d >= kScoreLogAddSpan) return hi;
  const int32_t* table = score_logadd_table();
  uint32_t i = d >> 11;
  int32_t r = int32_t(d & 2047u);
  int32_t step = ((table[i] - table[i + 1]) * r + 1024) >> 11;
  return sat_score(int64_t(hi) + table[i] - step);
}

uint64_t hash_mask() { return (1ull << hash_width) - 1; }

uint64_t hash_extend(uint64_t hash, unsigned base) {
  const uint64_t mask = hash_mask();
  unsigned code = base - 1;
  for (int bit = 1; bit >= 0; --bit) {
    unsigned b = (code >> bit) & 1u;
    unsigned f = unsigned((hash >> (hash_width - 1)) & 1u) ^ b;
    hash = (hash << 1) & mask;
    if (f) hash ^= kHashPoly & mask;
  }
  return hash;
}

struct Beam {
  uint64_t hash = 0;
  uint64_t parent_hash = 0;
  unsigned last = 0;
  int32_t pb = kScoreZero;
  int32_t pnb = kScoreZero;
  int32_t score = kScoreZero;
  unsigned parent = 0;
  unsigned cls = 0;
};

// Insert position: after every entry of greater or equal score
void queue_insert(std::vector<Beam>& queue, const Beam& entry, unsigned width) {
  size_t position = 0;
  while (position < queue.size() && queue[position].score >= entry.score) ++position;
  if (position >= width) return;
  queue.insert(queue.begin() + long(position), entry);
  if (queue.size() > width) queue.pop_back();
}

// Returns true when the candidate merged into an entry
bool queue_offer(std::vector<Beam>& queue, const Beam& x, unsigned width) {
  for (size_t e = 0; e < queue.size(); ++e) {
    if (queue[e].hash != x.hash) continue;
    Beam old = queue[e];
    queue.erase(queue.begin() + long(e));
    Beam merged = old.score >= x.score ? old : x;
    merged.pb = score_logadd(old.pb, x.pb);
    merged.pnb = score_logadd(old.pnb, x.pnb);
    merged.score = score_logadd(merged.pb, merged.pnb);
    queue_insert(queue, merged, width);
    return true;
  }
  queue_insert(queue, x, width);
  return false;
}

}  // namespace

void set_hash_width(unsigned width) { hash_width = std::max(8u, std::min(48u, width)); }

int32_t log_add(int32_t a, int32_t b) { return logadd(a, b); }

int32_t log_add_entry(unsigned index) { return index < kTableEntries ? logadd_table()[index] : 0; }

int32_t score_log_add(int32_t a, int32_t b) { return score_logadd(a, b); }

int32_t score_log_add_entry(unsigned index) {
  return index < kScoreTableEntries ? score_logadd_table()[index] : 0;
}

// Section 2.4: offset against the largest widened logit m, then the left fold over the offsets.
// A frame of five log zeros (m = LZ13) is read as five equal logits, d[c] = 0 for every c.
void log_softmax_q(const int16_t logit[kNumClasses], int32_t logp[kNumClasses]) {
  int32_t wide[kNumClasses];
  for (unsigned c = 0; c < kNumClasses; ++c) wide[c] = 8 * int32_t(logit[c]);
  int32_t top = *std::max_element(wide, wide + kNumClasses);
  int32_t offset[kNumClasses];
  for (unsigned c = 0; c < kNumClasses; ++c) {
    if (top == kLogZero) {
      offset[c] = 0;
    } else {
      offset[c] = wide[c] == kLogZero ? kLogZero : sat(int64_t(wide[c]) - top);
    }
  }
  int32_t norm = offset[0];
  for (unsigned c = 1; c < kNumClasses; ++c) norm = logadd(norm, offset[c]);
  for (unsigned c = 0; c < kNumClasses; ++c) {
    logp[c] = offset[c] == kLogZero ? kLogZero : sat(int64_t(offset[c]) - norm);
  }
}

Decode decode_chunk(const std::vector<int16_t>& logits, unsigned frames, unsigned beam,
                    const uint8_t quality_table[256]) {
  unsigned width = beam == 0 ? 1 : std::min(beam, kMaxBeam);
  Decode decode;
  std::vector<uint8_t>& back = decode.back;
  std::vector<int32_t>& logp = decode.logp;
  back.assign(size_t(frames) * 32, 0);
  logp.assign(size_t(frames) * kNumClasses, 0);
  decode.survivors.assign(frames, 0);
  decode.merges.assign(frames, 0);

  std::vector<Beam> beams(1);
  beams[0].hash = kHashInit & hash_mask();
  beams[0].parent_hash = 0;
  beams[0].last = 0;
  beams[0].pb = 0;
  beams[0].pnb = kScoreZero;
  beams[0].score = 0;

  for (unsigned f = 0; f < frames; ++f) {
    int32_t* y = &logp[size_t(f) * kNumClasses];
    log_softmax_q(&logits[size_t(f) * kNumClasses], y);
    decode.survivors[f] = unsigned(beams.size());

    // Fold pairs: survivor q takes in the extension of its parent prefix
    std::vector<int> fold_from(beams.size(), -1);
    std::vector<bool> dropped(beams.size() * kNumClasses, false);
    for (size_t q = 0; q < beams.size(); ++q) {
      if (beams[q].last == 0) continue;
      for (size_t p = 0; p < beams.size(); ++p) {
        if (beams[p].hash != beams[q].parent_hash) continue;
        fold_from[q] = int(p);
        dropped[p * kNumClasses + beams[q].last] = true;
        break;
      }
    }

    // Candidates in survivor order, same prefix first
    std::vector<Beam> queue;
    for (size_t p = 0; p < beams.size(); ++p) {
      const Beam& parent = beams[p];
      for (unsigned slot = 0; slot < kNumClasses; ++slot) {
        if (dropped[p * kNumClasses + slot]) continue;
        Beam x;
        x.parent = unsigned(p);
        if (slot == 0) {
          x.hash = parent.hash;
          x.parent_hash = parent.parent_hash;
          x.last = parent.last;
          x.cls = 0;
          x.pb = add(parent.score, y[0]);
          x.pnb = parent.last != 0 ? add(parent.pnb, y[parent.last]) : kScoreZero;
          if (fold_from[p] >= 0) {
            const Beam& source = beams[size_t(fold_from[p])];
            unsigned c = parent.last;
            int32_t e = c == source.last ? add(source.pb, y[c]) : add(source.score, y[c]);
            int32_t s = score_logadd(x.pb, x.pnb);
            x.pnb = score_logadd(x.pnb, e);
            if (s < e) {
              x.parent = unsigned(fold_from[p]);
              x.cls = c;
            }
          }
        } else {
          x.hash = hash_extend(parent.hash, slot);
          x.parent_hash = parent.hash;
          x.last = slot;
          x.cls = slot;
          x.pb = kScoreZero;
          x.pnb = slot == parent.last ? add(parent.pb, y[slot]) : add(parent.score, y[slot]);
        }
        x.score = score_logadd(x.pb, x.pnb);
        if (x.score == kScoreZero) continue;
        if (queue_offer(queue, x, width)) ++decode.merges[f];
      }
    }

    // Survivors, renormalized to the best entry
    int32_t best = queue.empty() ? 0 : queue[0].score;
    auto renorm = [best](int32_t v) {
      return v == kScoreZero ? kScoreZero : sat_score(int64_t(v) - best);
    };
    for (size_t i = 0; i < queue.size(); ++i) {
      queue[i].pb = renorm(queue[i].pb);
      queue[i].pnb = renorm(queue[i].pnb);
      queue[i].score = renorm(queue[i].score);
      back[size_t(f) * 32 + i] = uint8_t((queue[i].parent & 0x1Fu) | (queue[i].cls << 5));
    }
    beams.swap(queue);
  }

  // Traceback from rank 0 of the last frame
  std::vector<unsigned> path(frames, 0);
  unsigned rank = 0;
  for (unsigned f = frames; f-- > 0;) {
    uint8_t word = back[size_t(f) * 32 + (rank & 31u)];
    path[f] = word >> 5;
    rank = word & 0x1Fu;
  }

  decode.moves.assign(frames, 0);
  static const char kBaseChar[kNumClasses] = {'-', 'A', 'C', 'G', 'T'};
  for (unsigned f = 0; f < frames; ++f) {
    unsigned c = path[f];
    if (c == 0 || c >= kNumClasses) continue;
    int32_t y = logp[size_t(f) * kNumClasses + c];
    unsigned index = y >= 0 ? 0 : std::min<unsigned>(255, unsigned(-y) / 32);
    decode.bases.push_back(kBaseChar[c]);
    decode.quality.push_back(quality_table[index]);
    decode.moves[f] = 1;
  }
  return decode;
}

}  // namespace cgn
