// ============================================================================
// azr_perf.cpp : sector failure rate, float reference against fixed point
// ============================================================================

#include <algorithm>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <thread>
#include <vector>

#include "azr_channel.h"
#include "azr_m_float.h"
#include "azr_m_units.h"
#include "azr_program.h"

namespace {

using azr::kK;
using azr::kN;

// ============================================================================
// Settings
// ============================================================================

struct Settings {
  std::vector<double> snr       = {18.6, 18.8, 19.0, 19.2, 19.4};
  long                sectors   = 2000;   // per point, at most
  long                failures  = 50;     // a model stops at a point after this many
  long                block     = 32;     // sectors per channel instance
  long                threads   = 2;
  long                seed      = 1;
  long                ldpc      = 0x8886; // LDPC register
  long                scale     = 0x0808; // SCALE register
  double              llr_units = 2.0;
  double              density   = 2.5;
  double              jitter    = 0.03;
  double              sfr       = 1e-2;   // crossing level
  double              gap_limit = 0.3;    // dB
  bool                fixed     = true;
  bool                floating  = true;
  bool                check     = true;
  bool                verbose   = false;  // a line per block
};

std::vector<double> parse_list(const std::string &text) {
  std::vector<double> values;
  size_t              at = 0;
  while (at < text.size()) {
    size_t comma = text.find(',', at);
    if (comma == std::string::npos) comma = text.size();
    values.push_back(std::strtod(text.substr(at, comma - at).c_str(), nullptr));
    at = comma + 1;
  }
  return values;
}

bool parse(int argc, char **argv, Settings &s) {
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    size_t      eq  = arg.find('=');
    if (eq == std::string::npos) {
      std::fprintf(stderr, "azr_perf: expected key=value, got %s\n", argv[i]);
      return false;
    }
    std::string key   = arg.substr(0, eq);
    std::string value = arg.substr(eq + 1);
    if (key == "snr") {
      s.snr = parse_list(value);
    } else if (key == "sectors") {
      s.sectors = std::atol(value.c_str());
    } else if (key == "failures") {
      s.failures = std::atol(value.c_str());
    } else if (key == "block") {
      s.block = std::max(1L, std::atol(value.c_str()));
    } else if (key == "threads") {
      s.threads = std::max(1L, std::atol(value.c_str()));
    } else if (key == "seed") {
      s.seed = std::atol(value.c_str());
    } else if (key == "ldpc") {
      s.ldpc = std::strtol(value.c_str(), nullptr, 0);
    } else if (key == "scale") {
      s.scale = std::strtol(value.c_str(), nullptr, 0);
    } else if (key == "llr_units") {
      s.llr_units = std::strtod(value.c_str(), nullptr);
    } else if (key == "density") {
      s.density = std::strtod(value.c_str(), nullptr);
    } else if (key == "jitter") {
      s.jitter = std::strtod(value.c_str(), nullptr);
    } else if (key == "models") {
      s.fixed    = value == "both" || value == "fixed";
      s.floating = value == "both" || value == "float";
      if (!s.fixed && !s.floating) {
        std::fprintf(stderr, "azr_perf: models is both, fixed or float\n");
        return false;
      }
    } else if (key == "verbose") {
      s.verbose = std::atol(value.c_str()) != 0;
    } else if (key == "check") {
      s.check = std::atol(value.c_str()) != 0;
    } else {
      std::fprintf(stderr, "azr_perf: unknown setting %s\n", key.c_str());
      return false;
    }
  }
  if (s.snr.empty() || s.sectors < 1) {
    std::fprintf(stderr, "azr_perf: no SNR points or no sectors\n");
    return false;
  }
  return true;
}

// ============================================================================
// One block of sectors
// ============================================================================

struct Tally {
  long   float_sectors = 0;
  long   fixed_sectors = 0;
  long   float_fail    = 0;
  long   fixed_fail    = 0;
  long   fixed_silent  = 0;     // converged with zero syndromes, bits wrong
  long   fixed_unconv  = 0;     // not converged, bits right
  long   float_gi      = 0;
  long   fixed_gi      = 0;
  double float_time    = 0.0;
  double fixed_time    = 0.0;
  double phase         = 0.0;   // design of a single block
  double mse           = 0.0;

  void add(const Tally &t) {
    float_sectors += t.float_sectors;
    fixed_sectors += t.fixed_sectors;
    fixed_unconv += t.fixed_unconv;
    float_fail += t.float_fail;
    fixed_fail += t.fixed_fail;
    fixed_silent += t.fixed_silent;
    float_gi += t.float_gi;
    fixed_gi += t.fixed_gi;
    float_time += t.float_time;
    fixed_time += t.fixed_time;
  }
};

constexpr long kLeadBits = 768;
constexpr long kTailBits = 640;

double seconds_since(std::chrono::steady_clock::time_point t0) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
}

// Global iterations as the block runs them: detector pass, then an LDPC run
// capped at CAP_FIRST or CAP_LATER, until convergence or GI_LIMIT
bool fixed_decode(const azr::Config &cfg, const int *y, std::vector<int> &hd, int &gi_done) {
  std::vector<uint8_t>   erased(kN, 0);
  std::vector<int>       la(kN, 0);
  std::vector<int>       le_det(kN, 0);
  const azr::DetectorInput in = {y, erased.data(), la.data()};
  azr::LdpcResult        run;
  const int              limit = std::max(1, std::min(cfg.gi_limit, azr::kGiMax));
  bool                   converged = false;

  gi_done = 0;
  for (int g = 0; g < limit && !converged; ++g) {
    azr::detect_pass(cfg, in, le_det.data());
    azr::ldpc_decode(le_det.data(), g == 0 ? cfg.cap_first : cfg.cap_later, cfg.norm, run);
    std::copy(run.le_ldpc.begin(), run.le_ldpc.end(), la.begin());
    converged = run.converged;
    ++gi_done;
  }
  hd = run.hd;
  return converged;
}

Tally run_block(const Settings &s, double snr, uint64_t seed, long count, bool floating, bool fixed) {
  Tally t;

  azr_channel_cfg ccfg;
  ccfg.user_density = s.density;
  ccfg.snr_db       = snr;
  ccfg.jitter       = s.jitter;
  ccfg.llr_units    = s.llr_units;
  ccfg.seed         = seed;
  azr_channel ch(ccfg);
  const azr_eq_design &d = ch.design();
  t.phase                = d.phase;
  t.mse                  = d.mse;

  // Sectors back to back after a lead-in
  ch.append_random(kLeadBits);
  std::vector<long>                 first(count);
  std::vector<std::vector<uint8_t>> written(count);
  for (long i = 0; i < count; ++i) {
    first[i] = static_cast<long>(ch.bits());
    ch.sector_codeword(written[i]);
    ch.append_bits(written[i].data(), written[i].size());
  }
  ch.append_random(kTailBits);
  std::vector<int8_t> adc;
  ch.render(adc);
  const long total = static_cast<long>(adc.size());

  // Fixed-point equalizer over the whole stream
  azr::Config cfg;
  azr_program(d, s.ldpc, cfg, s.scale);
  azr::Equalizer   eq;
  std::vector<int> y_fixed(total);
  eq.reset();
  for (long n = 0; n < total; ++n) y_fixed[n] = eq.step(cfg, adc[n]);

  // Float equalizer with the same taps, neither rounded nor clipped
  std::vector<double> y_float(total);
  for (long n = 0; n < total; ++n) {
    double sum = 0.0;
    for (int i = 0; i < 10 && i <= n; ++i) sum += d.fir[i] * static_cast<double>(adc[n - i]);
    y_float[n] = sum / 64.0;
  }
  azr::FloatParams par;
  for (int i = 0; i < 3; ++i) par.target[i] = d.target[i];
  for (int p = 0; p < 8; ++p) {
    par.a1[p]     = d.np_a1[p] / 128.0;
    par.a2[p]     = d.np_a2[p] / 128.0;
    par.sigma2[p] = d.sigma_np[p] * d.sigma_np[p];
  }
  par.global_max = std::max(1, std::min(cfg.gi_limit, azr::kGiMax));
  par.ldpc_iters = std::max(1, cfg.cap_first);
  par.ldpc_later = std::max(1, cfg.cap_later);
  par.det_scale  = cfg.det_scale / 8.0;
  par.ldpc_scale = cfg.ldpc_scale / 8.0;

  for (long i = 0; i < count; ++i) {
    const uint8_t *cw = written[i].data();

    if (floating) {
      ++t.float_sectors;
      auto             t0 = std::chrono::steady_clock::now();
      azr::FloatResult result;
      azr::float_decode(par, y_float.data() + first[i], result);
      t.float_time += seconds_since(t0);
      t.float_gi += result.global_done;
      bool bad = false;
      for (int v = 0; v < kK && !bad; ++v) bad = result.hd[v] != cw[v];
      t.float_fail += bad;
    }

    if (fixed) {
      ++t.fixed_sectors;
      auto             t0 = std::chrono::steady_clock::now();
      std::vector<int> hd;
      int              gi = 0;
      const bool       converged = fixed_decode(cfg, y_fixed.data() + first[i], hd, gi);
      t.fixed_time += seconds_since(t0);
      t.fixed_gi += gi;
      bool bad = false;
      for (int v = 0; v < kK && !bad; ++v) bad = hd[v] != cw[v];
      t.fixed_fail += bad;
      t.fixed_unconv += !bad && !converged;
      if (bad && converged) {
        int s1 = 0;
        int s3 = 0;
        azr::bch_syndromes(hd.data(), s1, s3);
        t.fixed_silent += s1 == 0 && s3 == 0;
      }
    }
  }
  return t;
}

// ============================================================================
// One SNR point
// ============================================================================

// Blocks run in rounds of one block a thread. A model stops at a point once
// it has enough failures, and only between rounds, so the counts do not
// depend on thread timing.
Tally run_point(const Settings &s, int point) {
  Tally      total;
  const long blocks   = (s.sectors + s.block - 1) / s.block;
  bool       floating = s.floating;
  bool       fixed    = s.fixed;
  for (long round = 0; round * s.threads < blocks && (floating || fixed); ++round) {
    const long         first = round * s.threads;
    const long         last  = std::min(blocks, first + s.threads);
    std::vector<Tally> part(last - first);
    std::vector<std::thread> pool;
    for (long b = first; b < last; ++b) {
      const long     count = std::min(s.block, s.sectors - b * s.block);
      const uint64_t seed  = static_cast<uint64_t>(s.seed) * 1000003ULL + 7919ULL * point + b;
      pool.emplace_back(
          [&, b, count, seed] { part[b - first] = run_block(s, s.snr[point], seed, count, floating, fixed); });
    }
    for (auto &th : pool) th.join();
    for (size_t i = 0; i < part.size(); ++i) {
      const Tally &p = part[i];
      if (s.verbose)
        std::printf("  block %ld phase %.2f mse %.1f float %ld/%ld fixed %ld/%ld\n", first + static_cast<long>(i),
                    p.phase, p.mse, p.float_fail, p.float_sectors, p.fixed_fail, p.fixed_sectors);
      total.add(p);
    }
    floating = floating && total.float_fail < s.failures;
    fixed    = fixed && total.fixed_fail < s.failures;
  }
  return total;
}

// ============================================================================
// Crossing
// ============================================================================

// SNR at which the rate falls through level, linear in log10 SFR between the
// two points that bracket it. A point without failures counts as half a
// failure, so the crossing it gives is an upper bound on the SNR.
bool crossing(const std::vector<double> &snr, const std::vector<double> &rate, const std::vector<long> &sectors,
              double level, double &at, bool &bound) {
  for (size_t i = 0; i + 1 < snr.size(); ++i) {
    const double r0 = rate[i];
    const double r1 = std::max(rate[i + 1], 0.5 / static_cast<double>(std::max(1L, sectors[i + 1])));
    if (r0 >= level && r1 < level) {
      bound          = rate[i + 1] == 0.0;
      const double f = (std::log10(r0) - std::log10(level)) / (std::log10(r0) - std::log10(r1));
      at             = snr[i] + f * (snr[i + 1] - snr[i]);
      return true;
    }
  }
  return false;
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  Settings s;
  if (!parse(argc, argv, s)) return 2;
  std::sort(s.snr.begin(), s.snr.end());

  const int norm      = static_cast<int>(s.ldpc & 15);
  const int cap_first = static_cast<int>((s.ldpc >> 4) & 15);
  const int cap_later = static_cast<int>((s.ldpc >> 8) & 15);
  const int gi_limit  = static_cast<int>((s.ldpc >> 12) & 15);
  std::printf("azr_perf: user density %.2f, jitter %.3f, %.1f metric units per nat\n", s.density, s.jitter,
              s.llr_units);
  std::printf("azr_perf: up to %d global iterations, LDPC cap %d then %d, NORM %d/8, stop on convergence\n",
              gi_limit, cap_first, cap_later, norm);
  std::printf("azr_perf: DET_SCALE %d/8, LDPC_SCALE %d/8\n", azr::scale_field(s.scale & 15),
              azr::scale_field((s.scale >> 8) & 15));
  std::printf("azr_perf: at most %ld sectors a point, a model stops at a point after %ld failures, seed %ld, "
              "%ld threads\n",
              s.sectors, s.failures, s.seed, s.threads);
  std::printf("%6s %8s %6s %9s %5s %8s %6s %9s %5s %6s %6s %6s %6s\n", "snr", "flt_sect", "flt_bad", "flt_sfr",
              "flt_gi", "fix_sect", "fix_bad", "fix_sfr", "fix_gi", "silent", "unconv", "flt_s", "fix_s");
  std::fflush(stdout);

  std::vector<double> float_rate;
  std::vector<double> fixed_rate;
  std::vector<long>   float_count;
  std::vector<long>   fixed_count;
  auto                t0 = std::chrono::steady_clock::now();
  for (size_t p = 0; p < s.snr.size(); ++p) {
    Tally        t  = run_point(s, static_cast<int>(p));
    const double nf = static_cast<double>(std::max(1L, t.float_sectors));
    const double nx = static_cast<double>(std::max(1L, t.fixed_sectors));
    float_rate.push_back(t.float_fail / nf);
    fixed_rate.push_back(t.fixed_fail / nx);
    float_count.push_back(t.float_sectors);
    fixed_count.push_back(t.fixed_sectors);
    std::printf("%6.2f %8ld %7ld %9.2e %6.2f %8ld %7ld %9.2e %6.2f %6ld %6ld %6.2f %6.2f\n", s.snr[p],
                t.float_sectors, t.float_fail, t.float_fail / nf, t.float_gi / nf, t.fixed_sectors, t.fixed_fail,
                t.fixed_fail / nx, t.fixed_gi / nx, t.fixed_silent, t.fixed_unconv, t.float_time / nf,
                t.fixed_time / nx);
    std::fflush(stdout);
  }
  std::printf("azr_perf: %.0f s\n", seconds_since(t0));

  // Gap at the crossing level
  double     float_at    = 0.0;
  double     fixed_at    = 0.0;
  bool       float_bound = false;
  bool       fixed_bound = false;
  const bool have_float  = s.floating && crossing(s.snr, float_rate, float_count, s.sfr, float_at, float_bound);
  const bool have_fixed  = s.fixed && crossing(s.snr, fixed_rate, fixed_count, s.sfr, fixed_at, fixed_bound);
  if (have_float)
    std::printf("azr_perf: float SFR %.0e at %.2f dB%s\n", s.sfr, float_at, float_bound ? " or less" : "");
  if (have_fixed)
    std::printf("azr_perf: fixed SFR %.0e at %.2f dB%s\n", s.sfr, fixed_at, fixed_bound ? " or less" : "");
  if (!s.check) {
    std::printf("azr_perf: requirement not checked in this run\n");
    return 0;
  }
  if (!(s.fixed && s.floating) || !have_float || !have_fixed) {
    std::printf("FAIL SFR %.0e not bracketed by the sweep for both models\n", s.sfr);
    return 1;
  }
  // An upper bound on the float crossing bounds the gap from below only
  if (float_bound) {
    std::printf("FAIL float crossing is an upper bound, the gap is not decided\n");
    return 1;
  }
  const double gap = fixed_at - float_at;
  std::printf("%s gap %.2f dB at SFR %.0e, limit %.2f dB\n", gap <= s.gap_limit ? "PASS" : "FAIL", gap, s.sfr,
              s.gap_limit);
  return gap <= s.gap_limit ? 0 : 1;
}
