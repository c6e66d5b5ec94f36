// ============================================================================
// azr_m_float.h : floating-point log-MAP and sum-product reference
// ============================================================================

#ifndef AZR_M_FLOAT_H
#define AZR_M_FLOAT_H

#include <cstdint>
#include <vector>

namespace azr {

// Channel knowledge of the detector, in equalized sample units
struct FloatParams {
  double target[3]   = {16, 32, 16};
  double a1[8]       = {};   // noise predictor of pattern p
  double a2[8]       = {};
  double sigma2[8]   = {};   // prediction error variance of pattern p
  int    global_max  = 8;    // detector and decoder alternations
  int    ldpc_iters  = 8;    // sum-product iterations of the first run
  int    ldpc_later  = 8;    // and of every later run
  double det_scale   = 1.0;  // on the detector's extrinsic output
  double ldpc_scale  = 1.0;  // on Le_ldpc where the detector reads it
};

struct FloatResult {
  bool                 converged   = false;
  int                  global_done = 0;
  std::vector<uint8_t> hd;     // kN hard decisions
  std::vector<double>  llr;    // kN a posteriori LLRs, positive for bit 0
};

// Full-sector log-MAP detector, extrinsic LLRs for a priori la
void float_detect(const FloatParams &par, const double *y, const double *la, double *le);

// Layered sum-product run, returns true on a zero syndrome
bool float_ldpc(const double *lambda, int iters, double *le, double *post);

// Turbo loop until a zero syndrome or global_max alternations
void float_decode(const FloatParams &par, const double *y, FloatResult &out);

}  // namespace azr

#endif
