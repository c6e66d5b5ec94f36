// ============================================================================
// azr_m_detector.cpp : equalizer and windowed max-log-MAP detector
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <vector>

#include "azr_m_units.h"

namespace azr {

// ============================================================================
// Equalizer
// ============================================================================

void Equalizer::reset() {
  for (int &h : history_) h = 0;
}

int Equalizer::step(const Config &cfg, int x) {
  for (int i = 9; i > 0; --i) history_[i] = history_[i - 1];
  history_[0] = x;
  int acc = 0;
  for (int i = 0; i < 10; ++i) acc += cfg.fir_tap[i] * history_[i];
  int y = asr(acc + 32, 6);
  return y < -127 ? -127 : (y > 127 ? 127 : y);
}

// ============================================================================
// Detector
// ============================================================================

namespace {

constexpr int kStates   = 16;
constexpr int kBranches = 32;

// Branch br holds the bits (b_k, b_k-1, b_k-2, b_k-3, b_k-4), b_k in bit 4.
inline int br_from(int br) { return (br & 15); }       // state before k
inline int br_to(int br)   { return br >> 1; }         // state after k
inline int br_bit(int br)  { return br >> 4; }
inline int br_pat(int br)  { return br >> 2; }

struct Metrics {
  int m[kStates];
};

inline void check_range(const Metrics &a) {
  for (int s = 0; s < kStates; ++s) {
    if (a.m[s] < kMetricMin || a.m[s] > kMetricMax) {
      std::fprintf(stderr, "azr model: path metric %d outside [%d, %d]\n", a.m[s], kMetricMin, kMetricMax);
      fail("path metric range");
    }
  }
}

struct Trellis {
  int ideal[kBranches];

  explicit Trellis(const Config &cfg) {
    for (int br = 0; br < kBranches; ++br) {
      int a[5];
      for (int d = 0; d < 5; ++d) a[d] = 2 * ((br >> (4 - d)) & 1) - 1;   // a[d] is a_(k-d)
      const int s0 = cfg.target[0] * a[0] + cfg.target[1] * a[1] + cfg.target[2] * a[2];
      const int s1 = cfg.target[0] * a[1] + cfg.target[1] * a[2] + cfg.target[2] * a[3];
      const int s2 = cfg.target[0] * a[2] + cfg.target[1] * a[3] + cfg.target[2] * a[4];
      const NpCoef &np = cfg.np[br_pat(br)];
      ideal[br] = s0 - asr(np.a1 * s1 + np.a2 * s2 + 64, 7);
    }
  }
};

inline int sample(const DetectorInput &in, int k) { return k < 0 ? 0 : in.y[k]; }

// gamma of the 32 branches at position k
void branch_metrics(const Config &cfg, const Trellis &tr, const DetectorInput &in, int k, int *gamma) {
  int ch[kBranches];
  if (in.erased[k]) {
    for (int br = 0; br < kBranches; ++br) ch[br] = 0;
  } else {
    const int y0 = sample(in, k);
    const int y1 = sample(in, k - 1);
    const int y2 = sample(in, k - 2);
    for (int br = 0; br < kBranches; ++br) {
      const NpCoef &np = cfg.np[br_pat(br)];
      const int z = y0 - asr(np.a1 * y1 + np.a2 * y2 + 64, 7);
      int e = z - tr.ideal[br];
      if (e < 0) e = -e;
      if (e > 255) e = 255;
      const int g = ((np.weight * e * e) >> 10) + np.offset;
      ch[br] = g > kGammaMax ? kGammaMax : g;
    }
  }
  const int la    = scaled(cfg.ldpc_scale, in.la[k]);
  const int cost1 = la > 0 ? la : 0;
  const int cost0 = la < 0 ? -la : 0;
  for (int br = 0; br < kBranches; ++br) gamma[br] = ch[br] + (br_bit(br) ? cost1 : cost0);
}

}  // namespace

int segment_start(int seg) { return seg < 28 ? 1152 * seg : 32256 + 1216 * (seg - 28); }
int segment_length(int seg) { return seg < 28 ? 1152 : 1216; }

void detect_segment(const Config &cfg, const DetectorInput &in, int seg, int *le_det) {
  if (seg < 0 || seg >= kSegments) fail("segment index");
  const Trellis tr(cfg);
  const int start = segment_start(seg);
  const int len   = segment_length(seg);
  const int end   = start + len;
  const int from  = start >= kAcqLen ? start - kAcqLen : 0;
  const int to    = end + kAcqLen < kN ? end + kAcqLen : kN;

  // Branch metrics over the segment and its acquisition positions
  std::vector<int> gamma(static_cast<size_t>(to - from) * kBranches);
  for (int k = from; k < to; ++k) branch_metrics(cfg, tr, in, k, &gamma[static_cast<size_t>(k - from) * kBranches]);
  auto gam = [&](int k) { return &gamma[static_cast<size_t>(k - from) * kBranches]; };

  // Forward, alpha[k - start] is the metric before position k
  std::vector<Metrics> alpha(len);
  Metrics a = {};
  for (int k = from; k < end; ++k) {
    if (k >= start) alpha[k - start] = a;
    const int *g = gam(k);
    Metrics next;
    for (int t = 0; t < kStates; ++t) {
      const int br0 = 2 * t;
      const int br1 = 2 * t + 1;
      const int m0  = a.m[br_from(br0)] + g[br0];
      const int m1  = a.m[br_from(br1)] + g[br1];
      next.m[t] = (m0 < m1 ? m0 : m1) - a.m[0];
    }
    a = next;
    check_range(a);
  }

  // Windows
  for (int w = start; w < end; w += kWinLen) {
    const int e = w + 96 < kN ? w + 96 : kN;
    Metrics b = {};   // beta at position k + 1
    for (int k = e - 1; k >= w; --k) {
      const int *g = gam(k);
      if (k < w + kWinLen) {
        const Metrics &al = alpha[k - start];
        int best[2] = {1 << 30, 1 << 30};
        for (int br = 0; br < kBranches; ++br) {
          const int m = al.m[br_from(br)] + g[br] + b.m[br_to(br)];
          if (m < best[br_bit(br)]) best[br_bit(br)] = m;
        }
        const int app = best[1] - best[0];
        const int la  = scaled(cfg.ldpc_scale, in.la[k]);
        le_det[k - start] = in.erased[k] ? 0 : sat(scaled(cfg.det_scale, app - la), kLeDetMax);
      }
      Metrics prev;
      for (int s = 0; s < kStates; ++s) {
        const int br0 = s;
        const int br1 = s | 16;
        const int m0  = g[br0] + b.m[br_to(br0)];
        const int m1  = g[br1] + b.m[br_to(br1)];
        prev.m[s] = (m0 < m1 ? m0 : m1) - b.m[0];
      }
      b = prev;
      check_range(b);
    }
  }
}

void detect_pass(const Config &cfg, const DetectorInput &in, int *le_det) {
  for (int seg = 0; seg < kSegments; ++seg) detect_segment(cfg, in, seg, le_det + segment_start(seg));
}

}  // namespace azr
