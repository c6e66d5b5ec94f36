// ============================================================================
// azr_outer_displace_test.cpp : wrong parity bits that let a trial displace
// ============================================================================

#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "azr_ldpc_code.h"
#include "azr_m_outer.h"
#include "azr_m_units.h"

namespace {

using azr::kK;
using azr::kN;
using azr::kNoPos;

constexpr int kChecks  = azr::kChecks;
constexpr int kLastExp = kK - 1;
constexpr int kNone    = 1 << 20;   // no construction found
constexpr int kCombos  = 4096;      // single choices tried per layout
constexpr int kLeafReach = 32;      // trial's count, without shared checks, beyond which no layout is tried
constexpr int kHubReach  = 26;      // trial's count beyond which no cancellers are tried

double seconds_since(std::chrono::steady_clock::time_point t0) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
}

int element(int pos) { return azr::gf_pow_alpha(kLastExp - pos); }

// ============================================================================
// Code tables
// ============================================================================

// Checks of every position and parity positions of every check, from the
// layer and circulant tables as Section 5.3 defines the blocks
struct Code {
  std::vector<std::array<int, 4>> checks;
  std::vector<std::vector<int>>   parity;

  Code() : checks(kN), parity(kChecks) {
    std::vector<int> filled(kN, 0);
    for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
      const int first = azr_ldpc_layer_start[layer];
      for (int circ = first; circ < first + azr_ldpc_layer_size[layer]; ++circ) {
        for (int i = 0; i < azr::kZ; ++i) {
          const int row = azr::kZ * layer + i;
          const int col = azr::kZ * azr_ldpc_circ_col[circ] + (i + azr_ldpc_circ_shift[circ]) % azr::kZ;
          checks[col][filled[col]++] = row;
          if (col >= kK) parity[row].push_back(col);
        }
      }
    }
    for (int v = 0; v < kN; ++v)
      if (filled[v] != 4) azr::fail("position without four checks");
  }
};

const Code &code() {
  static const Code tables;
  return tables;
}

// ============================================================================
// Rule on a pattern
// ============================================================================

// Parities of every check under the wrong bits, with the set of odd checks
struct Parity {
  std::vector<uint8_t> odd;
  int                  size = 0;

  Parity() : odd(kChecks, 0) {}
  void toggle(int row) {
    odd[row] ^= 1;
    size += odd[row] ? 1 : -1;
  }
  void flip(int v) {
    for (int row : code().checks[v]) toggle(row);
  }
  int count() const { return size; }
};

// Section 5.7: every odd check lies on a parity position with a further odd
// check. Parity positions count their odd checks first.
bool explained(const Parity &p) {
  std::vector<uint8_t> in_set(kN - kK, 0);
  for (int row = 0; row < kChecks; ++row)
    if (p.odd[row])
      for (int col : code().parity[row]) ++in_set[col - kK];
  for (int row = 0; row < kChecks; ++row) {
    if (!p.odd[row]) continue;
    bool found = false;
    for (int col : code().parity[row]) found = found || in_set[col - kK] >= 2;
    if (!found) return false;
  }
  return true;
}

struct Outcome {
  bool supported     = false;   // every trial position has three checks in U
  int  trial_left    = 0;
  int  closed_left   = 0;
  bool closed_passes = false;   // by count or support, explained aside
  bool explained     = false;
};

Outcome judge(const std::vector<int> &info, const std::vector<int> &trial, const std::vector<int> &parity) {
  Outcome o;
  Parity closed;
  for (int v : parity) closed.flip(v);
  Parity u = closed;
  for (int v : info) u.flip(v);
  Parity left = u;
  for (int v : trial) left.flip(v);
  o.supported = true;
  for (int t : trial) {
    int in_u = 0;
    for (int row : code().checks[t]) in_u += u.odd[row];
    o.supported = o.supported && in_u >= azr::kSupportChecks;
  }
  bool info_supported = true;
  for (int e : info) {
    int in_u = 0;
    for (int row : code().checks[e]) in_u += u.odd[row];
    info_supported = info_supported && in_u >= azr::kSupportChecks;
  }
  o.trial_left    = left.count();
  o.closed_left   = closed.count();
  o.closed_passes = o.closed_left <= 4 || (info_supported && o.closed_left <= azr::kSupportLimit);
  o.explained     = explained(closed);
  return o;
}

// Trial's count and support alone, without the closed form's explanation
bool trial_passes(const std::vector<int> &info, const std::vector<int> &trial, const std::vector<int> &parity,
                  int limit, int &left) {
  Parity u;
  for (int v : parity) u.flip(v);
  for (int v : info) u.flip(v);
  bool supported = true;
  for (int t : trial) {
    int in_u = 0;
    for (int row : code().checks[t]) in_u += u.odd[row];
    supported = supported && in_u >= azr::kSupportChecks;
  }
  for (int v : trial) u.flip(v);
  left = u.count();
  return left <= limit || (supported && left <= azr::kSupportLimit);
}

// ============================================================================
// Search
// ============================================================================

// Fewest wrong parity bits found for one right pair, by goal
enum Goal { kOldFirst, kOldFailing, kNewFirst, kNewFailing, kGoals };
const char *const kGoalName[kGoals] = {
    "rule without explained closed forms, trial ranked first",
    "rule without explained closed forms, closed form failing the LDPC test",
    "rule of Section 5.7, trial ranked first",
    "rule of Section 5.7, closed form failing the LDPC test",
};

struct Found {
  int              count = kNone;
  std::vector<int> info;
  std::vector<int> trial;
  std::vector<int> parity;
};

struct Search {
  int              limit;
  std::vector<int> info;
  std::vector<int> trial;
  std::vector<int> needed;          // checks that the parity bits must make odd
  std::vector<uint8_t> in_s;        // checks of the pair and the trial
  Found            best[kGoals];
  long             layouts = 0;

  bool single(int v) const {
    int hits = 0;
    for (int row : code().checks[v]) hits += in_s[row];
    return hits == 1;
  }

  // Judges a layout and keeps it where it beats a goal. Returns the
  // trial's count.
  int record(const std::vector<int> &parity) {
    const int n = static_cast<int>(parity.size());
    int left = 0;
    const bool passes = trial_passes(info, trial, parity, limit, left);
    bool wanted = false;
    for (int g = 0; g < kGoals; ++g) wanted = wanted || n < best[g].count;
    if (!passes || !wanted) return left;
    const Outcome o = judge(info, trial, parity);
    const bool reached[kGoals] = {true, !o.closed_passes, !o.explained, !o.explained && !o.closed_passes};
    for (int g = 0; g < kGoals; ++g) {
      if (!reached[g] || n >= best[g].count) continue;
      best[g].count  = n;
      best[g].info   = info;
      best[g].trial  = trial;
      best[g].parity = parity;
    }
    return left;
  }

  // Three cancelling parity bits on the other checks of a single, so that
  // its check is left unexplained, then singles made redundant removed.
  // work holds the odd checks of the pair, the trial and the parity bits.
  void with_hub(const std::vector<int> &parity, int hub, Parity &work) {
    std::vector<std::vector<int>> options;
    for (int row : code().checks[hub]) {
      if (in_s[row]) continue;
      std::vector<int> on;
      for (int q : code().parity[row])
        if (q != hub && std::find(parity.begin(), parity.end(), q) == parity.end()) on.push_back(q);
      if (on.empty()) return;
      options.push_back(on);
    }
    if (options.size() != 3) return;
    for (int a : options[0]) {
      for (int b : options[1]) {
        for (int c : options[2]) {
          work.flip(a);
          work.flip(b);
          work.flip(c);
          const int left = work.count();
          work.flip(c);
          work.flip(b);
          work.flip(a);
          // Each removed single takes away at most three checks
          if (left > azr::kSupportLimit + 6) continue;
          std::vector<int> p = parity;
          p.push_back(a);
          p.push_back(b);
          p.push_back(c);
          record(p);
          // A canceller on a needed check replaces the single there
          Parity cover;
          for (int v : info) cover.flip(v);
          for (int v : p) cover.flip(v);
          std::vector<int> trimmed;
          for (int v : p) {
            bool redundant = false;
            if (v != hub && v != a && v != b && v != c && single(v))
              for (int row : code().checks[v])
                redundant = redundant || (in_s[row] && !cover.odd[row]);
            if (!redundant) trimmed.push_back(v);
          }
          if (trimmed.size() < p.size()) record(trimmed);
        }
      }
    }
  }

  // Singles chosen for the open checks, every combination up to kCombos.
  // The trial's count is kept as the singles are placed, and only layouts
  // within reach are judged in full.
  void materialize(const std::vector<int> &multi, const std::vector<int> &open) {
    std::vector<std::vector<int>> options;
    for (int row : open) {
      std::vector<int> on;
      for (int q : code().parity[row])
        if (single(q)) on.push_back(q);
      if (on.empty()) return;
      options.push_back(on);
    }
    Parity work;
    for (int v : info) work.flip(v);
    for (int v : trial) work.flip(v);
    for (int v : multi) work.flip(v);
    std::vector<int> parity = multi;
    long tried = 0;
    place(options, 0, work, parity, tried);
  }

  void place(const std::vector<std::vector<int>> &options, size_t k, Parity &work, std::vector<int> &parity,
             long &tried) {
    if (tried >= kCombos) return;
    if (k == options.size()) {
      ++tried;
      ++layouts;
      // Every needed check has its own bit, so the trial is supported
      const int n = static_cast<int>(parity.size());
      bool wanted = false;
      for (int g = 0; g < kGoals; ++g) wanted = wanted || n < best[g].count;
      if (work.count() <= azr::kSupportLimit && wanted) record(parity);
      if (work.count() > kHubReach || n + 3 >= best[kNewFailing].count) return;
      for (int v : parity)
        if (single(v)) with_hub(parity, v, work);
      return;
    }
    for (int q : options[k]) {
      work.flip(q);
      parity.push_back(q);
      place(options, k + 1, work, parity, tried);
      parity.pop_back();
      work.flip(q);
    }
  }

  // Open needed checks covered one by one, by a multi-hit bit on the check
  // or by a single chosen later. u holds the odd checks of the pair and the
  // bits so far, left those of the trial as well.
  void cover(std::vector<int> &multi, std::vector<int> &open, Parity &u, Parity &left, size_t next) {
    while (next < needed.size() && u.odd[needed[next]]) ++next;
    if (next == needed.size()) {
      // Each single adds its three other checks, less two for every one
      // shared with another wrong bit
      const int n = static_cast<int>(multi.size() + open.size());
      if (left.count() + 3 * static_cast<int>(open.size()) > kLeafReach) return;
      if (n + 3 < best[kNewFailing].count || n < best[kOldFailing].count)
        materialize(multi, open);
      return;
    }
    const int row = needed[next];
    for (int q : code().parity[row]) {
      if (single(q) || std::find(multi.begin(), multi.end(), q) != multi.end()) continue;
      bool clash = false;
      for (int r : code().checks[q])
        clash = clash || (r != row && std::find(needed.begin(), needed.end(), r) != needed.end() && u.odd[r]);
      if (clash) continue;
      multi.push_back(q);
      u.flip(q);
      left.flip(q);
      cover(multi, open, u, left, next + 1);
      left.flip(q);
      u.flip(q);
      multi.pop_back();
    }
    open.push_back(row);
    u.toggle(row);
    left.toggle(row);
    cover(multi, open, u, left, next + 1);
    left.toggle(row);
    u.toggle(row);
    open.pop_back();
  }

  void run() {
    in_s.assign(kChecks, 0);
    for (int v : info)
      for (int row : code().checks[v]) in_s[row] = 1;
    for (int v : trial)
      for (int row : code().checks[v]) in_s[row] = 1;
    Parity base_u;
    for (int v : info) base_u.flip(v);
    Parity base_left = base_u;
    for (int v : trial) base_left.flip(v);
    // One check of each trial position may stay out of U
    for (int skip = 0; skip < 64; ++skip) {
      needed.clear();
      for (int t = 0; t < 3; ++t) {
        const int out = (skip >> (2 * t)) & 3;
        for (int k = 0; k < 4; ++k)
          if (k != out) needed.push_back(code().checks[trial[t]][k]);
      }
      Parity u    = base_u;
      Parity left = base_left;
      std::vector<int> multi;
      std::vector<int> open;
      cover(multi, open, u, left, 0);
    }
  }
};

// Trials of a right pair: every list entry x whose quadratic has two roots
// in range, as distinct ascending triples
std::vector<std::vector<int>> trials_of(const std::vector<int> &pair) {
  const int s1 = element(pair[0]) ^ element(pair[1]);
  const int s3 = azr::gf_cube(element(pair[0])) ^ azr::gf_cube(element(pair[1]));
  std::vector<std::vector<int>> all;
  for (int x = 0; x < kK; ++x) {
    if (x == pair[0] || x == pair[1]) continue;
    const int e = element(x);
    int roots[2];
    if ((s1 ^ e) == 0 || azr::outer_solve(s1 ^ e, s3 ^ azr::gf_cube(e), roots) != 2) continue;
    if (!roots[0] || !roots[1]) continue;
    std::vector<int> t = {x, azr::outer_position(roots[0]), azr::outer_position(roots[1])};
    if (t[1] == kNoPos || t[2] == kNoPos) continue;
    std::sort(t.begin(), t.end());
    if (t[0] < x) continue;   // found from its least position
    all.push_back(t);
  }
  return all;
}

// ============================================================================
// Confirmation by the decoder
// ============================================================================

// The construction decoded by the model, the pair at |LLR| 127, the trial's
// positions right at |LLR| 1 and the parity bits at 20 among right bits at
// 100. Returns the positions applied.
std::vector<int> decode(const Found &f, int limit, bool &explained_flag) {
  static const std::vector<uint8_t> cw = [] {
    std::vector<uint8_t> info(azr::kUserBits, 0);
    std::vector<uint8_t> word(kN);
    azr::encode_sector(info.data(), word.data());
    return word;
  }();
  std::vector<int> llr(kN);
  for (int v = 0; v < kN; ++v) llr[v] = cw[v] ? -100 : 100;
  auto wrong = [&](int v, int m) { llr[v] = cw[v] ? m : -m; };
  for (int v : f.info) wrong(v, 127);
  for (int v : f.parity) wrong(v, 20);
  for (int v : f.trial) llr[v] = cw[v] ? -1 : 1;
  azr::OuterResult r;
  azr::outer_decode(llr.data(), 0xC0, limit, r);
  explained_flag = r.explained;
  return std::vector<int>(r.pos, r.pos + r.count);
}

// Weight one and zero: no trial is run, so nothing can displace the closed form
int trials_without_pair(std::mt19937 &rng, int draws, int limit) {
  int ranked_alone = 0;
  for (int n = 0; n < draws; ++n) {
    Found f;
    f.info = {static_cast<int>(rng() % kK)};
    if (n % 2) f.info.clear();
    for (int k = 0; k < 1 + n % 40; ++k) f.parity.push_back(kK + static_cast<int>(rng() % (kN - kK)));
    std::sort(f.parity.begin(), f.parity.end());
    f.parity.erase(std::unique(f.parity.begin(), f.parity.end()), f.parity.end());
    bool flag = false;
    const std::vector<int> applied = decode(f, limit, flag);
    ranked_alone += applied == f.info;
  }
  return ranked_alone;
}

}  // namespace

int main(int argc, char **argv) {
  int    draws   = 200;
  double budget  = 3600.0;
  int    threads = 2;
  unsigned seed  = 1;
  for (int i = 1; i + 1 < argc; i += 2) {
    const std::string arg = argv[i];
    if (arg == "--draws") draws = std::atoi(argv[i + 1]);
    else if (arg == "--seconds") budget = std::atof(argv[i + 1]);
    else if (arg == "--threads") threads = std::max(1, std::atoi(argv[i + 1]));
    else if (arg == "--seed") seed = static_cast<unsigned>(std::strtoul(argv[i + 1], nullptr, 0));
    else {
      std::printf("unknown argument %s\n", argv[i]);
      return 2;
    }
  }
  azr::Config cfg;
  azr::config_reset(cfg, false);
  const int limit = cfg.check_limit;
  const auto t0 = std::chrono::steady_clock::now();
  code();

  // Weight one and zero
  std::mt19937 rng(seed);
  const int alone = trials_without_pair(rng, 200, limit);
  std::printf("weight one and zero with 1 to 40 wrong parity bits: closed form applied in %d of 200, no trial run\n",
              alone);

  // Weight two: right pairs drawn at random, each searched over all its trials
  std::mutex lock;
  Found overall[kGoals];
  std::vector<int> histogram[kGoals];
  int done = 0;
  long layouts = 0;
  long trial_count = 0;
  auto worker = [&](int w) {
    std::mt19937 draw(seed * 7919u + static_cast<unsigned>(w));
    for (;;) {
      {
        std::lock_guard<std::mutex> guard(lock);
        if (done >= draws || seconds_since(t0) > budget) return;
        ++done;
      }
      std::vector<int> pair;
      while (pair.size() < 2) {
        const int v = static_cast<int>(draw() % kK);
        if (pair.empty() || pair[0] != v) pair.push_back(v);
      }
      std::sort(pair.begin(), pair.end());
      const std::vector<std::vector<int>> trials = trials_of(pair);
      Found best[kGoals];
      long mine = 0;
      for (const auto &t : trials) {
        Search s;
        s.limit = limit;
        s.info  = pair;
        s.trial = t;
        for (int g = 0; g < kGoals; ++g) s.best[g] = best[g];
        s.run();
        mine += s.layouts;
        for (int g = 0; g < kGoals; ++g) best[g] = s.best[g];
      }
      std::lock_guard<std::mutex> guard(lock);
      layouts += mine;
      trial_count += static_cast<long>(trials.size());
      for (int g = 0; g < kGoals; ++g) {
        histogram[g].push_back(best[g].count);
        if (best[g].count < overall[g].count) overall[g] = best[g];
      }
    }
  };
  std::vector<std::thread> pool;
  for (int w = 0; w < threads; ++w) pool.emplace_back(worker, w);
  for (auto &th : pool) th.join();

  std::printf("weight two: %zu right pairs, %ld trials, %ld layouts of single parity bits, CHECK_LIMIT %d, %.0f s\n",
              histogram[0].size(), trial_count, layouts, limit, seconds_since(t0));
  int failures = 0;
  for (int g = 0; g < kGoals; ++g) {
    std::vector<int> h = histogram[g];
    std::sort(h.begin(), h.end());
    const long none = std::count(h.begin(), h.end(), kNone);
    std::printf("%s: fewest %s", kGoalName[g], overall[g].count == kNone ? "none found" : "");
    if (overall[g].count != kNone) std::printf("%d", overall[g].count);
    std::printf(", pairs without a construction %ld of %zu", none, h.size());
    if (none < static_cast<long>(h.size())) std::printf(", median of the others %d", h[(h.size() - none) / 2]);
    std::printf("\n");
    if (overall[g].count == kNone) continue;
    const Found &f = overall[g];
    const Outcome o = judge(f.info, f.trial, f.parity);
    bool flag = false;
    const std::vector<int> applied = decode(f, limit, flag);
    std::printf("  pair %d %d, trial %d %d %d, parity", f.info[0], f.info[1], f.trial[0], f.trial[1], f.trial[2]);
    for (int v : f.parity) std::printf(" %d", v);
    std::printf("\n  trial leaves %d%s, closed form leaves %d%s%s; the decoder applies", o.trial_left,
                o.supported ? " supported" : "", o.closed_left, o.closed_passes ? ", passing" : "",
                o.explained ? ", explained" : "");
    for (int v : applied) std::printf(" %d", v);
    std::printf("\n");
    const bool new_rule = g >= kNewFirst;
    const bool displaced = applied == f.trial;
    if (new_rule && !displaced) {
      std::printf("FAIL  %s: the decoder does not apply the trial\n", kGoalName[g]);
      ++failures;
    }
    if (!new_rule && o.explained && displaced) {
      std::printf("FAIL  %s: the decoder applies the trial over an explained closed form\n", kGoalName[g]);
      ++failures;
    }
  }
  std::printf("displacement search: %.0f s, %d failed\n", seconds_since(t0), failures);
  return failures || alone != 200 ? 1 : 0;
}
