// ============================================================================
// azr_m_encoder.cpp : BCH and LDPC sector encoder
// ============================================================================

#include <cstring>
#include <vector>

#include "azr_ldpc_code.h"
#include "azr_m_units.h"

namespace azr {

namespace {

constexpr int kParity    = kN - kK;          // 4,096 parity positions
constexpr int kWords     = kParity / 64;     // one bit per parity position or check
constexpr int kRowWords  = 2 * kWords;       // reduced parity part, then row combination

// Parity bit n (other than the free one) is the parity of syndrome AND row n.
struct ParitySolver {
  std::vector<uint64_t> solve;   // kParity rows of kWords
  int                   free_bit;

  ParitySolver() : solve(static_cast<size_t>(kParity) * kWords, 0) {
    free_bit = AZR_LDPC_FREE_PARITY_POS - kK;
    if (free_bit < 0 || free_bit >= kParity) fail("free parity position outside the parity part");

    // Rows are checks, [parity columns | identity]
    std::vector<uint64_t> m(static_cast<size_t>(kChecks) * kRowWords, 0);
    for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
      const int first = azr_ldpc_layer_start[layer];
      const int last  = first + azr_ldpc_layer_size[layer];
      for (int c = first; c < last; ++c) {
        if (azr_ldpc_circ_col[c] < kInfoCols) continue;
        for (int i = 0; i < kZ; ++i) {
          const int row = kZ * layer + i;
          const int p   = kZ * (azr_ldpc_circ_col[c] - kInfoCols) + ((i + azr_ldpc_circ_shift[c]) & (kZ - 1));
          if (p == free_bit) continue;
          m[static_cast<size_t>(row) * kRowWords + p / 64] ^= 1ull << (p % 64);
        }
      }
    }
    for (int row = 0; row < kChecks; ++row)
      m[static_cast<size_t>(row) * kRowWords + kWords + row / 64] |= 1ull << (row % 64);

    // Gauss-Jordan over the parity columns
    std::vector<int> pivot_row(kParity, -1);
    int rank = 0;
    for (int p = 0; p < kParity; ++p) {
      if (p == free_bit) continue;
      const int      w    = p / 64;
      const uint64_t mask = 1ull << (p % 64);
      int found = -1;
      for (int row = rank; row < kChecks; ++row) {
        if (m[static_cast<size_t>(row) * kRowWords + w] & mask) {
          found = row;
          break;
        }
      }
      if (found < 0) fail("parity part of H does not have rank 4,095");
      uint64_t *prow = &m[static_cast<size_t>(rank) * kRowWords];
      if (found != rank) {
        uint64_t *frow = &m[static_cast<size_t>(found) * kRowWords];
        for (int k = 0; k < kRowWords; ++k) {
          uint64_t t = prow[k];
          prow[k] = frow[k];
          frow[k] = t;
        }
      }
      for (int row = 0; row < kChecks; ++row) {
        if (row == rank) continue;
        uint64_t *r = &m[static_cast<size_t>(row) * kRowWords];
        if (!(r[w] & mask)) continue;
        for (int k = w; k < kRowWords; ++k) r[k] ^= prow[k];
      }
      pivot_row[p] = rank;
      ++rank;
    }

    for (int p = 0; p < kParity; ++p) {
      if (p == free_bit) continue;
      std::memcpy(&solve[static_cast<size_t>(p) * kWords], &m[static_cast<size_t>(pivot_row[p]) * kRowWords + kWords],
                  kWords * sizeof(uint64_t));
    }
  }
};

const ParitySolver &solver() {
  static const ParitySolver s;
  return s;
}

}  // namespace

void encode_sector(const uint8_t *info, uint8_t *codeword) {
  const ParitySolver &s = solver();

  bch_encode(info, codeword);

  // Syndrome of the information part
  uint64_t syn[kWords] = {};
  for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
    const int first = azr_ldpc_layer_start[layer];
    const int last  = first + azr_ldpc_layer_size[layer];
    for (int c = first; c < last; ++c) {
      const int block = azr_ldpc_circ_col[c];
      if (block >= kInfoCols) continue;
      const uint8_t *bits = codeword + kZ * block;
      for (int i = 0; i < kZ; ++i) {
        if (bits[(i + azr_ldpc_circ_shift[c]) & (kZ - 1)]) {
          const int row = kZ * layer + i;
          syn[row / 64] ^= 1ull << (row % 64);
        }
      }
    }
  }

  for (int p = 0; p < kParity; ++p) {
    const uint64_t *row = &s.solve[static_cast<size_t>(p) * kWords];
    uint64_t acc = 0;
    for (int k = 0; k < kWords; ++k) acc ^= row[k] & syn[k];
    codeword[kK + p] = static_cast<uint8_t>(__builtin_parityll(acc));
  }
  codeword[kK + s.free_bit] = 0;
}

}  // namespace azr
