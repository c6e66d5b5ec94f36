// ============================================================================
// azr_m_outer.cpp : soft-aided BCH decoder of unconverged sectors
// ============================================================================

#include "azr_m_outer.h"

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <iterator>
#include <vector>

#include "azr_ldpc_code.h"
#include "azr_m_units.h"

namespace azr {

namespace {

constexpr int kFieldOrder = 65535;
constexpr int kLastExp    = kK - 1;   // 33,023

struct OuterTables {
  std::vector<int> log;
  std::vector<int> half;   // one root y of y^2 + y = c, -1 when Tr(c) = 1

  OuterTables() : log(kFieldOrder + 1, -1), half(kFieldOrder + 1, -1) {
    for (int e = 0; e < kFieldOrder; ++e) log[gf_pow_alpha(e)] = e;
    for (int y = 0; y <= kFieldOrder; ++y) half[gf_mul(y, y) ^ y] = y;
  }
};

const OuterTables &tables() {
  static const OuterTables t;
  return t;
}

inline int column(int circ, int check) {
  return kZ * azr_ldpc_circ_col[circ] + ((check + azr_ldpc_circ_shift[circ]) & (kZ - 1));
}

}  // namespace

// ============================================================================
// Field
// ============================================================================

int gf_log(int x) { return x > 0 && x <= kFieldOrder ? tables().log[x] : -1; }

int gf_inv(int x) {
  const int e = gf_log(x);
  return e < 0 ? 0 : gf_pow_alpha(kFieldOrder - e);
}

int gf_cube(int x) { return gf_mul(x, gf_mul(x, x)); }

int gf_trace(int x) {
  int t = x;
  int sq = x;
  for (int i = 1; i < 16; ++i) {
    sq = gf_mul(sq, sq);
    t ^= sq;
  }
  if (t != 0 && t != 1) fail("trace outside GF(2)");
  return t;
}

int outer_position(int x) {
  const int e = gf_log(x);
  return e < 0 || e > kLastExp ? kNoPos : kLastExp - e;
}

int outer_solve(int s1, int s3, int roots[2]) {
  if (s1 == 0) return 0;
  const int cube = gf_cube(s1);
  if (s3 == cube) {
    roots[0] = s1;
    return 1;
  }
  const int c = gf_mul(s3 ^ cube, gf_inv(cube));
  if (gf_trace(c)) return 0;
  const int y = tables().half[c];
  if (y < 0) fail("quadratic without a root at trace zero");
  roots[0] = gf_mul(s1, y);
  roots[1] = gf_mul(s1, y ^ 1);
  return 2;
}

// ============================================================================
// LDPC checks
// ============================================================================

void ldpc_unsatisfied_set(const int *hd, std::vector<int> &checks) {
  checks.clear();
  for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
    const int first = azr_ldpc_layer_start[layer];
    const int last  = first + azr_ldpc_layer_size[layer];
    for (int i = 0; i < kZ; ++i) {
      int parity = 0;
      for (int c = first; c < last; ++c) parity ^= hd[column(c, i)] & 1;
      if (parity) checks.push_back(kZ * layer + i);
    }
  }
}

void ldpc_position_checks(int v, int checks[4]) {
  const int col    = v / kZ;
  const int offset = v % kZ;
  for (int k = 0; k < 4; ++k) {
    const int circ = azr_ldpc_col_circ[col][k];
    checks[k] = kZ * azr_ldpc_col_layers[col][k] + ((offset - azr_ldpc_circ_shift[circ]) & (kZ - 1));
  }
}

// ============================================================================
// Decoder
// ============================================================================

const std::vector<int> &ldpc_parity_on_check(int check) {
  static const std::vector<std::vector<int>> table = [] {
    std::vector<std::vector<int>> on(kZ * AZR_LDPC_NUM_LAYERS);
    for (int v = kK; v < kN; ++v) {
      int checks[4];
      ldpc_position_checks(v, checks);
      for (int c : checks) on[c].push_back(v);
    }
    return on;
  }();
  return table[check];
}

bool parity_explained(const std::vector<int> &set) {
  static const bool order_checked = [] {
    for (int j = 0; j < 16; ++j) {
      const int a = kExplainOrder[j];
      const int b = kExplainOrder[(j + 1) % 16];
      for (int k = 0; k < 4; ++k)
        for (int m = 0; m < 4; ++m)
          if (azr_ldpc_col_layers[a][k] == azr_ldpc_col_layers[b][m]) fail("explanation order: neighbours share a row");
    }
    return true;
  }();
  (void)order_checked;
  std::vector<uint8_t> left(kZ * AZR_LDPC_NUM_LAYERS, 0);
  int size = 0;
  for (const int check : set) {
    left[check] ^= 1;
    size += left[check] ? 1 : -1;
  }
  for (int pass = 0; pass < kExplainPasses && size > 0; ++pass) {
    for (const int block : kExplainOrder) {
      // Positions of one block column share no check
      std::vector<int> flips;
      for (int v = kZ * block; v < kZ * (block + 1); ++v) {
        int checks[4];
        ldpc_position_checks(v, checks);
        int in_set = 0;
        for (int k = 0; k < 4; ++k) in_set += left[checks[k]];
        if (in_set >= 2) flips.push_back(v);
      }
      for (const int v : flips) {
        int checks[4];
        ldpc_position_checks(v, checks);
        for (int k = 0; k < 4; ++k) {
          left[checks[k]] ^= 1;
          size += left[checks[k]] ? 1 : -1;
        }
      }
    }
  }
  return size == 0;
}

namespace {

// Keeps a candidate that passes the drop rules
void offer(std::vector<OuterCandidate> &list, int &dropped, int trial, int count, const int *elements) {
  OuterCandidate cand;
  cand.trial = trial;
  cand.count = count;
  bool keep = true;
  for (int i = 0; i < count; ++i) {
    if (elements[i] == 0) keep = false;
    cand.pos[i] = elements[i] == 0 ? kNoPos : outer_position(elements[i]);
    if (cand.pos[i] == kNoPos) keep = false;
    for (int j = 0; j < i; ++j)
      if (cand.pos[j] == cand.pos[i]) keep = false;
  }
  if (keep) list.push_back(cand);
  else ++dropped;
}

}  // namespace

void outer_decode(const int *llr, int bias, int check_limit, OuterResult &out) {
  out = OuterResult();

  // Hard decisions, syndromes, U
  std::vector<int> hd(kN);
  for (int v = 0; v < kN; ++v) hd[v] = hard(llr[v]);
  bch_syndromes(hd.data(), out.s1, out.s3);
  std::vector<int> u;
  ldpc_unsatisfied_set(hd.data(), u);
  out.unsatisfied = static_cast<int>(u.size());

  // Least reliable list, ties to the lower position
  std::vector<std::pair<int, int>> rel(kK);
  for (int v = 0; v < kK; ++v) rel[v] = {std::abs(llr[v]), v};
  std::partial_sort(rel.begin(), rel.begin() + kListSize, rel.end());
  for (int i = 0; i < kListSize; ++i) out.list[i] = rel[i].second;

  // Candidates
  std::vector<OuterCandidate> cands;
  const int s1 = out.s1;
  const int s3 = out.s3;
  int roots[2];
  bool trials = true;
  if (s1 == 0 && s3 == 0) {
    cands.push_back(OuterCandidate());
    trials = false;
  } else if (s1 != 0 && s3 == gf_cube(s1) && outer_position(s1) != kNoPos) {
    offer(cands, out.dropped, kPairTrial, 1, &s1);
    trials = false;
  } else if (s1 != 0 && outer_solve(s1, s3, roots) == 2) {
    offer(cands, out.dropped, kPairTrial, 2, roots);
  } else if (s1 != 0 && s3 == gf_cube(s1)) {
    // Out-of-range single: the quadratic's roots are 0 and s1
    const int pair[2] = {0, s1};
    offer(cands, out.dropped, kPairTrial, 2, pair);
  }

  for (int t = 0; trials && t < kListSize; ++t) {
    const int x   = gf_pow_alpha(kLastExp - out.list[t]);
    const int s1t = s1 ^ x;
    const int s3t = s3 ^ gf_cube(x);
    if (s1t == 0) continue;
    const int n = outer_solve(s1t, s3t, roots);
    if (n == 1) {
      const int set[2] = {x, s1t};
      offer(cands, out.dropped, t, 2, set);
    } else if (n == 2) {
      const int set[3] = {x, roots[0], roots[1]};
      offer(cands, out.dropped, t, 3, set);
    }
  }

  // Scores, then rank with ties kept in collection order
  for (auto &c : cands) {
    c.score = c.count == 3 ? bias : 0;
    for (int i = 0; i < c.count; ++i) c.score += std::abs(llr[c.pos[i]]);
  }
  std::stable_sort(cands.begin(), cands.end(),
                   [](const OuterCandidate &a, const OuterCandidate &b) { return a.score < b.score; });

  // Acceptance
  for (auto &c : cands) {
    int c1 = s1;
    int c3 = s3;
    std::vector<int> flipped;
    c.supported = true;
    for (int i = 0; i < c.count; ++i) {
      const int x = gf_pow_alpha(kLastExp - c.pos[i]);
      c1 ^= x;
      c3 ^= gf_cube(x);
      int checks[4];
      ldpc_position_checks(c.pos[i], checks);
      flipped.insert(flipped.end(), checks, checks + 4);
      int in_u = 0;
      for (int k = 0; k < 4; ++k) in_u += std::binary_search(u.begin(), u.end(), checks[k]);
      if (in_u < kSupportChecks) c.supported = false;
    }
    std::sort(flipped.begin(), flipped.end());
    std::vector<int> odd;
    for (size_t i = 0; i < flipped.size();) {
      size_t j = i;
      while (j < flipped.size() && flipped[j] == flipped[i]) ++j;
      if ((j - i) & 1) odd.push_back(flipped[i]);
      i = j;
    }
    std::vector<int> left;
    std::set_symmetric_difference(u.begin(), u.end(), odd.begin(), odd.end(), std::back_inserter(left));
    c.unsatisfied = static_cast<int>(left.size());
    c.syndromes_zero = c1 == 0 && c3 == 0;
    c.explained = c.trial == kPairTrial && parity_explained(left);
    c.checked = c.syndromes_zero && (c.unsatisfied <= check_limit || (c.supported && c.unsatisfied <= kSupportLimit)
                                     || c.explained);
  }

  // An explained closed form is applied ahead of every trial. Otherwise the
  // closed form stands in when no candidate passes the LDPC test.
  const bool settled = std::any_of(cands.begin(), cands.end(),
                                   [](const OuterCandidate &c) { return c.explained && c.syndromes_zero; });
  const bool any_checked = std::any_of(cands.begin(), cands.end(), [](const OuterCandidate &c) { return c.checked; });
  for (auto &c : cands) {
    if (settled) c.accepted = c.explained && c.syndromes_zero;
    else c.accepted = c.checked || (!any_checked && c.trial == kPairTrial && c.syndromes_zero);
  }
  out.ranked = cands;

  out.bch = 3;
  for (const auto &c : cands) {
    if (!c.accepted) continue;
    out.bch       = c.count == 0 ? 1 : 2;
    out.standin   = !c.checked;
    out.explained = settled;
    out.count   = c.count;
    for (int i = 0; i < c.count; ++i) out.pos[i] = c.pos[i];
    std::sort(out.pos, out.pos + c.count);
    break;
  }
}

}  // namespace azr
