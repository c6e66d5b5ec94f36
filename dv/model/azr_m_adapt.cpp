// ============================================================================
// azr_m_adapt.cpp : erasure detection and equalizer adaptation
// ============================================================================

#include "azr_m_adapt.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace azr {

namespace {

constexpr int  kTaps      = 10;
constexpr int  kSumLen    = 16;
constexpr int  kSeqCount  = 4096;
constexpr int  kErasedMax = 4095;

inline int clamp8(int v) { return v < -128 ? -128 : (v > 127 ? 127 : v); }
inline int sg(int v) { return v < 0 ? -1 : 1; }
inline int sgn(int v) { return v < 0 ? -1 : (v > 0 ? 1 : 0); }

}  // namespace

// ============================================================================
// Stream
// ============================================================================

void Adaptation::reset(const Config &cfg) {
  x_.clear();
  flag_.clear();
  sectors_.clear();
  reloads_.clear();
  reload_pending_ = false;
  next_marker_    = 0;
  pending_        = 0;
  lmsv_           = 0;
  lmssrc_         = 0;
  std::copy(cfg.fir_tap, cfg.fir_tap + kTaps, taps_);
}

void Adaptation::beat(const Config &cfg, bool accepted, const int *x, int lanes) {
  const long index = static_cast<long>(x_.size());

  // Reload first, then the marker of the same beat
  if (reload_pending_ && cfg.enable) {
    Reload r;
    r.index = index;
    std::copy(cfg.fir_tap, cfg.fir_tap + kTaps, r.taps);
    reloads_.push_back(r);
    reload_pending_ = false;
  }
  if (accepted) {
    Record rec;
    rec.first = index;
    rec.step  = cfg.lms_step;
    sectors_.push_back(rec);
  }

  for (int lane = 0; lane < lanes; ++lane) {
    x_.push_back(static_cast<int8_t>(x[lane]));
    const long n   = static_cast<long>(x_.size()) - 1;
    int        sum = 0;
    int        mag = 0;
    for (long j = n - kSumLen + 1; j <= n; ++j) {
      if (j < 0) continue;
      sum += x_[j];
      mag += x_[j] < 0 ? -x_[j] : x_[j];
    }
    const bool ta = cfg.ta_threshold != 0 && (sum < 0 ? -sum : sum) >= 4 * cfg.ta_threshold;
    const bool dropout = cfg.dropout_threshold != 0 && mag < 4 * cfg.dropout_threshold;
    flag_.push_back(ta || dropout ? 1 : 0);
  }
}

long Adaptation::id_of(int seq) const {
  const long count = static_cast<long>(sectors_.size());
  if (seq < 0 || seq >= kSeqCount || count == 0) return -1;
  long id = (count - 1) - (((count - 1) % kSeqCount) - seq + kSeqCount) % kSeqCount;
  return id >= 0 ? id : -1;
}

long Adaptation::received(long id) const {
  const long first = sectors_[id].first;
  const long limit = id + 1 < static_cast<long>(sectors_.size()) ? sectors_[id + 1].first
                                                                 : static_cast<long>(x_.size());
  return std::min<long>(kN, limit - first);
}

bool Adaptation::truncated(long id) const {
  return id + 1 < static_cast<long>(sectors_.size()) && sectors_[id + 1].first - sectors_[id].first < kN;
}

void Adaptation::no_update(long id) {
  Record &rec = sectors_.at(id);
  if (rec.consumed && !rec.no_update && rec.step != 0)
    fail("adaptation: first pass reported incomplete after its update was applied");
  rec.no_update = true;
}

// ============================================================================
// Sector input
// ============================================================================

void Adaptation::sector_input(const Config &cfg, long id, std::vector<int> &y,
                              std::vector<uint8_t> &erased) {
  advance(cfg, id);
  const Record &rec   = sectors_.at(id);
  const long    count = received(id);
  y.assign(kN, 0);
  erased.assign(kN, 0);

  // Working taps, switched by a reload inside the sector
  int taps[kTaps];
  std::copy(rec.taps, rec.taps + kTaps, taps);
  size_t reload = 0;
  while (reload < reloads_.size() && reloads_[reload].index <= rec.first) ++reload;

  for (long k = 0; k < count; ++k) {
    const long n = rec.first + k;
    while (reload < reloads_.size() && reloads_[reload].index <= n) {
      std::copy(reloads_[reload].taps, reloads_[reload].taps + kTaps, taps);
      ++reload;
    }
    int acc = 0;
    for (int i = 0; i < kTaps; ++i)
      if (n - i >= 0) acc += taps[i] * x_[n - i];
    const int v = asr(acc + 32, 6);
    y[k]        = v < -127 ? -127 : (v > 127 ? 127 : v);
  }

  // Erasure windows of GUARD_AFTER samples back and GUARD_BEFORE ahead
  const long from = rec.first - cfg.guard_after;
  const long to   = rec.first + count - 1 + cfg.guard_before;
  std::vector<int> prefix(static_cast<size_t>(to - from + 2), 0);
  for (long n = from; n <= to; ++n) prefix[n - from + 1] = prefix[n - from] + (flagged(n) ? 1 : 0);
  for (long k = 0; k < count; ++k) {
    const long lo = rec.first + k - cfg.guard_after;
    const long hi = rec.first + k + cfg.guard_before;
    erased[k]     = prefix[hi - from + 1] - prefix[lo - from] > 0 ? 1 : 0;
  }
}

int Adaptation::erased_count(const Config &cfg, long id) {
  std::vector<int>     y;
  std::vector<uint8_t> erased;
  sector_input(cfg, id, y, erased);
  int count = 0;
  for (uint8_t e : erased) count += e;
  return std::min(count, kErasedMax);
}

// ============================================================================
// Updates
// ============================================================================

void Adaptation::gradient(const Config &cfg, long id, int *grad) {
  std::vector<int>     y;
  std::vector<uint8_t> erased;
  sector_input(cfg, id, y, erased);
  std::vector<int>    la(kN, 0);
  std::vector<int>    le(kN, 0);
  const DetectorInput in = {y.data(), erased.data(), la.data()};
  detect_pass(cfg, in, le.data());

  const long first = sectors_[id].first;
  std::fill(grad, grad + kTaps, 0);
  for (int k = 9; k < kN; ++k) {
    if (erased[k] || erased[k - 1] || erased[k - 2]) continue;
    const int a0 = le[k] < 0 ? 1 : -1;
    const int a1 = le[k - 1] < 0 ? 1 : -1;
    const int a2 = le[k - 2] < 0 ? 1 : -1;
    const int e  = y[k] - (cfg.target[0] * a0 + cfg.target[1] * a1 + cfg.target[2] * a2);
    for (int i = 0; i < kTaps; ++i) grad[i] += sg(e) * sg(x_[first + k - i]);
  }
}

// Handles the markers up to sector id in stream order
void Adaptation::advance(const Config &cfg, long id) {
  size_t reload = 0;
  for (; next_marker_ <= id; ++next_marker_) {
    Record &rec = sectors_.at(next_marker_);
    while (reload < reloads_.size() && reloads_[reload].index <= rec.first) {
      if (next_marker_ == 0 || reloads_[reload].index > sectors_[next_marker_ - 1].first)
        std::copy(reloads_[reload].taps, reloads_[reload].taps + kTaps, taps_);
      ++reload;
    }

    // Updates due at this marker, oldest first
    while (pending_ < next_marker_) {
      Record &old = sectors_[pending_];
      if (truncated(pending_)) {
        old.consumed = true;
        ++pending_;
        continue;
      }
      if (!complete(pending_) || rec.first - (old.first + kN - 1) < kN) break;
      old.consumed = true;
      if (!old.no_update && rec.step != 0) {
        int grad[kTaps];
        gradient(cfg, pending_, grad);
        for (int i = 0; i < kTaps; ++i) taps_[i] = clamp8(taps_[i] - rec.step * sgn(grad[i]));
        lmsv_   = 1;
        lmssrc_ = static_cast<int>(pending_ % kSeqCount);
        if (std::getenv("AZR_MODEL_TAPS")) {
          std::printf("azr model: update of sector %ld at marker %ld, taps", pending_, next_marker_);
          for (int i = 0; i < kTaps; ++i) std::printf(" %d", taps_[i]);
          std::printf("\n");
        }
      }
      ++pending_;
    }

    std::copy(taps_, taps_ + kTaps, rec.taps);
    rec.lmsv      = lmsv_;
    rec.lmssrc    = lmssrc_;
    rec.have_taps = true;
  }
}

void Adaptation::lms_fields(const Config &cfg, long id, int &lmsv, int &lmssrc) {
  advance(cfg, id);
  lmsv   = sectors_.at(id).lmsv;
  lmssrc = sectors_.at(id).lmssrc;
}

}  // namespace azr
