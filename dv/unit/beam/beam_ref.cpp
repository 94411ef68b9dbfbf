// =============================================================================
// beam_ref.cpp
// Reference decoder for the beam unit testbench
// =============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <vector>

namespace {

constexpr int kLogZero = -262144;
constexpr int kLogMax = 262143;
constexpr int kScoreZero = -2097152;
constexpr int kScoreMax = 2097151;
constexpr int kClasses = 5;
constexpr int kMaxFrames = 1024;
constexpr uint64_t kPoly = 0x800000300001ull;
constexpr uint64_t kHashInit = 0x9E3779B97F4Aull;

struct Entry {
  uint64_t hash = 0;
  uint64_t parent_hash = 0;
  int last = 0;
  int pb = kScoreZero;
  int pnb = kScoreZero;
  int score = kScoreZero;
  int parent = 0;
  int emit = 0;
};

struct Frame {
  uint32_t bp[8] = {};
  int lp[kClasses] = {};
  int survivors = 0;
  int merges = 0;
  int folds = 0;
};

int table[257];
int score_table[385];
bool table_ready = false;
int logits[kMaxFrames][kClasses];
std::vector<Frame> result;

void build_table() {
  for (int j = 0; j < 256; j++) {
    table[j] = static_cast<int>(std::floor(8192.0 * std::log1p(std::exp(-j / 32.0)) + 0.5));
  }
  table[256] = 0;
  for (int j = 0; j < 384; j++) {
    score_table[j] = static_cast<int>(std::floor(65536.0 * std::log1p(std::exp(-j / 32.0)) + 0.5));
  }
  score_table[384] = 0;
  table_ready = true;
}

int sat(long v) { return v < kLogZero ? kLogZero : (v > kLogMax ? kLogMax : static_cast<int>(v)); }

int sat_score(long v) {
  return v < kScoreZero ? kScoreZero : (v > kScoreMax ? kScoreMax : static_cast<int>(v));
}

// Q5.16 score plus Q5.13 log-probability
int add(int a, int y) {
  return (a == kScoreZero || y == kLogZero) ? kScoreZero : sat_score(long(a) + 8 * long(y));
}

int logadd(int a, int b) {
  int hi = std::max(a, b);
  int lo = std::min(a, b);
  if (lo == kLogZero) return hi;
  long d = long(hi) - lo;
  if (d >= 65536) return hi;
  int i = static_cast<int>(d >> 8);
  long r = d & 255;
  long correction = ((table[i] - table[i + 1]) * r + 128) >> 8;
  return sat(long(hi) + table[i] - correction);
}

int score_logadd(int a, int b) {
  int hi = std::max(a, b);
  int lo = std::min(a, b);
  if (lo == kScoreZero) return hi;
  long d = long(hi) - lo;
  if (d >= 786432) return hi;
  int i = static_cast<int>(d >> 11);
  long r = d & 2047;
  long correction = ((score_table[i] - score_table[i + 1]) * r + 1024) >> 11;
  return sat_score(long(hi) + score_table[i] - correction);
}

int renorm(int v, int best) { return v == kScoreZero ? kScoreZero : sat_score(long(v) - best); }

uint64_t mask_of(int width) { return (width >= 64) ? ~0ull : ((1ull << width) - 1); }

uint64_t extend(uint64_t h, int base, int width) {
  uint64_t mask = mask_of(width);
  int symbol = base - 1;
  for (int b = 1; b >= 0; b--) {
    int feedback = int((h >> (width - 1)) & 1) ^ ((symbol >> b) & 1);
    h = (h << 1) & mask;
    if (feedback) h ^= kPoly & mask;
  }
  return h;
}

struct Queue {
  std::vector<Entry> items;
  int width = 1;
  int merges = 0;

  void insert(const Entry& x) {
    size_t p = 0;
    while (p < items.size() && items[p].score >= x.score) p++;
    if (p >= size_t(width)) return;
    items.insert(items.begin() + p, x);
    if (items.size() > size_t(width)) items.pop_back();
  }

  void offer(const Entry& x) {
    if (x.score == kScoreZero) return;
    for (size_t j = 0; j < items.size(); j++) {
      if (items[j].hash != x.hash) continue;
      Entry e = items[j];
      items.erase(items.begin() + j);
      Entry m = (e.score >= x.score) ? e : x;
      m.hash = e.hash;
      m.pb = score_logadd(e.pb, x.pb);
      m.pnb = score_logadd(e.pnb, x.pnb);
      m.score = score_logadd(m.pb, m.pnb);
      merges++;
      insert(m);
      return;
    }
    insert(x);
  }
};

}  // namespace

extern "C" {

void beam_ref_set_logit(int frame, int cls, int value) {
  logits[frame][cls] = static_cast<int16_t>(value);
}

// Decodes frames 0..frames-1 and returns the number of queue merges
int beam_ref_run(int width, int hash_width, int frames) {
  if (!table_ready) build_table();
  if (width < 1) width = 1;
  if (width > 32) width = 32;
  result.assign(frames, Frame());

  std::vector<Entry> surv(1);
  surv[0].hash = kHashInit & mask_of(hash_width);
  surv[0].pb = 0;
  surv[0].pnb = kScoreZero;
  surv[0].score = 0;
  int total_merges = 0;

  for (int f = 0; f < frames; f++) {
    Frame& out = result[f];
    // Log-softmax (section 2.4): widen, offset against the largest widened logit,
    // fold the offsets, subtract the normalizer. A frame of five -32768 logits
    // (m = LZ13) is read as five equal logits, d[c] = 0 for every c.
    int wide[kClasses];
    for (int c = 0; c < kClasses; c++) wide[c] = 8 * logits[f][c];
    int m = wide[0];
    for (int c = 1; c < kClasses; c++) m = std::max(m, wide[c]);
    int offset[kClasses];
    for (int c = 0; c < kClasses; c++) {
      if (m == kLogZero) {
        offset[c] = 0;
      } else {
        offset[c] = (wide[c] == kLogZero) ? kLogZero : sat(long(wide[c]) - m);
      }
    }
    int s = offset[0];
    for (int c = 1; c < kClasses; c++) s = logadd(s, offset[c]);
    int y[kClasses];
    for (int c = 0; c < kClasses; c++) {
      y[c] = (offset[c] == kLogZero) ? kLogZero : sat(long(offset[c]) - s);
      out.lp[c] = y[c];
    }

    int n = int(surv.size());
    std::vector<int> parent_of(n, -1);
    std::vector<std::array<bool, kClasses>> dropped(n);
    for (auto& d : dropped) d.fill(false);
    for (int q = 0; q < n; q++) {
      if (surv[q].last == 0) continue;
      for (int p = 0; p < n; p++) {
        if (surv[p].hash != surv[q].parent_hash) continue;
        if (parent_of[q] >= 0) {
          std::fprintf(stderr, "beam_ref: two parent prefixes at frame %d\n", f);
          std::abort();
        }
        parent_of[q] = p;
      }
      if (parent_of[q] >= 0) {
        if (dropped[parent_of[q]][surv[q].last]) {
          std::fprintf(stderr, "beam_ref: extension folded twice at frame %d\n", f);
          std::abort();
        }
        dropped[parent_of[q]][surv[q].last] = true;
      }
    }

    Queue queue;
    queue.width = width;
    for (int r = 0; r < n; r++) {
      const Entry& p = surv[r];
      Entry same = p;
      same.parent = r;
      same.emit = 0;
      same.pb = add(p.score, y[0]);
      same.pnb = p.last ? add(p.pnb, y[p.last]) : kScoreZero;
      if (parent_of[r] >= 0) {
        const Entry& src = surv[parent_of[r]];
        int c = p.last;
        int e = (c == src.last) ? add(src.pb, y[c]) : add(src.score, y[c]);
        int side = score_logadd(same.pb, same.pnb);
        same.pnb = score_logadd(same.pnb, e);
        if (!(side >= e)) {
          same.parent = parent_of[r];
          same.emit = c;
        }
        out.folds++;
      }
      same.score = score_logadd(same.pb, same.pnb);
      queue.offer(same);

      for (int c = 1; c < kClasses; c++) {
        if (dropped[r][c]) continue;
        Entry ext;
        ext.hash = extend(p.hash, c, hash_width);
        ext.parent_hash = p.hash;
        ext.last = c;
        ext.pb = kScoreZero;
        ext.pnb = add(c == p.last ? p.pb : p.score, y[c]);
        ext.score = score_logadd(ext.pb, ext.pnb);
        ext.parent = r;
        ext.emit = c;
        queue.offer(ext);
      }
    }

    if (queue.items.empty()) {
      std::fprintf(stderr, "beam_ref: empty queue at frame %d\n", f);
      std::abort();
    }
    int best = queue.items[0].score;
    surv = queue.items;
    for (size_t i = 0; i < surv.size(); i++) {
      surv[i].pb = renorm(surv[i].pb, best);
      surv[i].pnb = renorm(surv[i].pnb, best);
      surv[i].score = renorm(surv[i].score, best);
      uint32_t byte = uint32_t((surv[i].emit << 5) | surv[i].parent);
      out.bp[i / 4] |= byte << (8 * (i % 4));
    }
    out.survivors = int(surv.size());
    out.merges = queue.merges;
    total_merges += queue.merges;
  }
  return total_merges;
}

int beam_ref_bp(int frame, int slice) { return int(result[frame].bp[slice]); }

int beam_ref_lp(int frame, int cls) { return result[frame].lp[cls]; }

int beam_ref_survivors(int frame) { return result[frame].survivors; }

int beam_ref_merges(int frame) { return result[frame].merges; }

int beam_ref_folds(int frame) { return result[frame].folds; }

}  // extern "C"
