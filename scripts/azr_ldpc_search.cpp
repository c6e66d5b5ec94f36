// ============================================================================
// azr_ldpc_search.cpp : LDPC base matrix and shift search
// ============================================================================

#include <algorithm>
#include <cmath>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <vector>

namespace {

constexpr int kRows      = 16;
constexpr int kCols      = 145;
constexpr int kInfoCols  = 129;
constexpr int kWeight    = 4;
constexpr int kZ         = 256;
constexpr int kEdges     = kCols * kWeight;

// ----------------------------------------------------------------------------
// Random numbers
// ----------------------------------------------------------------------------

// A fixed generator keeps the result identical on every host.
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed) {}
  uint64_t next() {
    uint64_t z = (state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  int below(int n) { return static_cast<int>(next() % static_cast<uint64_t>(n)); }
  double unit() { return static_cast<double>(next() >> 11) * (1.0 / 9007199254740992.0); }
};

using RowSet = std::array<int, kWeight>;

bool adjacent(int a, int b) {
  int d = (a - b + kRows) % kRows;
  return d == 1 || d == kRows - 1;
}

// ----------------------------------------------------------------------------
// Row sets
// ----------------------------------------------------------------------------

std::vector<RowSet> all_row_sets() {
  std::vector<RowSet> sets;
  for (int a = 0; a < kRows; ++a)
    for (int b = a + 1; b < kRows; ++b)
      for (int c = b + 1; c < kRows; ++c)
        for (int d = c + 1; d < kRows; ++d) {
          RowSet s = {a, b, c, d};
          bool ok = true;
          for (int i = 0; i < kWeight; ++i)
            for (int j = i + 1; j < kWeight; ++j)
              if (adjacent(s[i], s[j])) ok = false;
          if (ok) sets.push_back(s);
        }
  return sets;
}

struct RowDesign {
  std::array<int, kRows> target{};
  std::vector<RowSet> cols;

  double cost() const {
    std::array<int, kRows> deg{};
    int pair[kRows][kRows] = {};
    int chains = 0;
    for (const RowSet &s : cols) {
      for (int i = 0; i < kWeight; ++i) {
        ++deg[s[i]];
        for (int j = i + 1; j < kWeight; ++j) {
          ++pair[s[i]][s[j]];
          ++pair[s[j]][s[i]];
        }
      }
      // a column in layers r, r+2 and r+4 cannot be placed well in layer r+2
      for (int r = 0; r < kRows; ++r) {
        bool h0 = false, h2 = false, h4 = false;
        for (int i = 0; i < kWeight; ++i) {
          h0 |= s[i] == r;
          h2 |= s[i] == (r + 2) % kRows;
          h4 |= s[i] == (r + 4) % kRows;
        }
        chains += h0 && h2 && h4;
      }
    }
    double degree_cost = 0.0;
    for (int r = 0; r < kRows; ++r) degree_cost += (deg[r] - target[r]) * (deg[r] - target[r]);
    double pair_cost = 0.0;
    double triangle_cost = 0.0;
    for (int a = 0; a < kRows; ++a)
      for (int b = a + 1; b < kRows; ++b) {
        pair_cost += pair[a][b] * pair[a][b];
        for (int c = b + 1; c < kRows; ++c) triangle_cost += pair[a][b] * pair[b][c] * pair[a][c];
      }
    return 1.0e6 * degree_cost + 1.0 * triangle_cost + 2.0 * pair_cost + 40.0 * chains;
  }
};

RowDesign design_rows(Rng &rng) {
  std::vector<RowSet> sets = all_row_sets();
  RowDesign design;
  for (int r = 0; r < kRows; ++r) design.target[r] = (r == 0 || r == 8) ? 38 : 36;
  for (int c = 0; c < kCols; ++c) design.cols.push_back(sets[rng.below(static_cast<int>(sets.size()))]);

  double cost = design.cost();
  double temperature = 2000.0;
  const int steps = 400000;
  for (int step = 0; step < steps; ++step) {
    int c = rng.below(kCols);
    RowSet old = design.cols[c];
    design.cols[c] = sets[rng.below(static_cast<int>(sets.size()))];
    double next = design.cost();
    if (next <= cost || rng.unit() < std::exp((cost - next) / temperature)) {
      cost = next;
    } else {
      design.cols[c] = old;
    }
    temperature *= 0.99997;
    if (temperature < 0.05) temperature = 0.05;
  }
  std::fprintf(stderr, "row design cost %.1f\n", cost);
  return design;
}

// Rank over GF(2) of the base columns given, as 16-bit masks.
int base_rank(const std::vector<uint32_t> &masks) {
  std::vector<uint32_t> m = masks;
  int rank = 0;
  for (int bit = 0; bit < kRows; ++bit) {
    int pivot = -1;
    for (size_t i = rank; i < m.size(); ++i)
      if ((m[i] >> bit) & 1u) {
        pivot = static_cast<int>(i);
        break;
      }
    if (pivot < 0) continue;
    std::swap(m[rank], m[pivot]);
    for (size_t i = 0; i < m.size(); ++i)
      if (static_cast<int>(i) != rank && ((m[i] >> bit) & 1u)) m[i] ^= m[rank];
    ++rank;
  }
  return rank;
}

// Moves 16 columns whose base matrix has rank 15 to the parity positions.
bool place_parity(std::vector<RowSet> &cols) {
  auto mask = [](const RowSet &s) {
    uint32_t m = 0;
    for (int r : s) m |= 1u << r;
    return m;
  };
  std::vector<int> chosen;
  std::vector<uint32_t> masks;
  for (int c = 0; c < kCols && static_cast<int>(chosen.size()) < kRows - 1; ++c) {
    masks.push_back(mask(cols[c]));
    if (base_rank(masks) == static_cast<int>(masks.size())) {
      chosen.push_back(c);
    } else {
      masks.pop_back();
    }
  }
  if (static_cast<int>(chosen.size()) != kRows - 1) return false;
  for (int c = 0; c < kCols; ++c)
    if (std::find(chosen.begin(), chosen.end(), c) == chosen.end()) {
      chosen.push_back(c);
      break;
    }
  std::vector<RowSet> info;
  std::vector<RowSet> parity;
  for (int c = 0; c < kCols; ++c) {
    if (std::find(chosen.begin(), chosen.end(), c) == chosen.end()) {
      info.push_back(cols[c]);
    }
  }
  for (int c : chosen) parity.push_back(cols[c]);
  std::sort(info.begin(), info.end());
  std::sort(parity.begin(), parity.end());
  cols = info;
  cols.insert(cols.end(), parity.begin(), parity.end());
  return true;
}

// ----------------------------------------------------------------------------
// Base cycles
// ----------------------------------------------------------------------------

struct Cycle {
  int length;
  int edge[6];
  int sign[6];
};

struct Graph {
  std::vector<RowSet> cols;
  int edge_of[kRows][kCols];
  std::vector<Cycle> cycles;
  std::vector<std::vector<std::pair<int, int>>> cycles_of_edge;  // cycle, sign

  explicit Graph(const std::vector<RowSet> &c) : cols(c) {
    for (auto &row : edge_of)
      for (int &e : row) e = -1;
    for (int col = 0; col < kCols; ++col)
      for (int k = 0; k < kWeight; ++k) edge_of[cols[col][k]][col] = col * kWeight + k;

    // four-cycles
    for (int c1 = 0; c1 < kCols; ++c1)
      for (int c2 = c1 + 1; c2 < kCols; ++c2)
        for (int a = 0; a < kRows; ++a)
          for (int b = a + 1; b < kRows; ++b) {
            if (edge_of[a][c1] < 0 || edge_of[b][c1] < 0) continue;
            if (edge_of[a][c2] < 0 || edge_of[b][c2] < 0) continue;
            Cycle cy{};
            cy.length = 4;
            int e[4] = {edge_of[a][c1], edge_of[b][c1], edge_of[b][c2], edge_of[a][c2]};
            for (int i = 0; i < 4; ++i) {
              cy.edge[i] = e[i];
              cy.sign[i] = (i % 2 == 0) ? 1 : -1;
            }
            cycles.push_back(cy);
          }

    // six-cycles a -c1- b -c2- c -c3- a with a < b < c
    for (int a = 0; a < kRows; ++a)
      for (int b = a + 1; b < kRows; ++b)
        for (int c = b + 1; c < kRows; ++c)
          for (int c1 = 0; c1 < kCols; ++c1) {
            if (edge_of[a][c1] < 0 || edge_of[b][c1] < 0) continue;
            for (int c2 = 0; c2 < kCols; ++c2) {
              if (c2 == c1 || edge_of[b][c2] < 0 || edge_of[c][c2] < 0) continue;
              for (int c3 = 0; c3 < kCols; ++c3) {
                if (c3 == c1 || c3 == c2 || edge_of[c][c3] < 0 || edge_of[a][c3] < 0) continue;
                Cycle cy{};
                cy.length = 6;
                int e[6] = {edge_of[a][c1], edge_of[b][c1], edge_of[b][c2],
                            edge_of[c][c2], edge_of[c][c3], edge_of[a][c3]};
                for (int i = 0; i < 6; ++i) {
                  cy.edge[i] = e[i];
                  cy.sign[i] = (i % 2 == 0) ? 1 : -1;
                }
                cycles.push_back(cy);
              }
            }
          }

    cycles_of_edge.assign(kEdges, {});
    for (size_t k = 0; k < cycles.size(); ++k)
      for (int i = 0; i < cycles[k].length; ++i)
        cycles_of_edge[cycles[k].edge[i]].push_back({static_cast<int>(k), cycles[k].sign[i]});
  }
};

// ----------------------------------------------------------------------------
// Shift search
// ----------------------------------------------------------------------------

struct Shifts {
  const Graph &graph;
  std::vector<int> shift;
  std::vector<int> value;
  std::vector<int> violated;
  std::vector<int> slot;

  Shifts(const Graph &g, Rng &rng) : graph(g), shift(kEdges), value(g.cycles.size()), slot(g.cycles.size(), -1) {
    for (int &s : shift) s = rng.below(kZ);
    for (size_t k = 0; k < g.cycles.size(); ++k) {
      int v = 0;
      for (int i = 0; i < g.cycles[k].length; ++i) v += g.cycles[k].sign[i] * shift[g.cycles[k].edge[i]];
      value[k] = ((v % kZ) + kZ) % kZ;
      if (value[k] == 0) add(static_cast<int>(k));
    }
  }

  void add(int k) {
    slot[k] = static_cast<int>(violated.size());
    violated.push_back(k);
  }

  void remove(int k) {
    int last = violated.back();
    violated[slot[k]] = last;
    slot[last] = slot[k];
    violated.pop_back();
    slot[k] = -1;
  }

  // Violations through edge e for every change delta of its shift.
  void histogram(int e, int *hist) const {
    std::memset(hist, 0, sizeof(int) * kZ);
    for (const auto &[k, sign] : graph.cycles_of_edge[e]) {
      int delta = ((-sign * value[k]) % kZ + kZ) % kZ;
      ++hist[delta];
    }
  }

  void apply(int e, int delta) {
    shift[e] = (shift[e] + delta) % kZ;
    for (const auto &[k, sign] : graph.cycles_of_edge[e]) {
      bool was = value[k] == 0;
      value[k] = ((value[k] + sign * delta) % kZ + kZ) % kZ;
      bool now = value[k] == 0;
      if (was && !now) remove(k);
      if (!was && now) add(k);
    }
  }
};

void search_shifts(Shifts &state, Rng &rng, long max_steps) {
  int hist[kZ];
  long step = 0;
  size_t best = state.violated.size();
  while (!state.violated.empty() && step < max_steps) {
    int k = state.violated[rng.below(static_cast<int>(state.violated.size()))];
    const Cycle &cy = state.graph.cycles[k];
    int best_edge = -1;
    int best_delta = 0;
    int best_gain = 1 << 30;
    int ties = 0;
    bool noisy = rng.unit() < 0.05;
    int noisy_edge = cy.edge[rng.below(cy.length)];
    for (int i = 0; i < cy.length; ++i) {
      int e = cy.edge[i];
      if (noisy && e != noisy_edge) continue;
      state.histogram(e, hist);
      for (int d = 1; d < kZ; ++d) {
        int gain = hist[d] - hist[0];
        if (gain < best_gain) {
          best_gain = gain;
          best_edge = e;
          best_delta = d;
          ties = 1;
        } else if (gain == best_gain && rng.below(++ties) == 0) {
          best_edge = e;
          best_delta = d;
        }
      }
    }
    state.apply(best_edge, best_delta);
    ++step;
    if (state.violated.size() < best) {
      best = state.violated.size();
      std::fprintf(stderr, "step %ld violated %zu\n", step, best);
    }
  }
  std::fprintf(stderr, "search ended after %ld steps with %zu violated cycles\n", step, state.violated.size());
}

// ----------------------------------------------------------------------------
// Lifted parity rank
// ----------------------------------------------------------------------------

int parity_rank(const std::vector<RowSet> &cols, const std::vector<int> &shift) {
  constexpr int n = kRows * kZ;
  constexpr int words = n / 64;
  std::vector<uint64_t> m(static_cast<size_t>(n) * words, 0);
  for (int c = kInfoCols; c < kCols; ++c)
    for (int k = 0; k < kWeight; ++k) {
      int r = cols[c][k];
      int s = shift[c * kWeight + k];
      for (int i = 0; i < kZ; ++i) {
        int col = (c - kInfoCols) * kZ + (i + s) % kZ;
        m[static_cast<size_t>(r * kZ + i) * words + col / 64] ^= 1ull << (col % 64);
      }
    }
  int rank = 0;
  for (int col = 0; col < n && rank < n; ++col) {
    int w = col / 64;
    uint64_t bit = 1ull << (col % 64);
    int pivot = -1;
    for (int r = rank; r < n; ++r)
      if (m[static_cast<size_t>(r) * words + w] & bit) {
        pivot = r;
        break;
      }
    if (pivot < 0) continue;
    if (pivot != rank)
      for (int i = 0; i < words; ++i) std::swap(m[static_cast<size_t>(pivot) * words + i], m[static_cast<size_t>(rank) * words + i]);
    for (int r = rank + 1; r < n; ++r)
      if (m[static_cast<size_t>(r) * words + w] & bit)
        for (int i = w; i < words; ++i) m[static_cast<size_t>(r) * words + i] ^= m[static_cast<size_t>(rank) * words + i];
    ++rank;
  }
  return rank;
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  long max_steps = argc > 2 ? std::strtol(argv[2], nullptr, 0) : 2000000;
  Rng rng(seed);

  // row sets with a rank-15 parity part
  RowDesign design = design_rows(rng);
  if (!place_parity(design.cols)) {
    std::fprintf(stderr, "no parity columns of base rank 15\n");
    return 1;
  }

  Graph graph(design.cols);
  int fours = 0;
  for (const Cycle &c : graph.cycles) fours += c.length == 4;
  std::fprintf(stderr, "base cycles: %d of length 4, %zu of length 6\n", fours, graph.cycles.size() - fours);

  Shifts state(graph, rng);
  std::fprintf(stderr, "initial violated cycles %zu\n", state.violated.size());
  search_shifts(state, rng, max_steps);

  // parity rank, repaired by moves that create no short cycle
  int hist[kZ];
  int rank = parity_rank(design.cols, state.shift);
  std::fprintf(stderr, "parity rank %d\n", rank);
  for (int attempt = 0; attempt < 200 && rank != kRows * kZ - 1; ++attempt) {
    int e = kInfoCols * kWeight + rng.below((kCols - kInfoCols) * kWeight);
    state.histogram(e, hist);
    std::vector<int> free_deltas;
    for (int d = 1; d < kZ; ++d)
      if (hist[d] <= hist[0]) free_deltas.push_back(d);
    if (free_deltas.empty()) continue;
    state.apply(e, free_deltas[rng.below(static_cast<int>(free_deltas.size()))]);
    rank = parity_rank(design.cols, state.shift);
    std::fprintf(stderr, "parity rank %d after repair %d\n", rank, attempt);
  }

  std::printf("violated %zu\n", state.violated.size());
  std::printf("parity_rank %d\n", rank);
  for (int c = 0; c < kCols; ++c) {
    std::printf("%d", c);
    for (int k = 0; k < kWeight; ++k) std::printf(" %d %d", design.cols[c][k], state.shift[c * kWeight + k]);
    std::printf("\n");
  }
  return 0;
}
