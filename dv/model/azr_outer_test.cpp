// ============================================================================
// azr_outer_test.cpp : outer decoder targets and cross-checks
// ============================================================================

#include <algorithm>
#include <atomic>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <set>
#include <string>
#include <thread>
#include <vector>

#include "azr_channel.h"
#include "azr_ldpc_code.h"
#include "azr_m_outer.h"
#include "azr_m_units.h"
#include "azr_model.h"

// Model entry beyond its header, as the testbench imports it
extern "C" int azr_m_replay_converged(void);

namespace {

using azr::kK;
using azr::kN;
using azr::kNoPos;
using azr::OuterResult;

constexpr int kFieldOrder = 65535;
constexpr int kLastExp    = kK - 1;
constexpr int kBiasSweep[] = {0, 16, 32, 64, 96, 128, 192, 255};
constexpr int kBiasProposed = 192;   // fewest candidates ahead of the applied one
constexpr int kParityPatterns = 300;   // per sweep with wrong parity bits

int g_bias     = 0;   // BCH_BIAS reset value
int g_limit    = 0;   // CHECK_LIMIT reset value
int g_checks   = 0;
int g_failures = 0;

void check(bool ok, const char *what) {
  ++g_checks;
  if (!ok) {
    ++g_failures;
    std::printf("FAIL  %s\n", what);
  }
}

double seconds_since(std::chrono::steady_clock::time_point t0) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
}

int element(int pos) { return azr::gf_pow_alpha(kLastExp - pos); }

void syndromes_of(const std::vector<int> &positions, int &s1, int &s3) {
  s1 = 0;
  s3 = 0;
  for (int p : positions) {
    s1 ^= element(p);
    s3 ^= azr::gf_cube(element(p));
  }
}

std::vector<int> random_positions(std::mt19937 &rng, int count) {
  std::set<int> set;
  while (static_cast<int>(set.size()) < count) set.insert(static_cast<int>(rng() % kK));
  return std::vector<int>(set.begin(), set.end());
}

std::vector<int> applied(const OuterResult &r) { return std::vector<int>(r.pos, r.pos + r.count); }

// Candidate the decoder applied, nullptr when none was accepted
const azr::OuterCandidate *applied_candidate(const OuterResult &r) {
  for (const auto &c : r.ranked)
    if (c.accepted) return &c;
  return nullptr;
}

// ============================================================================
// Field
// ============================================================================

void test_field(std::mt19937 &rng) {
  bool inverse = true;
  bool log     = true;
  int  trace0  = 0;
  for (int x = 1; x <= kFieldOrder; ++x) {
    inverse &= azr::gf_mul(x, azr::gf_inv(x)) == 1;
    log &= azr::gf_pow_alpha(azr::gf_log(x)) == x;
    trace0 += azr::gf_trace(x) == 0;
  }
  check(inverse, "every inverse");
  check(log, "every logarithm");
  check(trace0 == 32767, "trace zero on half the field");   // 32,768 with zero
  bool linear = true;
  for (int n = 0; n < 2000; ++n) {
    const int a = static_cast<int>(rng() & 0xFFFF);
    const int b = static_cast<int>(rng() & 0xFFFF);
    linear &= (azr::gf_trace(a) ^ azr::gf_trace(b)) == azr::gf_trace(a ^ b);
  }
  check(linear, "trace is linear");
  check(azr::outer_position(1) == kLastExp && azr::outer_position(azr::gf_pow_alpha(kLastExp)) == 0 &&
            azr::outer_position(azr::gf_pow_alpha(kLastExp + 1)) == kNoPos,
        "position range ends");
}

// ============================================================================
// Closed forms against Berlekamp-Massey
// ============================================================================

// Closed-form solution as ascending positions, kNoPos out of range
int closed_form(int s1, int s3, int pos[2]) {
  int roots[2];
  const int n = azr::outer_solve(s1, s3, roots);
  for (int i = 0; i < n; ++i) pos[i] = roots[i] == 0 ? kNoPos : azr::outer_position(roots[i]);
  std::sort(pos, pos + n);
  return n;
}

// Locator of the closed form against the one Berlekamp-Massey builds
bool same_locator(int s1, int s3) {
  const int syn[4] = {s1, azr::gf_mul(s1, s1), s3, azr::gf_mul(azr::gf_mul(s1, s1), azr::gf_mul(s1, s1))};
  int sigma[azr::kBmMaxDegree + 1];
  const int length = azr::bm_locator(syn, sigma);
  int roots[2];
  const int n = azr::outer_solve(s1, s3, roots);
  if (s1 == 0) return true;
  if (s3 == azr::gf_cube(s1)) return length == 1 && sigma[1] == s1 && sigma[2] == 0;
  // Two errors: sigma = 1 + s1 z + (s3 + s1^3) / s1 z^2
  const int product = azr::gf_mul(s3 ^ azr::gf_cube(s1), azr::gf_inv(s1));
  if (length != 2 || sigma[1] != s1 || sigma[2] != product) return false;
  if (n == 2 && azr::gf_mul(roots[0], roots[1]) != product) return false;
  int exps[azr::kBmMaxDegree];
  const int found = azr::bm_roots(sigma, 2, exps);
  if (n == 0) return found == 0;
  if (found != 2) return false;
  std::set<int> a = {azr::gf_log(roots[0]), azr::gf_log(roots[1])};
  std::set<int> b = {exps[0], exps[1]};
  return a == b;
}

void test_bm(std::mt19937 &rng) {
  auto t0 = std::chrono::steady_clock::now();
  int patterns = 0;
  int agree    = 0;
  for (int weight = 1; weight <= 2; ++weight) {
    for (int n = 0; n < 150; ++n) {
      const std::vector<int> e = random_positions(rng, weight);
      int s1 = 0;
      int s3 = 0;
      syndromes_of(e, s1, s3);
      int cf[2];
      int bm[2];
      const int ncf = closed_form(s1, s3, cf);
      const int nbm = azr::bm_decode(s1, s3, bm);
      ++patterns;
      const bool ok = ncf == weight && nbm == weight && std::vector<int>(cf, cf + ncf) == e &&
                      std::vector<int>(bm, bm + nbm) == e && same_locator(s1, s3);
      agree += ok;
      if (!ok) std::printf("miss  weight %d at %d %d: closed form %d roots, BM %d\n", weight, e[0],
                           weight > 1 ? e[1] : -1, ncf, nbm);
    }
  }
  std::printf("closed forms and BM agree on %d of %d patterns of weight 1 and 2\n", agree, patterns);
  check(agree == patterns, "closed forms equal BM on weight 1 and 2");

  // Arbitrary syndromes, roots anywhere in the field
  int same = 0;
  const int draws = 200;
  for (int n = 0; n < draws; ++n) {
    const int s1 = 1 + static_cast<int>(rng() % kFieldOrder);
    const int s3 = static_cast<int>(rng() & 0xFFFF);
    same += same_locator(s1, s3);
  }
  std::printf("closed forms and BM agree on %d of %d random syndromes\n", same, draws);
  check(same == draws, "closed forms equal BM on random syndromes");

  // s1 = 0: BM needs a degree-3 locator, the closed forms give nothing
  const int syn[4] = {0, 0, element(5), 0};
  int sigma[azr::kBmMaxDegree + 1];
  int pos[2];
  check(azr::bm_locator(syn, sigma) == 3 && closed_form(0, element(5), pos) == 0, "s1 zero has no closed form");
  std::printf("closed forms against BM: %.2f s\n", seconds_since(t0));
}

// Trials' double-error solutions against BM on the same syndromes
void test_trials_bm(const OuterResult &r, int &compared, int &agree) {
  for (int t = 0; t < azr::kListSize; ++t) {
    const int x   = element(r.list[t]);
    const int s1t = r.s1 ^ x;
    const int s3t = r.s3 ^ azr::gf_cube(x);
    if (s1t == 0) continue;
    int cf[2];
    int bm[2];
    const int ncf = closed_form(s1t, s3t, cf);
    const int nbm = azr::bm_decode(s1t, s3t, bm);
    ++compared;
    bool ok = same_locator(s1t, s3t);
    if (ncf > 0) ok &= nbm == ncf && std::equal(cf, cf + ncf, bm);
    else ok &= nbm < 0;
    agree += ok;
  }
}

// ============================================================================
// LLR backgrounds from the channel
// ============================================================================

struct Background {
  std::vector<uint8_t> cw;
  std::vector<int>     mag;    // reported |LLR| of the decoded sector, at least 1
  std::vector<int>     llr;    // reported LLRs as decoded
  std::vector<uint8_t> data;   // delivered information word
  int                  out       = 0;
  int                  rsn       = 0;
  int                  bch       = 0;
  int                  gi        = 0;
  int                  iters     = 0;
  bool                 converged = false;
  std::vector<int>     corr;
};

void push_adc(const std::vector<int8_t> &adc, size_t first, size_t count, bool start) {
  for (size_t n = 0; n < count; n += 8) {
    azr_vec_t beat[2] = {0, 0};
    for (int lane = 0; lane < 8; ++lane) {
      const uint32_t v = static_cast<uint32_t>(adc[first + n + lane]) & 63u;
      const int bit = 6 * lane;
      beat[bit / 32] |= v << (bit % 32);
      if (bit % 32 > 26) beat[bit / 32 + 1] |= v >> (32 - bit % 32);
    }
    azr_m_push_beat(start && n == 0, beat);
  }
}

uint32_t field(const azr_vec_t *v, int lo, int width) {
  uint32_t r = 0;
  for (int i = 0; i < width; ++i) r |= ((v[(lo + i) / 32] >> ((lo + i) % 32)) & 1u) << i;
  return r;
}

// Sectors through the channel, equalizer, detector and one LDPC run, as the
// testbench feeds them, with LLR mode 2 so every reported LLR can be read.
// The inverted positions are written wrong in every sector.
std::vector<Background> channel_sectors(double snr, uint32_t ldpc, int bias, int sectors, uint64_t seed,
                                        const std::vector<int> &inverted = {}) {
  azr_channel_cfg cfg;
  cfg.snr_db = snr;
  cfg.seed   = seed;
  azr_channel ch(cfg);
  std::vector<std::vector<uint8_t>> cws(sectors);
  std::vector<size_t> first(sectors);
  ch.append_random(768);
  for (int s = 0; s < sectors; ++s) {
    ch.sector_codeword(cws[s]);
    first[s] = ch.bits();
    std::vector<uint8_t> written = cws[s];
    for (int v : inverted) written[v] ^= 1;
    ch.append_bits(written.data(), kN);
  }
  ch.append_random(128);
  std::vector<int8_t> adc;
  ch.render(adc);

  const azr_eq_design &d = ch.design();
  auto byte = [](int v, int lane) { return (static_cast<uint32_t>(v) & 0xFFu) << (8 * lane); };
  azr_m_reset(0);
  azr_m_apb_write(0x020, static_cast<int>(byte(d.fir[0], 0) | byte(d.fir[1], 1) | byte(d.fir[2], 2) | byte(d.fir[3], 3)));
  azr_m_apb_write(0x024, static_cast<int>(byte(d.fir[4], 0) | byte(d.fir[5], 1) | byte(d.fir[6], 2) | byte(d.fir[7], 3)));
  azr_m_apb_write(0x028, static_cast<int>(byte(d.fir[8], 0) | byte(d.fir[9], 1)));
  azr_m_apb_write(0x030, static_cast<int>(byte(d.target[0], 0) | byte(d.target[1], 1) | byte(d.target[2], 2)));
  for (int p = 0; p < 8; ++p)
    azr_m_apb_write(0x040 + 4 * p, static_cast<int>(byte(d.np_a1[p], 0) | byte(d.np_a2[p], 1) |
                                                    byte(d.np_weight[p], 2) | byte(d.np_offset[p], 3)));
  azr_m_apb_write(0x060, static_cast<int>(ldpc));
  azr_m_apb_write(0x06C, (g_limit << 16) | (bias << 8));
  azr_m_apb_write(0x000, 0x5);

  push_adc(adc, 0, first[0], false);
  for (int s = 0; s < sectors; ++s) push_adc(adc, first[s], kN, true);

  std::vector<Background> out(sectors);
  for (int s = 0; s < sectors; ++s) {
    azr_vec_t in[4]  = {1u << 14, 0, 0, 0};   // RSN 1 when unconverged
    azr_vec_t exp[4] = {0, 0, 0, 0};
    if (azr_m_replay(s, in, nullptr, exp) != 0) azr::fail("channel sector not replayed");
    Background &b = out[s];
    b.cw        = cws[s];
    b.out       = static_cast<int>(field(exp, 12, 2));
    b.rsn       = static_cast<int>(field(exp, 14, 3));
    b.bch       = static_cast<int>(field(exp, 17, 2));
    b.gi        = static_cast<int>(field(exp, 19, 4));
    b.iters     = static_cast<int>(field(exp, 23, 4));
    b.converged = azr_m_replay_converged() != 0;
    for (int i = 0; i < 3; ++i) {
      const int p = static_cast<int>(field(exp, 55 + 16 * i, 16));
      if (p != 0xFFFF) b.corr.push_back(p);
    }
    b.data.assign(kK, 0);
    for (int beat = 0; beat < kK / 128; ++beat) {
      azr_vec_t w[4];
      azr_m_data_beat(beat, w);
      for (int i = 0; i < 128; ++i) b.data[128 * beat + i] = static_cast<uint8_t>((w[i / 32] >> (i % 32)) & 1u);
    }
    b.llr.assign(kN, 0);
    b.mag.assign(kN, 0);
    for (int beat = 0; beat < kK / 16; ++beat) {
      azr_vec_t w[4];
      azr_m_llr_beat(beat, w);
      for (int i = 0; i < 16; ++i) b.llr[16 * beat + i] = static_cast<int8_t>((w[i / 4] >> (8 * (i % 4))) & 0xFFu);
    }
    // Parity positions are not on the LLR frame, so they stay correct at 127
    for (int v = kK; v < kN; ++v) b.llr[v] = cws[s][v] ? -127 : 127;
    for (int v = 0; v < kN; ++v) b.mag[v] = std::max(1, std::abs(b.llr[v]));
  }
  return out;
}

// ============================================================================
// Acceptance recounted from the code tables
// ============================================================================

// Columns of every check and checks of every position, built from the layer
// and circulant tables as Section 5.3 defines the blocks. The decoder's own
// position and parity tables are not used.
struct Code {
  std::vector<std::vector<int>> columns;   // by check
  std::vector<std::vector<int>> checks;    // by position, ascending

  Code() : columns(azr::kChecks), checks(kN) {
    for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
      const int first = azr_ldpc_layer_start[layer];
      for (int circ = first; circ < first + azr_ldpc_layer_size[layer]; ++circ) {
        for (int i = 0; i < azr::kZ; ++i) {
          const int row = azr::kZ * layer + i;
          const int col = azr::kZ * azr_ldpc_circ_col[circ] + (i + azr_ldpc_circ_shift[circ]) % azr::kZ;
          columns[row].push_back(col);
          checks[col].push_back(row);
        }
      }
    }
    for (auto &c : checks) std::sort(c.begin(), c.end());
  }
};

const Code &code() {
  static const Code tables;
  return tables;
}

// Unsatisfied checks of a word, ascending
std::vector<int> unsatisfied_of(const std::vector<uint8_t> &word) {
  std::vector<int> set;
  for (int row = 0; row < azr::kChecks; ++row) {
    int parity = 0;
    for (int col : code().columns[row]) parity ^= word[col];
    if (parity) set.push_back(row);
  }
  return set;
}

// Checks left unsatisfied once the positions are flipped, ascending
std::vector<int> left_after(const std::vector<int> &u, const std::vector<int> &flipped) {
  std::vector<uint8_t> member(azr::kChecks, 0);
  for (int row : u) member[row] = 1;
  for (int v : flipped)
    for (int row : code().checks[v]) member[row] ^= 1;
  std::vector<int> left;
  for (int row = 0; row < azr::kChecks; ++row)
    if (member[row]) left.push_back(row);
  return left;
}

// Parity block columns of the explanation, in the order of Section 5.7
constexpr int kOrder[16]  = {129, 136, 142, 130, 137, 133, 140, 143, 131, 139, 135, 144, 132, 141, 134, 138};
constexpr int kPasses     = 3;
constexpr int kFirstBlock = azr::kInfoCols;
constexpr int kBlocks     = azr::kBlockCols - azr::kInfoCols;

struct Explanation {
  bool             explained = false;
  std::vector<int> rest;                    // checks left in R after the passes, ascending
  std::vector<int> flipped;                 // parity positions in the order flipped
  std::vector<int> pass;                    // pass of each flip, 1 to kPasses
  int              grew      = 0;           // flips that enlarged R
  int              crowded   = 0;           // block columns that flipped more than half of R
};

// Section 5.7 from its text: R goes through kPasses passes over the parity
// block columns in kOrder. At each column every position with two or more
// of its four checks in R is flipped, after all of them are counted, so the
// next column sees R after those flips.
Explanation explain(const std::vector<int> &set, int passes = kPasses) {
  std::vector<uint8_t> in_r(azr::kChecks, 0);
  int size = 0;
  for (int row : set) {
    in_r[row] ^= 1;
    size += in_r[row] ? 1 : -1;
  }
  Explanation e;
  for (int pass = 1; pass <= passes; ++pass) {
    for (int block : kOrder) {
      std::vector<int> flips;
      for (int v = azr::kZ * block; v < azr::kZ * (block + 1); ++v) {
        int in = 0;
        for (int row : code().checks[v]) in += in_r[row];
        if (in >= 2) flips.push_back(v);
      }
      if (2 * static_cast<int>(flips.size()) > size) ++e.crowded;
      for (int v : flips) {
        const int before = size;
        for (int row : code().checks[v]) {
          in_r[row] ^= 1;
          size += in_r[row] ? 1 : -1;
        }
        e.grew += size > before;
        e.flipped.push_back(v);
        e.pass.push_back(pass);
      }
    }
  }
  for (int row = 0; row < azr::kChecks; ++row)
    if (in_r[row]) e.rest.push_back(row);
  e.explained = e.rest.empty();
  return e;
}

// The earlier rule, which Section 5.7 replaced: every check of the set lies
// on a parity position with another of its checks in the set. The directed
// cases use it only to show that they need the passes.
bool explained_check_by_check(const std::vector<int> &set) {
  std::vector<int> in_set(kN - kK, 0);
  for (int row : set)
    for (int col : code().columns[row])
      if (col >= kK) ++in_set[col - kK];
  for (int row : set) {
    bool explained = false;
    for (int col : code().columns[row]) explained = explained || (col >= kK && in_set[col - kK] >= 2);
    if (!explained) return false;
  }
  return true;
}

// Explanations recounted, and those in which a flip enlarged R, a block
// column flipped more than half of it or the flips exceeded 24 |R|
std::atomic<long> g_explain_runs{0};
std::atomic<long> g_explain_breaks{0};

// One candidate under the rule of Section 5.7, and under the rule before
// explained closed forms were applied ahead of the trials
struct Verdict {
  std::vector<int> pos;            // ascending
  bool closed       = false;       // empty, single or pair
  bool zero         = false;       // both syndromes zero once flipped
  bool supported    = false;
  int  left         = 0;
  bool explained    = false;
  bool passes       = false;       // LDPC test
  bool passes_old   = false;       // LDPC test without the explained closed form
  bool accepted     = false;
  bool accepted_old = false;
};

// Verdicts of the decoder's candidates, in its rank order, recounted from
// the hard decisions of the word
std::vector<Verdict> recount(const std::vector<uint8_t> &word, const OuterResult &r, int limit) {
  const std::vector<int> u = unsatisfied_of(word);
  std::vector<int> info(word.begin(), word.begin() + kK);
  int s1 = 0;
  int s3 = 0;
  azr::bch_syndromes(info.data(), s1, s3);
  std::vector<Verdict> all;
  for (const auto &c : r.ranked) {
    Verdict v;
    v.pos.assign(c.pos, c.pos + c.count);
    std::sort(v.pos.begin(), v.pos.end());
    v.closed = c.trial == azr::kPairTrial;
    int c1 = s1;
    int c3 = s3;
    v.supported = true;
    for (int p : v.pos) {
      c1 ^= element(p);
      c3 ^= azr::gf_cube(element(p));
      int in_u = 0;
      for (int row : code().checks[p]) in_u += std::binary_search(u.begin(), u.end(), row);
      v.supported = v.supported && in_u >= azr::kSupportChecks;
    }
    v.zero = c1 == 0 && c3 == 0;
    const std::vector<int> left = left_after(u, v.pos);
    v.left       = static_cast<int>(left.size());
    if (v.closed) {
      const Explanation e = explain(left);
      v.explained = e.explained;
      ++g_explain_runs;
      g_explain_breaks += e.grew > 0 || e.crowded > 0 || static_cast<long>(e.flipped.size()) > 24L * v.left;
    }
    v.passes_old = v.zero && (v.left <= limit || (v.supported && v.left <= azr::kSupportLimit));
    v.passes     = v.passes_old || (v.zero && v.explained);
    all.push_back(v);
  }
  const auto any = [&](bool Verdict::*flag) {
    return std::any_of(all.begin(), all.end(), [&](const Verdict &v) { return v.*flag; });
  };
  const bool any_passes     = any(&Verdict::passes);
  const bool any_passes_old = any(&Verdict::passes_old);
  bool settled = false;
  for (const auto &v : all) settled = settled || (v.explained && v.zero);
  for (auto &v : all) {
    v.accepted     = settled ? v.explained && v.zero : v.passes || (!any_passes && v.closed && v.zero);
    v.accepted_old = v.passes_old || (!any_passes_old && v.closed && v.zero);
  }
  return all;
}

// Positions the rule applies, {-1} when nothing is applied
std::vector<int> applied_by(const std::vector<Verdict> &all, bool Verdict::*accepted) {
  for (const auto &v : all)
    if (v.*accepted) return v.pos;
  return {-1};
}

// The decoder's flags against the recount
bool same_verdicts(const std::vector<Verdict> &all, const OuterResult &r) {
  if (all.size() != r.ranked.size()) return false;
  for (size_t i = 0; i < all.size(); ++i) {
    const auto &c = r.ranked[i];
    const auto &v = all[i];
    if (v.zero != c.syndromes_zero || v.supported != c.supported || v.left != c.unsatisfied ||
        v.explained != c.explained || v.passes != c.checked || v.accepted != c.accepted)
      return false;
  }
  return true;
}

std::vector<uint8_t> hard_word(const std::vector<int> &llr) {
  std::vector<uint8_t> word(kN);
  for (int v = 0; v < kN; ++v) word[v] = static_cast<uint8_t>(azr::hard(llr[v]));
  return word;
}

// ============================================================================
// Pattern sweeps
// ============================================================================

struct Pattern {
  std::vector<int> pos;
  std::vector<int> mag;   // |LLR| at the error positions
};

// Wrong bits at random information positions, magnitudes as decoded
Pattern info_pattern(std::mt19937 &rng, const Background &b, int weight) {
  Pattern p;
  p.pos = random_positions(rng, weight);
  for (int v : p.pos) p.mag.push_back(b.mag[v]);
  return p;
}

// One wrong bit from the list and two anywhere, magnitudes as decoded
Pattern list_triple(std::mt19937 &rng, const Background &b, const std::vector<int> &list) {
  Pattern p;
  p.pos = {list[rng() % list.size()]};
  while (p.pos.size() < 3) {
    const int q = static_cast<int>(rng() % kK);
    if (std::find(p.pos.begin(), p.pos.end(), q) == p.pos.end()) p.pos.push_back(q);
  }
  for (int v : p.pos) p.mag.push_back(b.mag[v]);
  return p;
}

// Checks of position v that the pattern leaves unsatisfied
int checks_in_u(const Pattern &p, int v) {
  int mine[4];
  azr::ldpc_position_checks(v, mine);
  int in_u = 0;
  for (int c : mine) {
    int touched = 0;
    for (int q : p.pos) {
      int theirs[4];
      azr::ldpc_position_checks(q, theirs);
      touched += std::count(theirs, theirs + 4, c);
    }
    in_u += touched & 1;
  }
  return in_u;
}

// Adds weak wrong parity bits: one on each of `shared` checks of every wrong
// information bit, then `extra` at random parity positions. The code has no
// two columns sharing two checks, so every parity bit on a check of an
// information bit shares exactly that one check with it. With `shared` above
// zero the draw is repeated until every wrong information bit has exactly
// 4 - shared checks unsatisfied, because a parity bit drawn for one
// information bit can land on a check of another. It returns false when no
// draw gives that, which can happen on a check with a single parity bit.
bool try_parity(std::mt19937 &rng, Pattern &p, int shared, int extra) {
  std::uniform_int_distribution<int> weak(1, 24);
  const Pattern base = p;
  for (int tries = 0; tries < 1000; ++tries) {
    p = base;
    auto fresh = [&](int v) { return std::find(p.pos.begin(), p.pos.end(), v) == p.pos.end(); };
    for (size_t i = 0; i < base.pos.size(); ++i) {
      int checks[4];
      azr::ldpc_position_checks(base.pos[i], checks);
      std::shuffle(checks, checks + 4, rng);
      for (int k = 0; k < shared; ++k) {
        std::vector<int> on;
        for (int v : azr::ldpc_parity_on_check(checks[k]))
          if (fresh(v)) on.push_back(v);
        if (on.empty()) continue;
        p.pos.push_back(on[rng() % on.size()]);
        p.mag.push_back(weak(rng));
      }
    }
    for (int k = 0; k < extra; ++k) {
      int v = kK + static_cast<int>(rng() % (kN - kK));
      while (!fresh(v)) v = kK + static_cast<int>(rng() % (kN - kK));
      p.pos.push_back(v);
      p.mag.push_back(weak(rng));
    }
    if (shared == 0) return true;
    bool exact = true;
    for (int v : base.pos) exact &= checks_in_u(p, v) == 4 - shared;
    if (exact) return true;
  }
  p = base;
  return false;
}

void add_parity(std::mt19937 &rng, Pattern &p, int shared, int extra) {
  if (!try_parity(rng, p, shared, extra)) azr::fail("no parity bits with the requested shared checks");
}

// Adds `count` weak wrong parity bits, none on a check of a wrong information bit
void add_parity_apart(std::mt19937 &rng, Pattern &p, int count) {
  std::uniform_int_distribution<int> weak(1, 24);
  std::set<int> taken;
  for (int v : p.pos) {
    if (v >= kK) continue;
    int checks[4];
    azr::ldpc_position_checks(v, checks);
    taken.insert(checks, checks + 4);
  }
  for (int added = 0; added < count;) {
    const int v = kK + static_cast<int>(rng() % (kN - kK));
    int checks[4];
    azr::ldpc_position_checks(v, checks);
    bool apart = std::find(p.pos.begin(), p.pos.end(), v) == p.pos.end();
    for (int c : checks) apart = apart && !taken.count(c);
    if (!apart) continue;
    p.pos.push_back(v);
    p.mag.push_back(weak(rng));
    ++added;
  }
}

// Information bits of the given weight with `shared` checks of each on a
// wrong parity bit, drawn again until such parity bits exist
Pattern shared_pattern(std::mt19937 &rng, const Background &b, int weight, int shared) {
  for (int tries = 0; tries < 100; ++tries) {
    Pattern p = info_pattern(rng, b, weight);
    if (try_parity(rng, p, shared, 0)) return p;
  }
  azr::fail("no information bits with the requested shared checks");
  return Pattern{};
}

std::vector<int> word_llr(const Background &b, const Pattern &p) {
  std::vector<int> llr(kN);
  for (int v = 0; v < kN; ++v) llr[v] = b.cw[v] ? -b.mag[v] : b.mag[v];
  for (size_t i = 0; i < p.pos.size(); ++i) {
    const int v = p.pos[i];
    const int m = std::max(1, p.mag[i]);
    llr[v] = b.cw[v] ? m : -m;
  }
  return llr;
}

// Least reliable positions of a background, as the decoder orders them
std::vector<int> background_list(const Background &b) {
  std::vector<std::pair<int, int>> rel(kK);
  for (int v = 0; v < kK; ++v) rel[v] = {b.mag[v], v};
  std::partial_sort(rel.begin(), rel.begin() + azr::kListSize, rel.end());
  std::vector<int> list;
  for (int i = 0; i < azr::kListSize; ++i) list.push_back(rel[i].second);
  return list;
}

// First candidate at bias, with and without the LDPC confirmation
long g_ahead[sizeof(kBiasSweep) / sizeof(int)] = {};   // candidates ranked ahead of the applied one
long g_ranked = 0;

// The model's scores hold the reset BCH_BIAS, which is replaced by `bias`
void rank_at(const OuterResult &r, int bias, int &confirmed, int &first, int &ahead) {
  std::vector<std::pair<std::pair<int, int>, int>> order;
  for (size_t i = 0; i < r.ranked.size(); ++i) {
    const auto &c = r.ranked[i];
    const int score = c.count == 3 ? c.score - g_bias + bias : c.score;
    order.push_back({{score, c.trial}, static_cast<int>(i)});
  }
  std::sort(order.begin(), order.end());
  confirmed = -1;
  first     = order.empty() ? -1 : order[0].second;
  ahead     = 0;
  for (const auto &o : order) {
    if (r.ranked[o.second].accepted) {
      confirmed = o.second;
      break;
    }
    ++ahead;
  }
}

std::vector<int> cand_positions(const OuterResult &r, int index) {
  if (index < 0) return {-1};
  const auto &c = r.ranked[index];
  std::vector<int> p(c.pos, c.pos + c.count);
  std::sort(p.begin(), p.end());
  return p;
}

struct Sweep {
  const char *name;
  bool measured = false;                  // printed without a target, misses not listed
  int total = 0;
  int corrected = 0;                      // at the default bias
  int closed_ahead = 0;                   // a false closed form ranked ahead of the right candidate
  int old_rule = 0;                       // corrected by the rule without explained closed forms
  int set_aside = 0;                      // right trial set aside for an explained false closed form
  int bias_ok[sizeof(kBiasSweep) / sizeof(int)] = {};
  int bch_only[sizeof(kBiasSweep) / sizeof(int)] = {};
};

// Least unsatisfied count of an unsupported false trial ranked ahead of the
// right candidate, over every pattern of weight three or less, and the
// number of supported false trials so ranked
int  g_false_ahead     = 1 << 30;
long g_supported_ahead = 0;

// Sweep patterns whose acceptance flags were recounted, and those that agree
long g_recounted = 0;
long g_recount_agree = 0;

void run_pattern(Sweep &sw, const Background &b, const Pattern &p, int &trial_cmp, int &trial_agree,
                 bool trials_bm) {
  const std::vector<int> llr = word_llr(b, p);
  OuterResult r;
  azr::outer_decode(llr.data(), g_bias, g_limit, r);
  std::vector<int> truth;
  for (int v : p.pos)
    if (v < kK) truth.push_back(v);
  std::sort(truth.begin(), truth.end());
  bool closed_ahead = false;
  for (size_t i = 0; i < r.ranked.size(); ++i) {
    const azr::OuterCandidate &c = r.ranked[i];
    if (cand_positions(r, static_cast<int>(i)) == truth) break;
    if (!c.syndromes_zero) continue;
    if (c.trial == azr::kPairTrial) closed_ahead = true;
    else if (c.supported) ++g_supported_ahead;
    else g_false_ahead = std::min(g_false_ahead, c.unsatisfied);
  }
  const bool ok = r.bch == (truth.empty() ? 1 : 2) && applied(r) == truth;
  ++sw.total;
  sw.corrected += ok;
  sw.closed_ahead += closed_ahead;
  g_ranked += ok;

  // Recount, and the rule without explained closed forms
  const std::vector<Verdict> verdicts = recount(hard_word(llr), r, g_limit);
  const bool same = same_verdicts(verdicts, r);
  ++g_recounted;
  g_recount_agree += same;
  if (!same) std::printf("miss  %s: acceptance differs from the recount\n", sw.name);
  const bool old_ok = applied_by(verdicts, &Verdict::accepted_old) == truth;
  sw.old_rule += old_ok;
  if (old_ok && !ok && truth.size() == 3 && r.explained) {
    ++sw.set_aside;
    std::printf("set aside  %s: right trial", sw.name);
    for (int v : truth) std::printf(" %d", v);
    std::printf(" for an explained closed form");
    for (int v : applied(r)) std::printf(" %d", v);
    std::printf("\n");
  }
  if (!ok && !sw.measured) {
    std::printf("miss  %s:", sw.name);
    for (size_t i = 0; i < p.pos.size(); ++i) std::printf(" %d(|LLR| %d)", p.pos[i], std::max(1, p.mag[i]));
    std::printf(" -> BCH %d, %zu candidates, %d dropped, applied", r.bch, r.ranked.size(), r.dropped);
    for (int q : applied(r)) std::printf(" %d", q);
    std::printf("\n");
  }
  for (size_t k = 0; k < sizeof(kBiasSweep) / sizeof(int); ++k) {
    int conf = -1;
    int first = -1;
    int ahead = 0;
    rank_at(r, kBiasSweep[k], conf, first, ahead);
    if (conf >= 0) g_ahead[k] += ahead;
    sw.bias_ok[k] += cand_positions(r, conf) == truth;
    sw.bch_only[k] += cand_positions(r, first) == truth;
  }
  if (trials_bm) test_trials_bm(r, trial_cmp, trial_agree);
}

void report(const Sweep &sw, double target_pct = 0.0) {
  const double pct = sw.total ? 100.0 * sw.corrected / sw.total : 0.0;
  if (!sw.measured)
    std::printf("%-48s %5d of %5d corrected (%.2f %%), target %.0f %%%s\n", sw.name, sw.corrected, sw.total, pct,
                target_pct, pct + 1e-9 >= target_pct ? "" : "  TARGET MISSED");
  else
    std::printf("%-48s %5d of %5d corrected (%.2f %%), measured only\n", sw.name, sw.corrected, sw.total, pct);
  std::printf("  bias             ");
  for (int bias : kBiasSweep) std::printf(" %6d", bias);
  std::printf("\n  with acceptance  ");
  for (size_t k = 0; k < sizeof(kBiasSweep) / sizeof(int); ++k) std::printf(" %6d", sw.bias_ok[k]);
  std::printf("\n  first rank only  ");
  for (size_t k = 0; k < sizeof(kBiasSweep) / sizeof(int); ++k) std::printf(" %6d", sw.bch_only[k]);
  std::printf("\n");
  if (sw.corrected < sw.total)
    std::printf("  missed %d, of which %d with a false closed form ranked ahead of the right candidate\n",
                sw.total - sw.corrected, sw.closed_ahead);
  std::printf("  without explained closed forms %d corrected, right trials set aside for an explained closed form %d\n",
              sw.old_rule, sw.set_aside);
  if (sw.measured) return;
  char what[128];
  std::snprintf(what, sizeof(what), "%s reaches %.0f %%", sw.name, target_pct);
  check(pct + 1e-9 >= target_pct, what);
  for (size_t k = 0; k < sizeof(kBiasSweep) / sizeof(int); ++k) {
    if (kBiasSweep[k] != kBiasProposed) continue;
    const double at = sw.total ? 100.0 * sw.bias_ok[k] / sw.total : 0.0;
    std::snprintf(what, sizeof(what), "%s reaches %.0f %% at BCH_BIAS %d", sw.name, target_pct, kBiasProposed);
    check(at + 1e-9 >= target_pct, what);
  }
}

void test_targets(const std::vector<Background> &bgs, std::mt19937 &rng) {
  auto t0 = std::chrono::steady_clock::now();
  int trial_cmp = 0;
  int trial_agree = 0;
  Sweep w0{"weight 0"};
  Sweep w1{"weight 1, random positions"};
  Sweep w2{"weight 2, random positions"};
  Sweep w2s{"weight 2, |LLR| 127 (DR-12)"};
  Sweep w3{"weight 3, one in the list"};

  const int per_bg = 1;
  for (size_t n = 0; n < 300; ++n) {
    const Background &b = bgs[n % bgs.size()];
    const std::vector<int> list = background_list(b);
    for (int rep = 0; rep < per_bg; ++rep) {
      if (n < 10) run_pattern(w0, b, Pattern{}, trial_cmp, trial_agree, false);

      Pattern p1;
      p1.pos = random_positions(rng, 1);
      p1.mag = {b.mag[p1.pos[0]]};
      run_pattern(w1, b, p1, trial_cmp, trial_agree, false);

      Pattern p2;
      p2.pos = random_positions(rng, 2);
      p2.mag = {b.mag[p2.pos[0]], b.mag[p2.pos[1]]};
      run_pattern(w2, b, p2, trial_cmp, trial_agree, false);

      // Strong pair, with the weak list entries left as they are
      Pattern ps;
      ps.pos = random_positions(rng, 2);
      ps.mag = {127, 127};
      run_pattern(w2s, b, ps, trial_cmp, trial_agree, false);

      // One position from the list, two anywhere, magnitudes as decoded
      Pattern p3;
      const int inlist = list[rng() % list.size()];
      p3.pos = {inlist};
      while (p3.pos.size() < 3) {
        const int q = static_cast<int>(rng() % kK);
        if (std::find(p3.pos.begin(), p3.pos.end(), q) == p3.pos.end()) p3.pos.push_back(q);
      }
      p3.mag = {b.mag[p3.pos[0]], b.mag[p3.pos[1]], b.mag[p3.pos[2]]};
      run_pattern(w3, b, p3, trial_cmp, trial_agree, n < 40);
    }
  }

  // Weight 3 with the other two errors weak as well, as wrong bits usually are
  Sweep w3w{"weight 3, all three weak"};
  std::uniform_int_distribution<int> weak(1, 24);
  for (size_t n = 0; n < 300; ++n) {
    const Background &b = bgs[n % bgs.size()];
    const std::vector<int> list = background_list(b);
    Pattern p;
    p.pos = {list[rng() % list.size()]};
    while (p.pos.size() < 3) {
      const int q = static_cast<int>(rng() % kK);
      if (std::find(p.pos.begin(), p.pos.end(), q) == p.pos.end()) p.pos.push_back(q);
    }
    p.mag = {b.mag[p.pos[0]], weak(rng), weak(rng)};
    run_pattern(w3w, b, p, trial_cmp, trial_agree, false);
  }

  // Wrong LDPC parity bits as unconverged sectors deliver them: at random
  // positions, or on checks of every wrong information bit (shared). A
  // shared check is satisfied, so a trial whose positions have two shared
  // checks each has only two checks in U per position and is accepted by
  // its count alone. That sweep is measured only.
  Sweep r0{"weight 0, 1 to 6 parity bits"};
  Sweep r1{"weight 1, 1 to 6 parity bits"};
  Sweep r2{"weight 2, 1 to 6 parity bits"};
  Sweep r3{"weight 3, one in the list, 1 to 6 parity bits"};
  Sweep a1{"weight 1, one shared check"};
  Sweep a2{"weight 2, one shared check"};
  Sweep a3{"weight 3, one in the list, one shared check"};
  Sweep d1{"weight 1, two shared checks"};
  Sweep d2{"weight 2, two shared checks"};
  Sweep d3{"weight 3, one in the list, two shared checks", true};
  Sweep *random_sweeps[] = {&r0, &r1, &r2, &r3};
  Sweep *one_shared[]    = {&a1, &a2, &a3};
  Sweep *two_shared[]    = {&d1, &d2, &d3};
  Sweep t1{"weight 1, three shared checks"};
  Sweep t2{"weight 2, three shared checks"};
  Sweep f1{"weight 1, four shared checks"};
  Sweep f2{"weight 2, four shared checks"};
  Sweep *three_shared[]  = {&t1, &t2};
  Sweep *four_shared[]   = {&f1, &f2};
  Sweep m0{"weight 0, 7 to 8 parity bits on other checks"};
  Sweep m1{"weight 1, 7 to 8 parity bits on other checks"};
  Sweep m2{"weight 2, 7 to 8 parity bits on other checks"};
  Sweep h0{"weight 0, 16 to 64 parity bits"};
  Sweep h1{"weight 1, 16 to 64 parity bits"};
  Sweep h2{"weight 2, 16 to 64 parity bits"};
  Sweep *apart_sweeps[] = {&m0, &m1, &m2};
  Sweep *many_sweeps[]  = {&h0, &h1, &h2};
  std::mt19937 heavy(29);
  for (int n = 0; n < kParityPatterns; ++n) {
    const Background &b = bgs[n % bgs.size()];
    const std::vector<int> list = background_list(b);
    for (int weight = 0; weight <= 3; ++weight) {
      Pattern p = weight == 3 ? list_triple(rng, b, list) : info_pattern(rng, b, weight);
      add_parity(rng, p, 0, 1 + n % 6);
      run_pattern(*random_sweeps[weight], b, p, trial_cmp, trial_agree, false);
    }
    for (int weight = 1; weight <= 3; ++weight) {
      Pattern p = weight == 3 ? list_triple(rng, b, list) : info_pattern(rng, b, weight);
      Pattern q = p;
      add_parity(rng, p, 1, n % 3);
      add_parity(rng, q, 2, n % 3);
      run_pattern(*one_shared[weight - 1], b, p, trial_cmp, trial_agree, false);
      run_pattern(*two_shared[weight - 1], b, q, trial_cmp, trial_agree, false);
      if (weight == 3) continue;
      run_pattern(*three_shared[weight - 1], b, shared_pattern(heavy, b, weight, 3), trial_cmp, trial_agree, false);
      run_pattern(*four_shared[weight - 1], b, shared_pattern(heavy, b, weight, 4), trial_cmp, trial_agree, false);
    }
  }

  // More wrong parity bits than SUPPORT_LIMIT allows for: 7 or 8 away from
  // the wrong information bits, or 16 to 64 anywhere
  std::mt19937 apart(31);
  for (int n = 0; n < kParityPatterns; ++n) {
    const Background &b = bgs[n % bgs.size()];
    for (int weight = 0; weight <= 2; ++weight) {
      Pattern p = info_pattern(apart, b, weight);
      Pattern q = p;
      add_parity_apart(apart, p, 7 + n % 2);
      add_parity(apart, q, 0, 16 + static_cast<int>(apart() % 49));
      run_pattern(*apart_sweeps[weight], b, p, trial_cmp, trial_agree, false);
      run_pattern(*many_sweeps[weight], b, q, trial_cmp, trial_agree, false);
    }
  }

  std::printf("pattern sweeps (BCH_BIAS %d, CHECK_LIMIT %d, columns count the patterns corrected at each bias): %.2f s\n",
              g_bias, g_limit, seconds_since(t0));
  report(w0, 100.0);
  report(w1, 100.0);
  report(w2, 100.0);
  report(w2s, 100.0);
  report(w3, 95.0);
  report(w3w, 95.0);
  report(r0, 100.0);
  report(r1, 100.0);
  report(r2, 100.0);
  report(r3, 95.0);
  report(a1, 100.0);
  report(a2, 100.0);
  report(a3, 95.0);
  report(d1, 100.0);
  report(d2, 100.0);
  report(d3);
  report(t1, 100.0);
  report(t2, 100.0);
  report(f1, 100.0);
  report(f2, 100.0);
  report(m0, 100.0);
  report(m1, 100.0);
  report(m2, 100.0);
  report(h0, 100.0);
  report(h1, 100.0);
  report(h2, 100.0);
  std::printf("candidates ranked ahead of the applied one, mean by bias:");
  for (size_t k = 0; k < sizeof(kBiasSweep) / sizeof(int); ++k)
    std::printf(" %d:%.3f", kBiasSweep[k], static_cast<double>(g_ahead[k]) / std::max(1L, g_ranked));
  std::printf("\n");
  std::printf("trials' double-error solutions equal BM on %d of %d syndromes\n", trial_agree, trial_cmp);
  check(trial_cmp > 0 && trial_agree == trial_cmp, "trials' closed forms equal BM");
  std::printf("least unsatisfied count of an unsupported false trial ranked ahead of the right candidate: %d, so "
              "none of them is admitted with CHECK_LIMIT up to %d\n",
              g_false_ahead, g_false_ahead - 1);
  std::printf("supported false trials ranked ahead of the right candidate: %ld\n", g_supported_ahead);
  std::printf("acceptance equals the recount on %ld of %ld sweep patterns\n", g_recount_agree, g_recounted);
  std::printf("explanations recounted: %ld, with a flip that enlarged R, a block column flipping more than half "
              "of R or more than 24 |R| flips: %ld\n",
              g_explain_runs.load(), g_explain_breaks.load());
  check(g_explain_runs > 0 && g_explain_breaks == 0, "no explanation enlarges R or flips more than Section 5.7 bounds");
  check(g_recounted > 0 && g_recount_agree == g_recounted, "acceptance equals the recount on every sweep pattern");
  check(g_supported_ahead == 0, "no supported false trial ranked ahead of the right candidate");
}

// ============================================================================
// Hopeless sectors
// ============================================================================

struct HopelessKind {
  const char *where;
  int  least;       // wrong bits, drawn evenly from least to most
  int  most;
  bool info_only;
  int  sectors;
};

constexpr HopelessKind kHopeless[] = {
    {"all positions",         30,   70, false, 2000},
    {"information positions", 30,   70, true,  2000},
    {"all positions",         300, 3000, false, 1000},
};
constexpr int kHopelessKinds = sizeof(kHopeless) / sizeof(kHopeless[0]);

struct HopelessTally {
  int closed   = 0;         // delivered as corrected by the closed form
  int explained = 0;        // of them, explained by parity
  int trial    = 0;         // delivered as corrected by a trial
  int bch_only = 0;
  int least_u  = 1 << 30;   // least |U| of a closed-form delivery
  std::vector<std::pair<int, int>> trials;   // sector and |U| of each delivered by a trial
};

// Every second sector of every kind, from the worker's own seeds
void hopeless_worker(const std::vector<Background> &bgs, int worker, uint32_t seed, HopelessTally *tally) {
  for (int k = 0; k < kHopelessKinds; ++k) {
    const HopelessKind &kind = kHopeless[k];
    std::mt19937 rng(seed + 7919u * static_cast<uint32_t>(k));
    for (int n = worker; n < kind.sectors; n += 2) {
      const Background &b = bgs[n % bgs.size()];
      Pattern p;
      std::set<int> pos;
      const int wrong = kind.least + static_cast<int>(rng() % (kind.most - kind.least + 1));
      while (static_cast<int>(pos.size()) < wrong) pos.insert(static_cast<int>(rng() % (kind.info_only ? kK : kN)));
      p.pos.assign(pos.begin(), pos.end());
      for (size_t i = 0; i < p.pos.size(); ++i) p.mag.push_back(1 + static_cast<int>(rng() % 30));
      const std::vector<int> llr = word_llr(b, p);
      OuterResult r;
      azr::outer_decode(llr.data(), g_bias, g_limit, r);
      tally[k].bch_only += !r.ranked.empty();
      const azr::OuterCandidate *c = applied_candidate(r);
      if (!c) continue;
      if (c->trial == azr::kPairTrial) {
        ++tally[k].closed;
        tally[k].explained += r.explained;
        tally[k].least_u = std::min(tally[k].least_u, r.unsatisfied);
      } else {
        ++tally[k].trial;
        tally[k].trials.push_back({n, r.unsatisfied});
      }
    }
  }
}

void test_hopeless(const std::vector<Background> &bgs, std::mt19937 &rng) {
  auto t0 = std::chrono::steady_clock::now();
  HopelessTally tally[2][kHopelessKinds];
  std::vector<std::thread> pool;
  for (int w = 0; w < 2; ++w)
    pool.emplace_back(hopeless_worker, std::cref(bgs), w, static_cast<uint32_t>(rng()), tally[w]);
  for (auto &th : pool) th.join();

  for (int k = 0; k < kHopelessKinds; ++k) {
    const HopelessKind &kind = kHopeless[k];
    HopelessTally t;
    for (int w = 0; w < 2; ++w) {
      t.closed += tally[w][k].closed;
      t.explained += tally[w][k].explained;
      t.trial += tally[w][k].trial;
      t.bch_only += tally[w][k].bch_only;
      t.least_u = std::min(t.least_u, tally[w][k].least_u);
      t.trials.insert(t.trials.end(), tally[w][k].trials.begin(), tally[w][k].trials.end());
    }
    std::sort(t.trials.begin(), t.trials.end());
    for (const auto &m : t.trials)
      std::printf("miss  hopeless sector %d (|U| %d) delivered as corrected by a trial\n", m.first, m.second);
    const int delivered = t.closed + t.trial;
    std::printf("hopeless sectors (DR-10), %d to %d wrong bits in %s: %d of %d delivered as corrected (%.2f %%), "
                "%d by the closed form (%.2f %%, measured only",
                kind.least, kind.most, kind.where, delivered, kind.sectors, 100.0 * delivered / kind.sectors,
                t.closed, 100.0 * t.closed / kind.sectors);
    if (t.closed) std::printf(", least |U| %d, %d explained by parity", t.least_u, t.explained);
    std::printf("), %d by a trial; %d of %d (%.1f %%) have a candidate\n", t.trial, t.bch_only, kind.sectors,
                100.0 * t.bch_only / kind.sectors);
    check(t.trial == 0, "no hopeless sector delivered as corrected by a trial");
  }
  std::printf("hopeless sectors: %.2f s\n", seconds_since(t0));
}

// ============================================================================
// Real sectors
// ============================================================================

void test_real(const char *name, const std::vector<Background> &bgs) {
  int out[4] = {};
  int bch[4] = {};
  int miscorrected = 0;
  int info_right_failed = 0;
  for (const auto &b : bgs) {
    ++out[b.out & 3];
    ++bch[b.bch & 3];
    std::vector<int> hd(kK);
    for (int v = 0; v < kK; ++v) hd[v] = azr::hard(b.llr[v]);
    for (int p : b.corr) hd[p] ^= 1;
    int wrong = 0;
    for (int v = 0; v < kK; ++v) wrong += hd[v] != b.cw[v];
    if (b.out == 1 && wrong) {
      ++miscorrected;
      std::printf("miss  %s: sector delivered with %d wrong bits\n", name, wrong);
    }
    info_right_failed += b.out == 2 && wrong == 0;
  }
  std::printf("real sectors at %s: %zu sectors, OUT 0/1/2 %d/%d/%d, BCH 1/2/3 %d/%d/%d, %d miscorrected, "
              "%d failed with every information bit right\n",
              name, bgs.size(), out[0], out[1], out[2], bch[1], bch[2], bch[3], miscorrected, info_right_failed);
  check(miscorrected == 0, "no real sector miscorrected");
}

// ============================================================================
// Corner cases
// ============================================================================

// Stored word of all-zero user bits, every position at one magnitude
Background coset_background(int magnitude) {
  Background b;
  std::vector<uint8_t> info(azr::kUserBits, 0);
  b.cw.assign(kN, 0);
  azr::encode_sector(info.data(), b.cw.data());
  b.mag.assign(kN, magnitude);
  return b;
}

// Candidates' acceptance against full recounts of the word. A position has
// k of its four checks in U exactly when flipping it alone changes the count
// by 4 - 2k. The recount from U is compared as well.
bool acceptance_matches(const std::vector<int> &llr, const OuterResult &r, int limit) {
  const std::vector<uint8_t> word = hard_word(llr);
  const int before = azr::ldpc_unsatisfied(word.data());
  auto flip_change = [&](int v) {
    std::vector<uint8_t> single = word;
    single[v] ^= 1;
    return azr::ldpc_unsatisfied(single.data()) - before;
  };
  struct Full {
    bool zero;
    bool closed;
    bool supported;
    bool explained;
    bool checked;
    int  left;
  };
  std::vector<Full> full;
  for (const auto &c : r.ranked) {
    std::vector<uint8_t> w = word;
    bool supported = true;
    for (int i = 0; i < c.count; ++i) {
      w[c.pos[i]] ^= 1;
      supported &= (4 - flip_change(c.pos[i])) / 2 >= azr::kSupportChecks;
    }
    std::vector<int> hd(w.begin(), w.end());
    int s1 = 0;
    int s3 = 0;
    azr::bch_syndromes(hd.data(), s1, s3);
    const std::vector<int> left = unsatisfied_of(w);
    Full f;
    f.zero      = s1 == 0 && s3 == 0;
    f.closed    = c.trial == azr::kPairTrial;
    f.supported = supported;
    f.left      = azr::ldpc_unsatisfied(w.data());
    f.explained = f.closed && explain(left).explained;
    f.checked   = f.zero && (f.left <= limit || (supported && f.left <= azr::kSupportLimit) || f.explained);
    if (f.left != static_cast<int>(left.size())) return false;
    full.push_back(f);
  }

  // An explained closed form goes ahead of every trial
  bool settled     = false;
  bool any_checked = false;
  for (const auto &f : full) {
    settled     = settled || (f.explained && f.zero);
    any_checked = any_checked || f.checked;
  }
  for (size_t i = 0; i < full.size(); ++i) {
    const Full &f = full[i];
    const azr::OuterCandidate &c = r.ranked[i];
    const bool ok = settled ? f.explained && f.zero : f.checked || (!any_checked && f.closed && f.zero);
    if (f.checked != c.checked || ok != c.accepted || f.zero != c.syndromes_zero || f.supported != c.supported ||
        f.left != c.unsatisfied || f.explained != c.explained)
      return false;
  }
  return same_verdicts(recount(word, r, limit), r);
}

bool acceptance_matches(const std::vector<int> &llr, const OuterResult &r) {
  return acceptance_matches(llr, r, g_limit);
}

// Block columns of the information part with an even count in every layer
std::vector<int> even_columns() {
  const int cols = azr::kInfoCols;
  std::vector<std::vector<uint8_t>> rows(AZR_LDPC_NUM_LAYERS, std::vector<uint8_t>(cols, 0));
  for (int c = 0; c < cols; ++c)
    for (int k = 0; k < 4; ++k) rows[azr_ldpc_col_layers[c][k]][c] ^= 1;

  // Row echelon form, then one free column set to 1
  std::vector<int> pivot_col;
  int r = 0;
  for (int c = 0; c < cols && r < AZR_LDPC_NUM_LAYERS; ++c) {
    int p = r;
    while (p < AZR_LDPC_NUM_LAYERS && !rows[p][c]) ++p;
    if (p == AZR_LDPC_NUM_LAYERS) continue;
    std::swap(rows[p], rows[r]);
    for (int q = 0; q < AZR_LDPC_NUM_LAYERS; ++q)
      if (q != r && rows[q][c])
        for (int k = 0; k < cols; ++k) rows[q][k] ^= rows[r][k];
    pivot_col.push_back(c);
    ++r;
  }
  int free_col = 0;
  while (std::find(pivot_col.begin(), pivot_col.end(), free_col) != pivot_col.end()) ++free_col;
  std::vector<int> set = {free_col};
  for (size_t i = 0; i < pivot_col.size(); ++i)
    if (rows[i][free_col]) set.push_back(pivot_col[i]);
  return set;
}

void test_wrong_codeword() {
  const std::vector<int> cols = even_columns();
  std::vector<uint8_t> word(kN, 0);
  for (int c : cols)
    for (int i = 0; i < azr::kZ; ++i) word[azr::kZ * c + i] = 1;
  std::vector<int> hd(word.begin(), word.end());
  int s1 = 0;
  int s3 = 0;
  azr::bch_syndromes(hd.data(), s1, s3);
  check(azr::ldpc_unsatisfied(word.data()) == 0 && (s1 != 0 || s3 != 0),
        "wrong codeword: LDPC codeword with nonzero BCH syndrome");

  // Ideal samples for target 4 8 4, as the model self-test uses
  azr_m_reset(0);
  azr_m_apb_write(0x030, 0x00040804);
  azr_m_apb_write(0x000, 0x1);
  std::vector<int8_t> x(kN);
  for (int k = 0; k < kN; ++k) {
    const int a0 = 2 * word[k] - 1;
    const int a1 = k >= 1 ? 2 * word[k - 1] - 1 : 0;
    const int a2 = k >= 2 ? 2 * word[k - 2] - 1 : 0;
    x[k] = static_cast<int8_t>(4 * a0 + 8 * a1 + 4 * a2);
  }
  push_adc(x, 0, kN, true);
  azr_vec_t in[4]  = {1u << 14, 0, 0, 0};
  azr_vec_t exp[4] = {0, 0, 0, 0};
  check(azr_m_replay(0, in, nullptr, exp) == 0, "wrong codeword replayed");
  std::printf("wrong codeword over %zu block columns: OUT %u RSN %u BCH %u CORR %04x\n", cols.size(),
              field(exp, 12, 2), field(exp, 14, 3), field(exp, 17, 2), field(exp, 55, 16));
  check(field(exp, 12, 2) == 2 && field(exp, 14, 3) == 7 && field(exp, 17, 2) == 0 && field(exp, 55, 16) == 0xFFFF,
        "converged wrong codeword fails with RSN 7, uncorrected");
  bool data = true;
  for (int b = 0; b < kK / 128; ++b) {
    azr_vec_t beat[4];
    azr_m_data_beat(b, beat);
    for (int i = 0; i < 128; ++i) data &= ((beat[i / 32] >> (i % 32)) & 1u) == word[128 * b + i];
  }
  check(data, "wrong codeword delivered as decoded");
}

// A false weight-3 trial of three correct bits at |LLR| 1 ranks ahead of the
// right strong pair, and nine wrong parity bits, one on each of nine checks of
// the triple, give both of them support. The trial's count exceeds
// SUPPORT_LIMIT, so the pair is applied.
void test_weak_triple(std::mt19937 &rng) {
  const int bias = 192;
  const std::vector<int> pair = {1000, 20000};
  int s1 = 0;
  int s3 = 0;
  syndromes_of(pair, s1, s3);

  // Triple whose syndromes equal the pair's, with no check shared
  std::vector<int> triple;
  std::set<int> used;
  const auto add_checks = [&](int v) {
    int checks[4];
    azr::ldpc_position_checks(v, checks);
    for (int c : checks)
      if (!used.insert(c).second) return false;
    return true;
  };
  for (int tries = 0; triple.empty() && tries < 10000; ++tries) {
    used.clear();
    add_checks(pair[0]);
    add_checks(pair[1]);
    const int x = static_cast<int>(rng() % kK);
    int roots[2];
    if (azr::outer_solve(s1 ^ element(x), s3 ^ azr::gf_cube(element(x)), roots) != 2 || !roots[0] || !roots[1])
      continue;
    std::vector<int> t = {x, azr::outer_position(roots[0]), azr::outer_position(roots[1])};
    bool ok = t[1] != kNoPos && t[2] != kNoPos;
    for (int v : t) ok = ok && v != pair[0] && v != pair[1] && add_checks(v);
    if (ok && t[0] != t[1] && t[0] != t[2]) triple = t;
  }
  check(!triple.empty(), "weak triple with the syndromes of the pair found");
  if (triple.empty()) return;

  // Nine weak wrong parity bits, one on each of three checks of every triple position
  Background b = coset_background(100);
  for (int v : triple) b.mag[v] = 1;
  Pattern p{pair, {127, 127}};
  for (int v : triple) {
    int checks[4];
    azr::ldpc_position_checks(v, checks);
    for (int k = 0; k < 3; ++k) {
      for (int q : azr::ldpc_parity_on_check(checks[k])) {
        int theirs[4];
        azr::ldpc_position_checks(q, theirs);
        bool alone = true;
        for (int c : theirs) alone = alone && (c == checks[k] || !used.count(c));
        if (!alone) continue;
        for (int c : theirs)
          if (c != checks[k]) used.insert(c);
        p.pos.push_back(q);
        p.mag.push_back(3);
        break;
      }
    }
  }
  const std::vector<int> llr = word_llr(b, p);
  OuterResult r;
  azr::outer_decode(llr.data(), bias, g_limit, r);
  std::vector<int> sorted = triple;
  std::sort(sorted.begin(), sorted.end());
  const int lead  = r.ranked.empty() ? -1 : 0;
  int       right = -1;
  for (size_t i = 0; i < r.ranked.size(); ++i)
    if (cand_positions(r, static_cast<int>(i)) == pair) right = static_cast<int>(i);
  std::printf("weak triple %d %d %d ahead of the pair %d %d with %zu wrong parity bits: |U| %d, triple score %d count "
              "%d, pair score %d count %d, BCH %d\n",
              sorted[0], sorted[1], sorted[2], pair[0], pair[1], p.pos.size() - 2, r.unsatisfied,
              lead >= 0 ? r.ranked[lead].score : -1, lead >= 0 ? r.ranked[lead].unsatisfied : -1,
              right >= 0 ? r.ranked[right].score : -1, right >= 0 ? r.ranked[right].unsatisfied : -1, r.bch);
  check(p.pos.size() == 11 && r.unsatisfied == 44, "weak triple: nine parity bits, 44 checks unsatisfied");
  check(lead >= 0 && cand_positions(r, lead) == sorted && r.ranked[lead].score == 3 + bias &&
            r.ranked[lead].supported && r.ranked[lead].unsatisfied == 38,
        "weak triple ranked first, supported, 38 checks left");
  check(right >= 0 && r.ranked[right].supported && r.ranked[right].unsatisfied == 36,
        "strong pair supported, 36 checks left");
  check(lead >= 0 && !r.ranked[lead].accepted && r.bch == 2 && applied(r) == pair,
        "weak triple above SUPPORT_LIMIT rejected, strong pair applied");
  check(acceptance_matches(llr, r), "acceptance equals a full recount (weak triple)");
}

// Five wrong information bits that form a BCH codeword zero both syndromes.
// The rule accepts the empty candidate, so the sector leaves with OUT 1 and
// five wrong bits, as a converged wrong codeword would. The check is that
// the model follows the rule.
void test_weight5_codeword() {
  const std::vector<int> e = {8032, 8459, 9722, 14629, 25736};
  int s1 = 0;
  int s3 = 0;
  syndromes_of(e, s1, s3);
  check(s1 == 0 && s3 == 0, "weight-5 pattern is a BCH codeword");
  const Background b = coset_background(100);
  const std::vector<int> llr = word_llr(b, Pattern{e, {6, 9, 12, 15, 18}});
  OuterResult r;
  azr::outer_decode(llr.data(), g_bias, g_limit, r);
  const int out = r.bch == 1 || r.bch == 2 ? 1 : 2;
  int wrong = static_cast<int>(e.size());
  for (int v : applied(r)) wrong += std::find(e.begin(), e.end(), v) == e.end() ? 1 : -1;
  std::printf("LIMIT OF THE RULE  weight-5 BCH codeword in the information bits, |LLR| 6 to 18: s1 %d s3 %d, |U| %d, "
              "OUT %d BCH %d, %d corrected, leaves with %d wrong bits\n",
              r.s1, r.s3, r.unsatisfied, out, r.bch, r.count, wrong);
  check(r.s1 == 0 && r.s3 == 0 && r.unsatisfied == 20 && r.bch == 1 && r.count == 0,
        "weight-5 BCH codeword: empty candidate accepted, OUT 1, BCH 1");
}

void test_corners(std::mt19937 &rng) {
  auto t0 = std::chrono::steady_clock::now();
  OuterResult r;

  // Equal reliabilities: the list is positions 0 to 15
  {
    const Background b = coset_background(100);
    const std::vector<int> llr = word_llr(b, Pattern{});
    azr::outer_decode(llr.data(), g_bias, g_limit, r);
    bool list = true;
    for (int i = 0; i < azr::kListSize; ++i) list &= r.list[i] == i;
    check(list && r.bch == 1 && r.count == 0, "ties go to the lower position, clean word BCH 1");
  }

  // Parity errors only: zero syndromes, U not empty, information right
  {
    const Background b = coset_background(100);
    const std::vector<int> llr = word_llr(b, Pattern{{kK + 77}, {3}});
    azr::outer_decode(llr.data(), g_bias, g_limit, r);
    check(r.s1 == 0 && r.s3 == 0 && r.unsatisfied == 4 && r.bch == 1 && r.count == 0,
          "LDPC parity error within the check limit leaves with BCH 1");
    azr::outer_decode(llr.data(), g_bias, 3, r);
    check(r.unsatisfied == 4 && r.bch == 1 && r.count == 0, "LDPC parity error above the check limit leaves with BCH 1");
    Pattern six;
    std::mt19937 draw(11);
    add_parity(draw, six, 0, 6);
    azr::outer_decode(word_llr(b, six).data(), g_bias, 0, r);
    check(r.s1 == 0 && r.s3 == 0 && r.unsatisfied > 4 && r.unsatisfied <= azr::kSupportLimit && r.bch == 1 &&
              r.count == 0,
          "zero syndromes leave with BCH 1 up to SUPPORT_LIMIT at CHECK_LIMIT 0");
    Pattern seven;
    add_parity(draw, seven, 0, 7);
    const std::vector<int> many = word_llr(b, seven);
    azr::outer_decode(many.data(), g_bias, 0, r);
    check(r.s1 == 0 && r.s3 == 0 && r.unsatisfied > azr::kSupportLimit && r.bch == 1 && r.count == 0,
          "zero syndromes above SUPPORT_LIMIT leave with BCH 1 at CHECK_LIMIT 0");
    check(acceptance_matches(many, r, 0), "acceptance equals a full recount (seven parity bits)");
  }

  // A wrong information bit with wrong parity bits on one to three of its
  // checks, corrected by the closed form whatever its support
  {
    const Background b = coset_background(100);
    const int wrong = 4321;
    std::mt19937 draw(13);
    Pattern one{{wrong}, {4}};
    Pattern two   = one;
    Pattern three = one;
    add_parity(draw, one, 1, 0);
    add_parity(draw, two, 2, 0);
    add_parity(draw, three, 3, 0);
    std::vector<int> llr = word_llr(b, one);
    azr::outer_decode(llr.data(), g_bias, 0, r);
    check(r.unsatisfied == 6 && r.bch == 2 && applied(r) == std::vector<int>{wrong} && !r.ranked.empty() &&
              r.ranked[0].supported && r.ranked[0].unsatisfied == 4,
          "single with three checks in U supported, corrected at CHECK_LIMIT 0");
    check(acceptance_matches(llr, r, 0), "acceptance equals a full recount (three checks in U)");
    llr = word_llr(b, two);
    azr::outer_decode(llr.data(), g_bias, 0, r);
    check(r.unsatisfied == 8 && r.bch == 2 && applied(r) == std::vector<int>{wrong} && !r.ranked.empty() &&
              !r.ranked[0].supported && r.ranked[0].unsatisfied == 8,
          "single with two checks in U unsupported, corrected at CHECK_LIMIT 0");
    check(acceptance_matches(llr, r, 0), "acceptance equals a full recount (two checks in U)");
    llr = word_llr(b, three);
    azr::outer_decode(llr.data(), g_bias, 0, r);
    check(r.unsatisfied == 10 && r.bch == 2 && applied(r) == std::vector<int>{wrong} && !r.ranked.empty() &&
              !r.ranked[0].supported && r.ranked[0].unsatisfied == 12,
          "single with one check in U unsupported, corrected at CHECK_LIMIT 0");
    check(acceptance_matches(llr, r, 0), "acceptance equals a full recount (one check in U)");
  }

  // Two wrong information bits with all their checks shared: eight wrong
  // parity bits leave 32 checks after the right correction
  {
    const Background b = coset_background(100);
    std::mt19937 draw(19);
    const Pattern four = shared_pattern(draw, b, 2, 4);
    std::vector<int> info;
    for (int v : four.pos)
      if (v < kK) info.push_back(v);
    std::sort(info.begin(), info.end());
    const std::vector<int> llr = word_llr(b, four);
    azr::outer_decode(llr.data(), g_bias, 0, r);
    check(r.unsatisfied == 24 && r.bch == 2 && applied(r) == info && !r.ranked.empty() && !r.ranked[0].supported &&
              r.ranked[0].unsatisfied == 32,
          "pair with 32 checks left corrected at CHECK_LIMIT 0");
    check(acceptance_matches(llr, r, 0), "acceptance equals a full recount (four shared checks)");
  }

  // Weight 3 with s1 = 0 and two shared checks on each wrong bit: only
  // trials, unsupported, 24 checks left after the right one
  {
    const Background b = coset_background(100);
    std::mt19937 draw(23);
    std::vector<int> three;
    while (three.empty()) {
      const std::vector<int> two = random_positions(draw, 2);
      const int third = azr::outer_position(element(two[0]) ^ element(two[1]));
      if (third != kNoPos && third > 20 && two[0] > 20) three = {two[0], two[1], third};
    }
    Pattern p{three, {5, 100, 100}};
    add_parity(draw, p, 2, 0);
    std::sort(three.begin(), three.end());
    const std::vector<int> llr = word_llr(b, p);
    azr::outer_decode(llr.data(), g_bias, 24, r);
    const azr::OuterCandidate *c = applied_candidate(r);
    check(r.s1 == 0 && r.unsatisfied == 24 && r.bch == 2 && applied(r) == three && c && c->trial != azr::kPairTrial &&
              !c->supported && c->unsatisfied == 24,
          "unsupported trial with 24 checks left accepted at CHECK_LIMIT 24");
    check(acceptance_matches(llr, r, 24), "acceptance equals a full recount (trial at the limit)");
    azr::outer_decode(llr.data(), g_bias, 23, r);
    check(r.bch == 3 && r.count == 0, "same trial rejected at CHECK_LIMIT 23");
    check(acceptance_matches(llr, r, 23), "acceptance equals a full recount (trial above the limit)");
  }

  // Wrong information bits with two of their checks on wrong parity bits
  // whose other three checks touch no other wrong bit
  {
    const Background b = coset_background(100);
    const Pattern single{{29748, 33108, 36265}, {4, 4, 4}};
    const Pattern pair{{3838, 23453, 33315, 35631, 35263, 36629}, {4, 4, 4, 4, 4, 4}};
    check(checks_in_u(single, 29748) == 2 && checks_in_u(pair, 3838) == 2 && checks_in_u(pair, 23453) == 2,
          "two checks of each wrong information bit shared");
    std::vector<int> llr = word_llr(b, single);
    azr::outer_decode(llr.data(), g_bias, g_limit, r);
    check(r.unsatisfied == 8 && r.bch == 2 && applied(r) == std::vector<int>{29748},
          "weight one with two shared checks, 8 checks in U, corrected");
    check(acceptance_matches(llr, r), "acceptance equals a full recount (weight one, two shared)");
    llr = word_llr(b, pair);
    azr::outer_decode(llr.data(), g_bias, g_limit, r);
    check(r.unsatisfied == 16 && r.bch == 2 && applied(r) == std::vector<int>({3838, 23453}),
          "weight two with two shared checks, 16 checks in U, corrected");
    check(acceptance_matches(llr, r), "acceptance equals a full recount (weight two, two shared)");
  }

  // Two wrong information bits and two wrong parity bits on other checks:
  // 16 checks unsatisfied, 8 once the right pair is flipped
  {
    const Background b = coset_background(100);
    std::mt19937 draw(17);
    Pattern p{{1000, 20000}, {5, 9}};
    add_parity(draw, p, 0, 2);
    const std::vector<int> llr = word_llr(b, p);
    azr::outer_decode(llr.data(), g_bias, g_limit, r);
    check(r.unsatisfied == 16 && r.bch == 2 && applied(r) == std::vector<int>({1000, 20000}),
          "two information and two parity bits wrong corrected above the check limit");
    check(acceptance_matches(llr, r), "acceptance equals a full recount (two and two)");
  }

  // s1 = 0 with s3 nonzero, three errors
  std::vector<int> triple;
  while (triple.empty()) {
    const std::vector<int> two = random_positions(rng, 2);
    const int third = azr::outer_position(element(two[0]) ^ element(two[1]));
    if (third != kNoPos && third > 20) triple = {two[0], two[1], third};
    if (two[0] <= 20) triple.clear();
  }
  {
    const Background b = coset_background(100);
    azr::outer_decode(word_llr(b, Pattern{triple, {5, 100, 100}}).data(), g_bias, g_limit, r);
    std::vector<int> truth = triple;
    std::sort(truth.begin(), truth.end());
    check(r.s1 == 0 && r.s3 != 0, "s1 zero, s3 nonzero");
    check(r.bch == 2 && applied(r) == truth, "s1 zero corrected by a trial");
    azr::outer_decode(word_llr(b, Pattern{triple, {101, 101, 101}}).data(), g_bias, g_limit, r);
    check(r.bch == 3 && r.count == 0, "s1 zero with no error in the list is uncorrectable");
  }

  // Syndrome of one error beyond the shortened length. The minimum distance
  // is 5, so it takes four errors in range, and every candidate is dropped.
  {
    int tries = 0;
    std::vector<int> e;
    int z = 0;
    while (e.empty() && ++tries < 100000) {
      z = azr::gf_pow_alpha(kLastExp + 1 + static_cast<int>(rng() % (kFieldOrder - kLastExp - 1)));
      const std::vector<int> two = random_positions(rng, 2);
      const int a = z ^ element(two[0]) ^ element(two[1]);
      const int c = azr::gf_cube(z) ^ azr::gf_cube(element(two[0])) ^ azr::gf_cube(element(two[1]));
      int roots[2];
      if (azr::outer_solve(a, c, roots) != 2) continue;
      const int p3 = roots[0] ? azr::outer_position(roots[0]) : kNoPos;
      const int p4 = roots[1] ? azr::outer_position(roots[1]) : kNoPos;
      if (p3 == kNoPos || p4 == kNoPos || p3 == two[0] || p3 == two[1] || p4 == two[0] || p4 == two[1]) continue;
      e = {two[0], two[1], p3, p4};
    }
    int s1 = 0;
    int s3 = 0;
    syndromes_of(e, s1, s3);
    check(!e.empty() && s1 == z && s3 == azr::gf_cube(z), "four errors with an out-of-range single syndrome");
    const Background b = coset_background(100);
    const std::vector<int> llr = word_llr(b, Pattern{e, {4, 5, 100, 100}});
    azr::outer_decode(llr.data(), g_bias, g_limit, r);
    check(r.dropped == 1 + azr::kListSize && r.ranked.empty() && r.bch == 3 && r.count == 0,
          "out-of-range single: pair and every trial dropped, uncorrectable");
  }

  // Pair with a root out of range
  {
    int found = 0;
    for (int n = 0; n < 2000 && found < 5; ++n) {
      const std::vector<int> e = random_positions(rng, 3);
      int s1 = 0;
      int s3 = 0;
      syndromes_of(e, s1, s3);
      int roots[2];
      if (azr::outer_solve(s1, s3, roots) != 2) continue;
      if (azr::outer_position(roots[0]) != kNoPos && azr::outer_position(roots[1]) != kNoPos) continue;
      ++found;
      const Background b = coset_background(100);
      const std::vector<int> llr = word_llr(b, Pattern{e, {100, 6, 100}});
      azr::outer_decode(llr.data(), g_bias, g_limit, r);
      check(r.dropped >= 1 && r.bch == 2 && applied(r) == e, "pair out of range dropped, trial corrects");
      check(acceptance_matches(llr, r), "acceptance equals a full recount (pair out of range)");
    }
    check(found == 5, "pairs out of range found");
  }

  // Acceptance against a full recount on random patterns of weight 1 to 6,
  // with 0 to 3 wrong parity bits
  {
    int same = 0;
    const int words = 24;
    for (int n = 0; n < words; ++n) {
      const Background b = coset_background(60);
      Pattern p;
      p.pos = random_positions(rng, 1 + n % 6);
      for (size_t i = 0; i < p.pos.size(); ++i) p.mag.push_back(1 + static_cast<int>(rng() % 80));
      add_parity(rng, p, n % 4 == 3 ? 1 : 0, n % 4);
      const std::vector<int> llr = word_llr(b, p);
      azr::outer_decode(llr.data(), g_bias, g_limit, r);
      same += acceptance_matches(llr, r);
    }
    check(same == words, "acceptance by U equals a full recount");
  }

  test_weak_triple(rng);
  test_weight5_codeword();
  test_wrong_codeword();
  std::printf("corner cases: %.2f s\n", seconds_since(t0));
}

// ============================================================================
// Wrong parity bits beyond SUPPORT_LIMIT
// ============================================================================

struct Example {
  const char      *name;
  std::vector<int> info;      // wrong information bits, ascending
  std::vector<int> parity;    // wrong LDPC parity bits
  std::vector<int> checks;    // checks of the information bits, in order
  std::vector<int> shared;    // check of each parity bit shared with an information bit, or -1
  int              u;         // |U|
  int              left;      // checks left by the closed form
  int              bch;
};

const Example kExamples[] = {
    {"weight one, seven parity bits on other checks",
     {20504},
     {33419, 33709, 34568, 34760, 34823, 36665, 36823},
     {709, 1933, 2787, 3666},
     {-1, -1, -1, -1, -1, -1, -1},
     32, 28, 2},
    {"weight zero, seven parity bits",
     {},
     {33780, 34079, 34725, 35128, 35375, 36030, 36751},
     {},
     {-1, -1, -1, -1, -1, -1, -1},
     28, 28, 1},
    {"weight two, every check shared",
     {9091, 11084},
     {35191, 36129, 35803, 33119, 34987, 35717, 36106, 34810},
     {325, 1003, 1712, 2677, 282, 1062, 2468, 3113},
     {325, 1003, 1712, 2677, 282, 1062, 2468, 3113},
     24, 32, 2},
};

// Checks an example's placement: the listed checks of its information bits,
// and for every parity bit the one check it shares with them, or none
bool example_placed(const Example &e) {
  std::vector<int> info_checks;
  for (int v : e.info) {
    int checks[4];
    azr::ldpc_position_checks(v, checks);
    info_checks.insert(info_checks.end(), checks, checks + 4);
  }
  bool ok = info_checks == e.checks;
  for (size_t i = 0; i < e.parity.size(); ++i) {
    int checks[4];
    azr::ldpc_position_checks(e.parity[i], checks);
    int common = 0;
    int which  = -1;
    for (int c : checks) {
      if (std::find(info_checks.begin(), info_checks.end(), c) == info_checks.end()) continue;
      ++common;
      which = c;
    }
    ok = ok && e.parity[i] >= kK && (e.shared[i] < 0 ? common == 0 : common == 1 && which == e.shared[i]);
  }
  return ok;
}

void test_examples() {
  auto t0 = std::chrono::steady_clock::now();
  for (const Example &e : kExamples) {
    char what[160];
    std::snprintf(what, sizeof(what), "%s: positions on the stated checks", e.name);
    check(example_placed(e), what);

    // Outer decoder alone, wrong information bits weak and strong, at
    // CHECK_LIMIT 0 and its reset value
    const Background b = coset_background(100);
    int right = 0;
    int runs  = 0;
    for (int magnitude : {1, 12, 60, 127}) {
      for (int limit : {0, g_limit}) {
        Pattern p;
        p.pos = e.info;
        p.pos.insert(p.pos.end(), e.parity.begin(), e.parity.end());
        p.mag.assign(p.pos.size(), magnitude);
        const std::vector<int> llr = word_llr(b, p);
        OuterResult r;
        azr::outer_decode(llr.data(), g_bias, limit, r);
        const azr::OuterCandidate *c = applied_candidate(r);
        const bool ok = r.unsatisfied == e.u && (e.bch != 1 || (r.s1 == 0 && r.s3 == 0)) && r.bch == e.bch &&
                        applied(r) == e.info && c && c->trial == azr::kPairTrial && c->unsatisfied == e.left &&
                        c->explained && r.explained && !r.standin && acceptance_matches(llr, r, limit);
        ++runs;
        right += ok;
        if (!ok)
          std::printf("miss  %s, |LLR| %d, CHECK_LIMIT %d: |U| %d, BCH %d, %d corrected\n", e.name, magnitude, limit,
                      r.unsatisfied, r.bch, r.count);
      }
    }
    std::printf("example %s: |U| %d, closed form leaves %d, BCH %d expected, %d of %d outer decodings right\n", e.name,
                e.u, e.left, e.bch, right, runs);
    std::snprintf(what, sizeof(what), "%s: outer decoder gives BCH %d with the explained closed form", e.name, e.bch);
    check(right == runs, what);

    // Whole model: LDPC register 0x00001921 (NORM 1, CAP_FIRST 2, GI_LIMIT 1),
    // ADAPT at reset, LLR mode 2, the positions written inverted at 24 dB
    std::vector<int> inverted = e.info;
    inverted.insert(inverted.end(), e.parity.begin(), e.parity.end());
    const std::vector<Background> sectors = channel_sectors(24.0, 0x00001921u, g_bias, 2, 41, inverted);
    for (size_t n = 0; n < sectors.size(); ++n) {
      const Background &s = sectors[n];
      const bool data = std::equal(s.data.begin(), s.data.end(), s.cw.begin());
      std::printf("example %s, sector %zu at 24 dB: OUT %d RSN %d BCH %d GI %d ITERS %d CORR", e.name, n, s.out, s.rsn,
                  s.bch, s.gi, s.iters);
      for (int q : s.corr) std::printf(" %d", q);
      std::printf("%s, information word %s\n", s.converged ? ", converged" : "", data ? "right" : "wrong");
      std::snprintf(what, sizeof(what), "%s: whole model leaves with OUT 1, BCH %d, the wrong bits in CORR", e.name,
                    e.bch);
      check(!s.converged && s.out == 1 && s.bch == e.bch && s.corr == e.info && data, what);
    }
  }
  std::printf("examples: %.2f s\n", seconds_since(t0));
}

// ============================================================================
// Trials supported by wrong parity bits
// ============================================================================

// Two wrong information bits whose closed form is right, and wrong LDPC
// parity bits on three checks of every position of a weight-3 trial with the
// same syndromes. The closed form leaves more than SUPPORT_LIMIT checks and
// the trial at most that many, so the trial is applied unless the closed
// form is explained.
struct Displacing {
  std::vector<int> info;     // ascending
  std::vector<int> parity;
  std::vector<int> trial;    // ascending
};

const Displacing kDisplacing[] = {
    {{22825, 22999}, {33106, 33375, 34034, 34437, 34971, 35237, 37070}, {2998, 18974, 28532}},
    {{5043, 25932}, {33118, 33663, 34136, 35120, 36526, 36905, 36920}, {2541, 23093, 30294}},
    {{760, 8737}, {33026, 33550, 34276, 35005, 35604, 36840, 36956}, {4932, 21398, 25423}},
    {{2314, 3143}, {33050, 33162, 33264, 33908, 34489, 35487, 35555}, {4601, 15021, 17544}},
};

// Checks that an odd number of the positions touch, ascending
std::vector<int> odd_checks(const std::vector<int> &positions) { return left_after({}, positions); }

void test_displacing() {
  auto t0 = std::chrono::steady_clock::now();
  constexpr int kTrialMagnitude = 57;
  for (size_t n = 0; n < sizeof(kDisplacing) / sizeof(kDisplacing[0]); ++n) {
    const Displacing &d = kDisplacing[n];
    char what[160];

    // Placement from the code tables
    std::vector<int> five = d.info;
    five.insert(five.end(), d.trial.begin(), d.trial.end());
    int s1 = 0;
    int s3 = 0;
    syndromes_of(five, s1, s3);
    std::vector<int> wrong = d.info;
    wrong.insert(wrong.end(), d.parity.begin(), d.parity.end());
    const std::vector<int> u = odd_checks(wrong);
    bool three = true;
    for (int v : d.trial) {
      int in_u = 0;
      for (int row : code().checks[v]) in_u += std::binary_search(u.begin(), u.end(), row);
      three = three && in_u == 3;
    }
    const std::vector<int> closed_left = odd_checks(d.parity);
    std::vector<int> all = wrong;
    all.insert(all.end(), d.trial.begin(), d.trial.end());
    const int trial_left = static_cast<int>(odd_checks(all).size());
    std::printf("displacing sector %zu: information %d %d, %zu parity bits, trial %d %d %d: |U| %zu, closed form "
                "leaves %zu, trial leaves %d\n",
                n + 1, d.info[0], d.info[1], d.parity.size(), d.trial[0], d.trial[1], d.trial[2], u.size(),
                closed_left.size(), trial_left);
    std::snprintf(what, sizeof(what), "displacing sector %zu: placement", n + 1);
    check(s1 == 0 && s3 == 0 && three && static_cast<int>(closed_left.size()) > azr::kSupportLimit &&
              trial_left <= azr::kSupportLimit && explain(closed_left).explained,
          what);

    // Outer decoder alone, the trial's positions the least reliable
    const Background b = coset_background(100);
    int old_trial = 0;
    int right     = 0;
    int runs      = 0;
    for (int magnitude : {1, 12, 60, 127}) {
      for (int limit : {0, g_limit}) {
        Pattern p;
        p.pos = wrong;
        for (size_t i = 0; i < wrong.size(); ++i) p.mag.push_back(i < d.info.size() ? magnitude : 20);
        Background weak = b;
        for (int v : d.trial) weak.mag[v] = kTrialMagnitude;
        const std::vector<int> llr = word_llr(weak, p);
        OuterResult r;
        azr::outer_decode(llr.data(), g_bias, limit, r);
        bool listed = true;
        for (int v : d.trial) listed = listed && std::count(r.list, r.list + azr::kListSize, v) == 1;
        const std::vector<Verdict> verdicts = recount(hard_word(llr), r, limit);
        const bool before = applied_by(verdicts, &Verdict::accepted_old) == d.trial;
        const bool ok = listed && r.bch == 2 && applied(r) == d.info && r.explained && !r.standin &&
                        acceptance_matches(llr, r, limit);
        ++runs;
        old_trial += listed && before;
        right += ok;
        if (!ok || !before)
          std::printf("miss  displacing sector %zu, |LLR| %d, CHECK_LIMIT %d: trial listed %d, applied without "
                      "explained closed forms %s, BCH %d, %d corrected\n",
                      n + 1, magnitude, limit, listed, before ? "trial" : "other", r.bch, r.count);
      }
    }
    std::printf("displacing sector %zu: trial applied without explained closed forms in %d of %d, closed form "
                "applied in %d of %d\n",
                n + 1, old_trial, runs, right, runs);
    std::snprintf(what, sizeof(what), "displacing sector %zu: trial applied without explained closed forms", n + 1);
    check(old_trial == runs, what);
    std::snprintf(what, sizeof(what), "displacing sector %zu: explained closed form applied", n + 1);
    check(right == runs, what);

    // Whole model, as the examples run it
    const std::vector<Background> sectors = channel_sectors(24.0, 0x00001921u, g_bias, 2, 41, wrong);
    for (size_t k = 0; k < sectors.size(); ++k) {
      const Background &s = sectors[k];
      const bool data = std::equal(s.data.begin(), s.data.end(), s.cw.begin());
      const std::vector<int> list = background_list(s);
      int listed = 0;
      for (int v : d.trial) listed += std::count(list.begin(), list.end(), v) == 1;
      std::printf("displacing sector %zu, sector %zu at 24 dB: OUT %d RSN %d BCH %d GI %d ITERS %d CORR", n + 1, k,
                  s.out, s.rsn, s.bch, s.gi, s.iters);
      for (int q : s.corr) std::printf(" %d", q);
      std::printf("%s, information word %s, %d trial positions in the list\n", s.converged ? ", converged" : "",
                  data ? "right" : "wrong", listed);
      std::snprintf(what, sizeof(what), "displacing sector %zu: whole model leaves with OUT 1, BCH 2, the wrong bits "
                    "in CORR", n + 1);
      check(!s.converged && s.out == 1 && s.bch == 2 && s.corr == d.info && data, what);
    }
  }
  std::printf("displacing sectors: %.2f s\n", seconds_since(t0));
}

// ============================================================================
// Wrong parity bits that cancel checks of one another
// ============================================================================

// Order and block columns as Section 5.7 states them: kOrder holds every
// parity block column once, neighbours (the last and the first included)
// share no block row, and positions of one block column share no check.
void test_explanation_rule() {
  std::vector<int> sorted(kOrder, kOrder + 16);
  std::sort(sorted.begin(), sorted.end());
  bool permutation = true;
  for (int k = 0; k < kBlocks; ++k) permutation = permutation && sorted[k] == kFirstBlock + k;
  check(permutation, "explanation order holds every parity block column once");

  bool apart = true;
  for (int j = 0; j < 16; ++j) {
    std::set<int> rows;
    for (int block : {kOrder[j], kOrder[(j + 1) % 16]})
      for (int i = 0; i < azr::kZ; ++i)
        for (int row : code().checks[azr::kZ * block + i]) rows.insert(row / azr::kZ);
    apart = apart && rows.size() == 8;
  }
  check(apart, "neighbours in the explanation order share no block row");

  bool disjoint = true;
  for (int block = kFirstBlock; block < kFirstBlock + kBlocks; ++block) {
    std::set<int> rows;
    for (int i = 0; i < azr::kZ; ++i)
      for (int row : code().checks[azr::kZ * block + i]) disjoint = disjoint && rows.insert(row).second;
  }
  check(disjoint, "positions of one parity block column share no check");

  // The model's constants against the text
  check(std::equal(kOrder, kOrder + 16, azr::kExplainOrder) && azr::kExplainPasses == kPasses,
        "model's explanation order and passes equal Section 5.7");

  // Empty left set
  check(explain({}).explained && explain({}).flipped.empty(), "empty left set explained without flips");
}

// A right closed form of weight two with wrong LDPC parity bits that cancel
// checks of one another. Where a weight-3 trial with the pair's syndromes is
// given, the parity bits support it, it heads the list at |LLR| 1 and ranks
// ahead of the pair at |LLR| 100 or 127. The chains hold a parity bit whose
// three other checks are cancelled by bits that are themselves cancelled,
// each level in a block column later in the order than the one above it, so
// the root flips one pass after its children. Where the passes empty R the
// pair must be applied. Where they do not, Section 5.7 applies a passing
// trial, or the closed form when nothing passes, which is a limit of the rule.
struct Mend {
  const char      *name;
  std::vector<int> info;       // ascending
  std::vector<int> parity;
  std::vector<int> trial;      // ascending, or none
  int              last_pass;  // pass of the last flip, 0 where three passes leave R nonempty
  bool             earlier;    // explained by the earlier check-by-check rule
};

const Mend kMends[] = {
    {"three checks of one bit cancelled, reached in pass 2",
     {12136, 13862}, {33079, 33210, 33559, 35608, 35749, 36979, 37075}, {2726, 3970, 13075}, 2, false},
    {"defect sector, three checks of one bit cancelled",
     {17409, 19068}, {33110, 34067, 34370, 34583, 34691, 35822, 36333, 36998}, {6681, 26760, 27064}, 1, false},
    {"three checks of one bit cancelled, nine parity bits",
     {5043, 25932}, {33663, 34136, 34634, 35120, 35398, 36394, 36526, 36905, 36920}, {2541, 23093, 30294}, 2, false},
    {"two checks of one bit cancelled",
     {760, 8737}, {33026, 33550, 33799, 34276, 35005, 36033, 36840, 36956}, {4932, 21398, 25423}, 1, true},
    {"two checks of one bit cancelled, reached in pass 2",
     {2314, 3143}, {33050, 33264, 33642, 33908, 34489, 34613, 35555, 36877}, {4601, 15021, 17544}, 2, true},
    {"chain of three levels, root reached in pass 3",
     {1000, 20000}, {33621, 34611, 34880, 35282, 35297, 35408, 35445, 35494, 36266, 36725}, {}, 3, false},
    {"chain of four levels, root due in pass 4",
     {1000, 20000},
     {33143, 33286, 33364, 33460, 33665, 33743, 33883, 33912, 33941, 33955, 33958,
      34036, 34119, 34514, 35386, 35637, 35639, 35890, 36066, 36297, 36744, 37044},
     {}, 0, false},
};

// Fewest checks of a wrong parity bit in R before the passes, the bit's
// other checks being cancelled by further wrong parity bits
int least_in_r(const std::vector<int> &parity) {
  const std::vector<int> r = odd_checks(parity);
  int least = 4;
  for (int v : parity) {
    int in = 0;
    for (int row : code().checks[v]) in += std::binary_search(r.begin(), r.end(), row);
    least = std::min(least, in);
  }
  return least;
}

void test_mends() {
  auto t0 = std::chrono::steady_clock::now();
  for (const Mend &m : kMends) {
    char what[200];

    // Placement from the code tables
    std::vector<int> five = m.info;
    five.insert(five.end(), m.trial.begin(), m.trial.end());
    int s1 = 0;
    int s3 = 0;
    syndromes_of(five, s1, s3);
    std::vector<int> wrong = m.info;
    wrong.insert(wrong.end(), m.parity.begin(), m.parity.end());
    const std::vector<int> u = odd_checks(wrong);
    bool three = true;
    for (int v : m.trial) {
      int in_u = 0;
      for (int row : code().checks[v]) in_u += std::binary_search(u.begin(), u.end(), row);
      three = three && in_u >= azr::kSupportChecks;
    }
    const std::vector<int> closed_left = odd_checks(m.parity);
    std::vector<int> all = wrong;
    all.insert(all.end(), m.trial.begin(), m.trial.end());
    const int trial_left = static_cast<int>(odd_checks(all).size());
    const Explanation e = explain(closed_left);
    const bool earlier = explained_check_by_check(closed_left);
    const int last = e.pass.empty() ? 0 : e.pass.back();
    const bool has_trial = !m.trial.empty();
    std::printf("%s: pair %d %d, %zu parity bits (fewest %d of a bit's checks in R)", m.name, m.info[0], m.info[1],
                m.parity.size(), least_in_r(m.parity));
    if (has_trial) std::printf(", trial %d %d %d leaves %d", m.trial[0], m.trial[1], m.trial[2], trial_left);
    std::printf(": |U| %zu, closed form leaves %zu; %zu flips, last in pass %d, %zu checks left%s\n", u.size(),
                closed_left.size(), e.flipped.size(), last, e.rest.size(),
                earlier ? ", explained by the earlier rule" : "");
    std::snprintf(what, sizeof(what), "%s: placement", m.name);
    check((!has_trial || (s1 == 0 && s3 == 0 && three && trial_left <= azr::kSupportLimit)) &&
              static_cast<int>(closed_left.size()) > g_limit && earlier == m.earlier &&
              (m.last_pass ? e.explained && last == m.last_pass : !e.explained && explain(closed_left, 4).explained),
          what);

    // Outer decoder alone
    const Background b = coset_background(100);
    int right = 0;
    int trial = 0;
    int runs  = 0;
    for (int magnitude : {100, 127}) {
      for (int limit : {0, g_limit}) {
        Background weak = b;
        for (int v : m.trial) weak.mag[v] = 1;
        Pattern p;
        p.pos = wrong;
        for (size_t i = 0; i < wrong.size(); ++i) p.mag.push_back(i < m.info.size() ? magnitude : 20);
        const std::vector<int> llr = word_llr(weak, p);
        OuterResult r;
        azr::outer_decode(llr.data(), g_bias, limit, r);
        const std::vector<Verdict> verdicts = recount(hard_word(llr), r, limit);
        const std::vector<int> by_recount = applied_by(verdicts, &Verdict::accepted);
        const bool first = !has_trial || (!r.ranked.empty() && cand_positions(r, 0) == m.trial &&
                                          applied_by(verdicts, &Verdict::accepted_old) == m.trial);
        bool outcome = applied(r) == m.info && r.explained;
        if (!m.last_pass && has_trial) outcome = applied(r) == m.trial && !r.explained;
        if (!m.last_pass && !has_trial) outcome = applied(r) == m.info && !r.explained && r.standin;
        const bool ok = first && acceptance_matches(llr, r, limit) && applied(r) == by_recount && r.bch == 2 && outcome;
        ++runs;
        right += ok;
        trial += applied(r) == m.trial;
        if (!ok)
          std::printf("miss  %s, pair |LLR| %d, CHECK_LIMIT %d: trial first %d, BCH %d, %d corrected\n", m.name,
                      magnitude, limit, first, r.bch, r.count);
      }
    }
    if (m.last_pass) {
      std::printf("%s: explained pair applied in %d of %d outer decodings\n", m.name, right, runs);
      std::snprintf(what, sizeof(what), "%s: explained closed form applied%s", m.name,
                    has_trial ? " ahead of the trial" : "");
      check(right == runs, what);
    } else if (has_trial) {
      std::printf("LIMIT OF THE RULE  %s: three passes leave %zu checks of the right pair %d %d, trial %d %d %d "
                  "applied in %d of %d outer decodings, sector leaves with five wrong information bits\n",
                  m.name, e.rest.size(), m.info[0], m.info[1], m.trial[0], m.trial[1], m.trial[2], trial, runs);
      std::snprintf(what, sizeof(what), "%s: unexplained closed form, trial applied as specified", m.name);
      check(right == runs, what);
      continue;
    } else {
      std::printf("LIMIT OF THE RULE  %s: three passes leave %zu checks of the right pair %d %d (a fourth pass "
                  "empties R), the pair is applied only because no candidate passes the LDPC test, in %d of %d "
                  "outer decodings; a trial passing the test would be applied ahead of it\n",
                  m.name, e.rest.size(), m.info[0], m.info[1], right, runs);
      std::snprintf(what, sizeof(what), "%s: unexplained closed form applied as the stand-in, as specified", m.name);
      check(right == runs, what);
    }

    // Whole model, as the examples run it
    const std::vector<Background> sectors = channel_sectors(24.0, 0x00001921u, g_bias, 2, 41, wrong);
    for (size_t k = 0; k < sectors.size(); ++k) {
      const Background &s = sectors[k];
      const bool data = std::equal(s.data.begin(), s.data.end(), s.cw.begin());
      std::printf("%s, sector %zu at 24 dB: OUT %d RSN %d BCH %d GI %d ITERS %d CORR", m.name, k, s.out, s.rsn, s.bch,
                  s.gi, s.iters);
      for (int q : s.corr) std::printf(" %d", q);
      std::printf("%s, information word %s\n", s.converged ? ", converged" : "", data ? "right" : "wrong");
      std::snprintf(what, sizeof(what), "%s: whole model leaves with OUT 1, BCH 2, the wrong bits in CORR", m.name);
      check(!s.converged && s.out == 1 && s.bch == 2 && s.corr == m.info && data, what);
    }
  }
  std::printf("wrong parity bits cancelling one another: %.2f s\n", seconds_since(t0));
}

// ============================================================================
// Check limit over unconverged sectors
// ============================================================================

struct OperatingPoint {
  double   snr        = 14.79;
  double   density    = 1.75;
  double   llr_units  = 4.0;
  uint32_t ldpc       = 0x8986;
  int      sectors    = 1000;    // unconverged after the first global iteration, at least
  int      gi         = 2;       // global iterations whose unconverged states are measured
  int      threads    = 2;
  uint64_t seed       = 1;
  bool     foreign    = false;   // registers of another channel's front end
  bool     early_only = false;   // only the Le_det and one-iteration states, of `sectors` sectors
};

constexpr int kLimitMax    = 255;   // CHECK_LIMIT is 8 bits
// The reset value of CHECK_LIMIT stays this many checks, those of one more
// wrongly flipped bit, below the least count at which a false trial was
// admitted
constexpr int kLimitMargin = 4;

// LDPC tests measured: the specified one (count within the limit or every
// position supported) and each of its two tests alone. Under every one the
// closed form is applied when no candidate passes.
enum Rule { kSpecified, kCountAlone, kSupportAlone, kRules };

// States a sector can hand to the outer decoder: the end of a global
// iteration, Le_det alone (retired before its first end pass) and the end of
// a first run cut after one iteration
enum StateKind { kGlobal, kDetOnly, kOneIteration, kKinds };
const char *const kKindName[kKinds] = {"global iteration", "Le_det alone", "first run cut after one iteration"};

struct LimitCandidate {
  int  unsatisfied = 0;
  bool supported   = false;
  bool closed      = false;   // empty, single or pair
  bool right       = false;
  bool explained   = false;   // closed form explained by parity
};

bool passes(const LimitCandidate &c, int rule, int limit) {
  const bool by_support = c.supported && c.unsatisfied <= azr::kSupportLimit;
  if (rule == kCountAlone) return c.unsatisfied <= limit;
  if (rule == kSupportAlone) return by_support;
  return c.unsatisfied <= limit || by_support;
}

// One unconverged state of a sector, as the outer decoder sees it
struct LimitSample {
  int info_errors   = 0;
  int parity_errors = 0;
  int unsatisfied   = 0;    // |U|
  int correct       = -1;   // index in cands of the right correction
  std::vector<LimitCandidate> cands;   // candidates zeroing both syndromes, rank order
};

// Index of the applied candidate, -1 for none. An explained closed form is
// applied ahead of every trial unless the rule before it is asked for.
int chosen(const LimitSample &sample, int rule, int limit, bool before_explained = false) {
  for (size_t i = 0; i < sample.cands.size() && !before_explained; ++i)
    if (sample.cands[i].closed && sample.cands[i].explained) return static_cast<int>(i);
  int closed = -1;
  for (size_t i = 0; i < sample.cands.size(); ++i) {
    if (passes(sample.cands[i], rule, limit)) return static_cast<int>(i);
    if (sample.cands[i].closed) closed = static_cast<int>(i);
  }
  return closed;
}

struct LimitTally {
  long sectors     = 0;   // sectors decoded
  long unconverged = 0;   // unconverged after the first global iteration
  long states      = 0;   // unconverged states
  long correctable = 0;   // states whose right correction is a candidate
  long with_cands  = 0;   // states with a candidate zeroing both syndromes
  double u_sum     = 0;   // sum of |U| over the states
  long by_gi[azr::kGiMax][2] = {};   // states and correctable states per global iteration
  long rejected[kRules][kLimitMax + 1]     = {};
  long false_closed[kRules][kLimitMax + 1] = {};   // false closed form applied
  long false_trial[kRules][kLimitMax + 1]  = {};   // false trial applied
  long right[kRules][kLimitMax + 1]        = {};
  long false_supported = 0;       // states with a supported false trial
  long explained       = 0;       // states settled by an explained closed form
  long explained_right = 0;       // of them, with the right correction
  long set_aside       = 0;       // right trial set aside for it at the CHECK_LIMIT reset value
  long recount_agree   = 0;       // states whose acceptance flags equal the recount
  std::vector<int> false_least;   // least unsatisfied count of an unsupported false trial per state

  void add(const LimitTally &p) {
    sectors += p.sectors;
    unconverged += p.unconverged;
    states += p.states;
    correctable += p.correctable;
    with_cands += p.with_cands;
    u_sum += p.u_sum;
    for (int g = 0; g < azr::kGiMax; ++g)
      for (int k = 0; k < 2; ++k) by_gi[g][k] += p.by_gi[g][k];
    for (int rule = 0; rule < kRules; ++rule) {
      for (int l = 0; l <= kLimitMax; ++l) {
        rejected[rule][l] += p.rejected[rule][l];
        false_closed[rule][l] += p.false_closed[rule][l];
        false_trial[rule][l] += p.false_trial[rule][l];
        right[rule][l] += p.right[rule][l];
      }
    }
    false_supported += p.false_supported;
    explained += p.explained;
    explained_right += p.explained_right;
    set_aside += p.set_aside;
    recount_agree += p.recount_agree;
    false_least.insert(false_least.end(), p.false_least.begin(), p.false_least.end());
  }
};

uint32_t reg_byte(int v, int lane) { return (static_cast<uint32_t>(v) & 0xFFu) << (8 * lane); }

// Registers as the testbench programs them for one channel's front end
void program(azr::Config &cfg, const azr_eq_design &d, uint32_t ldpc) {
  azr::config_reset(cfg, false);
  azr::config_write(cfg, 0x020, reg_byte(d.fir[0], 0) | reg_byte(d.fir[1], 1) | reg_byte(d.fir[2], 2) | reg_byte(d.fir[3], 3));
  azr::config_write(cfg, 0x024, reg_byte(d.fir[4], 0) | reg_byte(d.fir[5], 1) | reg_byte(d.fir[6], 2) | reg_byte(d.fir[7], 3));
  azr::config_write(cfg, 0x028, reg_byte(d.fir[8], 0) | reg_byte(d.fir[9], 1));
  azr::config_write(cfg, 0x030, reg_byte(d.target[0], 0) | reg_byte(d.target[1], 1) | reg_byte(d.target[2], 2));
  for (int p = 0; p < 8; ++p)
    azr::config_write(cfg, 0x040 + 4 * p, reg_byte(d.np_a1[p], 0) | reg_byte(d.np_a2[p], 1) |
                                               reg_byte(d.np_weight[p], 2) | reg_byte(d.np_offset[p], 3));
  azr::config_write(cfg, 0x060, ldpc);
}

void tally(LimitTally &t, const LimitSample &sample, int kind, int g) {
  const auto shown = [&](const char *what, const LimitCandidate &c) {
    std::printf("miss  check limit, %s", kKindName[kind]);
    if (kind == kGlobal) std::printf(" %d", g + 1);
    std::printf(": %s with %d unsatisfied checks%s, |U| %d, %d information and %d parity bits wrong\n", what,
                c.unsatisfied, c.supported ? ", supported" : ", unsupported", sample.unsatisfied, sample.info_errors,
                sample.parity_errors);
  };
  const int applied_now = chosen(sample, kSpecified, g_limit);
  if (sample.correct >= 0 && applied_now != sample.correct)
    shown("right correction not applied", sample.cands[sample.correct]);
  if (applied_now >= 0 && !sample.cands[applied_now].right && !sample.cands[applied_now].closed)
    shown("false trial admitted", sample.cands[applied_now]);

  ++t.states;
  ++t.by_gi[g][0];
  t.u_sum += sample.unsatisfied;
  t.with_cands += !sample.cands.empty();
  if (sample.correct >= 0) ++t.correctable;
  if (sample.correct >= 0) ++t.by_gi[g][1];
  int  least     = 1 << 30;
  bool supported = false;
  for (const auto &c : sample.cands) {
    if (c.right || c.closed) continue;
    if (c.supported) supported = true;
    else least = std::min(least, c.unsatisfied);
  }
  t.false_least.push_back(least);
  t.false_supported += supported;
  const int settled = chosen(sample, kSpecified, g_limit);
  const int before  = chosen(sample, kSpecified, g_limit, true);
  t.explained += settled >= 0 && sample.cands[settled].explained;
  t.explained_right += settled >= 0 && sample.cands[settled].explained && sample.cands[settled].right;
  if (sample.correct >= 0 && before == sample.correct && settled != sample.correct) {
    ++t.set_aside;
    shown("right correction set aside for an explained closed form", sample.cands[sample.correct]);
  }
  for (int rule = 0; rule < kRules; ++rule) {
    for (int limit = 0; limit <= kLimitMax; ++limit) {
      const int k = chosen(sample, rule, limit);
      if (sample.correct >= 0 && k != sample.correct) ++t.rejected[rule][limit];
      if (k < 0) continue;
      const LimitCandidate &c = sample.cands[k];
      ++(c.right ? t.right : c.closed ? t.false_closed : t.false_trial)[rule][limit];
    }
  }
}

// Outer decoding of one state, its candidates sorted out against the codeword
void measure(LimitTally &t, const int *llr, const std::vector<uint8_t> &cw, const azr::Config &cfg, int kind, int g) {
  LimitSample sample;
  std::vector<int> errors;
  for (int v = 0; v < kN; ++v) {
    if (azr::hard(llr[v]) == cw[v]) continue;
    if (v < kK) errors.push_back(v);
    else ++sample.parity_errors;
  }
  sample.info_errors = static_cast<int>(errors.size());
  OuterResult r;
  azr::outer_decode(llr, cfg.bch_bias, cfg.check_limit, r);
  sample.unsatisfied = r.unsatisfied;

  // Counts and flags from the recount, in the decoder's rank order
  std::vector<uint8_t> word(kN);
  for (int v = 0; v < kN; ++v) word[v] = static_cast<uint8_t>(azr::hard(llr[v]));
  const std::vector<Verdict> verdicts = recount(word, r, cfg.check_limit);
  t.recount_agree += same_verdicts(verdicts, r);
  for (const Verdict &v : verdicts) {
    if (!v.zero) continue;
    // A pair found by a trial as well is taken first as the pair, which
    // ranks ahead of the trial at an equal score
    const bool right = v.pos == errors;
    if (right && sample.correct < 0) sample.correct = static_cast<int>(sample.cands.size());
    sample.cands.push_back({v.left, v.supported, v.closed, right, v.explained});
  }
  tally(t, sample, kind, g);
}

// Sectors through the channel and the schedule at the register caps, each
// unconverged run giving one state. Every sector also gives its Le_det and
// one-iteration states, and with early_only those are all it gives.
void limit_worker(const OperatingPoint &op, int worker, int share, LimitTally *t) {
  azr_channel_cfg ch_cfg;
  ch_cfg.snr_db       = op.snr;
  ch_cfg.user_density = op.density;
  ch_cfg.llr_units    = op.llr_units;
  ch_cfg.seed         = op.seed * 1000003ull + static_cast<uint64_t>(worker);
  azr::Config cfg;
  const int block = 32;   // sectors per channel, whose set-up takes about a second
  std::vector<std::vector<uint8_t>> cws(block);
  std::vector<uint8_t> erased(kN, 0);
  std::vector<int> la(kN);
  std::vector<int> le_det(kN);
  std::vector<int> llr(kN);
  azr::LdpcResult run;
  LimitTally &global = t[kGlobal];
  // Bounded, so an operating point where nearly every sector converges at
  // once ends with too few sectors rather than running on
  const long most = op.early_only ? share : 10L * share + block;
  const auto more = [&] { return (op.early_only ? global.sectors : global.unconverged) < share && global.sectors < most; };
  while (more()) {
    azr_channel part(ch_cfg);
    ch_cfg.seed += static_cast<uint64_t>(op.threads);
    // A foreign front end keeps the registers of the worker's first channel,
    // so its sectors are read with a mismatched equalizer and NP filters
    if (!op.foreign || global.sectors == 0) program(cfg, part.design(), op.ldpc);
    std::vector<long> first(block);
    part.append_random(768);
    for (int s = 0; s < block; ++s) {
      part.sector_codeword(cws[s]);
      first[s] = static_cast<long>(part.bits());
      part.append_bits(cws[s].data(), kN);
    }
    part.append_random(128);
    std::vector<int8_t> adc;
    part.render(adc);
    azr::Equalizer eq;
    eq.reset();
    std::vector<int> y(adc.size());
    for (size_t k = 0; k < adc.size(); ++k) y[k] = eq.step(cfg, adc[k]);

    for (int s = 0; s < block && more(); ++s) {
      ++global.sectors;
      const azr::DetectorInput in = {y.data() + first[s], erased.data(), la.data()};
      std::fill(la.begin(), la.end(), 0);
      azr::detect_pass(cfg, in, le_det.data());

      // Retired before any end pass, then after a one-iteration first run
      for (int v = 0; v < kN; ++v) llr[v] = azr::sat(le_det[v], azr::kLlrMax);
      measure(t[kDetOnly], llr.data(), cws[s], cfg, kDetOnly, 0);
      azr::ldpc_decode(le_det.data(), 1, cfg.norm, run, cfg.ldpc_no_early_stop == 0);
      if (!run.converged) {
        for (int v = 0; v < kN; ++v) llr[v] = azr::sat(le_det[v] + run.le_ldpc[v], azr::kLlrMax);
        measure(t[kOneIteration], llr.data(), cws[s], cfg, kOneIteration, 0);
      }
      if (op.early_only) continue;

      const int passes = std::max(1, std::min({cfg.gi_limit, op.gi, azr::kGiMax}));
      for (int g = 0; g < passes; ++g) {
        if (g > 0) azr::detect_pass(cfg, in, le_det.data());
        azr::ldpc_decode(le_det.data(), std::max(1, g == 0 ? cfg.cap_first : cfg.cap_later), cfg.norm, run,
                         cfg.ldpc_no_early_stop == 0);
        if (run.converged) break;
        if (g == 0) ++global.unconverged;
        std::copy(run.le_ldpc.begin(), run.le_ldpc.end(), la.begin());
        for (int v = 0; v < kN; ++v) llr[v] = azr::sat(le_det[v] + run.le_ldpc[v], azr::kLlrMax);
        measure(global, llr.data(), cws[s], cfg, kGlobal, g);
      }
    }
  }
}

// Figures of one kind of state at the CHECK_LIMIT reset value
void print_kind(const LimitTally &t, int kind) {
  std::printf("  %s: %ld states, mean |U| %.0f, %ld with a candidate zeroing both syndromes, %ld with the right "
              "correction among them\n",
              kKindName[kind], t.states, t.states ? t.u_sum / t.states : 0.0, t.with_cands, t.correctable);
  std::printf("    at CHECK_LIMIT %d: specified rule %ld right corrections applied, %ld rejected, %ld false corrections "
              "admitted (%ld closed form, measured only, %ld trial); false trials admitted by the count alone %ld, "
              "by support alone %ld\n",
              g_limit, t.right[kSpecified][g_limit], t.rejected[kSpecified][g_limit],
              t.false_closed[kSpecified][g_limit] + t.false_trial[kSpecified][g_limit],
              t.false_closed[kSpecified][g_limit], t.false_trial[kSpecified][g_limit],
              t.false_trial[kCountAlone][g_limit], t.false_trial[kSupportAlone][g_limit]);
  std::printf("    states with a supported false trial, whatever its count: %ld\n", t.false_supported);
  std::printf("    states settled by an explained closed form: %ld (%ld right), right corrections set aside for one: "
              "%ld, acceptance equal to the recount in %ld\n",
              t.explained, t.explained_right, t.set_aside, t.recount_agree);
}

void test_check_limit(const OperatingPoint &op) {
  auto t0 = std::chrono::steady_clock::now();
  std::vector<LimitTally> parts(op.threads * kKinds);
  std::vector<std::thread> pool;
  for (int w = 0; w < op.threads; ++w) {
    const int share = op.sectors / op.threads + (w < op.sectors % op.threads ? 1 : 0);
    pool.emplace_back(limit_worker, std::cref(op), w, share, &parts[w * kKinds]);
  }
  for (auto &th : pool) th.join();

  LimitTally kinds[kKinds];
  LimitTally all;
  for (int w = 0; w < op.threads; ++w) {
    for (int k = 0; k < kKinds; ++k) {
      kinds[k].add(parts[w * kKinds + k]);
      all.add(parts[w * kKinds + k]);
    }
  }
  const LimitTally &t = kinds[kGlobal];

  // Largest limit at and below which the specified rule admits no false
  // trial in any kind of state
  int safe = -1;
  while (safe < kLimitMax && all.false_trial[kSpecified][safe + 1] == 0) ++safe;
  const int least_false = all.false_least.empty() ? -1 : *std::min_element(all.false_least.begin(), all.false_least.end());

  std::printf("check limit at %.2f dB, density %.2f, llr_units %.1f, LDPC %04x, %s%ld sectors", op.snr, op.density,
              op.llr_units, op.ldpc, op.foreign ? "front end of another channel, " : "", t.sectors);
  if (op.early_only) std::printf(", Le_det and one-iteration states only\n");
  else std::printf(", global iterations 1 to %d, %ld unconverged after the first\n", op.gi, t.unconverged);
  if (!op.early_only) {
    std::printf("  global iteration states: %ld, %ld with the right correction among the candidates; by global "
                "iteration:",
                t.states, t.correctable);
    for (int g = 0; g < azr::kGiMax; ++g)
      if (t.by_gi[g][0]) std::printf(" %d:%ld/%ld", g + 1, t.by_gi[g][0], t.by_gi[g][1]);
    std::printf("\n");
    std::printf("  by CHECK_LIMIT over global iteration states, trials by the specified rule (count within the limit, "
                "or every position supported and at most %d), then by the count alone; false admissions split into "
                "closed form and trial\n",
                azr::kSupportLimit);
    std::printf("  limit   right applied   right rejected   false closed   false trial   |   right applied   right "
                "rejected   false closed   false trial\n");
    for (int l : {0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 14, 16, 20, 24, 32, 48, 64, 128, 255})
      std::printf("  %5d   %13ld   %14ld   %12ld   %11ld   |   %13ld   %14ld   %12ld   %11ld\n", l,
                  t.right[kSpecified][l], t.rejected[kSpecified][l], t.false_closed[kSpecified][l],
                  t.false_trial[kSpecified][l], t.right[kCountAlone][l], t.rejected[kCountAlone][l],
                  t.false_closed[kCountAlone][l], t.false_trial[kCountAlone][l]);
    print_kind(t, kGlobal);
  }
  print_kind(kinds[kDetOnly], kDetOnly);
  print_kind(kinds[kOneIteration], kOneIteration);
  std::printf("  largest limit at which the specified rule admits no false trial: %d (least count of an "
              "unsupported false trial %d)\n",
              safe, least_false);
  std::printf("check limit: %.1f s\n", seconds_since(t0));
  const int bound = std::min(safe + 1, g_false_ahead);
  std::printf("  CHECK_LIMIT reset value %d, least count admitting a false trial %d in these sectors%s, margin %d\n",
              g_limit, bound, g_false_ahead < (1 << 30) ? " and the pattern sweeps" : "", kLimitMargin);
  if (!op.early_only) check(t.unconverged >= op.sectors, "enough unconverged sectors for the check limit");
  else check(t.sectors >= op.sectors, "enough sectors for the Le_det and one-iteration states");
  for (int k = 0; k < kKinds; ++k) {
    if (op.early_only && k == kGlobal) continue;
    char what[160];
    std::snprintf(what, sizeof(what), "%s: states measured", kKindName[k]);
    check(kinds[k].states > 0, what);
    std::snprintf(what, sizeof(what), "%s: no false trial admitted at the CHECK_LIMIT reset value", kKindName[k]);
    check(kinds[k].false_trial[kSpecified][g_limit] == 0, what);
    std::snprintf(what, sizeof(what), "%s: acceptance equals the recount in every state", kKindName[k]);
    check(kinds[k].recount_agree == kinds[k].states, what);
  }
  check(g_limit + kLimitMargin <= bound, "CHECK_LIMIT reset value keeps its margin below the least false trial count");
}

// ============================================================================
// Vectors for the Python check
// ============================================================================

int write_vectors(const char *path) {
  FILE *f = std::fopen(path, "w");
  if (!f) {
    std::printf("cannot write %s\n", path);
    return 1;
  }
  std::mt19937 rng(17);
  auto draw = [&]() { return static_cast<int>(rng() & 0xFFFF); };
  for (int n = 0; n < 4000; ++n) {
    const int a = n < 4 ? n : draw();
    const int b = n < 4 ? 65535 - n : draw();
    std::fprintf(f, "mul %d %d %d\n", a, b, azr::gf_mul(a, b));
  }
  for (int n = 0; n < 2000; ++n) {
    const int x = 1 + static_cast<int>(rng() % kFieldOrder);
    std::fprintf(f, "inv %d %d\nlog %d %d\ntrace %d %d\n", x, azr::gf_inv(x), x, azr::gf_log(x), x,
                 azr::gf_trace(x));
  }

  // Coset word and its syndromes
  int coset_s1 = 0;
  int coset_s3 = 0;
  azr::bch_coset_syndromes(coset_s1, coset_s3);
  std::fprintf(f, "coset %u %d %d\n", azr::kBchCoset, coset_s1, coset_s3);

  // Stored words with 0 to 2 errors: the word's ones, its syndromes, the
  // error positions and the closed-form positions
  for (int n = 0; n < 300; ++n) {
    const std::vector<int> e = random_positions(rng, n % 3);
    std::vector<uint8_t> info(azr::kUserBits, 0);
    for (int j = 0; j < azr::kUserBits; ++j) info[j] = n % 5 == 0 ? 0 : rng() & 1u;
    std::vector<uint8_t> stored(kK);
    azr::bch_encode(info.data(), stored.data());
    for (int p : e) stored[p] ^= 1;
    std::vector<int> word(stored.begin(), stored.end());
    int s1 = 0;
    int s3 = 0;
    azr::bch_syndromes(word.data(), s1, s3);
    int dec[2];
    const int nd = s1 == 0 && s3 == 0 ? 0 : closed_form(s1, s3, dec);
    std::fprintf(f, "word %d %d ", s1, s3);
    for (int j = 0; j < kK; j += 4)
      std::fprintf(f, "%x", (stored[j] << 3) | (stored[j + 1] << 2) | (stored[j + 2] << 1) | stored[j + 3]);
    std::fprintf(f, " %d", static_cast<int>(e.size()));
    for (int p : e) std::fprintf(f, " %d", p);
    std::fprintf(f, " %d", nd);
    for (int i = 0; i < nd; ++i) std::fprintf(f, " %d", dec[i]);
    std::fprintf(f, "\n");
  }

  // Encoder: user and metadata bits in hex, four bits a digit, then the
  // parity with the coset word
  for (int n = 0; n < 3; ++n) {
    std::vector<uint8_t> info(azr::kUserBits);
    for (auto &b : info) b = rng() & 1u;
    std::vector<uint8_t> cw(kK);
    azr::bch_encode(info.data(), cw.data());
    std::fprintf(f, "enc ");
    for (int j = 0; j < azr::kUserBits; j += 4)
      std::fprintf(f, "%x", (info[j] << 3) | (info[j + 1] << 2) | (info[j + 2] << 1) | info[j + 3]);
    uint32_t parity = 0;
    for (int j = azr::kUserBits; j < kK; ++j) parity = (parity << 1) | cw[j];
    std::fprintf(f, " %u\n", parity);
  }
  std::fclose(f);
  return 0;
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  if (argc == 3 && std::strcmp(argv[1], "--vectors") == 0) return write_vectors(argv[2]);
  OperatingPoint op;
  bool limit_only = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : "";
    if (arg == "--limit-only") {
      limit_only = true;
      continue;
    }
    if (arg == "--early-only") {
      op.early_only = true;
      continue;
    }
    if (arg == "--snr") op.snr = std::atof(value);
    else if (arg == "--density") op.density = std::atof(value);
    else if (arg == "--llr-units") op.llr_units = std::atof(value);
    else if (arg == "--ldpc") op.ldpc = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
    else if (arg == "--sectors") op.sectors = std::atoi(value);
    else if (arg == "--foreign") op.foreign = std::atoi(value) != 0;
    else if (arg == "--gi") op.gi = std::max(1, std::atoi(value));
    else if (arg == "--threads") op.threads = std::max(1, std::atoi(value));
    else if (arg == "--seed") op.seed = std::strtoull(value, nullptr, 0);
    else {
      std::printf("unknown argument %s\n", argv[i]);
      return 2;
    }
    ++i;
  }

  std::mt19937 rng(5);
  auto t0 = std::chrono::steady_clock::now();
  azr::Config cfg;
  azr::config_reset(cfg, false);
  g_bias  = cfg.bch_bias;
  g_limit = cfg.check_limit;

  if (!limit_only) {
    test_field(rng);
    test_bm(rng);
    test_corners(rng);
    test_examples();
    test_explanation_rule();
    test_displacing();
    test_mends();

    // Backgrounds: converged at the waterfall, and unconverged after one iteration
    std::vector<Background> bgs = channel_sectors(19.4, 0x00008886u, g_bias, 4, 3);
    const std::vector<Background> early = channel_sectors(21.0, 0x00008816u, g_bias, 8, 9);
    bgs.insert(bgs.end(), early.begin(), early.end());
    test_targets(bgs, rng);
    test_hopeless(bgs, rng);

    // Real sectors decoded by the replay
    test_real("21 dB, CAP_FIRST 1", early);
    test_real("19.4 dB, CAP_FIRST 2", channel_sectors(19.4, 0x00008826u, g_bias, 4, 5));
  }
  test_check_limit(op);

  std::printf("outer decoder test: %.1f s, %d checks, %d failed\n", seconds_since(t0), g_checks, g_failures);
  return g_failures ? 1 : 0;
}
