// ============================================================================
// azr_snr_sweep.cpp : sector failure rate of the model against SNR
// ============================================================================

#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <thread>
#include <vector>

#include "azr_channel.h"
#include "azr_m_units.h"
#include "azr_program.h"

namespace {

constexpr long kLead = 768;

struct Channel {
  double density   = 2.5;
  double llr_units = 2.0;
  long   ldpc      = 0x8886;
};

struct Point {
  double snr      = 0.0;
  int    sectors  = 0;
  int    failures = 0;
  long   passes   = 0;
};

// One worker: its own channel and sectors, decoded with eight global
// iterations at the register caps
void run_worker(const Channel &channel, double snr, uint64_t seed, int sectors, Point &point) {
  azr_channel_cfg ch_cfg;
  ch_cfg.user_density = channel.density;
  ch_cfg.llr_units    = channel.llr_units;
  ch_cfg.snr_db       = snr;
  ch_cfg.seed         = seed;
  azr_channel ch(ch_cfg);

  azr::Config cfg;
  azr_program(ch.design(), channel.ldpc, cfg);

  // Stream with back-to-back sectors
  std::vector<long>    first(sectors);
  std::vector<uint8_t> codeword;
  ch.append_random(kLead);
  for (int s = 0; s < sectors; ++s) {
    first[s] = static_cast<long>(ch.bits());
    ch.sector_codeword(codeword);
    ch.append_bits(codeword.data(), codeword.size());
  }
  ch.append_random(128);
  std::vector<int8_t> adc;
  ch.render(adc);

  azr::Equalizer eq;
  eq.reset();
  std::vector<int> y(adc.size());
  for (size_t k = 0; k < adc.size(); ++k) y[k] = eq.step(cfg, adc[k]);

  int cap[azr::kGiMax];
  for (int g = 0; g < azr::kGiMax; ++g) cap[g] = g == 0 ? cfg.cap_first : cfg.cap_later;

  azr::SectorResult result;
  for (int s = 0; s < sectors; ++s) {
    azr::decode_sector(cfg, y.data() + first[s], azr::kGiMax, cap, false, result);
    int s1 = 0;
    int s3 = 0;
    azr::bch_syndromes(result.hd.data(), s1, s3);
    bool good = result.converged && s1 == 0 && s3 == 0;
    for (int j = 0; j < azr::kK && good; ++j) good = result.hd[j] == ch.bit(first[s] + j);
    point.sectors++;
    point.passes += result.gi;
    if (!good) point.failures++;
  }
}

}  // namespace

int main(int argc, char **argv) {
  double lo      = argc > 1 ? std::atof(argv[1]) : 17.0;
  double hi      = argc > 2 ? std::atof(argv[2]) : 20.0;
  double step    = argc > 3 ? std::atof(argv[3]) : 0.5;
  int    sectors = argc > 4 ? std::atoi(argv[4]) : 400;
  int    threads = std::max(1u, std::thread::hardware_concurrency());
  if (argc > 5) threads = std::atoi(argv[5]);
  Channel channel;
  if (argc > 6) channel.density = std::atof(argv[6]);
  if (argc > 7) channel.llr_units = std::atof(argv[7]);
  if (argc > 8) channel.ldpc = std::strtol(argv[8], nullptr, 0);

  std::printf("sweep: %d sectors per point on %d threads, user density %.2f, %.1f units per nat, GI up to %d, "
              "LDPC register %05lx\n",
              sectors, threads, channel.density, channel.llr_units, azr::kGiMax, channel.ldpc);
  std::vector<Point> points;
  for (double snr = lo; snr <= hi + 1e-9; snr += step) {
    std::vector<Point>       part(threads);
    std::vector<std::thread> pool;
    for (int t = 0; t < threads; ++t) {
      const int share = sectors / threads + (t < sectors % threads ? 1 : 0);
      pool.emplace_back(run_worker, std::cref(channel), snr, 1000003ULL * static_cast<uint64_t>(t + 1) + static_cast<uint64_t>(snr * 100),
                        share, std::ref(part[t]));
    }
    for (auto &th : pool) th.join();
    Point total;
    total.snr = snr;
    for (const Point &p : part) {
      total.sectors += p.sectors;
      total.failures += p.failures;
      total.passes += p.passes;
    }
    points.push_back(total);
    std::printf("snr %5.2f dB: %4d sectors, %4d failed, rate %.4f, %.2f global iterations per sector\n", snr,
                total.sectors, total.failures, static_cast<double>(total.failures) / total.sectors,
                static_cast<double>(total.passes) / total.sectors);
    std::fflush(stdout);
  }

  // Log-linear interpolation between the points around 1e-2
  const double target = 1e-2;
  for (size_t i = 0; i + 1 < points.size(); ++i) {
    const double r0 = static_cast<double>(points[i].failures) / points[i].sectors;
    const double r1 = static_cast<double>(points[i + 1].failures) / points[i + 1].sectors;
    if (r0 >= target && r1 < target) {
      const double l1  = std::log10(std::max(r1, 0.5 / points[i + 1].sectors));
      const double frac = (std::log10(r0) - std::log10(target)) / (std::log10(r0) - l1);
      std::printf("sweep: sector failure rate 1e-2 at %.2f dB\n", points[i].snr + frac * (points[i + 1].snr - points[i].snr));
      return 0;
    }
  }
  std::printf("sweep: FAIL, sector failure rate 1e-2 not bracketed in %.2f to %.2f dB\n", lo, hi);
  return 1;
}
