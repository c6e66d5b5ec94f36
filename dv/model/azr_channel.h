// ============================================================================
// azr_channel.h : Lorentzian read channel and equalizer design
// ============================================================================

#ifndef AZR_CHANNEL_H
#define AZR_CHANNEL_H

#include <cstddef>
#include <cstdint>
#include <random>
#include <vector>

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------

// The user density is PW50 over the user bit period. The channel bit period
// is shorter by the code rate 32,768 / 37,120, so PW50 / T = density / 0.8828.
// SNR is 20 log10(Vp / sigma), with Vp the peak of an isolated transition and
// sigma the rms of the white noise added to every sample.
struct azr_channel_cfg {
  double   user_density     = 2.5;
  double   snr_db           = 24.0;
  double   jitter           = 0.03;   // rms transition shift, channel bits
  double   ta_fraction      = 0.0;    // sectors with a thermal asperity
  double   dropout_fraction = 0.0;    // sectors with a drop-out
  double   llr_units        = 2.0;    // branch metric units per nat
  bool     noise_predict    = true;   // NP filters and weights per pattern
  uint64_t seed             = 1;
};

// Register values of the equalizer and detector, and the analog front end
struct azr_eq_design {
  int    fir[10];
  int    target[3];
  int    np_a1[8];
  int    np_a2[8];
  int    np_weight[8];
  int    np_offset[8];
  double phase;         // sampling instant after the bit cell, channel bits
  double gain;          // ADC LSB per Vp
  double sigma_adc;     // noise rms, ADC LSB
  double mse;           // equalized error variance, detector units
  double sigma_np[8];   // residual rms per pattern, detector units
};

// ----------------------------------------------------------------------------
// Channel
// ----------------------------------------------------------------------------

class azr_channel {
 public:
  explicit azr_channel(const azr_channel_cfg &cfg);

  const azr_channel_cfg &cfg() const { return cfg_; }
  const azr_eq_design   &design() const { return design_; }
  std::mt19937_64       &rng() { return rng_; }

  // Recorded bit stream, one channel bit per sample
  size_t  bits() const { return bits_.size(); }
  uint8_t bit(size_t n) const { return bits_[n]; }
  void   append_bits(const uint8_t *bits, size_t count);
  void   append_random(size_t count);

  // Random user and metadata bits, encoded into a 37,120-bit codeword
  void sector_codeword(std::vector<uint8_t> &codeword);

  // Impairments placed on the recorded stream, by sample index
  void add_asperity(long first);
  void add_dropout(long first, long span);
  // Samples [first, first + span) at another SNR
  void add_noise_span(long first, long span, double snr_db);
  size_t asperities() const { return asperities_.size(); }
  size_t dropouts() const { return dropouts_.size(); }

  // ADC samples of every recorded bit
  void render(std::vector<int8_t> &adc);

  // Equalized samples and error against the target, for self-checks
  static int equalize(const int *fir, const int8_t *x, long k);

 private:
  struct asperity {
    long   first;
    double height;
    double decay;
  };
  struct dropout {
    long   first;
    long   span;
    double depth;
  };
  struct noise_span {
    long   first;
    long   span;
    double sigma;
  };

  double pw50() const;
  double isolated(double t) const;
  void   analog(const std::vector<int8_t> &symbols,
                const std::vector<double> &shift, double phase,
                std::vector<double> &signal) const;
  void   design_equalizer();

  azr_channel_cfg       cfg_;
  azr_eq_design         design_;
  std::mt19937_64       rng_;
  std::mt19937_64       noise_rng_;
  std::vector<uint8_t>  bits_;
  std::vector<asperity> asperities_;
  std::vector<dropout>  dropouts_;
  std::vector<noise_span> noise_spans_;
};

#endif
