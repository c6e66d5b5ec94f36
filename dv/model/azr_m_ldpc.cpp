// ============================================================================
// azr_m_ldpc.cpp : layered normalized min-sum LDPC decoder
// ============================================================================

#include <algorithm>
#include <cstdlib>
#include <vector>

#include "azr_ldpc_code.h"
#include "azr_m_units.h"

namespace azr {

namespace {

constexpr int kEdges = AZR_LDPC_NUM_CIRC * kZ;

inline int column(int circ, int check) {
  return kZ * azr_ldpc_circ_col[circ] + ((check + azr_ldpc_circ_shift[circ]) & (kZ - 1));
}

}  // namespace

int ldpc_unsatisfied(const uint8_t *word) {
  int bad = 0;
  for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
    const int first = azr_ldpc_layer_start[layer];
    const int last  = first + azr_ldpc_layer_size[layer];
    for (int i = 0; i < kZ; ++i) {
      int parity = 0;
      for (int c = first; c < last; ++c) parity ^= word[column(c, i)] & 1;
      bad += parity;
    }
  }
  return bad;
}

void ldpc_decode(const int *lambda, int cap, int norm, LdpcResult &out, bool early_stop, LdpcCarry *carry) {
  std::vector<int>    post(lambda, lambda + kN);   // first read takes lambda
  std::vector<int8_t> msg(kEdges, 0);
  const bool          carried = carry && carry->valid;

  // Kept messages
  if (carried) {
    if (carry->msg.size() != static_cast<size_t>(kEdges) || carry->le_ldpc.size() != static_cast<size_t>(kN))
      fail("carried check messages");
    msg = carry->msg;
    for (int v = 0; v < kN; ++v) post[v] = sat(lambda[v] + carry->le_ldpc[v], kPostMax);
  }

  int q[AZR_LDPC_MAX_LAYER_SIZE];
  int qs[AZR_LDPC_MAX_LAYER_SIZE];
  int col[AZR_LDPC_MAX_LAYER_SIZE];

  out.iters     = 0;
  out.converged = false;

  const int iter_cap = cap < 1 ? 1 : cap;
  for (int iter = 0; iter < iter_cap; ++iter) {
    bool clean = true;

    for (int layer = 0; layer < AZR_LDPC_NUM_LAYERS; ++layer) {
      const int first = azr_ldpc_layer_start[layer];
      const int size  = azr_ldpc_layer_size[layer];

      for (int i = 0; i < kZ; ++i) {
        // Reads
        int parity = 0;
        int sign   = 0;
        int m1 = 1 << 30;
        int m2 = 1 << 30;
        int i1 = -1;
        for (int n = 0; n < size; ++n) {
          const int c     = first + n;
          const int v     = column(c, i);
          const int read  = post[v];
          const int r_old = iter == 0 && !carried ? 0 : msg[c * kZ + i];
          col[n] = v;
          q[n]   = read - r_old;
          qs[n]  = sat(q[n], kMsgMax);
          parity ^= hard(read);
          sign   ^= hard(qs[n]);
          const int mag = qs[n] < 0 ? -qs[n] : qs[n];
          if (mag < m1) {
            m2 = m1;
            m1 = mag;
            i1 = n;
          } else if (mag < m2) {
            m2 = mag;
          }
        }
        if (parity) clean = false;

        // Updates
        for (int n = 0; n < size; ++n) {
          const int c     = first + n;
          const int mag   = std::min(31, ((n == i1 ? m2 : m1) * norm) >> 3);
          const int r_new = (sign ^ hard(qs[n])) ? -mag : mag;
          const int l_new = sat(q[n] + r_new, kPostMax);
          if (hard(l_new) != hard(post[col[n]])) clean = false;
          post[col[n]]  = l_new;
          msg[c * kZ + i] = static_cast<int8_t>(r_new);
        }
      }
    }

    out.iters     = iter + 1;
    out.converged = clean;
    if (clean && early_stop) break;
  }

  // End pass
  out.le_ldpc.assign(kN, 0);
  out.hd.assign(kN, 0);
  for (int v = 0; v < kN; ++v) {
    out.le_ldpc[v] = sat(post[v] - lambda[v], kLeLdpcMax);
    out.hd[v]      = hard(post[v]);
  }
  out.post.swap(post);

  if (carry) {
    carry->valid = true;
    carry->msg.swap(msg);
    carry->le_ldpc = out.le_ldpc;
  }
}

}  // namespace azr
