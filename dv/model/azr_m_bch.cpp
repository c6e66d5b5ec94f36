// ============================================================================
// azr_m_bch.cpp : GF(2^16) arithmetic, BCH syndromes and encoder
// ============================================================================

#include <cstdio>
#include <cstdlib>

#include "azr_m_units.h"

namespace azr {

namespace {

constexpr int  kFieldOrder = 65535;
constexpr int  kPrimPoly   = 0x1100B;   // x^16 + x^12 + x^3 + x + 1
constexpr int  kParityBits = 32;

struct GfTables {
  int      exp[2 * kFieldOrder];
  int      log[kFieldOrder + 1];
  uint64_t generator;   // bit i is the coefficient of x^i, degree 32
  int      coset_s1 = 0;
  int      coset_s3 = 0;

  GfTables() {
    int x = 1;
    for (int i = 0; i < kFieldOrder; ++i) {
      exp[i] = x;
      exp[i + kFieldOrder] = x;
      log[x] = i;
      x <<= 1;
      if (x & 0x10000) x ^= kPrimPoly;
    }
    if (x != 1) fail("GF(2^16) polynomial is not primitive");
    log[0] = -1;
    generator = build_generator();
    for (int i = 0; i < kParityBits; ++i) {
      if (!((kBchCoset >> i) & 1u)) continue;
      coset_s1 ^= exp[i];
      coset_s3 ^= exp[3 * i];
    }
  }

  int mul(int a, int b) const {
    if (a == 0 || b == 0) return 0;
    return exp[log[a] + log[b]];
  }

  // Minimal polynomial of alpha^e over GF(2), bit i for x^i
  uint64_t minimal_poly(int e) const {
    int coef[17] = {1};
    int degree = 0;
    int root = e;
    do {
      // coef *= (x + alpha^root)
      int r = exp[root];
      for (int i = degree + 1; i > 0; --i) coef[i] = coef[i - 1] ^ mul(coef[i], r);
      coef[0] = mul(coef[0], r);
      ++degree;
      root = (root * 2) % kFieldOrder;
    } while (root != e);
    uint64_t poly = 0;
    for (int i = 0; i <= degree; ++i) {
      if (coef[i] > 1) fail("minimal polynomial not binary");
      poly |= static_cast<uint64_t>(coef[i]) << i;
    }
    return poly;
  }

  uint64_t build_generator() const {
    uint64_t m1 = minimal_poly(1);
    uint64_t m3 = minimal_poly(3);
    uint64_t g = 0;
    for (int i = 0; i < 17; ++i)
      if ((m1 >> i) & 1) g ^= m3 << i;
    if ((g >> kParityBits) != 1) fail("BCH generator degree is not 32");
    return g;
  }
};

const GfTables &tables() {
  static const GfTables t;
  return t;
}

}  // namespace

int gf_mul(int a, int b) { return tables().mul(a, b); }

int gf_pow_alpha(long e) {
  long r = e % kFieldOrder;
  if (r < 0) r += kFieldOrder;
  return tables().exp[r];
}

void bch_coset_syndromes(int &s1, int &s3) {
  s1 = tables().coset_s1;
  s3 = tables().coset_s3;
}

void bch_syndromes(const int *hd, int &s1, int &s3) {
  const GfTables &t = tables();
  s1 = t.coset_s1;
  s3 = t.coset_s3;
  for (int j = 0; j < kK; ++j) {
    if (!hd[j]) continue;
    int e = kK - 1 - j;
    s1 ^= t.exp[e];
    s3 ^= t.exp[(3 * e) % kFieldOrder];
  }
}

void bch_encode(const uint8_t *info, uint8_t *word) {
  const GfTables &t = tables();
  const uint64_t low = t.generator & 0xFFFFFFFFull;

  // Remainder of info(x) x^32 modulo g(x), message bit j is x^(33,023 - j)
  uint32_t rem = 0;
  for (int j = 0; j < kUserBits; ++j) {
    uint32_t feedback = ((rem >> 31) & 1u) ^ (info[j] & 1u);
    rem <<= 1;
    if (feedback) rem ^= static_cast<uint32_t>(low);
  }

  for (int j = 0; j < kUserBits; ++j) word[j] = info[j] & 1u;
  for (int i = 0; i < kParityBits; ++i) word[kUserBits + i] = (rem >> (kParityBits - 1 - i)) & 1u;

  // Coset word, bit i on x^i
  for (int i = 0; i < kParityBits; ++i) word[kK - 1 - i] ^= (kBchCoset >> i) & 1u;
}

}  // namespace azr
