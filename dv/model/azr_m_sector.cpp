// ============================================================================
// azr_m_sector.cpp : global iterations of one sector
// ============================================================================

#include <algorithm>
#include <vector>

#include "azr_m_units.h"

namespace azr {

void decode_sector(const Config &cfg, const int *y, int gi, const int *cap, bool abort_last, SectorResult &out,
                   const uint8_t *erased_in) {
  out.gi        = 0;
  out.converged = false;
  out.end_pass  = false;
  std::fill(out.iters, out.iters + kGiMax, 0);
  out.le_det.assign(kN, 0);
  out.le_ldpc.assign(kN, 0);
  out.hd.assign(kN, 0);

  std::vector<uint8_t> erased(kN, 0);
  if (erased_in) std::copy(erased_in, erased_in + kN, erased.begin());
  std::vector<int>     la(kN, 0);
  const DetectorInput  in = {y, erased.data(), la.data()};
  LdpcResult           run;

  const int passes = std::min(gi, kGiMax);
  for (int g = 0; g < passes && !out.converged; ++g) {
    std::copy(out.le_ldpc.begin(), out.le_ldpc.end(), la.begin());
    detect_pass(cfg, in, out.le_det.data());
    out.gi = g + 1;
    if (abort_last && g == passes - 1) break;

    ldpc_decode(out.le_det.data(), cap[g], cfg.norm, run, cfg.ldpc_no_early_stop == 0);
    out.iters[g]  = run.iters;
    out.converged = run.converged;
    out.end_pass  = true;
    out.le_ldpc   = run.le_ldpc;
    out.hd        = run.hd;
  }
}

}  // namespace azr
