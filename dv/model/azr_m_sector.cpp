// ============================================================================
// azr_m_sector.cpp : global iterations of one sector
// ============================================================================

#include <algorithm>
#include <vector>

#include "azr_m_units.h"

namespace azr {

void replay_sector(const Config &cfg, const int *y, const Schedule &schedule, SectorResult &out,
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

  const int passes = std::min(schedule.gi, kGiMax);
  for (int g = 0; g < passes && !out.converged; ++g) {
    std::copy(out.le_ldpc.begin(), out.le_ldpc.end(), la.begin());
    const uint32_t mask = g == passes - 1 ? schedule.last_mask : kAllSegments;
    if (mask == kAllSegments) {
      detect_pass(cfg, in, out.le_det.data());
    } else {
      for (int seg = 0; seg < kSegments; ++seg)
        if ((mask >> seg) & 1u) detect_segment(cfg, in, seg, out.le_det.data() + segment_start(seg));
    }
    out.gi = g + 1;
    if (schedule.iters[g] == 0) continue;

    ldpc_decode(out.le_det.data(), schedule.iters[g], cfg.norm, run, cfg.ldpc_no_early_stop == 0);
    out.iters[g]  = run.iters;
    out.converged = run.converged;
    out.end_pass  = true;
    out.le_ldpc   = run.le_ldpc;
    out.hd        = run.hd;
  }
}

void decode_sector(const Config &cfg, const int *y, int gi, const int *cap, bool abort_last, SectorResult &out,
                   const uint8_t *erased) {
  Schedule schedule;
  schedule.gi = std::min(gi, kGiMax);
  for (int g = 0; g < schedule.gi; ++g) schedule.iters[g] = std::max(cap[g], 1);
  if (abort_last && schedule.gi > 0) schedule.iters[schedule.gi - 1] = 0;
  replay_sector(cfg, y, schedule, out, erased);
}

}  // namespace azr
