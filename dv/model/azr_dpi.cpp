// ============================================================================
// azr_dpi.cpp : case settings and sample stream for the testbench
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "azr_channel.h"
#include "azr_model.h"

namespace {

constexpr int      kSectorSamples = 37120;
constexpr int      kInfoBits      = 33024;
constexpr uint32_t kAdaptReset    = 0x0004C000u;

// ============================================================================
// Case settings
// ============================================================================

// Every key a case file may set, with its default
const std::map<std::string, double> kDefaults = {
    {"small", 0},            // 1 for the small build
    {"seed", 1},
    {"sectors", 3},
    {"snr", 30.0},           // dB, 20 log10(Vp / sigma)
    {"density", 2.5},        // PW50 over the user bit period
    {"jitter", 0.03},        // rms, channel bit periods
    {"ta_fraction", 0.0},
    {"dropout_fraction", 0.0},
    {"np", 1},               // noise predictors per pattern
    {"llr_units", 2.0},      // branch metric units per nat
    {"llr_mode", 0},
    {"ldpc", -1},            // LDPC register value, -1 leaves the reset value
    {"bp", 0},               // percent of clocks with TREADY low
    {"valid_pct", 100},      // percent of clocks with a sample beat
    {"lead_beats", 96},      // beats before the first marker
    {"gap_beats", 0},        // beats of no sector between sectors
    {"gap_idle", 0},         // clocks without a beat between sectors
    {"tail_beats", 64},      // beats after the last sector
    {"trunc_sector", -1},    // sector cut short by the next marker
    {"trunc_beat", 0},
    {"trunc_count", 1},      // sectors cut short from trunc_sector on
    {"trunc_step", 0},       // beats added for each further sector cut short
    {"reset_sector", -1},    // sector during which reset is asserted
    {"reset_beat", 0},
    {"reset_clocks", 8},
    {"regcheck", 0},         // register access checks
    {"watchdog", 200000},    // clocks without an output beat
    {"max_cycles", 0},       // 0 sets the limit from the stream length
    {"budget", -1},          // BUDGET register value, -1 leaves the reset value
    {"hard_sector", -1},     // first sector at hard_snr
    {"hard_count", 1},
    {"hard_snr", 10.0},
    {"stall_at", -1},        // clock at which TREADY goes low
    {"stall_clocks", 0},
    {"stall2_at", -1},       // clock at which TREADY goes low a second time
    {"stall2_clocks", 0},
    {"stall_rate", 0},       // percent of clocks that begin a burst of TREADY low
    {"stall_max", 1},        // longest such burst in clocks
    {"hold_sector", -1},     // sector whose marker waits hold_clocks idle clocks
    {"hold_clocks", 0},
    {"repeat_period", 0},    // sectors after which hard, hold and trunc sectors repeat
    {"latency_check", 0},    // first-iteration latency target fails the run
    {"budget_check", 0},     // budget retirements the model decodes fail the run
    {"erasure", -1},         // ERASURE register value, -1 leaves the reset value
    {"lms_step", -1},        // ADAPT.LMS_STEP, -1 leaves the reset value
    {"bch_bias", -1},        // ADAPT.BCH_BIAS, -1 leaves the reset value
    {"check_limit", -1},     // ADAPT.CHECK_LIMIT, -1 leaves the reset value
    {"scale", -1},           // SCALE register value, -1 leaves the reset value
    {"tap_offset", 0},       // added to every programmed FIR tap
    {"asperity_sector", -1}, // asperity placed at a sample offset of a sector
    {"asperity_offset", 0},
    {"dropout_sector", -1},  // drop-out placed at a sample offset of a sector
    {"dropout_offset", 0},
    {"dropout_span", 512},
    {"pause_sector", -1},    // ENABLE cleared at a beat of a sector
    {"pause_beat", 0},
    {"resume_sector", -1},   // ENABLE set again at a beat of a later sector
    {"resume_beat", 0},
    {"first_clock", 0},      // accesses on every port in the first clock after reset
    {"reset_lead", -1},      // lead beat at which reset is asserted
    {"pause_budget", -1},    // BUDGET value written while paused
    {"zero_sector", -1},     // sectors whose ADC samples are all zero
    {"zero_count", 1},
    {"coset_free_sector", -1},  // sectors written with the coset removed from their BCH parity
    {"coset_free_count", 1},
    {"expect_wrong_cw", 0},  // zero and coset-free sectors must leave as OUT 2 RSN 7
    {"expect_inverted", 0},  // sectors with inverted positions must leave corrected
    {"expect_corrected", 0}, // least number of OUT 1 frames
    {"expect_cut_pass", 0},  // least number of RSN 3 frames with a partial SEGMASK
    {"expect_cut_run", 0},   // least number of RSN 3 frames with a run cut below its cap
    {"drain_near", 60},      // clocks below RUN_DRAIN counted by expect_drain_near
    {"expect_drain_near", 0},   // least number of first runs ending above that after their stop
    {"expect_buffer_full", 0},  // least number of RSN 4 frames
    {"expect_no_end_pass", 0},  // least number of frames without an end pass from a reused result set
    {"expect_overrun_run", 0},  // least number of overrun frames whose last run is unconverged
    {"victim_check", 0},     // every marker without a free result set, or taking the last one, settled
    {"expect_victims", 0},   // least number of markers with a settled victim
    {"expect_new_victim", 0},   // least number of new sectors as victims
    {"expect_first_pass", 0},   // least number of older victims with no pass completed
    {"expect_waiting", 0},   // least number of victims older than the new sector
    {"expect_converged", 0},    // least number of converged victims
    {"expect_later_victim", 0}, // least number of full frames whose marker overran a sector in a later global iteration
    {"expect_run_pending", 0},  // least number of victims with no run after their last pass
    {"expect_set_retired", 0},  // least number of sectors retired by a marker taking the last free set
    {"expect_arrays_full", 0},  // least number of markers that found every sample array taken
    {"expect_second_gi", 0},    // least number of sectors converging in their second global iteration
    {"expect_interleaved", 0},  // least number of sector frames begun inside an LLR frame
    {"hard_check", 0},       // hard sectors get a second global iteration at CAP_LATER or converge
    {"steady_skip", 0},      // sectors left out of the throughput count at each end
    {"expect_stopped", 0},   // least number of full frames with a nonzero STOPCLK
    {"expect_yield", 0},     // least number of later runs that yielded
    {"expect_yield_above", 0},  // least number of those with ITERS above YIELD_ITERS
};

std::map<std::string, double> settings = kDefaults;

// Codeword positions written inverted, from "invert FIRST COUNT POSITION..."
// lines, each naming a range of sectors
struct inverted_group {
  long             first;
  long             count;
  std::vector<int> positions;
};

std::vector<inverted_group> inverted_groups;

// Reads one invert line, returns false when it is malformed or inverts a
// position of a sector twice
bool invert_line(std::istringstream &words) {
  inverted_group group;
  std::string    word;
  if (!(words >> group.first >> group.count) || group.first < 0 || group.count < 1) return false;
  while (words >> word) {
    char *end      = nullptr;
    long  position = std::strtol(word.c_str(), &end, 10);
    if (*end != '\0' || position < 0 || position >= kSectorSamples) return false;
    group.positions.push_back(static_cast<int>(position));
  }
  if (group.positions.empty()) return false;
  std::sort(group.positions.begin(), group.positions.end());
  if (std::adjacent_find(group.positions.begin(), group.positions.end()) != group.positions.end()) return false;
  for (const inverted_group &other : inverted_groups) {
    if (other.first >= group.first + group.count || group.first >= other.first + other.count) continue;
    for (int position : group.positions)
      if (std::binary_search(other.positions.begin(), other.positions.end(), position)) return false;
  }
  inverted_groups.push_back(group);
  return true;
}

// Inverted positions of a sector, ascending
std::vector<int> inverted_of(long sector) {
  std::vector<int> positions;
  for (const inverted_group &group : inverted_groups)
    if (sector >= group.first && sector < group.first + group.count)
      positions.insert(positions.end(), group.positions.begin(), group.positions.end());
  std::sort(positions.begin(), positions.end());
  return positions;
}

// ============================================================================
// Stream
// ============================================================================

enum : int {
  kValid  = 1,
  kStart  = 2,
  kReset  = 4,
  kFinish = 8,
  kPause  = 16,
  kResume = 32,
};

struct clock_entry {
  int  flags;
  long sample;
  int  sector;
};

struct stream_state {
  std::unique_ptr<azr_channel> channel;
  std::vector<int8_t>          adc;
  std::vector<clock_entry>     clocks;
  std::vector<long>            sector_first;
  std::vector<uint8_t>         special;
  std::vector<std::vector<int>> inverted;
  size_t                       next  = 0;
  int                          lanes = 8;
  std::mt19937_64              ready_rng;
  std::mt19937_64              burst_rng;
  long                         ready_calls = 0;
  long                         burst_left  = 0;
  std::vector<std::pair<int, uint32_t>> registers;
};

stream_state stream;

long setting(const char *key) { return std::lround(settings.at(key)); }

uint32_t byte_of(int value, int lane) { return (static_cast<uint32_t>(value) & 0xffu) << (8 * lane); }

void plan_registers() {
  const azr_eq_design &d = stream.channel->design();
  auto                &r = stream.registers;
  int                  fir[10];
  for (int i = 0; i < 10; ++i)
    fir[i] = std::max(-128, std::min(127, d.fir[i] + static_cast<int>(setting("tap_offset"))));
  r.clear();
  r.push_back({0x020, byte_of(fir[0], 0) | byte_of(fir[1], 1) | byte_of(fir[2], 2) |
                          byte_of(fir[3], 3)});
  r.push_back({0x024, byte_of(fir[4], 0) | byte_of(fir[5], 1) | byte_of(fir[6], 2) |
                          byte_of(fir[7], 3)});
  r.push_back({0x028, byte_of(fir[8], 0) | byte_of(fir[9], 1)});
  r.push_back({0x030, byte_of(d.target[0], 0) | byte_of(d.target[1], 1) | byte_of(d.target[2], 2)});
  for (int p = 0; p < 8; ++p)
    r.push_back({0x040 + 4 * p, byte_of(d.np_a1[p], 0) | byte_of(d.np_a2[p], 1) |
                                    byte_of(d.np_weight[p], 2) | byte_of(d.np_offset[p], 3)});
  if (setting("ldpc") >= 0) r.push_back({0x060, static_cast<uint32_t>(setting("ldpc"))});
  if (setting("budget") >= 0) r.push_back({0x064, static_cast<uint32_t>(setting("budget"))});
  if (setting("erasure") >= 0) r.push_back({0x068, static_cast<uint32_t>(setting("erasure"))});
  if (setting("lms_step") >= 0 || setting("bch_bias") >= 0 || setting("check_limit") >= 0) {
    uint32_t adapt = kAdaptReset;
    if (setting("lms_step") >= 0) adapt = (adapt & ~0xFu) | (static_cast<uint32_t>(setting("lms_step")) & 0xFu);
    if (setting("bch_bias") >= 0) adapt = (adapt & ~0xFF00u) | ((static_cast<uint32_t>(setting("bch_bias")) & 0xFFu) << 8);
    if (setting("check_limit") >= 0)
      adapt = (adapt & ~0xFF0000u) | ((static_cast<uint32_t>(setting("check_limit")) & 0xFFu) << 16);
    r.push_back({0x06C, adapt});
  }
  if (setting("scale") >= 0) r.push_back({0x070, static_cast<uint32_t>(setting("scale"))});
}

bool in_range(long s, const char *first, const char *count) {
  return setting(first) >= 0 && s >= setting(first) && s < setting(first) + setting(count);
}

// Offset of sector s from the sector that a key names, taken within the
// repetition when repeat_period is set, -1 before that sector
long repeat_offset(long s, long first) {
  if (first < 0 || s < first) return -1;
  return setting("repeat_period") > 0 ? (s - first) % setting("repeat_period") : s - first;
}

// Sectors cut short before sector s, counted from trunc_sector
long cuts_before(long s) {
  const long offset = repeat_offset(s, setting("trunc_sector"));
  if (setting("repeat_period") <= 0) return offset;
  return (s - setting("trunc_sector")) / setting("repeat_period") * setting("trunc_count") + offset;
}

}  // namespace

// ============================================================================
// Entry points
// ============================================================================

extern "C" {

// Reads "key value" lines, # starts a comment. Returns 0, or -1 when the
// file can't be read or holds an unknown key.
int azr_tb_case_load(const char *path) {
  std::ifstream file(path);
  if (!file) {
    std::printf("azr_tb: cannot read case file %s\n", path);
    return -1;
  }
  std::string line;
  int         status = 0;
  while (std::getline(file, line)) {
    line = line.substr(0, line.find('#'));
    std::istringstream words(line);
    std::string        key;
    std::string        value;
    if (!(words >> key)) continue;
    if (key == "invert") {
      if (!invert_line(words)) {
        std::printf("azr_tb: bad case line in %s: %s\n", path, line.c_str());
        status = -1;
      }
      continue;
    }
    if (!(words >> value) || kDefaults.count(key) == 0) {
      std::printf("azr_tb: bad case line in %s: %s\n", path, line.c_str());
      status = -1;
      continue;
    }
    settings[key] = std::strtod(value.c_str(), nullptr);
  }
  return status;
}

// Returns 0, or -1 for an unknown key
int azr_tb_case_set(const char *key, const char *value) {
  if (kDefaults.count(key) == 0) return -1;
  settings[key] = std::strtod(value, nullptr);
  return 0;
}

double azr_tb_case_get(const char *key) {
  auto it = settings.find(key);
  return it == settings.end() ? 0.0 : it->second;
}

// Builds the channel and plans every clock of the sample stream. Returns
// the number of planned clocks.
int azr_tb_stream_build(int lanes) {
  azr_channel_cfg cfg;
  cfg.user_density     = settings.at("density");
  cfg.snr_db           = settings.at("snr");
  cfg.jitter           = settings.at("jitter");
  cfg.ta_fraction      = settings.at("ta_fraction");
  cfg.dropout_fraction = settings.at("dropout_fraction");
  cfg.llr_units        = settings.at("llr_units");
  cfg.noise_predict    = setting("np") != 0;
  cfg.seed             = static_cast<uint64_t>(setting("seed"));

  stream         = stream_state();
  stream.lanes   = lanes;
  stream.channel = std::make_unique<azr_channel>(cfg);
  stream.ready_rng.seed(cfg.seed * 0x5851f42d4c957f2dULL + 11);
  stream.burst_rng.seed(cfg.seed * 0x2545f4914f6cdd1dULL + 17);
  plan_registers();

  azr_channel                           &ch = *stream.channel;
  std::mt19937_64                        shape(cfg.seed * 0x14057b7ef767814fULL + 3);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  const long                             sector_beats = kSectorSamples / lanes;
  const long                             trunc_sector = setting("trunc_sector");
  const long                             reset_sector = setting("reset_sector");
  const long                             hard_first   = setting("hard_sector");
  const double                           valid_pct    = settings.at("valid_pct");
  std::vector<uint8_t>                   codeword;

  auto beat = [&](int flags) {
    while (valid_pct < 100.0 && uniform(shape) * 100.0 >= valid_pct)
      stream.clocks.push_back({0, -1, -1});
    long sample = static_cast<long>(ch.bits());
    stream.clocks.push_back({kValid | flags, sample, -1});
    ch.append_random(lanes);
  };

  for (long b = 0; b < setting("lead_beats"); ++b) beat(b == setting("reset_lead") ? kReset : 0);

  for (long s = 0; s < setting("sectors"); ++s) {
    long first = static_cast<long>(ch.bits());
    stream.sector_first.push_back(first);
    long cut_offset = repeat_offset(s, trunc_sector);
    bool cut   = cut_offset >= 0 && cut_offset < setting("trunc_count");
    long beats = cut ? setting("trunc_beat") + cuts_before(s) * setting("trunc_step") : sector_beats;
    long hard  = repeat_offset(s, hard_first);
    if (beats < 1 || beats > sector_beats) beats = sector_beats;

    // Placed impairments, then random ones, which may start before the
    // marker, so some straddle sectors
    if (s == setting("asperity_sector")) ch.add_asperity(first + setting("asperity_offset"));
    if (s == setting("dropout_sector"))
      ch.add_dropout(first + setting("dropout_offset"), setting("dropout_span"));
    if (uniform(shape) < cfg.ta_fraction)
      ch.add_asperity(first - 300 + static_cast<long>(uniform(shape) * (kSectorSamples + 200)));
    if (uniform(shape) < cfg.dropout_fraction)
      ch.add_dropout(first - 300 + static_cast<long>(uniform(shape) * (kSectorSamples + 200)),
                     256 + static_cast<long>(uniform(shape) * 512));

    if (repeat_offset(s, setting("hold_sector")) == 0)
      for (long c = 0; c < setting("hold_clocks"); ++c) stream.clocks.push_back({0, -1, -1});
    if (hard >= 0 && hard < setting("hard_count"))
      ch.add_noise_span(first, beats * lanes, settings.at("hard_snr"));

    ch.sector_codeword(codeword);
    stream.special.push_back(0);
    if (in_range(s, "coset_free_sector", "coset_free_count")) {
      // The all-zero information word encodes to the coset word alone, so
      // the sum of the two codewords is an LDPC codeword whose BCH field
      // lacks the coset
      std::vector<uint8_t> info(kSectorSamples, 0);
      std::vector<uint8_t> coset(kSectorSamples, 0);
      azr_enc_sector(info.data(), coset.data());
      for (size_t n = 0; n < codeword.size(); ++n) codeword[n] ^= coset[n];
      stream.special.back() = 1;
    }
    if (in_range(s, "zero_sector", "zero_count")) stream.special.back() = 2;
    stream.inverted.push_back(inverted_of(s));
    for (int position : stream.inverted.back()) codeword[position] ^= 1;
    for (long b = 0; b < beats; ++b) {
      int flags = b == 0 ? kStart : 0;
      if (s == reset_sector && b == setting("reset_beat")) flags |= kReset;
      if (s == setting("pause_sector") && b == setting("pause_beat")) flags |= kPause;
      if (s == setting("resume_sector") && b == setting("resume_beat")) flags |= kResume;
      while (valid_pct < 100.0 && uniform(shape) * 100.0 >= valid_pct)
        stream.clocks.push_back({0, -1, static_cast<int>(s)});
      stream.clocks.push_back({kValid | flags, static_cast<long>(ch.bits()), static_cast<int>(s)});
      ch.append_bits(codeword.data() + b * lanes, lanes);
    }

    for (long c = 0; c < setting("gap_idle"); ++c) stream.clocks.push_back({0, -1, -1});
    for (long b = 0; b < setting("gap_beats"); ++b) beat(0);
  }

  for (long b = 0; b < setting("tail_beats"); ++b) beat(0);

  // Tails of the last transitions
  ch.append_random(128);
  ch.render(stream.adc);
  for (size_t s = 0; s < stream.special.size(); ++s) {
    if (stream.special[s] != 2) continue;
    for (long n = 0; n < kSectorSamples; ++n) stream.adc[stream.sector_first[s] + n] = 0;
  }
  return static_cast<int>(stream.clocks.size());
}

int azr_tb_reg_count(void) { return static_cast<int>(stream.registers.size()); }
int azr_tb_reg_addr(int index) { return stream.registers.at(index).first; }
int azr_tb_reg_data(int index) { return static_cast<int>(stream.registers.at(index).second); }

// Next clock of the stream: flags valid, start, reset request and finished,
// with the beat in adc (6 bits a lane, lane 0 lowest)
int azr_tb_clock(uint32_t *adc) {
  adc[0] = 0;
  adc[1] = 0;
  if (stream.next >= stream.clocks.size()) return kFinish;
  const clock_entry &entry = stream.clocks[stream.next++];
  if (entry.flags & kValid) {
    for (int lane = 0; lane < stream.lanes; ++lane) {
      uint64_t value = static_cast<uint8_t>(stream.adc[entry.sample + lane]) & 0x3fu;
      int      bit   = 6 * lane;
      adc[bit / 32] |= static_cast<uint32_t>(value << (bit % 32));
      if (bit % 32 > 26) adc[bit / 32 + 1] |= static_cast<uint32_t>(value >> (32 - bit % 32));
    }
  }
  return entry.flags | (stream.next >= stream.clocks.size() ? kFinish : 0);
}

// Sector of the clock last returned, -1 outside sectors
int azr_tb_clock_sector(void) {
  return stream.next == 0 ? -1 : stream.clocks[stream.next - 1].sector;
}

// Information bits 128 b to 128 b + 127 of a sector's codeword, before any
// position was written inverted
void azr_tb_written_beat(int sector, int b, uint32_t *beat) {
  for (int w = 0; w < 4; ++w) beat[w] = 0;
  long first = stream.sector_first.at(sector);
  for (int i = 0; i < 128; ++i)
    if (stream.channel->bit(first + 128L * b + i)) beat[i / 32] |= 1u << (i % 32);
  for (int position : stream.inverted.at(sector))
    if (position / 128 == b) beat[position % 128 / 32] ^= 1u << (position % 32);
}

// Positions written inverted in a sector
int azr_tb_inverted_count(int sector) {
  return sector >= 0 && sector < static_cast<int>(stream.inverted.size())
             ? static_cast<int>(stream.inverted[sector].size())
             : 0;
}

// Inverted information position of a sector by ascending index, -1 past the
// last
int azr_tb_inverted_info(int sector, int index) {
  if (sector < 0 || sector >= static_cast<int>(stream.inverted.size()) || index < 0) return -1;
  int found = 0;
  for (int position : stream.inverted[sector])
    if (position < kInfoBits && found++ == index) return position;
  return -1;
}

// Sectors that the invert lines name, sent or not
int azr_tb_inverted_sectors(void) {
  std::vector<long> named;
  for (const inverted_group &group : inverted_groups)
    for (long s = group.first; s < group.first + group.count; ++s) named.push_back(s);
  std::sort(named.begin(), named.end());
  return static_cast<int>(std::unique(named.begin(), named.end()) - named.begin());
}

// 1 for a sector written without its coset, 2 for one of zero samples
int azr_tb_special(int sector) {
  return sector >= 0 && sector < static_cast<int>(stream.special.size()) ? stream.special[sector] : 0;
}

// Replay from the status beat, and from the schedule beat for a full frame
int azr_tb_replay(int seq, const uint32_t *status, int full_frame, const uint32_t *schedule,
                  uint32_t *expected) {
  return azr_m_replay(seq, status, full_frame ? schedule : nullptr, expected);
}

// TREADY of the next clock
int azr_tb_ready(void) {
  std::uniform_real_distribution<double> uniform(0.0, 100.0);
  const long clock    = stream.ready_calls++;
  const long stall_at = setting("stall_at");
  const long stall2   = setting("stall2_at");
  const bool stalled  = (stall_at >= 0 && clock >= stall_at && clock < stall_at + setting("stall_clocks")) ||
                       (stall2 >= 0 && clock >= stall2 && clock < stall2 + setting("stall2_clocks"));
  const bool ready    = uniform(stream.ready_rng) >= settings.at("bp") && !stalled;

  // Bursts of TREADY low at random throughout, drawn apart from bp
  bool burst = stream.burst_left > 0;
  if (burst) --stream.burst_left;
  else if (settings.at("stall_rate") > 0.0 && uniform(stream.burst_rng) < settings.at("stall_rate")) {
    std::uniform_int_distribution<long> length(1, std::max(1L, setting("stall_max")));
    stream.burst_left = length(stream.burst_rng) - 1;
    burst             = true;
  }
  return ready && !burst ? 1 : 0;
}

void azr_tb_report(void) {
  const azr_eq_design &d = stream.channel->design();
  std::printf("azr_tb: channel PW50/T %.3f (user density %.2f), SNR %.1f dB, jitter %.3f\n",
              settings.at("density") * 37120.0 / 32768.0, settings.at("density"),
              settings.at("snr"), settings.at("jitter"));
  std::printf("azr_tb: phase %.2f, ADC gain %.2f LSB/Vp, noise %.2f LSB, equalized mse %.1f\n",
              d.phase, d.gain, d.sigma_adc, d.mse);
  std::printf("azr_tb: %zu thermal asperities, %zu drop-outs\n", stream.channel->asperities(),
              stream.channel->dropouts());
  if (setting("hard_sector") >= 0)
    std::printf("azr_tb: sectors %ld to %ld at %.1f dB\n", setting("hard_sector"),
                setting("hard_sector") + setting("hard_count") - 1, settings.at("hard_snr"));
  if (setting("stall_at") >= 0)
    std::printf("azr_tb: TREADY low from clock %ld for %ld clocks\n", setting("stall_at"),
                setting("stall_clocks"));
  if (setting("stall2_at") >= 0)
    std::printf("azr_tb: TREADY low again from clock %ld for %ld clocks\n", setting("stall2_at"),
                setting("stall2_clocks"));
  if (settings.at("stall_rate") > 0.0)
    std::printf("azr_tb: TREADY low in bursts of 1 to %ld clocks begun in %.1f %% of clocks\n",
                std::max(1L, setting("stall_max")), settings.at("stall_rate"));
  if (setting("hold_sector") >= 0)
    std::printf("azr_tb: %ld idle clocks before the marker of sector %ld\n", setting("hold_clocks"),
                setting("hold_sector"));
  if (setting("repeat_period") > 0)
    std::printf("azr_tb: hard, held and truncated sectors repeat every %ld sectors\n",
                setting("repeat_period"));
  for (const inverted_group &group : inverted_groups) {
    std::printf("azr_tb: sectors %ld to %ld written with positions", group.first, group.first + group.count - 1);
    for (int position : group.positions) std::printf(" %d", position);
    std::printf(" inverted\n");
  }
  std::printf("azr_tb: target %d %d %d, FIR", d.target[0], d.target[1], d.target[2]);
  for (int i = 0; i < 10; ++i) std::printf(" %d", d.fir[i]);
  std::printf("\n");
  for (int p = 0; p < 8; ++p)
    std::printf("azr_tb: NP[%d] a1 %4d a2 %4d weight %3d offset %2d (sigma %.2f)\n", p,
                d.np_a1[p], d.np_a2[p], d.np_weight[p], d.np_offset[p], d.sigma_np[p]);
  std::fflush(stdout);
}

}  // extern "C"
