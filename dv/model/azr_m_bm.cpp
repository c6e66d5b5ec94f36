// ============================================================================
// azr_m_bm.cpp : Berlekamp-Massey error locator over GF(2^16)
// ============================================================================

#include <algorithm>

#include "azr_m_outer.h"
#include "azr_m_units.h"

namespace azr {

namespace {

constexpr int kFieldOrder = 65535;
constexpr int kLastExp    = kK - 1;

// x^(2^16 - 2) by square and multiply, apart from the decoder's log table
int inverse(int x) {
  int result = 1;
  int base   = x;
  for (int e = kFieldOrder - 1; e > 0; e >>= 1) {
    if (e & 1) result = gf_mul(result, base);
    base = gf_mul(base, base);
  }
  return result;
}

}  // namespace

int bm_locator(const int syndromes[4], int sigma[kBmMaxDegree + 1]) {
  int c[kBmMaxDegree + 1] = {1, 0, 0, 0, 0};
  int b[kBmMaxDegree + 1] = {1, 0, 0, 0, 0};
  int length = 0;
  int shift  = 1;
  int last   = 1;   // discrepancy at the last length change

  for (int n = 0; n < 4; ++n) {
    int d = syndromes[n];
    for (int i = 1; i <= length; ++i) d ^= gf_mul(c[i], syndromes[n - i]);
    if (d == 0) {
      ++shift;
      continue;
    }
    const int factor = gf_mul(d, inverse(last));
    int next[kBmMaxDegree + 1];
    std::copy(c, c + kBmMaxDegree + 1, next);
    for (int i = 0; i + shift <= kBmMaxDegree; ++i) next[i + shift] ^= gf_mul(factor, b[i]);
    if (2 * length <= n) {
      std::copy(c, c + kBmMaxDegree + 1, b);
      length = n + 1 - length;
      last   = d;
      shift  = 1;
    } else {
      ++shift;
    }
    std::copy(next, next + kBmMaxDegree + 1, c);
  }
  std::copy(c, c + kBmMaxDegree + 1, sigma);
  return length;
}

int bm_roots(const int sigma[kBmMaxDegree + 1], int degree, int exponents[kBmMaxDegree]) {
  // Term i of sigma(alpha^-e) steps by alpha^-i from one e to the next
  int term[kBmMaxDegree + 1];
  int step[kBmMaxDegree + 1];
  for (int i = 0; i <= degree; ++i) {
    term[i] = sigma[i];
    step[i] = gf_pow_alpha(kFieldOrder - i);
  }
  int found = 0;
  for (int e = 0; e < kFieldOrder; ++e) {
    int value = 0;
    for (int i = 0; i <= degree; ++i) {
      value ^= term[i];
      term[i] = gf_mul(term[i], step[i]);
    }
    if (value == 0) {
      if (found < kBmMaxDegree) exponents[found] = e;
      ++found;
    }
  }
  return found;
}

int bm_decode(int s1, int s3, int pos[2]) {
  const int syndromes[4] = {s1, gf_mul(s1, s1), s3, gf_mul(gf_mul(s1, s1), gf_mul(s1, s1))};
  int sigma[kBmMaxDegree + 1];
  const int length = bm_locator(syndromes, sigma);
  int degree = kBmMaxDegree;
  while (degree > 0 && sigma[degree] == 0) --degree;
  pos[0] = kNoPos;
  pos[1] = kNoPos;
  if (length > 2 || degree != length) return -1;
  int exponents[kBmMaxDegree];
  if (bm_roots(sigma, degree, exponents) != degree) return -1;
  for (int i = 0; i < degree; ++i) pos[i] = exponents[i] > kLastExp ? kNoPos : kLastExp - exponents[i];
  std::sort(pos, pos + degree);
  return degree;
}

}  // namespace azr
