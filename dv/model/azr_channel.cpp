// ============================================================================
// azr_channel.cpp : Lorentzian read channel and equalizer design
// ============================================================================

#include "azr_channel.h"

#include <algorithm>
#include <cmath>

#include "azr_model.h"

namespace {

constexpr int    kTaps        = 10;
constexpr int    kSectorBits  = 37120;
constexpr int    kInfoBits    = 32992;
constexpr double kCodeRate    = 32768.0 / 37120.0;
constexpr long   kSpan        = 64;      // Lorentzian tails summed each side
constexpr long   kTrainBits   = 30000;
constexpr double kTargetPeak  = 96.0;    // detector units for |g0|+|g1|+|g2|
constexpr double kAdcFill     = 30.0;    // ADC LSB at the 99.9th percentile

long asr(long value, int shift) { return value >> shift; }

int clamp(long value, long low, long high) {
  return static_cast<int>(std::min(high, std::max(low, value)));
}

int8_t quantize(double value) {
  return static_cast<int8_t>(clamp(std::lround(value), -32, 31));
}

// Gaussian elimination with partial pivoting, a is n x n row major
std::vector<double> solve(std::vector<double> a, std::vector<double> b, int n) {
  for (int i = 0; i < n; ++i) a[i * n + i] += 1e-9 * (1.0 + a[i * n + i]);
  for (int col = 0; col < n; ++col) {
    int pivot = col;
    for (int row = col + 1; row < n; ++row)
      if (std::fabs(a[row * n + col]) > std::fabs(a[pivot * n + col])) pivot = row;
    if (pivot != col) {
      for (int j = 0; j < n; ++j) std::swap(a[col * n + j], a[pivot * n + j]);
      std::swap(b[col], b[pivot]);
    }
    for (int row = col + 1; row < n; ++row) {
      double factor = a[row * n + col] / a[col * n + col];
      for (int j = col; j < n; ++j) a[row * n + j] -= factor * a[col * n + j];
      b[row] -= factor * b[col];
    }
  }
  std::vector<double> x(n);
  for (int row = n - 1; row >= 0; --row) {
    double sum = b[row];
    for (int j = row + 1; j < n; ++j) sum -= a[row * n + j] * x[j];
    x[row] = sum / a[row * n + row];
  }
  return x;
}

// Accumulates the normal equations of one least-squares problem
struct least_squares {
  int                 n;
  std::vector<double> gram;
  std::vector<double> rhs;
  explicit least_squares(int size) : n(size), gram(size * size, 0.0), rhs(size, 0.0) {}
  void add(const double *u, double t) {
    for (int i = 0; i < n; ++i) {
      rhs[i] += u[i] * t;
      for (int j = 0; j < n; ++j) gram[i * n + j] += u[i] * u[j];
    }
  }
  std::vector<double> result() const { return solve(gram, rhs, n); }
};

}  // namespace

// ============================================================================
// Construction
// ============================================================================

azr_channel::azr_channel(const azr_channel_cfg &cfg)
    : cfg_(cfg), design_(), rng_(cfg.seed), noise_rng_(cfg.seed ^ 0x9e3779b97f4a7c15ULL) {
  design_equalizer();
}

double azr_channel::pw50() const { return cfg_.user_density / kCodeRate; }

double azr_channel::isolated(double t) const {
  double u = 2.0 * t / pw50();
  return 1.0 / (1.0 + u * u);
}

// Sample k is taken at time k + phase, and the transition into bit n sits at
// time n + shift[n], so bit n is seen from sample n onwards.
void azr_channel::analog(const std::vector<int8_t> &symbols, const std::vector<double> &shift,
                         double phase, std::vector<double> &signal) const {
  long count = static_cast<long>(symbols.size());
  signal.assign(count, 0.0);
  for (long k = 0; k < count; ++k) {
    long   centre = k + static_cast<long>(std::floor(phase));
    long   first  = std::max(1L, centre - kSpan);
    long   last   = std::min(count - 1, centre + kSpan);
    double sum    = 0.0;
    for (long n = first; n <= last; ++n) {
      int step = symbols[n] - symbols[n - 1];
      if (step != 0) sum += 0.5 * step * isolated(k + phase - n - shift[n]);
    }
    signal[k] = sum;
  }
}

// ============================================================================
// Equalizer and detector settings
// ============================================================================

int azr_channel::equalize(const int *fir, const int8_t *x, long k) {
  long sum = 0;
  for (int i = 0; i < kTaps; ++i)
    if (k - i >= 0) sum += static_cast<long>(fir[i]) * x[k - i];
  return clamp(asr(sum + 32, 6), -127, 127);
}

void azr_channel::design_equalizer() {
  std::mt19937_64                  train(cfg_.seed * 0x2545f4914f6cdd1dULL + 7);
  std::normal_distribution<double> normal(0.0, 1.0);
  double                           sigma = std::pow(10.0, -cfg_.snr_db / 20.0);

  // Training stream
  std::vector<int8_t> symbols(kTrainBits);
  std::vector<double> shift(kTrainBits);
  std::vector<double> noise(kTrainBits);
  for (long n = 0; n < kTrainBits; ++n) {
    symbols[n] = (train() & 1) ? 1 : -1;
    shift[n]   = cfg_.jitter * normal(train);
    noise[n]   = sigma * normal(train);
  }
  long first = kSpan + kTaps;
  long last  = kTrainBits - 2 * kSpan;

  // ADC gain
  std::vector<double> signal;
  analog(symbols, shift, 0.0, signal);
  std::vector<double> level;
  for (long k = first; k < last; ++k) level.push_back(std::fabs(signal[k] + noise[k]));
  std::sort(level.begin(), level.end());
  design_.gain      = kAdcFill / level[level.size() * 999 / 1000];
  design_.sigma_adc = sigma * design_.gain;

  // Phase search, monic target and FIR jointly least squares
  std::vector<int8_t> x(kTrainBits);
  double              best_mse = 1e30;
  double              g1       = 0.0;
  double              g2       = 0.0;
  for (double phase = 0.0; phase <= 7.0; phase += 0.25) {
    analog(symbols, shift, phase, signal);
    for (long k = 0; k < kTrainBits; ++k) x[k] = quantize(design_.gain * (signal[k] + noise[k]));
    least_squares fit(kTaps + 2);
    double        u[kTaps + 2];
    for (long k = first; k < last; ++k) {
      for (int i = 0; i < kTaps; ++i) u[i] = x[k - i];
      u[kTaps]     = -symbols[k - 1];
      u[kTaps + 1] = -symbols[k - 2];
      fit.add(u, symbols[k]);
    }
    std::vector<double> theta = fit.result();
    double              mse   = 0.0;
    for (long k = first; k < last; ++k) {
      double y = -theta[kTaps] * symbols[k - 1] - theta[kTaps + 1] * symbols[k - 2];
      for (int i = 0; i < kTaps; ++i) y += theta[i] * x[k - i];
      mse += (y - symbols[k]) * (y - symbols[k]);
    }
    mse /= static_cast<double>(last - first);
    if (mse < best_mse) {
      best_mse      = mse;
      design_.phase = phase;
      g1            = theta[kTaps];
      g2            = theta[kTaps + 1];
    }
  }
  analog(symbols, shift, design_.phase, signal);
  for (long k = 0; k < kTrainBits; ++k) x[k] = quantize(design_.gain * (signal[k] + noise[k]));

  // Integer target, then FIR taps toward it, shrinking the scale while a tap
  // would not fit in 8 bits
  double scale = kTargetPeak / (1.0 + std::fabs(g1) + std::fabs(g2));
  for (int attempt = 0; attempt < 16; ++attempt) {
    design_.target[0] = clamp(std::lround(scale), -128, 127);
    design_.target[1] = clamp(std::lround(scale * g1), -128, 127);
    design_.target[2] = clamp(std::lround(scale * g2), -128, 127);
    least_squares fit(kTaps);
    double        u[kTaps];
    for (long k = first; k < last; ++k) {
      for (int i = 0; i < kTaps; ++i) u[i] = x[k - i];
      fit.add(u, design_.target[0] * symbols[k] + design_.target[1] * symbols[k - 1] +
                     design_.target[2] * symbols[k - 2]);
    }
    std::vector<double> h   = fit.result();
    double              big = 0.0;
    for (int i = 0; i < kTaps; ++i) big = std::max(big, std::fabs(64.0 * h[i]));
    if (big > 127.0) {
      scale *= 126.0 / big;
      continue;
    }
    for (int i = 0; i < kTaps; ++i) design_.fir[i] = clamp(std::lround(64.0 * h[i]), -128, 127);
    break;
  }

  // Equalized error
  std::vector<int> y(kTrainBits);
  std::vector<int> ideal(kTrainBits, 0);
  std::vector<int> error(kTrainBits, 0);
  double           mse = 0.0;
  for (long k = 0; k < kTrainBits; ++k) {
    y[k] = equalize(design_.fir, x.data(), k);
    if (k >= 2)
      ideal[k] = design_.target[0] * symbols[k] + design_.target[1] * symbols[k - 1] +
                 design_.target[2] * symbols[k - 2];
    error[k] = y[k] - ideal[k];
    if (k >= first && k < last) mse += static_cast<double>(error[k]) * error[k];
  }
  design_.mse = mse / static_cast<double>(last - first);

  // Noise predictors per pattern of the three newest bits
  auto pattern = [&](long k) {
    return 4 * (symbols[k] > 0) + 2 * (symbols[k - 1] > 0) + (symbols[k - 2] > 0);
  };
  for (int p = 0; p < 8; ++p) {
    design_.np_a1[p] = 0;
    design_.np_a2[p] = 0;
  }
  if (cfg_.noise_predict) {
    std::vector<least_squares> fits(8, least_squares(2));
    for (long k = first; k < last; ++k) {
      double u[2] = {static_cast<double>(error[k - 1]), static_cast<double>(error[k - 2])};
      fits[pattern(k)].add(u, error[k]);
    }
    for (int p = 0; p < 8; ++p) {
      std::vector<double> pi = fits[p].result();
      design_.np_a1[p]       = clamp(std::lround(128.0 * pi[0]), -128, 127);
      design_.np_a2[p]       = clamp(std::lround(128.0 * pi[1]), -128, 127);
    }
  }

  // Residual of the branch metric, exactly as the detector forms it
  double power[8] = {};
  long   count[8] = {};
  for (long k = first; k < last; ++k) {
    int  p  = pattern(k);
    long a1 = design_.np_a1[p];
    long a2 = design_.np_a2[p];
    long z  = y[k] - asr(a1 * y[k - 1] + a2 * y[k - 2] + 64, 7);
    long c  = ideal[k] - asr(a1 * ideal[k - 1] + a2 * ideal[k - 2] + 64, 7);
    power[p] += static_cast<double>(z - c) * static_cast<double>(z - c);
    ++count[p];
  }
  if (!cfg_.noise_predict) {
    double total = 0.0;
    long   all   = 0;
    for (int p = 0; p < 8; ++p) {
      total += power[p];
      all += count[p];
    }
    for (int p = 0; p < 8; ++p) {
      power[p] = total;
      count[p] = all;
    }
  }
  double least = 1e30;
  for (int p = 0; p < 8; ++p) {
    double variance      = std::max(0.25, power[p] / static_cast<double>(std::max(1L, count[p])));
    design_.sigma_np[p]  = std::sqrt(variance);
    least                = std::min(least, variance);
  }

  // Cost units per nat are w * 2 sigma^2 / 1024, and the offset carries the
  // log sigma term of the Gaussian density.
  for (int p = 0; p < 8; ++p) {
    double variance      = design_.sigma_np[p] * design_.sigma_np[p];
    design_.np_weight[p] = clamp(std::lround(cfg_.llr_units * 1024.0 / (2.0 * variance)), 1, 255);
    design_.np_offset[p] = clamp(std::lround(cfg_.llr_units * 0.5 * std::log(variance / least)), 0, 255);
  }
}

// ============================================================================
// Stream
// ============================================================================

void azr_channel::append_bits(const uint8_t *bits, size_t count) {
  bits_.insert(bits_.end(), bits, bits + count);
}

void azr_channel::append_random(size_t count) {
  for (size_t i = 0; i < count; ++i) bits_.push_back(static_cast<uint8_t>(rng_() & 1));
}

void azr_channel::sector_codeword(std::vector<uint8_t> &codeword) {
  std::vector<uint8_t> info(kInfoBits);
  for (int j = 0; j < kInfoBits; ++j) info[j] = static_cast<uint8_t>(rng_() & 1);
  codeword.assign(kSectorBits, 0);
  azr_enc_sector(info.data(), codeword.data());
}

void azr_channel::add_asperity(long first) {
  std::uniform_real_distribution<double> height(0.8, 2.0);
  std::uniform_real_distribution<double> decay(150.0, 400.0);
  asperities_.push_back({first, height(rng_), decay(rng_)});
}

void azr_channel::add_dropout(long first, long span) {
  std::uniform_real_distribution<double> depth(0.6, 0.9);
  dropouts_.push_back({first, span, depth(rng_)});
}

void azr_channel::add_noise_span(long first, long span, double snr_db) {
  noise_spans_.push_back({first, span, std::pow(10.0, -snr_db / 20.0)});
}

void azr_channel::render(std::vector<int8_t> &adc) {
  std::normal_distribution<double> normal(0.0, 1.0);
  double                           sigma = std::pow(10.0, -cfg_.snr_db / 20.0);
  long                             count = static_cast<long>(bits_.size());

  std::vector<int8_t> symbols(count);
  std::vector<double> shift(count);
  for (long n = 0; n < count; ++n) {
    symbols[n] = bits_[n] ? 1 : -1;
    shift[n]   = cfg_.jitter * normal(noise_rng_);
  }
  std::vector<double> signal;
  analog(symbols, shift, design_.phase, signal);

  // Drop-out, raised-cosine edges of 16 samples
  for (const dropout &d : dropouts_) {
    const long edge = 16;
    for (long k = std::max(0L, d.first); k < std::min(count, d.first + d.span); ++k) {
      long   inside = std::min(k - d.first, d.first + d.span - 1 - k);
      double shape  = inside >= edge ? 1.0 : 0.5 - 0.5 * std::cos(M_PI * inside / edge);
      signal[k] *= 1.0 - d.depth * shape;
    }
  }

  // Thermal asperity, a fast rise then an exponential decay
  for (const asperity &a : asperities_) {
    for (long k = std::max(0L, a.first); k < count; ++k) {
      double t = static_cast<double>(k - a.first);
      if (t > 8.0 * a.decay) break;
      signal[k] += a.height * (1.0 - std::exp(-t / 4.0)) * std::exp(-t / a.decay);
    }
  }

  // Noise level per sample
  std::vector<double> level(count, sigma);
  for (const noise_span &n : noise_spans_)
    for (long k = std::max(0L, n.first); k < std::min(count, n.first + n.span); ++k) level[k] = n.sigma;

  adc.resize(count);
  for (long k = 0; k < count; ++k)
    adc[k] = quantize(design_.gain * (signal[k] + level[k] * normal(noise_rng_)));
}
