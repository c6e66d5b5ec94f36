// ============================================================================
// azr_outer_dpi.cpp : outer decoder sectors and model results
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <random>
#include <set>
#include <vector>

#include "azr_m_outer.h"
#include "azr_m_units.h"

namespace {

constexpr int kPositions = 37120;
constexpr int kInfo      = 33024;

std::vector<int> led_of(kPositions), lel_of(kPositions), reported(kPositions);
std::vector<uint8_t> info(azr::kUserBits), codeword(kPositions);
azr::OuterResult result;
int sector_kind = 0;
int decoded_limit = 0;

int element(int position) { return azr::gf_pow_alpha(33023 - position); }

std::vector<int> placed;
std::vector<int> placed_trial;
std::vector<int> unsatisfied_checks;
std::vector<int> wrong_info_bits;
std::vector<int> closed_bits;

bool in_u(int check) { return std::binary_search(unsatisfied_checks.begin(), unsatisfied_checks.end(), check); }

int checks_in_u(int v) {
  int checks[4];
  azr::ldpc_position_checks(v, checks);
  int count = 0;
  for (int c : checks) count += in_u(c);
  return count;
}

// The pattern of weight two or less in range with the syndromes of these
// positions, by a search over the information positions. Returns false when
// there is none.
bool closed_pattern(const std::vector<int> &positions, std::vector<int> &pattern) {
  int s1 = 0, s3 = 0;
  for (int v : positions) {
    s1 ^= element(v);
    s3 ^= azr::gf_cube(element(v));
  }
  pattern.clear();
  if (s1 == 0 && s3 == 0) return true;
  for (int x = 0; x < kInfo; ++x) {
    const int rest = s1 ^ element(x);
    if (rest == 0) {
      if (azr::gf_cube(element(x)) == s3) {
        pattern = {x};
        return true;
      }
      continue;
    }
    const int y = azr::outer_position(rest);
    if (y != azr::kNoPos && y > x && (azr::gf_cube(element(x)) ^ azr::gf_cube(element(y))) == s3) {
      pattern = {x, y};
      return true;
    }
  }
  return false;
}

// Parity positions for two wrong information bits v and w, three on checks
// of each. Two parity positions of v each share exactly one further check
// with one of w, on two different checks, and none of these is a check of v
// or w.
bool linked_parity(int v, int w, std::mt19937 &rng, std::vector<int> &parity, std::vector<int> &links) {
  struct Link {
    int x, p, y, q, check;
  };
  int cv[4], cw[4];
  azr::ldpc_position_checks(v, cv);
  azr::ldpc_position_checks(w, cw);
  auto on_either = [&](int c) { return std::find(cv, cv + 4, c) != cv + 4 || std::find(cw, cw + 4, c) != cw + 4; };

  std::vector<Link> found;
  for (int x = 0; x < 4; ++x) {
    for (int p : azr::ldpc_parity_on_check(cv[x])) {
      for (int y = 0; y < 4; ++y) {
        for (int q : azr::ldpc_parity_on_check(cw[y])) {
          int pc[4], qc[4];
          azr::ldpc_position_checks(p, pc);
          azr::ldpc_position_checks(q, qc);
          int common = 0, check = -1;
          for (int a : pc) {
            for (int b : qc) {
              if (a == b) {
                common++;
                check = a;
              }
            }
          }
          if (p != q && common == 1 && !on_either(check)) found.push_back({x, p, y, q, check});
        }
      }
    }
  }
  std::shuffle(found.begin(), found.end(), rng);

  for (size_t i = 0; i < found.size(); ++i) {
    for (size_t k = i + 1; k < found.size(); ++k) {
      const Link &a = found[i];
      const Link &b = found[k];
      if (a.x == b.x || a.y == b.y || a.p == b.p || a.q == b.q || a.check == b.check) continue;
      int rest_v[2], rest_w[2], nv = 0, nw = 0;
      for (int t = 0; t < 4; ++t) {
        if (t != a.x && t != b.x) rest_v[nv++] = cv[t];
        if (t != a.y && t != b.y) rest_w[nw++] = cw[t];
      }
      const std::vector<int> &on_v = azr::ldpc_parity_on_check(rest_v[rng() % 2u]);
      const std::vector<int> &on_w = azr::ldpc_parity_on_check(rest_w[rng() % 2u]);
      parity = {a.p, b.p, on_v[rng() % on_v.size()], a.q, b.q, on_w[rng() % on_w.size()]};
      links = {a.p, b.p, a.q, b.q};
      return true;
    }
  }
  return false;
}

// Strong channel values with up to 31 weak decoys among the information
// positions, before the wrong bits are set
void strong_values(std::mt19937 &rng, std::vector<int> &r) {
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };
  r.assign(kPositions, 0);
  for (int v = 0; v < kPositions; ++v) r[v] = 16 + pick(112);
  const int decoys = pick(32);
  for (int i = 0; i < decoys; ++i) r[pick(kInfo)] = 2 + pick(12);
}

// Random user bits and their codeword
void random_codeword(std::mt19937 &rng) {
  for (auto &b : info) b = static_cast<uint8_t>(rng() & 1u);
  azr::encode_sector(info.data(), codeword.data());
}

// Signs of the stored word, then the hard decisions and U
void apply_codeword(std::vector<int> &r, std::vector<int> &hd) {
  for (int v = 0; v < kPositions; ++v) {
    if (codeword[v]) r[v] = -r[v];
    hd[v] = azr::hard(r[v]);
  }
  azr::ldpc_unsatisfied_set(hd.data(), unsatisfied_checks);
}

// Three wrong information bits whose syndromes also give an in-range pair
bool draw_triple(std::mt19937 &rng, std::set<int> &wrong, std::vector<int> &wrong_info, std::vector<int> &pair) {
  wrong_info.clear();
  while (wrong_info.size() < 3) {
    const int w = static_cast<int>(rng() % static_cast<unsigned>(kInfo));
    if (wrong.insert(w).second) wrong_info.push_back(w);
  }
  return closed_pattern(wrong_info, pair) && pair.size() == 2;
}

// A parity position on the check, drawn
int parity_on(int check, std::mt19937 &rng) {
  const std::vector<int> &on = azr::ldpc_parity_on_check(check);
  return on[rng() % static_cast<unsigned>(on.size())];
}

// Splits the reported LLRs into detector and LDPC parts, as the sector
// buffer holds them, and runs the model
void split_and_decode(const std::vector<int> &r, std::mt19937 &rng, int bias, int check_limit, int no_ldpc) {
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };
  for (int v = 0; v < kPositions; ++v) {
    int led = azr::sat(r[v] / 2, 63);
    if (pick(3) == 0) led = pick(127) - 63;
    int lel = azr::sat(r[v] - led, 127);
    if (no_ldpc) {
      led = azr::sat(r[v], 63);
      lel = pick(255) - 127;
    }
    led_of[v] = led;
    lel_of[v] = lel;
    reported[v] = no_ldpc ? led : azr::sat(led + lel, 127);
  }
  azr::outer_decode(reported.data(), bias, check_limit, result);
  decoded_limit = check_limit;
}

// Displaced sector: a valid codeword with the wrong bits added by
// azr_outer_place inverted at weak magnitudes, and the trial positions
// added by azr_outer_place_trial right at |LLR| 1, so they head the list.
// Returns 1 when the model ranks a trial's candidate holding exactly the
// trial positions with both syndromes zero, support and at most
// SUPPORT_LIMIT checks left, and the closed form holding exactly the wrong
// information bits, explained and with more than SUPPORT_LIMIT left unless
// any_left is set. With by_limit set, a trial's candidate that leaves at
// most check_limit checks passes without support. Returns 2 when the trial
// ranks ahead of the closed form.
int displaced_sector(int seed, int bias, int check_limit, bool any_left, bool by_limit) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  random_codeword(rng);
  sector_kind = 22;

  std::vector<int> r;
  std::vector<int> hd(kPositions);
  strong_values(rng, r);
  for (int v : placed) r[v] = -1 - pick(14);
  for (int v : placed_trial) r[v] = 1;
  apply_codeword(r, hd);

  wrong_info_bits.clear();
  for (int v : placed)
    if (v < kInfo) wrong_info_bits.push_back(v);
  std::sort(wrong_info_bits.begin(), wrong_info_bits.end());
  std::vector<int> trial = placed_trial;
  std::sort(trial.begin(), trial.end());
  placed_trial.clear();

  split_and_decode(r, rng, bias, check_limit, 0);
  bool trial_passes = false;
  bool closed_explained = false;
  bool trial_ahead = false;
  for (const auto &c : result.ranked) {
    std::vector<int> pos(c.pos, c.pos + c.count);
    std::sort(pos.begin(), pos.end());
    if (c.trial != azr::kPairTrial && pos == trial && c.syndromes_zero &&
        ((c.supported && c.unsatisfied <= azr::kSupportLimit) || (by_limit && c.unsatisfied <= check_limit))) {
      trial_passes = true;
      if (!closed_explained) trial_ahead = true;
    }
    if (c.trial == azr::kPairTrial && pos == wrong_info_bits && c.syndromes_zero &&
        (any_left || c.unsatisfied > azr::kSupportLimit) && c.explained)
      closed_explained = true;
  }
  if (!trial_passes || !closed_explained) return 0;
  return trial_ahead ? 2 : 1;
}

}  // namespace

// ============================================================================
// Sector kinds
// ============================================================================
//  0  zero to four errors of small |r| among decoys
//  1  errors at strong positions
//  2  parity-position error with information errors
//  3  three errors whose elements sum to zero (s1 = 0)
//  4  adjacent pair
//  5  three errors of small |r|
//  6  four errors
//  7  no error, reliabilities only
//  8  directed, two information bits and some parity bits wrong
//  9  directed, one information bit and some parity bits wrong
// 10  directed, parity bits wrong only
// 11  placed, wrong bits at given positions
// 12  one information bit wrong with three checks shared
// 13  three information bits wrong with two checks of each shared
// 14  two information bits wrong with three checks of each shared
// 15  two information bits wrong with four checks of each shared
// 16  as 14, with two parity bits of each wrong bit linked to the other's
// 17  three information bits wrong with one check of each shared
// 18  one information bit wrong with two checks shared, those parity bits'
//     other checks cancelled in pairs by further wrong parity bits
// 19  three information bits wrong whose syndromes also give a pair in
//     range, ranked behind the right trial
// 20  three information bits wrong, apart, whose syndromes also give a
//     pair of weak right bits in range, ranked ahead of the right trial,
//     and two wrong parity bits apart
// 21  as 20, with seven wrong parity bits apart
// 22  two information bits wrong, and wrong parity bits on three checks of
//     every position of a weight-3 trial with the same syndromes

extern "C" {

int azr_outer_gen(int seed, int bias, int check_limit, int no_ldpc) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  // Stored word of random user bits; r below agrees with it where positive
  random_codeword(rng);
  std::vector<int> r(kPositions);
  for (int v = 0; v < kPositions; ++v) r[v] = 16 + pick(112);

  // Decoys
  int decoys = pick(32);
  for (int i = 0; i < decoys; ++i) r[pick(kInfo)] = pick(12);

  auto weak = [&]() { return -1 - pick(14); };
  sector_kind = pick(8);
  switch (sector_kind) {
    case 0: {
      int errors = pick(5);
      for (int i = 0; i < errors; ++i) r[pick(kInfo)] = weak();
      break;
    }
    case 1: {
      int errors = 1 + pick(3);
      for (int i = 0; i < errors; ++i) r[pick(kInfo)] = (i == 0 || pick(2)) ? -40 - pick(80) : weak();
      break;
    }
    case 2: {
      r[kInfo + pick(kPositions - kInfo)] = weak();
      int errors = pick(3);
      for (int i = 0; i < errors; ++i) r[pick(kInfo)] = weak();
      break;
    }
    case 3: {
      for (int tries = 0; tries < 64; ++tries) {
        int a = pick(kInfo);
        int b = pick(kInfo);
        int c = azr::outer_position(element(a) ^ element(b));
        if (a == b || c == azr::kNoPos || c == a || c == b) continue;
        r[a] = weak();
        r[b] = pick(2) ? weak() : -60;
        r[c] = weak();
        break;
      }
      break;
    }
    case 4: {
      int a = pick(kInfo - 1);
      r[a] = weak();
      r[a + 1] = weak();
      break;
    }
    case 5: {
      for (int i = 0; i < 3; ++i) r[pick(kInfo)] = weak();
      break;
    }
    case 6: {
      for (int i = 0; i < 4; ++i) r[pick(kInfo)] = weak();
      break;
    }
    default:
      break;
  }

  for (int v = 0; v < kPositions; ++v) {
    if (codeword[v]) r[v] = -r[v];
  }
  split_and_decode(r, rng, bias, check_limit, no_ldpc);
  return sector_kind;
}

// Directed sector: a valid codeword with info_errors information bits and
// parity_errors LDPC parity bits inverted at weak magnitudes. With apart
// set, no two wrong bits share a check, and 1 is returned when U has the
// four checks of every wrong bit. Without it they lie anywhere.
int azr_outer_directed(int seed, int info_errors, int parity_errors, int apart, int bias, int check_limit) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  random_codeword(rng);
  sector_kind = info_errors == 2 ? 8 : (info_errors == 1 ? 9 : 10);

  const int errors = info_errors + parity_errors;
  std::vector<int> r;
  std::vector<int> hd(kPositions);
  bool built = false;
  for (int tries = 0; tries < 64 && !built; ++tries) {
    strong_values(rng, r);

    std::set<int> wrong;
    while (static_cast<int>(wrong.size()) < info_errors) wrong.insert(pick(kInfo));
    wrong_info_bits.assign(wrong.begin(), wrong.end());
    while (static_cast<int>(wrong.size()) < errors) wrong.insert(kInfo + pick(kPositions - kInfo));
    for (int v : wrong) r[v] = -1 - pick(14);

    apply_codeword(r, hd);
    built = !apart || static_cast<int>(unsatisfied_checks.size()) == 4 * errors;
  }

  split_and_decode(r, rng, bias, check_limit, 0);
  return built ? 1 : 0;
}

// Placed sector: a valid codeword with the wrong bits added by
// azr_outer_place inverted at weak magnitudes. Returns the size of U.
void azr_outer_place_clear() { placed.clear(); }
void azr_outer_place(int position) { placed.push_back(position); }

int azr_outer_placed(int seed, int bias, int check_limit) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  random_codeword(rng);
  sector_kind = 11;

  std::vector<int> r;
  std::vector<int> hd(kPositions);
  strong_values(rng, r);
  for (int v : placed) r[v] = -1 - pick(14);
  apply_codeword(r, hd);

  wrong_info_bits.clear();
  for (int v : placed)
    if (v < kInfo) wrong_info_bits.push_back(v);
  std::sort(wrong_info_bits.begin(), wrong_info_bits.end());

  split_and_decode(r, rng, bias, check_limit, 0);
  return static_cast<int>(unsatisfied_checks.size());
}

// Displaced and chained sectors, the trial's positions added one by one
void azr_outer_place_trial(int position) { placed_trial.push_back(position); }

int azr_outer_displaced(int seed, int bias, int check_limit) {
  return displaced_sector(seed, bias, check_limit, false, false);
}

int azr_outer_chained(int seed, int bias, int check_limit) {
  return displaced_sector(seed, bias, check_limit, true, false);
}

// As azr_outer_chained, with the trial passing by the check limit
int azr_outer_chained_limit(int seed, int bias, int check_limit) {
  return displaced_sector(seed, bias, check_limit, true, true);
}

// Checks of a position in U of the last sector built
int azr_outer_in_u(int position) { return checks_in_u(position); }

// Shared sector: weight wrong information bits, and for each of them one
// wrong LDPC parity bit on each of `shared` of its checks whose other three
// checks touch no other wrong bit. With linked set (weight two, three
// shared), two parity bits of each wrong bit share one further check with
// one of the other's instead, so those four have two of their other three
// checks in U. The first wrong bit is at |LLR| 1, so it is among the 16
// least reliable. Returns 1 when every wrong information bit has exactly
// 4 - shared checks in U, U has the checks of every wrong bit apart from
// the shared and the linked ones, no pattern of weight two or less in range
// has the syndromes of three wrong bits, and the model ranks a candidate
// holding exactly the wrong information bits (a trial's at weight three)
// with both syndromes zero.
int azr_outer_shared(int seed, int weight, int shared, int linked, int bias, int check_limit) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  random_codeword(rng);

  std::vector<int> r;
  std::vector<int> wrong_info;
  std::vector<int> hd(kPositions);
  std::vector<int> links;
  std::vector<int> pattern;
  bool built = false;
  for (int tries = 0; tries < 256 && !built; ++tries) {
    strong_values(rng, r);

    std::set<int> wrong;
    wrong_info.clear();
    while (static_cast<int>(wrong_info.size()) < weight) {
      const int v = pick(kInfo);
      if (wrong.insert(v).second) wrong_info.push_back(v);
    }
    if (linked) {
      std::vector<int> parity;
      if (!linked_parity(wrong_info[0], wrong_info[1], rng, parity, links)) continue;
      wrong.insert(parity.begin(), parity.end());
    } else {
      for (int v : wrong_info) {
        int checks[4];
        azr::ldpc_position_checks(v, checks);
        std::shuffle(checks, checks + 4, rng);
        for (int k = 0; k < shared; ++k) {
          const std::vector<int> &on = azr::ldpc_parity_on_check(checks[k]);
          wrong.insert(on[pick(static_cast<int>(on.size()))]);
        }
      }
    }
    for (int v : wrong) r[v] = -1 - pick(14);
    r[wrong_info[0]] = -1;

    apply_codeword(r, hd);
    built = static_cast<int>(wrong.size()) == weight * (1 + shared) &&
            static_cast<int>(unsatisfied_checks.size()) == weight * (4 + 2 * shared) - (linked ? 4 : 0);
    for (int v : wrong_info) built = built && checks_in_u(v) == 4 - shared;
    for (int q : links) built = built && checks_in_u(q) == 2;
    if (weight == 3) built = built && !closed_pattern(wrong_info, pattern);
  }

  split_and_decode(r, rng, bias, check_limit, 0);
  std::sort(wrong_info.begin(), wrong_info.end());
  wrong_info_bits = wrong_info;
  bool ranked = false;
  for (const auto &c : result.ranked) {
    std::vector<int> pos(c.pos, c.pos + c.count);
    std::sort(pos.begin(), pos.end());
    ranked = ranked || (pos == wrong_info && c.syndromes_zero && (weight < 3 || c.trial != azr::kPairTrial));
  }
  return built && ranked ? 1 : 0;
}

// Cancelled sector: one wrong information bit at |LLR| 1 with two of its
// checks on wrong parity bits, each of which has two of its other three
// checks on further wrong parity bits. Returns 1 when U has 16 checks, the
// wrong information bit has two checks in U, the parity bits on its checks
// one each and the further parity bits three each, and the model ranks the
// single candidate of the wrong bit with both syndromes zero, 16 checks
// left and no support.
int azr_outer_cancelled(int seed, int bias, int check_limit) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  random_codeword(rng);

  std::vector<int> r;
  std::vector<int> hd(kPositions);
  std::vector<int> first, second;
  int v = 0;
  bool built = false;
  for (int tries = 0; tries < 256 && !built; ++tries) {
    strong_values(rng, r);
    v = pick(kInfo);
    std::set<int> wrong = {v};
    first.clear();
    second.clear();

    int checks[4];
    azr::ldpc_position_checks(v, checks);
    std::shuffle(checks, checks + 4, rng);
    for (int k = 0; k < 2; ++k) {
      const int p = parity_on(checks[k], rng);
      first.push_back(p);
      wrong.insert(p);
      int theirs[4], others[3], n = 0;
      azr::ldpc_position_checks(p, theirs);
      for (int c : theirs)
        if (c != checks[k]) others[n++] = c;
      std::shuffle(others, others + 3, rng);
      for (int j = 0; j < 2; ++j) {
        const int q = parity_on(others[j], rng);
        second.push_back(q);
        wrong.insert(q);
      }
    }
    for (int w : wrong) r[w] = -1 - pick(14);
    r[v] = -1;

    apply_codeword(r, hd);
    built = wrong.size() == 7 && unsatisfied_checks.size() == 16 && checks_in_u(v) == 2;
    for (int p : first) built = built && checks_in_u(p) == 1;
    for (int q : second) built = built && checks_in_u(q) == 3;
  }

  split_and_decode(r, rng, bias, check_limit, 0);
  wrong_info_bits = {v};
  bool ranked = false;
  for (const auto &c : result.ranked) {
    ranked = ranked || (c.trial == azr::kPairTrial && c.count == 1 && c.pos[0] == v && c.syndromes_zero &&
                        c.unsatisfied == 16 && !c.supported);
  }
  return built && ranked ? 1 : 0;
}

// Marked sector: three wrong information bits whose syndromes also give a
// pair of positions in range, the closed form, found by a search. A wrong
// parity bit sits on the check of circulant 0 of each of the pair. The
// first wrong bit is at |LLR| 1 and shares no check, and each of the others
// shares its check of circulant 0 and one other with wrong parity bits.
// The pair is at |LLR| 127, so the right trial ranks ahead of it when the
// split keeps its magnitude. Circulant t of a position is its t-th check,
// as in the code tables. Returns 1 when U has 28 checks, the wrong
// information bits have 4, 2 and 2 checks in U with the second's and
// third's checks of circulant 0 outside U, the pair shares no check and has
// only its check of circulant 0 in U, and the model ranks a trial's
// candidate holding exactly the wrong information bits with both syndromes
// zero, 24 checks left and no support ahead of the pair with 32 left.
int azr_outer_marked(int seed, int bias, int check_limit) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  random_codeword(rng);

  std::vector<int> r;
  std::vector<int> hd(kPositions);
  std::vector<int> wrong_info;
  std::vector<int> pair;
  bool built = false;
  for (int tries = 0; tries < 1024 && !built; ++tries) {
    strong_values(rng, r);
    std::set<int> wrong;
    if (!draw_triple(rng, wrong, wrong_info, pair)) continue;

    int checks[4];
    for (int x : pair) {
      azr::ldpc_position_checks(x, checks);
      wrong.insert(parity_on(checks[0], rng));
    }
    for (int i = 1; i < 3; ++i) {
      azr::ldpc_position_checks(wrong_info[i], checks);
      wrong.insert(parity_on(checks[0], rng));
      wrong.insert(parity_on(checks[1 + pick(3)], rng));
    }
    for (int w : wrong) r[w] = -1 - pick(14);
    r[wrong_info[0]] = -1;
    for (int x : pair) r[x] = 127;

    apply_codeword(r, hd);
    built = wrong.size() == 9 && unsatisfied_checks.size() == 28 && checks_in_u(wrong_info[0]) == 4;
    for (int i = 1; i < 3; ++i) {
      azr::ldpc_position_checks(wrong_info[i], checks);
      built = built && checks_in_u(wrong_info[i]) == 2 && !in_u(checks[0]);
    }
    std::set<int> pair_checks;
    for (int x : pair) {
      azr::ldpc_position_checks(x, checks);
      pair_checks.insert(checks, checks + 4);
      built = built && checks_in_u(x) == 1 && in_u(checks[0]);
    }
    built = built && pair_checks.size() == 8;
    if (!built) continue;

    split_and_decode(r, rng, bias, check_limit, 0);
    std::vector<int> sorted_info = wrong_info;
    std::sort(sorted_info.begin(), sorted_info.end());
    int trial_rank = -1;
    int pair_rank = -1;
    for (size_t k = 0; k < result.ranked.size(); ++k) {
      const auto &c = result.ranked[k];
      std::vector<int> pos(c.pos, c.pos + c.count);
      std::sort(pos.begin(), pos.end());
      if (c.trial == azr::kPairTrial && pos == pair && c.unsatisfied == 32) pair_rank = static_cast<int>(k);
      if (c.trial != azr::kPairTrial && pos == sorted_info && c.syndromes_zero && c.unsatisfied == 24 &&
          !c.supported && trial_rank < 0)
        trial_rank = static_cast<int>(k);
    }
    built = pair_rank >= 0 && trial_rank >= 0 && trial_rank < pair_rank;
  }
  if (!built) split_and_decode(r, rng, bias, check_limit, 0);

  std::sort(wrong_info.begin(), wrong_info.end());
  wrong_info_bits = wrong_info;
  closed_bits = pair;
  return built ? 1 : 0;
}

// Pair-first sector: three wrong information bits whose syndromes also
// give a pair of positions in range, the closed form, found by a search,
// and parity_errors wrong parity bits. No two wrong bits share a check, and
// the pair touches no check in U. The first wrong bit is at |LLR| 1 and the
// pair at |LLR| 2 to 5, so the pair ranks ahead of the right trial at the
// reset BCH_BIAS. The right trial leaves the 4 parity_errors checks of the
// parity bits with every position supported. Returns 1 when U has
// 4 (3 + parity_errors) checks, each wrong information bit has 4 in U, the
// pair shares no check and has none in U, and the model ranks the pair with
// both syndromes zero and 8 more checks than U left, unsupported, ahead of
// a trial's candidate holding exactly the wrong information bits with both
// syndromes zero, 4 parity_errors checks left and support.
int azr_outer_pair_first(int seed, int parity_errors, int bias, int check_limit) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  random_codeword(rng);

  const int errors = 3 + parity_errors;
  std::vector<int> r;
  std::vector<int> hd(kPositions);
  std::vector<int> wrong_info;
  std::vector<int> pair;
  bool built = false;
  for (int tries = 0; tries < 1024 && !built; ++tries) {
    strong_values(rng, r);
    std::set<int> wrong;
    if (!draw_triple(rng, wrong, wrong_info, pair)) continue;
    while (static_cast<int>(wrong.size()) < errors) wrong.insert(kInfo + pick(kPositions - kInfo));

    for (int w : wrong) r[w] = -1 - pick(14);
    r[wrong_info[0]] = -1;
    for (int x : pair) r[x] = 2 + pick(4);

    apply_codeword(r, hd);
    built = static_cast<int>(unsatisfied_checks.size()) == 4 * errors;
    for (int w : wrong_info) built = built && checks_in_u(w) == 4;
    std::set<int> pair_checks;
    for (int x : pair) {
      int checks[4];
      azr::ldpc_position_checks(x, checks);
      pair_checks.insert(checks, checks + 4);
      built = built && checks_in_u(x) == 0;
    }
    built = built && pair_checks.size() == 8;
  }

  split_and_decode(r, rng, bias, check_limit, 0);
  std::sort(wrong_info.begin(), wrong_info.end());
  int pair_rank = -1;
  int trial_rank = -1;
  for (size_t k = 0; k < result.ranked.size(); ++k) {
    const auto &c = result.ranked[k];
    std::vector<int> pos(c.pos, c.pos + c.count);
    std::sort(pos.begin(), pos.end());
    if (c.trial == azr::kPairTrial && pos == pair && c.syndromes_zero && !c.supported &&
        c.unsatisfied == 4 * errors + 8)
      pair_rank = static_cast<int>(k);
    if (c.trial != azr::kPairTrial && pos == wrong_info && c.syndromes_zero && c.supported &&
        c.unsatisfied == 4 * parity_errors && trial_rank < 0)
      trial_rank = static_cast<int>(k);
  }
  built = built && pair_rank >= 0 && trial_rank > pair_rank;

  wrong_info_bits = wrong_info;
  closed_bits = pair;
  return built ? 1 : 0;
}

// Two wrong information bits of |r| 40 to 55 behind 20 weak right decoys,
// so that no trial repeats the pair. Returns 1 when the model applies the
// pair, no other candidate holds its positions, and a trial with other
// positions passes the LDPC test behind it.
int azr_outer_strong_pair(int seed, int bias, int check_limit) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  random_codeword(rng);
  std::vector<int> r(kPositions);
  for (auto &v : r) v = 96 + pick(32);
  std::set<int> decoys;
  while (decoys.size() < 20) decoys.insert(pick(kInfo));
  for (int d : decoys) r[d] = 2 + pick(12);
  std::vector<int> wrong;
  while (wrong.size() < 2) {
    const int w = pick(kInfo);
    if (!decoys.count(w) && (wrong.empty() || wrong[0] != w)) wrong.push_back(w);
  }
  for (int w : wrong) r[w] = -40 - pick(16);
  std::sort(wrong.begin(), wrong.end());

  std::vector<int> hd(kPositions);
  apply_codeword(r, hd);
  split_and_decode(r, rng, bias, check_limit, 0);

  const std::vector<int> applied(result.pos, result.pos + result.count);
  int repeats = 0;
  int behind  = 0;
  for (size_t k = 0; k < result.ranked.size(); ++k) {
    const auto &c = result.ranked[k];
    std::vector<int> pos(c.pos, c.pos + c.count);
    std::sort(pos.begin(), pos.end());
    if (k > 0 && pos == applied) ++repeats;
    if (k > 0 && pos != applied && c.checked) ++behind;
  }
  wrong_info_bits = wrong;
  return result.bch == 2 && applied == wrong && repeats == 0 && behind > 0 ? 1 : 0;
}

// Wrong information bits of the last directed sector, ascending, or -1
int azr_outer_wrong_info(int i) { return i < static_cast<int>(wrong_info_bits.size()) ? wrong_info_bits[i] : -1; }

// Pair of the last marked or pair-first sector, ascending, or -1
int azr_outer_closed(int i) { return i < static_cast<int>(closed_bits.size()) ? closed_bits[i] : -1; }

// Bit written at position v of the last sector
int azr_outer_written(int v) { return codeword[v]; }

// 1 when the model's closed form zeroes both syndromes with an unsatisfied
// count above the check limit, no support within SUPPORT_LIMIT and its left
// checks not explained by parity, so it is the stand-in
int azr_outer_standin() {
  for (const auto &c : result.ranked) {
    if (c.trial == azr::kPairTrial && c.syndromes_zero && c.unsatisfied > decoded_limit &&
        !(c.supported && c.unsatisfied <= azr::kSupportLimit) && !c.explained)
      return 1;
  }
  return 0;
}

// 1 when the closed form is the stand-in and the model applies a trial
// ranked behind it
int azr_outer_trial_over_closed() {
  if (!azr_outer_standin()) return 0;
  bool closed_seen = false;
  for (const auto &c : result.ranked) {
    if (c.trial == azr::kPairTrial) closed_seen = true;
    if (c.accepted) return closed_seen && c.trial != azr::kPairTrial ? 1 : 0;
  }
  return 0;
}

// 1 when the model applies an explained closed form and a trial passes
// the LDPC test by its count or its support
int azr_outer_explained_over_trial() {
  if (!result.explained) return 0;
  for (const auto &c : result.ranked) {
    if (c.trial != azr::kPairTrial && c.syndromes_zero &&
        (c.unsatisfied <= decoded_limit || (c.supported && c.unsatisfied <= azr::kSupportLimit)))
      return 1;
  }
  return 0;
}

// Checks left by the wrong information bits' pattern on which no parity
// position has a further left check, in the last sector built
int azr_outer_lone_checks() {
  std::set<int> left(unsatisfied_checks.begin(), unsatisfied_checks.end());
  for (int v : wrong_info_bits) {
    int checks[4];
    azr::ldpc_position_checks(v, checks);
    for (int c : checks)
      if (!left.erase(c)) left.insert(c);
  }
  int lone = 0;
  for (int c : left) {
    bool shared = false;
    for (int v : azr::ldpc_parity_on_check(c)) {
      int checks[4];
      azr::ldpc_position_checks(v, checks);
      int in_left = 0;
      for (int k : checks) in_left += static_cast<int>(left.count(k));
      shared = shared || in_left >= 2;
    }
    lone += !shared;
  }
  return lone;
}

// Unsatisfied count of the candidate applied, or -1
int azr_outer_left() {
  for (const auto &c : result.ranked)
    if (c.accepted) return c.unsatisfied;
  return -1;
}

int azr_outer_led(int v) { return led_of[v]; }
int azr_outer_lel(int v) { return lel_of[v]; }
int azr_outer_hard(int v) { return azr::hard(reported[v]); }
int azr_outer_bch() { return result.bch; }
int azr_outer_pos(int i) { return result.pos[i] == azr::kNoPos ? 0xFFFF : result.pos[i]; }
int azr_outer_s1() { return result.s1; }
int azr_outer_candidates() { return static_cast<int>(result.ranked.size()); }
int azr_outer_unsatisfied() { return result.unsatisfied; }

}  // extern "C"
