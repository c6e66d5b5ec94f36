// ============================================================================
// azr_float_ref.cpp : floating-point log-MAP and sum-product reference
// ============================================================================

#include <algorithm>
#include <cmath>
#include <vector>

#include "azr_ldpc_code.h"
#include "azr_m_float.h"
#include "azr_m_units.h"

namespace azr {

namespace {

constexpr double kBig     = 1e30;
constexpr double kLlrClip = 60.0;

// The correction log(1 + exp(-d)) is read from a table with linear
// interpolation in steps of 1/64, which is within 1e-5 of the exact value, and
// dropped past d = 40.
constexpr int    kCorrStep  = 64;
constexpr int    kCorrCount = 40 * kCorrStep;

struct Correction {
  double value[kCorrCount + 2];
  Correction() {
    for (int i = 0; i < kCorrCount + 2; ++i) value[i] = std::log1p(std::exp(-static_cast<double>(i) / kCorrStep));
  }
};

const Correction &correction() {
  static const Correction table;
  return table;
}

// Jacobian logarithm on costs
inline double min_star(const Correction &corr, double a, double b) {
  const double m = a < b ? a : b;
  const double d = std::fabs(a - b) * kCorrStep;
  if (d >= kCorrCount) return m;
  const int    i = static_cast<int>(d);
  const double f = d - i;
  return m - (corr.value[i] + f * (corr.value[i + 1] - corr.value[i]));
}

inline int column(int circ, int check) {
  return kZ * azr_ldpc_circ_col[circ] + ((check + azr_ldpc_circ_shift[circ]) & (kZ - 1));
}

}  // namespace

// ============================================================================
// Detector
// ============================================================================

void float_detect(const FloatParams &par, const double *y, const double *la, double *le) {
  const Correction &corr = correction();

  // Branch br holds (b_k .. b_k-4) with b_k in bit 4, as in the fixed-point detector
  double ideal[32];
  for (int br = 0; br < 32; ++br) {
    double a[5];
    for (int d = 0; d < 5; ++d) a[d] = ((br >> (4 - d)) & 1) ? 1.0 : -1.0;
    const double s0 = par.target[0] * a[0] + par.target[1] * a[1] + par.target[2] * a[2];
    const double s1 = par.target[0] * a[1] + par.target[1] * a[2] + par.target[2] * a[3];
    const double s2 = par.target[0] * a[2] + par.target[1] * a[3] + par.target[2] * a[4];
    const int    p  = br >> 2;
    ideal[br] = s0 - par.a1[p] * s1 - par.a2[p] * s2;
  }

  double scale[8];
  double offset[8];
  for (int p = 0; p < 8; ++p) {
    const double s2 = par.sigma2[p] > 0 ? par.sigma2[p] : 1e-9;
    scale[p]  = 1.0 / (2 * s2);
    offset[p] = 0.5 * std::log(s2);
  }

  auto ys = [&](int k) { return k < 0 ? 0.0 : y[k]; };
  std::vector<double> gamma(static_cast<size_t>(kN) * 32);
  for (int k = 0; k < kN; ++k) {
    double z[8];
    for (int p = 0; p < 8; ++p) z[p] = ys(k) - par.a1[p] * ys(k - 1) - par.a2[p] * ys(k - 2);
    // A priori cost relative to the cheaper bit
    const double a        = par.ldpc_scale * la[k];
    const double prior[2] = {std::max(-a, 0.0), std::max(a, 0.0)};
    for (int br = 0; br < 32; ++br) {
      const int    p = br >> 2;
      const double e = z[p] - ideal[br];
      gamma[static_cast<size_t>(k) * 32 + br] = e * e * scale[p] + offset[p] + prior[br >> 4];
    }
  }

  std::vector<double> alpha(static_cast<size_t>(kN + 1) * 16, 0.0);
  for (int k = 0; k < kN; ++k) {
    const double *a = &alpha[static_cast<size_t>(k) * 16];
    double       *n = &alpha[static_cast<size_t>(k + 1) * 16];
    const double *g = &gamma[static_cast<size_t>(k) * 32];
    double lowest = kBig;
    for (int t = 0; t < 16; ++t) {
      n[t]   = min_star(corr, a[(2 * t) & 15] + g[2 * t], a[(2 * t + 1) & 15] + g[2 * t + 1]);
      lowest = std::min(lowest, n[t]);
    }
    for (int t = 0; t < 16; ++t) n[t] -= lowest;
  }

  double beta[16] = {};
  for (int k = kN - 1; k >= 0; --k) {
    const double *a = &alpha[static_cast<size_t>(k) * 16];
    const double *g = &gamma[static_cast<size_t>(k) * 32];
    double m[2] = {kBig, kBig};
    for (int br = 0; br < 32; ++br) m[br >> 4] = min_star(corr, m[br >> 4], a[br & 15] + g[br] + beta[br >> 1]);
    le[k] = std::max(-kLlrClip, std::min(kLlrClip, par.det_scale * ((m[1] - m[0]) - par.ldpc_scale * la[k])));

    double prev[16];
    double lowest = kBig;
    for (int s = 0; s < 16; ++s) {
      prev[s] = min_star(corr, g[s] + beta[s >> 1], g[s | 16] + beta[8 + (s >> 1)]);
      lowest  = std::min(lowest, prev[s]);
    }
    for (int s = 0; s < 16; ++s) beta[s] = prev[s] - lowest;
  }
}

// ============================================================================
// LDPC
// ============================================================================

bool float_ldpc(const double *lambda, int iters, double *le, double *post) {
  std::vector<double> l(lambda, lambda + kN);
  std::vector<double> msg(static_cast<size_t>(AZR_LDPC_NUM_CIRC) * kZ, 0.0);
  double q[AZR_LDPC_MAX_LAYER_SIZE];
  double th[AZR_LDPC_MAX_LAYER_SIZE];
  double fwd[AZR_LDPC_MAX_LAYER_SIZE + 1];
  double bwd[AZR_LDPC_MAX_LAYER_SIZE + 1];

  auto syndrome_zero = [&]() {
    for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
      const int first = azr_ldpc_layer_start[layer];
      const int last  = first + azr_ldpc_layer_size[layer];
      for (int i = 0; i < kZ; ++i) {
        int parity = 0;
        for (int c = first; c < last; ++c) parity ^= l[column(c, i)] < 0;
        if (parity) return false;
      }
    }
    return true;
  };

  bool zero = syndrome_zero();
  for (int iter = 0; iter < iters && !zero; ++iter) {
    for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
      const int first = azr_ldpc_layer_start[layer];
      const int size  = azr_ldpc_layer_size[layer];
      for (int i = 0; i < kZ; ++i) {
        // Products of tanh(Q/2) before and after each edge
        fwd[0] = 1.0;
        for (int n = 0; n < size; ++n) {
          const int c = first + n;
          q[n]       = l[column(c, i)] - msg[static_cast<size_t>(c) * kZ + i];
          th[n]      = std::tanh(std::max(-kLlrClip, std::min(kLlrClip, q[n])) / 2);
          fwd[n + 1] = fwd[n] * th[n];
        }
        bwd[size] = 1.0;
        for (int n = size - 1; n >= 0; --n) bwd[n] = bwd[n + 1] * th[n];
        for (int n = 0; n < size; ++n) {
          const int    c = first + n;
          const double t = std::max(-1 + 1e-12, std::min(1 - 1e-12, fwd[n] * bwd[n + 1]));
          const double r = 2 * std::atanh(t);
          msg[static_cast<size_t>(c) * kZ + i] = r;
          l[column(c, i)]                      = q[n] + r;
        }
      }
    }
    zero = syndrome_zero();
  }

  for (int v = 0; v < kN; ++v) {
    post[v] = l[v];
    le[v]   = l[v] - lambda[v];
  }
  return zero;
}

// ============================================================================
// Turbo loop
// ============================================================================

void float_decode(const FloatParams &par, const double *y, FloatResult &out) {
  std::vector<double> la(kN, 0.0);
  std::vector<double> le_det(kN);
  std::vector<double> le_ldpc(kN);
  std::vector<double> post(kN);

  out.converged   = false;
  out.global_done = 0;
  for (int g = 0; g < par.global_max && !out.converged; ++g) {
    float_detect(par, y, la.data(), le_det.data());
    out.converged = float_ldpc(le_det.data(), g == 0 ? par.ldpc_iters : par.ldpc_later, le_ldpc.data(), post.data());
    la = le_ldpc;
    ++out.global_done;
  }

  out.hd.assign(kN, 0);
  out.llr = post;
  for (int v = 0; v < kN; ++v) out.hd[v] = post[v] < 0;
}

}  // namespace azr
