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
constexpr size_t kLibrarySets = 256;  // least library sets kept
constexpr int kBases     = 64;      // supported layouts of a trial attacked for the passes
constexpr int kGrowths   = 400;     // growths tried on each of them
constexpr int kGrowthSlack = 8;     // trial's count beyond SUPPORT_LIMIT allowed while growing
constexpr size_t kPending = 512;    // supported layouts kept of a trial
constexpr int kLargest   = 20;
constexpr size_t kPlaceCandidates = 12;   // information positions of most checks in R tried as a trial
constexpr int kPlaceAttempts = 8;         // choices of singles for every placed trial
constexpr double kPlaceShare = 0.4;       // of the budget spent on placed trials
constexpr double kLibraryShare   = 0.08;    // of the budget spent on the library
constexpr double kLibrarySeconds = 120.0;      // parity bits beyond which no construction is kept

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
  std::vector<std::vector<int>>   info;

  Code() : checks(kN), parity(kChecks), info(kChecks) {
    std::vector<int> filled(kN, 0);
    for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
      const int first = azr_ldpc_layer_start[layer];
      for (int circ = first; circ < first + azr_ldpc_layer_size[layer]; ++circ) {
        for (int i = 0; i < azr::kZ; ++i) {
          const int row = azr::kZ * layer + i;
          const int col = azr::kZ * azr_ldpc_circ_col[circ] + (i + azr_ldpc_circ_shift[circ]) % azr::kZ;
          checks[col][filled[col]++] = row;
          if (col >= kK) parity[row].push_back(col);
          else info[row].push_back(col);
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

// Former rule: every odd check lies on a parity position with a further
// odd check. Parity positions count their odd checks first.
bool explained_old(const Parity &p) {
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

// Block columns in the order of Section 5.7
constexpr int kColumnOrder[16] = {129, 136, 142, 130, 137, 133, 140, 143, 131, 139, 135, 144, 132, 141, 134, 138};
constexpr int kPasses          = 3;

// Section 5.7 as written: three passes over the parity block columns, each
// column flipping at once every position with two or more checks in R.
// R is held as a list of rows, so the cost follows |R|, not the code size.
class Explainer {
 public:
  Explainer() : in_r_(kChecks, 0), listed_(kChecks, 0), hits_(kN - kK, 0) {}

  bool empties(const std::vector<int> &rows) {
    size_ = 0;
    list_.clear();
    for (int row : rows) toggle(row);
    for (int pass = 0; pass < kPasses && size_; ++pass)
      for (int column : kColumnOrder) {
        if (!size_) break;
        column_step(column);
      }
    const bool empty = size_ == 0;
    for (int row : list_) {
      in_r_[row]   = 0;
      listed_[row] = 0;
    }
    list_.clear();
    return empty;
  }

 private:
  void toggle(int row) {
    in_r_[row] ^= 1;
    size_ += in_r_[row] ? 1 : -1;
    if (in_r_[row] && !listed_[row]) {
      listed_[row] = 1;
      list_.push_back(row);
    }
  }

  void column_step(int column) {
    touched_.clear();
    for (int row : list_) {
      if (!in_r_[row]) continue;
      for (int q : code().parity[row]) {
        if (q / azr::kZ != column) continue;
        if (hits_[q - kK]++ == 0) touched_.push_back(q);
      }
    }

    // Positions of one column share no check, so the flips commute
    flips_.clear();
    for (int q : touched_) {
      if (hits_[q - kK] >= 2) flips_.push_back(q);
      hits_[q - kK] = 0;
    }
    for (int q : flips_)
      for (int row : code().checks[q]) toggle(row);

    // Rows that left R come off the list
    size_t keep = 0;
    for (int row : list_) {
      if (in_r_[row]) list_[keep++] = row;
      else listed_[row] = 0;
    }
    list_.resize(keep);
  }

  std::vector<uint8_t> in_r_;
  std::vector<uint8_t> listed_;
  std::vector<uint8_t> hits_;
  std::vector<int>     list_;
  std::vector<int>     touched_;
  std::vector<int>     flips_;
  int                  size_ = 0;
};

bool explained_new(const std::vector<int> &rows) {
  thread_local Explainer explainer;
  return explainer.empties(rows);
}

std::vector<int> rows_of(const Parity &p) {
  std::vector<int> rows;
  for (int row = 0; row < kChecks; ++row)
    if (p.odd[row]) rows.push_back(row);
  return rows;
}

// Checks that an odd number of the positions touch
std::vector<int> odd_rows(const std::vector<int> &positions) {
  thread_local std::vector<uint8_t> odd(kChecks, 0);
  std::vector<int> touched;
  for (int v : positions)
    for (int row : code().checks[v]) {
      if (!odd[row]) touched.push_back(row);
      odd[row] ^= 1;
    }
  std::vector<int> rows;
  for (int row : touched) {
    if (odd[row]) rows.push_back(row);
    odd[row] = 0;
  }
  std::sort(rows.begin(), rows.end());
  rows.erase(std::unique(rows.begin(), rows.end()), rows.end());
  return rows;
}

struct Outcome {
  bool supported     = false;   // every trial position has three checks in U
  int  trial_left    = 0;
  int  closed_left   = 0;
  bool closed_passes = false;   // by count or support, explained aside
  bool explained_old = false;
  bool explained_new = false;
};

Outcome judge(const std::vector<int> &info, const std::vector<int> &trial, const std::vector<int> &parity,
              int limit) {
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
  o.closed_passes = o.closed_left <= limit || (info_supported && o.closed_left <= azr::kSupportLimit);
  o.explained_old = explained_old(closed);
  o.explained_new = explained_new(rows_of(closed));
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

// Fewest wrong parity bits found for one right pair, by goal
enum Goal { kNoneFirst, kNoneFailing, kOldFirst, kOldFailing, kNewFirst, kNewFailing, kGoals };
const char *const kGoalName[kGoals] = {
    "no explanation, trial ranked first",
    "no explanation, closed form failing the LDPC test",
    "former rule, trial ranked first",
    "former rule, closed form failing the LDPC test",
    "three passes of Section 5.7, trial ranked first",
    "three passes of Section 5.7, closed form failing the LDPC test",
};

// Strategies that reach a construction
enum Strategy { kSingles, kHub, kGrown, kJoined, kPlaced, kStrategies };
const char *const kStrategyName[kStrategies] = {
    "multi-hit bits and singles",
    "singles with three cancellers",
    "support grown until three passes fail",
    "support joined by a shifted library set",
    "trial placed on a shifted library set",
};

struct Found {
  int              count    = kNone;
  int              strategy = kSingles;
  std::vector<int> info;
  std::vector<int> trial;
  std::vector<int> parity;
};

// ============================================================================
// Sets that three passes leave
// ============================================================================

// A parity position moved by s within its circulant. The code is
// quasi-cyclic and the passes go by block column, so a shifted set keeps
// its outcome.
int shifted(int v, int s) {
  const int column = v / azr::kZ;
  return column * azr::kZ + (v % azr::kZ + s + azr::kZ) % azr::kZ;
}

std::vector<int> shifted(const std::vector<int> &set, int s) {
  std::vector<int> out;
  for (int v : set) out.push_back(shifted(v, s));
  return out;
}

bool contains(const std::vector<int> &set, int v) { return std::find(set.begin(), set.end(), v) != set.end(); }

bool left_by_passes(const std::vector<int> &parity) { return !explained_new(odd_rows(parity)); }

// Parity positions on a check of R, not already in the set
std::vector<int> neighbours(const std::vector<int> &set, const std::vector<int> &rows) {
  std::vector<int> out;
  for (int row : rows)
    for (int q : code().parity[row])
      if (!contains(set, q)) out.push_back(q);
  return out;
}

// Bits dropped in random order while the predicate holds
template <typename Keep>
void minimize(std::vector<int> &set, std::mt19937 &rng, Keep keep) {
  bool shrunk = true;
  while (shrunk) {
    shrunk = false;
    std::vector<int> order = set;
    std::shuffle(order.begin(), order.end(), rng);
    for (int v : order) {
      std::vector<int> smaller;
      for (int w : set)
        if (w != v) smaller.push_back(w);
      if (!smaller.empty() && keep(smaller)) {
        set    = smaller;
        shrunk = true;
      }
    }
  }
}

// Clustered sets grown from one random parity bit, each new bit on a check
// of R, until three passes fail to empty R, then minimized. Sets are kept
// at their least shift, without repeats.
struct Library {
  std::vector<std::vector<int>> sets;
  long grown  = 0;
  long failed = 0;

  static std::vector<int> canonical(const std::vector<int> &set) {
    std::vector<int> best;
    for (int s = 0; s < azr::kZ; ++s) {
      std::vector<int> t = shifted(set, s);
      std::sort(t.begin(), t.end());
      if (best.empty() || t < best) best = t;
    }
    return best;
  }

  static bool grow(std::mt19937 &rng, std::vector<int> &set) {
    set = {kK + static_cast<int>(rng() % (kN - kK))};
    while (set.size() < 48) {
      const std::vector<int> near = neighbours(set, odd_rows(set));
      if (near.empty()) return false;
      set.push_back(near[rng() % near.size()]);
      if (left_by_passes(set)) {
        minimize(set, rng, left_by_passes);
        set = canonical(set);
        return true;
      }
    }
    return false;
  }

  void build(double seconds, int threads, unsigned seed) {
    std::mutex lock;
    const auto t0 = std::chrono::steady_clock::now();
    auto worker = [&](int w) {
      std::mt19937 rng(seed * 104729u + static_cast<unsigned>(w));
      while (seconds_since(t0) < seconds) {
        std::vector<int> set;
        const bool left = grow(rng, set);
        std::lock_guard<std::mutex> guard(lock);
        ++grown;
        if (!left) continue;
        ++failed;
        if (std::find(sets.begin(), sets.end(), set) == sets.end()) sets.push_back(set);
      }
    };
    std::vector<std::thread> pool;
    for (int w = 0; w < threads; ++w) pool.emplace_back(worker, w);
    for (auto &th : pool) th.join();
    std::sort(sets.begin(), sets.end(), [](const std::vector<int> &x, const std::vector<int> &y) {
      return x.size() < y.size() || (x.size() == y.size() && x < y);
    });
    if (sets.size() > kLibrarySets) sets.resize(kLibrarySets);
  }
};

Library library;
std::chrono::steady_clock::time_point deadline;

// ============================================================================
// Search
// ============================================================================

struct Search {
  int              limit;
  std::vector<int> info;
  std::vector<int> trial;
  std::vector<int> needed;          // checks that the parity bits must make odd
  std::vector<uint8_t> in_s;        // checks of the pair and the trial
  Found            best[kGoals];
  long             layouts = 0;
  long             bases   = 0;     // supported layouts attacked for the passes
  long             grown   = 0;     // growths and library joins tried
  long             joined  = 0;
  std::mt19937     rng;
  std::vector<std::vector<int>> pending;   // supported layouts of this trial
  Found            nearest;                // least trial count with support and R left, in count

  bool single(int v) const {
    int hits = 0;
    for (int row : code().checks[v]) hits += in_s[row];
    return hits == 1;
  }

  // Judges a layout and keeps it where it beats a goal. Returns whether
  // the trial passes the LDPC test.
  bool record(const std::vector<int> &parity, int strategy) {
    const int n = static_cast<int>(parity.size());
    int left = 0;
    const bool passes = trial_passes(info, trial, parity, limit, left);
    bool wanted = false;
    for (int g = 0; g < kGoals; ++g) wanted = wanted || n < best[g].count;
    if (!passes || !wanted) return passes;
    const Outcome o = judge(info, trial, parity, limit);
    const bool reached[kGoals] = {true,
                                  !o.closed_passes,
                                  !o.explained_old,
                                  !o.explained_old && !o.closed_passes,
                                  !o.explained_new,
                                  !o.explained_new && !o.closed_passes};
    for (int g = 0; g < kGoals; ++g) {
      if (!reached[g] || n >= best[g].count) continue;
      best[g].count    = n;
      best[g].strategy = strategy;
      best[g].info     = info;
      best[g].trial    = trial;
      best[g].parity   = parity;
    }
    return passes;
  }

  // Three checks of every trial position in U
  bool supports(const std::vector<int> &parity) const {
    Parity u;
    for (int v : parity) u.flip(v);
    for (int v : info) u.flip(v);
    for (int t : trial) {
      int in_u = 0;
      for (int row : code().checks[t]) in_u += u.odd[row];
      if (in_u < azr::kSupportChecks) return false;
    }
    return true;
  }

  bool closed_fails(const std::vector<int> &parity) const {
    const Outcome o = judge(info, trial, parity, limit);
    return !o.closed_passes;
  }

  // A set that keeps the support and that three passes leave, minimized
  // for the trial alone and again with the closed form failing
  void finish(const std::vector<int> &start, int strategy) {
    std::vector<int> set = start;
    minimize(set, rng, [&](const std::vector<int> &v) { return supports(v) && left_by_passes(v); });
    record(set, strategy);
    int left = 0;
    trial_passes(info, trial, set, limit, left);
    if (left < nearest.count) {
      nearest.count    = left;
      nearest.strategy = strategy;
      nearest.info     = info;
      nearest.trial    = trial;
      nearest.parity   = set;
    }
    std::vector<int> failing = start;
    if (!closed_fails(failing)) return;
    minimize(failing, rng,
             [&](const std::vector<int> &v) { return supports(v) && left_by_passes(v) && closed_fails(v); });
    record(failing, strategy);
  }

  int bound() const {
    return std::min(kLargest, std::max(best[kNewFirst].count, best[kNewFailing].count) - 1);
  }

  // Bits added on checks of R, one at a time, until three passes fail.
  // Half the picks take a position with two or more checks in R, which
  // keeps R from growing, and a pick that takes the trial's count far past
  // SUPPORT_LIMIT or drops its support is refused.
  void grow_from(const std::vector<int> &base) {
    for (int g = 0; g < kGrowths; ++g) {
      if (std::chrono::steady_clock::now() > deadline) return;
      std::vector<int> set = base;
      int refused = 0;
      while (static_cast<int>(set.size()) < bound() && refused < 16) {
        const std::vector<int> rows = odd_rows(set);
        std::vector<int> near = neighbours(set, rows);
        if (near.empty()) break;
        if (rng() & 1) {
          std::sort(near.begin(), near.end());
          std::vector<int> doubled;
          for (size_t k = 1; k < near.size(); ++k)
            if (near[k] == near[k - 1] && (doubled.empty() || doubled.back() != near[k])) doubled.push_back(near[k]);
          if (!doubled.empty()) near = doubled;
        }
        set.push_back(near[rng() % near.size()]);
        ++grown;
        int left = 0;
        trial_passes(info, trial, set, limit, left);
        if (left > azr::kSupportLimit + kGrowthSlack || !supports(set)) {
          set.pop_back();
          ++refused;
          continue;
        }
        if (left_by_passes(set)) {
          finish(set, kGrown);
          break;
        }
      }
    }
  }

  // A library set shifted so that one of its bits falls on a bit of the
  // layout, or one of its checks on a check of a trial position
  void join_with(const std::vector<int> &base) {
    std::vector<int> rows;
    for (int t : trial)
      for (int row : code().checks[t]) rows.push_back(row);
    for (const auto &set : library.sets) {
      if (std::chrono::steady_clock::now() > deadline) return;
      if (static_cast<int>(set.size()) > bound()) break;
      std::vector<int> shifts;
      for (int b : set) {
        for (int s : base)
          if (s / azr::kZ == b / azr::kZ) shifts.push_back((s - b + azr::kZ) % azr::kZ);
        for (int c : code().checks[b])
          for (int row : rows)
            if (row / azr::kZ == c / azr::kZ) shifts.push_back((row - c + azr::kZ) % azr::kZ);
      }
      std::sort(shifts.begin(), shifts.end());
      shifts.erase(std::unique(shifts.begin(), shifts.end()), shifts.end());
      for (int s : shifts) {
        std::vector<int> joined_set = base;
        for (int v : shifted(set, s))
          if (!contains(joined_set, v)) joined_set.push_back(v);
        ++joined;
        if (supports(joined_set) && left_by_passes(joined_set)) finish(joined_set, kJoined);
      }
    }
  }

  // The smallest supported layouts of the trial, attacked for the passes
  void attack() {
    std::sort(pending.begin(), pending.end());
    pending.erase(std::unique(pending.begin(), pending.end()), pending.end());
    std::vector<std::pair<int, size_t>> order;
    for (size_t k = 0; k < pending.size(); ++k) {
      int left = 0;
      trial_passes(info, trial, pending[k], limit, left);
      order.emplace_back(left + 4 * static_cast<int>(pending[k].size()), k);
    }
    std::sort(order.begin(), order.end());
    std::vector<std::vector<int>> sorted;
    for (const auto &o : order) sorted.push_back(pending[o.second]);
    pending = sorted;
    for (size_t k = 0; k < pending.size() && k < static_cast<size_t>(kBases); ++k) {
      if (static_cast<int>(pending[k].size()) >= bound()) continue;
      ++bases;
      grow_from(pending[k]);
      join_with(pending[k]);
    }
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
          if (record(p, kHub) && pending.size() < kPending) pending.push_back(p);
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
          if (trimmed.size() < p.size()) record(trimmed, kHub);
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
      if (work.count() <= azr::kSupportLimit && wanted && record(parity, kSingles) && pending.size() < kPending)
        pending.push_back(parity);
      if (work.count() > kHubReach || n + 3 >= best[kOldFailing].count) return;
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
      if (n + 3 < best[kOldFailing].count || n < best[kNoneFailing].count || n < best[kNewFirst].count ||
          n < best[kNewFailing].count)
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
    rng.seed(static_cast<unsigned>(info[0] * 40009 + info[1]) ^ static_cast<unsigned>(trial[0] * 977 + trial[2]));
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
    attack();
  }
};

// ============================================================================
// Trials placed on library sets
// ============================================================================

// A library set is shifted at random and the trial is chosen among the
// information positions with the most checks in its R. The pair is what
// has the trial's syndromes, and singles on the trial's other checks
// complete the support.
struct Placement {
  int   limit;
  long  placed = 0;   // shifted sets tried
  long  triples = 0;  // trials with a pair in range
  Found best[kGoals];
  Found nearest;

  void run(std::mt19937 &rng, std::chrono::steady_clock::time_point until) {
    if (library.sets.empty()) return;
    while (std::chrono::steady_clock::now() < until) {
      const std::vector<int> &set = library.sets[rng() % library.sets.size()];
      const std::vector<int> base = shifted(set, static_cast<int>(rng() % azr::kZ));
      ++placed;
      const std::vector<int> rows = odd_rows(base);
      std::vector<int> hits(kK, 0);
      std::vector<int> on;
      for (int v : info_on(rows))
        if (hits[v]++ == 0) on.push_back(v);
      std::sort(on.begin(), on.end(), [&](int a, int b) { return hits[a] > hits[b] || (hits[a] == hits[b] && a < b); });
      if (on.size() > kPlaceCandidates) on.resize(kPlaceCandidates);
      for (size_t i = 0; i < on.size(); ++i)
        for (size_t j = i + 1; j < on.size(); ++j)
          for (size_t k = j + 1; k < on.size(); ++k) {
            const int missing = 9 - std::min(3, hits[on[i]]) - std::min(3, hits[on[j]]) - std::min(3, hits[on[k]]);
            if (static_cast<int>(base.size()) + missing >= bound()) continue;
            place({on[i], on[j], on[k]}, base, rng);
          }
    }
  }

  int bound() const { return std::min(kLargest + 1, std::max(best[kNewFirst].count, best[kNewFailing].count)); }

  // Information positions on the rows, once for every row
  static std::vector<int> info_on(const std::vector<int> &rows) {
    std::vector<int> out;
    for (int row : rows)
      for (int v : code().info[row]) out.push_back(v);
    return out;
  }

  void place(std::vector<int> trial, const std::vector<int> &base, std::mt19937 &rng) {
    const int s1 = element(trial[0]) ^ element(trial[1]) ^ element(trial[2]);
    const int s3 = azr::gf_cube(element(trial[0])) ^ azr::gf_cube(element(trial[1])) ^ azr::gf_cube(element(trial[2]));
    int roots[2];
    if (s1 == 0 || azr::outer_solve(s1, s3, roots) != 2 || !roots[0] || !roots[1]) return;
    std::vector<int> pair = {azr::outer_position(roots[0]), azr::outer_position(roots[1])};
    if (pair[0] == kNoPos || pair[1] == kNoPos) return;
    for (int p : pair)
      if (contains(trial, p)) return;
    std::sort(pair.begin(), pair.end());
    std::sort(trial.begin(), trial.end());
    ++triples;
    Search s;
    s.limit = limit;
    s.info  = pair;
    s.trial = trial;
    s.rng.seed(rng());
    for (int g = 0; g < kGoals; ++g) s.best[g] = best[g];

    // Singles on the checks of U that the support still lacks, chosen at
    // random among the parity positions of each check
    for (int attempt = 0; attempt < kPlaceAttempts; ++attempt) {
      std::vector<int> set = base;
      for (int t : trial) {
        const std::vector<int> u = odd_rows(joined(set, pair));
        int in_u = 0;
        std::vector<int> out;
        for (int row : code().checks[t]) {
          if (std::binary_search(u.begin(), u.end(), row)) ++in_u;
          else out.push_back(row);
        }
        std::shuffle(out.begin(), out.end(), rng);
        for (int k = 0; in_u + k < azr::kSupportChecks && k < static_cast<int>(out.size()); ++k) {
          const std::vector<int> &q = code().parity[out[k]];
          if (!q.empty()) set.push_back(q[rng() % q.size()]);
        }
      }
      std::sort(set.begin(), set.end());
      set.erase(std::unique(set.begin(), set.end()), set.end());
      if (static_cast<int>(set.size()) >= bound()) continue;
      if (s.supports(set) && left_by_passes(set)) s.finish(set, kPlaced);
    }
    for (int g = 0; g < kGoals; ++g) best[g] = s.best[g];
    if (s.nearest.count < nearest.count) nearest = s.nearest;
  }

  static std::vector<int> joined(const std::vector<int> &a, const std::vector<int> &b) {
    std::vector<int> out = a;
    out.insert(out.end(), b.begin(), b.end());
    return out;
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
  auto after = [&](double seconds) {
    return t0 + std::chrono::duration_cast<std::chrono::steady_clock::duration>(std::chrono::duration<double>(seconds));
  };
  const auto end = after(budget);
  deadline       = after(budget * (1.0 - kPlaceShare));
  code();
  int failures = 0;

  // Weight one and zero
  std::mt19937 rng(seed);
  const int alone = trials_without_pair(rng, 200, limit);
  std::printf("weight one and zero with 1 to 40 wrong parity bits: closed form applied in %d of 200, no trial run\n",
              alone);
  if (alone != 200) ++failures;

  // Library of sets that three passes leave
  library.build(std::min(kLibraryShare * budget, kLibrarySeconds), threads, seed);
  std::vector<long> sizes(49, 0);
  for (const auto &set : library.sets) ++sizes[set.size()];
  std::printf("library: %ld clustered sets grown, %ld left by three passes, %zu distinct minimal sets kept, sizes",
              library.grown, library.failed, library.sets.size());
  for (size_t n = 0; n < sizes.size(); ++n)
    if (sizes[n]) std::printf(" %zu:%ld", n, sizes[n]);
  std::vector<long> spans(4 * 48 + 1, 0);
  for (const auto &set : library.sets) ++spans[odd_rows(set).size()];
  std::printf(", |R|");
  for (size_t n = 0; n < spans.size(); ++n)
    if (spans[n]) std::printf(" %zu:%ld", n, spans[n]);
  std::printf("\n");

  // The model's explanation against this one, on the library and on
  // clustered and random sets
  {
    int agree = 0;
    int total = 0;
    int left  = 0;
    std::mt19937 draw(seed + 17u);
    std::vector<std::vector<int>> probes = library.sets;
    for (int n = 0; n < 4000; ++n) {
      std::vector<int> set = {kK + static_cast<int>(draw() % (kN - kK))};
      const int size = 1 + n % 48;
      while (static_cast<int>(set.size()) < size) {
        std::vector<int> near = neighbours(set, odd_rows(set));
        const bool clustered = n % 2 == 0 && !near.empty();
        const int v = clustered ? near[draw() % near.size()] : kK + static_cast<int>(draw() % (kN - kK));
        if (!contains(set, v)) set.push_back(v);
      }
      probes.push_back(set);
    }
    for (const auto &set : probes) {
      const std::vector<int> rows = odd_rows(set);
      const bool mine = explained_new(rows);
      agree += mine == azr::parity_explained(rows);
      left += !mine;
      ++total;
    }
    std::printf("explanation against the model: %d of %d sets agree, %d of them left by three passes\n", agree, total,
                left);
    if (agree != total) {
      std::printf("FAIL  the model's explanation differs from Section 5.7 on %d sets\n", total - agree);
      ++failures;
    }
  }

  // Weight two: right pairs drawn at random, each searched over all its trials
  std::mutex lock;
  Found overall[kGoals];
  std::vector<int> histogram[kGoals];
  int done = 0;
  long layouts = 0;
  long trial_count = 0;
  long bases = 0;
  long grown = 0;
  long joined = 0;
  Found nearest;
  auto worker = [&](int w) {
    std::mt19937 draw(seed * 7919u + static_cast<unsigned>(w));
    for (;;) {
      {
        std::lock_guard<std::mutex> guard(lock);
        if (done >= draws || std::chrono::steady_clock::now() > deadline) return;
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
      Found near;
      long mine[4] = {0, 0, 0, 0};
      for (const auto &t : trials) {
        Search s;
        s.limit = limit;
        s.info  = pair;
        s.trial = t;
        for (int g = 0; g < kGoals; ++g) s.best[g] = best[g];
        s.run();
        mine[0] += s.layouts;
        mine[1] += s.bases;
        mine[2] += s.grown;
        mine[3] += s.joined;
        for (int g = 0; g < kGoals; ++g) best[g] = s.best[g];
        if (s.nearest.count < near.count) near = s.nearest;
      }
      std::lock_guard<std::mutex> guard(lock);
      if (near.count < nearest.count) nearest = near;
      layouts += mine[0];
      bases += mine[1];
      grown += mine[2];
      joined += mine[3];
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

  // Trials placed on library sets, with the pairs that they imply
  {
    std::vector<Placement> placements(threads);
    std::vector<std::thread> placers;
    for (int w = 0; w < threads; ++w)
      placers.emplace_back([&, w] {
        std::mt19937 draw(seed * 65537u + static_cast<unsigned>(w));
        placements[w].limit = limit;
        placements[w].run(draw, end);
      });
    for (auto &th : placers) th.join();
    long placed = 0;
    long triples = 0;
    for (const auto &p : placements) {
      placed += p.placed;
      triples += p.triples;
      for (int g = 0; g < kGoals; ++g)
        if (p.best[g].count < overall[g].count) overall[g] = p.best[g];
      if (p.nearest.count < nearest.count) nearest = p.nearest;
    }
    std::printf("placed trials: %ld shifted library sets, %ld trials with a pair in range, %.0f s\n", placed, triples,
                seconds_since(t0));
  }
  std::printf("three passes: %ld supported layouts attacked, %ld bits added by growth, %ld library joins tried\n", bases,
              grown, joined);
  if (nearest.count == kNone) {
    std::printf("nearest: no supported layout that three passes leave\n");
  } else {
    std::printf("nearest: trial leaves %d checks (SUPPORT_LIMIT %d) with its positions supported and R left by three "
                "passes, %zu parity bits, by %s\n",
                nearest.count, azr::kSupportLimit, nearest.parity.size(), kStrategyName[nearest.strategy]);
  }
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

    // Decoded by the model, which must follow the three passes
    const Found &f = overall[g];
    const Outcome o = judge(f.info, f.trial, f.parity, limit);
    bool flag = false;
    const std::vector<int> applied = decode(f, limit, flag);
    std::printf("  by %s: pair %d %d, trial %d %d %d, parity", kStrategyName[f.strategy], f.info[0], f.info[1],
                f.trial[0], f.trial[1], f.trial[2]);
    for (int v : f.parity) std::printf(" %d", v);
    std::printf("\n  trial leaves %d%s, closed form leaves %d%s, %s by the former rule, %s by three passes; "
                "the decoder applies",
                o.trial_left, o.supported ? " supported" : "", o.closed_left, o.closed_passes ? ", passing" : "",
                o.explained_old ? "explained" : "unexplained", o.explained_new ? "explained" : "unexplained");
    for (int v : applied) std::printf(" %d", v);
    std::printf("%s\n", flag ? " as explained" : "");
    const std::vector<int> expected = o.explained_new ? f.info : f.trial;
    if (applied != expected || flag != o.explained_new) {
      std::printf("FAIL  %s: the decoder does not follow the three passes\n", kGoalName[g]);
      ++failures;
    }
  }
  std::printf("displacement search: %.0f s, %d failed\n", seconds_since(t0), failures);
  return failures ? 1 : 0;
}
