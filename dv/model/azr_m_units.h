// ============================================================================
// azr_m_units.h : fixed-point units of the reference model
// ============================================================================

#ifndef AZR_M_UNITS_H
#define AZR_M_UNITS_H

#include <cstdint>
#include <vector>

namespace azr {

// ============================================================================
// Geometry and widths
// ============================================================================

constexpr int kZ            = 256;
constexpr int kBlockCols    = 145;
constexpr int kInfoCols     = 129;
constexpr int kN            = kZ * kBlockCols;   // 37,120
constexpr int kK            = kZ * kInfoCols;    // 33,024
constexpr int kUserBits     = 32992;             // data and metadata
constexpr int kChecks       = 16 * kZ;
constexpr int kSegments     = 32;
constexpr int kAcqLen       = 32;
constexpr int kWinLen       = 64;
constexpr int kGiMax        = 8;

constexpr int kLeDetMax     = 63;
constexpr int kLeLdpcMax    = 127;
constexpr int kLlrMax       = 127;
constexpr int kMsgMax       = 31;
constexpr int kPostMax      = 511;
constexpr int kGammaMax     = 1023;
constexpr int kMetricMin    = -4600;
constexpr int kMetricMax    = 5750;

inline int sat(int x, int m) { return x < -m ? -m : (x > m ? m : x); }

// Floor division by 2^s, independent of the compiler's shift of negatives
inline int asr(int x, int s) { return x >= 0 ? x >> s : -((-x + (1 << s) - 1) >> s); }

inline int hard(int llr) { return llr < 0 ? 1 : 0; }

// Reports a broken model invariant and aborts, so no exception crosses DPI
[[noreturn]] void fail(const char *what);

// ============================================================================
// Configuration
// ============================================================================

struct NpCoef {
  int a1;
  int a2;
  int weight;
  int offset;
};

struct Config {
  int    enable;
  int    llr_mode;
  int    fir_tap[10];
  int    target[3];
  NpCoef np[8];
  int    norm;
  int    cap_first;
  int    cap_later;
  int    gi_limit;
  int    ldpc_no_early_stop;
  int    pool_sectors;
  int    latency_allow;
  int    ta_threshold;
  int    dropout_threshold;
  int    guard_before;
  int    guard_after;
  int    lms_step;
  int    bch_bias;
  int    check_limit;
  int    det_scale;     // k of k/8, 1 to 8
  int    ldpc_scale;
};

// Register reset values
void config_reset(Config &cfg, bool small_build);

// Decodes one accepted APB write
void config_write(Config &cfg, int addr, uint32_t data);

// Scale field k of SCALE as the factor k/8, 0 and above 8 act as 8
inline int scale_field(uint32_t field) { return field >= 1 && field <= 8 ? static_cast<int>(field) : 8; }

// (k * x + 4) >>> 3
inline int scaled(int k, int x) { return asr(k * x + 4, 3); }

// ============================================================================
// Equalizer
// ============================================================================

class Equalizer {
 public:
  void reset();
  int  step(const Config &cfg, int x);   // raw sample in, y out

 private:
  int history_[10] = {};
};

// ============================================================================
// Detector
// ============================================================================

struct DetectorInput {
  const int     *y;        // kN equalized samples
  const uint8_t *erased;   // kN flags
  const int     *la;       // kN Le_ldpc values
};

int segment_start(int seg);
int segment_length(int seg);

// Le_det of the positions of one segment
void detect_segment(const Config &cfg, const DetectorInput &in, int seg, int *le_det);

// Every segment of a sector
void detect_pass(const Config &cfg, const DetectorInput &in, int *le_det);

// ============================================================================
// LDPC
// ============================================================================

struct LdpcResult {
  int              iters     = 0;
  bool             converged = false;
  std::vector<int> le_ldpc;    // kN
  std::vector<int> hd;         // kN, hard decisions of L
  std::vector<int> post;       // kN, L after the last iteration
};

// Check messages kept from one run of a sector to the next, a sweep option
// that the block does not build. A run given a valid carry starts from
// L = sat(lambda + le_ldpc, 511) with the kept messages as R_old in its
// first iteration, and leaves its own messages and Le_ldpc behind.
struct LdpcCarry {
  bool                valid = false;
  std::vector<int8_t> msg;
  std::vector<int>    le_ldpc;
};

// Without early stopping a run does cap iterations, and converged tells
// whether the last one was clean.
void ldpc_decode(const int *lambda, int cap, int norm, LdpcResult &out, bool early_stop = true,
                 LdpcCarry *carry = nullptr);

// H times a word of kN bits, number of unsatisfied checks
int ldpc_unsatisfied(const uint8_t *word);

// ============================================================================
// BCH and GF(2^16)
// ============================================================================

// Added to the 32 parity bits, bit i on x^i (information position kK - 1 - i)
constexpr uint32_t kBchCoset = 0x9E3779B9u;

int gf_mul(int a, int b);
int gf_pow_alpha(long e);

// Syndromes of the coset word
void bch_coset_syndromes(int &s1, int &s3);

// Syndromes over information positions 0..kK-1 of the word minus the coset
// word, so zero on every stored BCH word
void bch_syndromes(const int *hd, int &s1, int &s3);

// Parity of kUserBits bits plus the coset word, written to positions
// kUserBits..kK-1
void bch_encode(const uint8_t *info, uint8_t *word);

// ============================================================================
// Global iterations
// ============================================================================

// A sector's soft values after its last run or pass
struct SectorResult {
  int              gi        = 0;
  int              iters[kGiMax] = {};
  bool             converged = false;
  bool             end_pass  = false;   // at least one run reached its end pass
  std::vector<int> le_det;    // kN
  std::vector<int> le_ldpc;   // kN
  std::vector<int> hd;        // kN
};

// Schedule of a sector as its status reports it: gi detector passes, each
// followed by a run capped at iters[g] when that is nonzero. Only the
// segments in last_mask of the last pass are detected, and the others keep
// the Le_det of the pass before.
constexpr uint32_t kAllSegments = 0xFFFFFFFFu;

struct Schedule {
  int      gi            = 0;
  int      iters[kGiMax] = {};
  uint32_t last_mask     = kAllSegments;
};

// Replays a schedule and stops after a converged run. Erasure flags, when
// given, hold one byte per position.
void replay_sector(const Config &cfg, const int *y, const Schedule &schedule, SectorResult &out,
                   const uint8_t *erased = nullptr);

// Runs gi global iterations, run g capped by cap[g] (a cap of 0 runs one
// iteration), and stops after a converged run. With no_last_run the last
// pass has no run.
void decode_sector(const Config &cfg, const int *y, int gi, const int *cap, bool no_last_run, SectorResult &out,
                   const uint8_t *erased = nullptr);

// ============================================================================
// Encoder
// ============================================================================

// kUserBits bits to the kN-bit codeword
void encode_sector(const uint8_t *info, uint8_t *codeword);

}  // namespace azr

#endif
