// ============================================================================
// azr_sweep.cpp : operating-point sweep of the fixed-point model
// ============================================================================

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <thread>
#include <vector>

#include "azr_channel.h"
#include "azr_m_units.h"
#include "azr_program.h"

namespace {

using azr::kGiMax;
using azr::kK;
using azr::kN;

// ============================================================================
// Settings
// ============================================================================

struct Settings {
  std::vector<double> density   = {2.5};
  std::vector<double> jitter    = {0.03};
  std::vector<double> llr_units = {2.0};
  std::vector<long>   ldpc      = {0x8886};
  std::vector<long>   scale     = {0x0808};
  std::vector<long>   carry     = {0};      // 1 keeps check messages from run to run
  std::vector<double> snr       = {18.6, 18.8, 19.0};
  long                sectors   = 1024;   // per point, at most
  long                failures  = 40;     // a setting stops at a point after this many
  long                block     = 32;     // sectors per channel instance
  long                threads   = 3;
  long                seed      = 11;
  long                limited   = 2;      // global iterations behind an easy sector
  double              sfr       = 1e-2;
  bool                check     = true;   // fail when a setting's crossing is not bracketed
};

std::vector<std::string> split(const std::string &text) {
  std::vector<std::string> items;
  size_t                   at = 0;
  while (at <= text.size()) {
    size_t comma = text.find(',', at);
    if (comma == std::string::npos) comma = text.size();
    if (comma > at) items.push_back(text.substr(at, comma - at));
    at = comma + 1;
  }
  return items;
}

std::vector<double> real_list(const std::string &text) {
  std::vector<double> values;
  for (const std::string &item : split(text)) values.push_back(std::strtod(item.c_str(), nullptr));
  return values;
}

std::vector<long> integer_list(const std::string &text) {
  std::vector<long> values;
  for (const std::string &item : split(text)) values.push_back(std::strtol(item.c_str(), nullptr, 0));
  return values;
}

bool parse(int argc, char **argv, Settings &s) {
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    const size_t      eq  = arg.find('=');
    if (eq == std::string::npos) {
      std::fprintf(stderr, "azr_sweep: expected key=value, got %s\n", argv[i]);
      return false;
    }
    const std::string key   = arg.substr(0, eq);
    const std::string value = arg.substr(eq + 1);
    if (key == "density") {
      s.density = real_list(value);
    } else if (key == "llr_units") {
      s.llr_units = real_list(value);
    } else if (key == "ldpc") {
      s.ldpc = integer_list(value);
    } else if (key == "scale") {
      s.scale = integer_list(value);
    } else if (key == "carry") {
      s.carry = integer_list(value);
    } else if (key == "snr") {
      s.snr = real_list(value);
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
    } else if (key == "limited") {
      s.limited = std::max(1L, std::atol(value.c_str()));
    } else if (key == "jitter") {
      s.jitter = real_list(value);
    } else if (key == "check") {
      s.check = std::atol(value.c_str()) != 0;
    } else {
      std::fprintf(stderr, "azr_sweep: unknown setting %s\n", key.c_str());
      return false;
    }
  }
  if (s.density.empty() || s.jitter.empty() || s.llr_units.empty() || s.ldpc.empty() || s.scale.empty() ||
      s.carry.empty() || s.snr.empty() || s.sectors < 1) {
    std::fprintf(stderr, "azr_sweep: empty density, jitter, llr_units, ldpc, scale, carry or snr list, or no sectors\n");
    return false;
  }
  std::sort(s.snr.begin(), s.snr.end());
  return true;
}

// ============================================================================
// Tally of one setting at one point
// ============================================================================

struct Tally {
  long sectors          = 0;
  long failed           = 0;   // full schedule, information bits wrong
  long limited_failed   = 0;   // after the limited schedule
  long passes           = 0;
  long iterations       = 0;
  long wrong_codeword   = 0;   // converged with wrong information bits
  long converged_at[kGiMax + 1] = {};   // index 0 is never converged

  void add(const Tally &t) {
    sectors += t.sectors;
    failed += t.failed;
    limited_failed += t.limited_failed;
    passes += t.passes;
    iterations += t.iterations;
    wrong_codeword += t.wrong_codeword;
    for (int g = 0; g <= kGiMax; ++g) converged_at[g] += t.converged_at[g];
  }
};

bool info_wrong(const std::vector<int> &hd, const uint8_t *codeword) {
  for (int v = 0; v < kK; ++v)
    if (hd[v] != codeword[v]) return true;
  return false;
}

// Global iterations as the block replays them. The limited schedule is the
// first limited iterations of the same run, so one decode gives both. With
// carry a later run starts from the check messages of the run before.
void decode(const azr::Config &cfg, bool carry, long limited, const int *y, const uint8_t *codeword, Tally &t) {
  std::vector<uint8_t>     erased(kN, 0);
  std::vector<int>         la(kN, 0);
  std::vector<int>         le_det(kN, 0);
  const azr::DetectorInput in = {y, erased.data(), la.data()};
  azr::LdpcResult          run;
  azr::LdpcCarry           kept;
  const int                limit     = std::max(1, std::min(cfg.gi_limit, kGiMax));
  bool                     converged = false;
  bool                     limited_wrong = true;
  int                      g = 0;

  for (; g < limit && !converged; ++g) {
    azr::detect_pass(cfg, in, le_det.data());
    azr::ldpc_decode(le_det.data(), g == 0 ? cfg.cap_first : cfg.cap_later, cfg.norm, run,
                     cfg.ldpc_no_early_stop == 0, carry ? &kept : nullptr);
    std::copy(run.le_ldpc.begin(), run.le_ldpc.end(), la.begin());
    converged = run.converged;
    t.iterations += run.iters;
    if (g + 1 == limited) limited_wrong = info_wrong(run.hd, codeword);
  }

  const bool wrong = info_wrong(run.hd, codeword);
  if (g <= limited) limited_wrong = wrong;
  ++t.sectors;
  t.passes += g;
  t.failed += wrong;
  t.limited_failed += limited_wrong;
  t.wrong_codeword += wrong && converged;
  ++t.converged_at[converged ? g : 0];
}

// ============================================================================
// One channel instance, decoded once per setting
// ============================================================================

// Register values and model options decoded on the same sectors
struct Variant {
  long ldpc;
  long scale;
  bool carry;
};

std::vector<Variant> variants_of(const Settings &s) {
  std::vector<Variant> v;
  for (long ldpc : s.ldpc)
    for (long scale : s.scale)
      for (long carry : s.carry) v.push_back({ldpc, scale, carry != 0});
  return v;
}

struct Channel {
  double density;
  double jitter;
  double llr_units;
};

constexpr long kLeadBits = 768;
constexpr long kTailBits = 640;

void run_block(const Settings &s, const std::vector<Variant> &variants, const Channel &c, double snr, uint64_t seed,
               long count, const std::vector<bool> &active, std::vector<Tally> &out) {
  azr_channel_cfg ccfg;
  ccfg.user_density = c.density;
  ccfg.snr_db       = snr;
  ccfg.jitter       = c.jitter;
  ccfg.llr_units    = c.llr_units;
  ccfg.seed         = seed;
  azr_channel ch(ccfg);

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

  azr::Config cfg;
  azr_program(ch.design(), variants[0].ldpc, cfg, variants[0].scale);
  azr::Equalizer   eq;
  std::vector<int> y(adc.size());
  eq.reset();
  for (size_t n = 0; n < adc.size(); ++n) y[n] = eq.step(cfg, adc[n]);

  out.assign(variants.size(), Tally());
  for (size_t k = 0; k < variants.size(); ++k) {
    if (!active[k]) continue;
    azr_program(ch.design(), variants[k].ldpc, cfg, variants[k].scale);
    for (long i = 0; i < count; ++i)
      decode(cfg, variants[k].carry, s.limited, y.data() + first[i], written[i].data(), out[k]);
  }
}

// Blocks run in rounds of one block a thread, and a setting stops only
// between rounds, so the counts do not depend on thread timing.
std::vector<Tally> run_point(const Settings &s, const std::vector<Variant> &variants, const Channel &c, int point) {
  std::vector<Tally> total(variants.size());
  std::vector<bool>  active(variants.size(), true);
  const long         blocks = (s.sectors + s.block - 1) / s.block;

  for (long round = 0; round * s.threads < blocks; ++round) {
    if (std::none_of(active.begin(), active.end(), [](bool a) { return a; })) break;
    const long                      first = round * s.threads;
    const long                      last  = std::min(blocks, first + s.threads);
    std::vector<std::vector<Tally>> part(last - first);
    std::vector<std::thread>        pool;
    for (long b = first; b < last; ++b) {
      const long     count = std::min(s.block, s.sectors - b * s.block);
      const uint64_t seed  = static_cast<uint64_t>(s.seed) * 1000003ULL + 7919ULL * point + b;
      pool.emplace_back([&, b, count, seed] {
        run_block(s, variants, c, s.snr[point], seed, count, active, part[b - first]);
      });
    }
    for (auto &th : pool) th.join();
    for (size_t k = 0; k < variants.size(); ++k) {
      for (const auto &p : part) total[k].add(p[k]);
      active[k] = active[k] && total[k].failed < s.failures;
    }
  }
  return total;
}

// ============================================================================
// Report
// ============================================================================

double rate(long count, long sectors) { return static_cast<double>(count) / static_cast<double>(std::max(1L, sectors)); }

// Linear in log10 SFR between the two points that bracket level. A point
// without failures counts as half a failure, so the crossing it gives is an
// upper bound on the SNR.
bool crossing(const std::vector<double> &snr, const std::vector<Tally> &t, double level, size_t &below,
              double &fraction, double &at) {
  for (size_t i = 0; i + 1 < snr.size(); ++i) {
    const double r0 = rate(t[i].failed, t[i].sectors);
    const double r1 = std::max(rate(t[i + 1].failed, t[i + 1].sectors), 0.5 / std::max(1L, t[i + 1].sectors));
    if (r0 >= level && r1 < level) {
      below    = i;
      fraction = (std::log10(r0) - std::log10(level)) / (std::log10(r0) - std::log10(r1));
      at       = snr[i] + fraction * (snr[i + 1] - snr[i]);
      return true;
    }
  }
  return false;
}

double blend(double a, double b, double fraction) { return a + fraction * (b - a); }

double blend_log(double a, double b, double fraction, double floor) {
  return std::pow(10.0, blend(std::log10(std::max(a, floor)), std::log10(std::max(b, floor)), fraction));
}

void print_point(const char *label, double snr, const Tally &t) {
  std::printf("%-44s %7.3f %6ld %5ld %9.2e %5ld %9.2e %5.2f %6.2f %5.3f  ", label, snr, t.sectors, t.failed,
              rate(t.failed, t.sectors), t.limited_failed, rate(t.limited_failed, t.sectors),
              rate(t.passes, t.sectors), rate(t.iterations, t.sectors), rate(t.converged_at[1], t.sectors));
  for (int g = 1; g <= kGiMax; ++g) std::printf(" %4ld", t.converged_at[g]);
  std::printf(" %4ld %3ld\n", t.converged_at[0], t.wrong_codeword);
}

std::string label_of(const Channel &c, const Variant &v) {
  char label[96];
  std::snprintf(label, sizeof label, "d%.2f j%.3f u%.1f ldpc %05lx scale %04lx%s", c.density, c.jitter,
                c.llr_units, v.ldpc, v.scale, v.carry ? " carry" : "");
  return label;
}

double seconds_since(std::chrono::steady_clock::time_point t0) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  Settings s;
  if (!parse(argc, argv, s)) return 2;
  const std::vector<Variant> variants = variants_of(s);

  std::printf("azr_sweep: at most %ld sectors a point in blocks of %ld, a setting stops at a point after %ld "
              "failures, seed %ld, %ld threads, limited schedule %ld global iterations\n",
              s.sectors, s.block, s.failures, s.seed, s.threads, s.limited);
  std::printf("%-44s %7s %6s %5s %9s %5s %9s %5s %6s %5s  %s\n", "setting", "snr", "sect", "fail", "sfr", "lfail",
              "lsfr", "pass", "iters", "gi1", "  converged at global iteration 1..8, never, wrong codeword");
  std::fflush(stdout);

  const auto t0     = std::chrono::steady_clock::now();
  bool       missed = false;
  for (double density : s.density) {
    for (double jitter : s.jitter) {
      for (double units : s.llr_units) {
        const Channel                   c = {density, jitter, units};
        std::vector<std::vector<Tally>> grid(variants.size());
        for (size_t p = 0; p < s.snr.size(); ++p) {
          const auto         tp = std::chrono::steady_clock::now();
          std::vector<Tally> t  = run_point(s, variants, c, static_cast<int>(p));
          for (size_t k = 0; k < variants.size(); ++k) {
            print_point(label_of(c, variants[k]).c_str(), s.snr[p], t[k]);
            grid[k].push_back(t[k]);
          }
          std::printf("point d%.2f j%.3f u%.1f snr %.3f: %.0f s\n", density, jitter, units, s.snr[p],
                      seconds_since(tp));
          std::fflush(stdout);
        }

        // Crossing of the full schedule, other figures interpolated there
        for (size_t k = 0; k < variants.size(); ++k) {
          const std::string label    = label_of(c, variants[k]);
          size_t            i        = 0;
          double            fraction = 0.0;
          double            at       = 0.0;
          if (!crossing(s.snr, grid[k], s.sfr, i, fraction, at)) {
            std::printf("crossing %s: %s SFR %.0e not bracketed\n", label.c_str(),
                        s.check ? "FAIL" : "no crossing,", s.sfr);
            missed = missed || s.check;
            continue;
          }
          const Tally &a    = grid[k][i];
          const Tally &b    = grid[k][i + 1];
          const size_t near = fraction < 0.5 ? i : i + 1;
          const Tally &n    = grid[k][near];
          std::printf("crossing %s: SNR %.3f dB%s, limited SFR %.2e, %.2f passes, %.2f iterations, %.3f converged in "
                      "the first global iteration, %ld + %ld sectors, %ld + %ld failures, histogram at %.3f dB",
                      label.c_str(), at, b.failed == 0 ? " or less" : "",
                      blend_log(rate(a.limited_failed, a.sectors), rate(b.limited_failed, b.sectors), fraction,
                                0.5 / std::max(1L, b.sectors)),
                      blend(rate(a.passes, a.sectors), rate(b.passes, b.sectors), fraction),
                      blend(rate(a.iterations, a.sectors), rate(b.iterations, b.sectors), fraction),
                      blend(rate(a.converged_at[1], a.sectors), rate(b.converged_at[1], b.sectors), fraction),
                      a.sectors, b.sectors, a.failed, b.failed, s.snr[near]);
          for (int g = 1; g <= kGiMax; ++g) std::printf(" %ld", n.converged_at[g]);
          std::printf(" never %ld\n", n.converged_at[0]);
        }
        std::fflush(stdout);
      }
    }
  }
  std::printf("azr_sweep: %.0f s\n", seconds_since(t0));
  return missed ? 1 : 0;
}
