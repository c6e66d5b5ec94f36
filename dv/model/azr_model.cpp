// ============================================================================
// azr_model.cpp : sector-level reference model and DPI entry points
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <vector>

#include "azr_m_adapt.h"
#include "azr_m_outer.h"
#include "azr_m_units.h"
#include "azr_model.h"

namespace azr {

void fail(const char *what) {
  std::fprintf(stderr, "azr model: %s\n", what);
  std::fflush(stderr);
  std::abort();
}

// ============================================================================
// Registers
// ============================================================================

namespace {

inline int s8(uint32_t v) { return static_cast<int8_t>(v & 0xFFu); }
inline int u8(uint32_t v) { return static_cast<int>(v & 0xFFu); }

}  // namespace

void config_reset(Config &cfg, bool small_build) {
  std::memset(&cfg, 0, sizeof(cfg));
  config_write(cfg, 0x000, 0x00000002u);
  config_write(cfg, 0x020, 0x00000040u);
  config_write(cfg, 0x024, 0);
  config_write(cfg, 0x028, 0);
  config_write(cfg, 0x030, 0x00102010u);
  for (int p = 0; p < 8; ++p) config_write(cfg, 0x040 + 4 * p, 0x00400000u);
  config_write(cfg, 0x060, 0x00008986u);
  config_write(cfg, 0x064, small_build ? 0x36600004u : 0x1B300004u);
  config_write(cfg, 0x068, 0);
  config_write(cfg, 0x06C, 0x0004C000u);
  config_write(cfg, 0x070, 0x00000808u);
}

void config_write(Config &cfg, int addr, uint32_t data) {
  if (addr >= 0x040 && addr < 0x060 && (addr & 3) == 0) {
    NpCoef &np = cfg.np[(addr - 0x040) / 4];
    np.a1     = s8(data);
    np.a2     = s8(data >> 8);
    np.weight = u8(data >> 16);
    np.offset = u8(data >> 24);
    return;
  }
  switch (addr) {
    case 0x000:
      cfg.enable   = data & 1u;
      cfg.llr_mode = (data >> 1) & 3u;
      break;
    case 0x020:
    case 0x024:
      for (int i = 0; i < 4; ++i) cfg.fir_tap[(addr == 0x020 ? 0 : 4) + i] = s8(data >> (8 * i));
      break;
    case 0x028:
      cfg.fir_tap[8] = s8(data);
      cfg.fir_tap[9] = s8(data >> 8);
      break;
    case 0x030:
      for (int i = 0; i < 3; ++i) cfg.target[i] = s8(data >> (8 * i));
      break;
    case 0x060:
      cfg.norm      = data & 15u;
      cfg.cap_first = (data >> 4) & 15u;
      cfg.cap_later = (data >> 8) & 15u;
      cfg.gi_limit  = (data >> 12) & 15u;
      cfg.ldpc_no_early_stop = (data >> 16) & 1u;
      break;
    case 0x064:
      cfg.pool_sectors  = data & 15u;
      cfg.latency_allow = (data >> 16) & 0xFFFFu;
      break;
    case 0x068:
      cfg.ta_threshold      = u8(data);
      cfg.dropout_threshold = u8(data >> 8);
      cfg.guard_before      = u8(data >> 16);
      cfg.guard_after       = u8(data >> 24);
      break;
    case 0x06C:
      cfg.lms_step    = data & 15u;
      cfg.bch_bias    = u8(data >> 8);
      cfg.check_limit = u8(data >> 16);
      break;
    case 0x070:
      cfg.det_scale  = scale_field(data & 15u);
      cfg.ldpc_scale = scale_field((data >> 8) & 15u);
      break;
    default:
      break;   // status, interrupt and counter registers hold no configuration
  }
}

// ============================================================================
// Sector model
// ============================================================================

namespace {

constexpr int kSeqCount = 4096;

// Status beat fields, low bit and width
constexpr int kFSeq[2]    = {0, 12};
constexpr int kFOut[2]    = {12, 2};
constexpr int kFRsn[2]    = {14, 3};
constexpr int kFBch[2]    = {17, 2};
constexpr int kFGi[2]     = {19, 4};
constexpr int kFIters     = 23;
constexpr int kFCorr      = 55;
constexpr int kFErased[2] = {103, 12};
constexpr int kFLmsv[2]   = {115, 1};
constexpr int kFLmsSrc[2] = {116, 12};

enum Outcome { kOutClean = 0, kOutCorrected = 1, kOutFailed = 2, kOutStatusOnly = 3 };
enum Reason {
  kRsnNone      = 0,
  kRsnLimit     = 1,
  kRsnCredit    = 2,
  kRsnLatency   = 3,
  kRsnBufFull   = 4,
  kRsnTruncated = 5,
  kRsnOverrun   = 6,
  kRsnWrongCw   = 7
};
enum BchResult { kBchNotRun = 0, kBchZero = 1, kBchCorrected = 2, kBchUncorrectable = 3 };

uint32_t get_bits(const azr_vec_t *v, int lo, int width) {
  uint32_t r = 0;
  for (int i = 0; i < width; ++i) r |= ((v[(lo + i) / 32] >> ((lo + i) % 32)) & 1u) << i;
  return r;
}

void set_bits(azr_vec_t *v, int lo, int width, uint32_t value) {
  for (int i = 0; i < width; ++i) {
    const int b = lo + i;
    v[b / 32] &= ~(1u << (b % 32));
    v[b / 32] |= ((value >> i) & 1u) << (b % 32);
  }
}

// Result sets and overrun victims
constexpr int     kResultSets = 5;
constexpr int64_t kPortDelay  = 64;     // ports to scheduler, as the testbench allows
constexpr int64_t kFirstPass  = 1216;   // last segment job, one position per clock
constexpr int64_t kNever      = INT64_MAX / 4;

enum VictimRule { kRuleNew = 0, kRuleFirstPass = 1, kRuleFrameBefore = 2 };
enum VictimState {
  kStateNone      = 0,   // no status-only overrun frame seen
  kStateNoPass    = 1,   // no pass completed
  kStateConverged = 2,   // last run converged
  kStateNoRun     = 3,   // no run after the last pass
  kStateRunCut    = 4,   // last run unconverged below its cap
  kStateFullRun   = 5    // last run unconverged at its cap
};
enum Undecided { kDecided = 0, kUndecidedRelease = 1, kUndecidedTruncated = 2, kUndecidedHolder = 3 };

struct Sector {
  int                 count     = 0;       // samples received
  bool                truncated = false;
  std::vector<int8_t> y         = std::vector<int8_t>(kN, 0);
  std::vector<uint8_t> raw_sign = std::vector<uint8_t>(kN, 0);

  // Stream events, in clocks of the testbench, -1 until seen
  int64_t marker_clock = -1;
  int64_t last_clock   = -1;   // last sample beat
  int64_t presented    = -1;   // first beat of its sector frame on TVALID
  int64_t sector_end   = -1;   // last beat of its sector frame taken
  int64_t frames_end   = -1;   // last beat of any of its frames taken
  int     reported_rsn = -1;
  bool    overrun_seen = false;
  int     state        = kStateNone;
};

struct VictimMarker {
  int marker    = 0;   // sequence number of the sector whose marker found no free set
  int victim    = -1;
  int rule      = kRuleNew;
  int undecided = kDecided;
  int holder    = -1;  // holder that left the marker undecided
};

struct Model {
  bool                    small_build = false;
  int                     lanes       = 8;
  Config                  cfg{};
  Equalizer               eq;
  Adaptation              adapt;
  int                     accepted    = 0;
  int64_t                 clock       = 0;
  Sector                 *receiving   = nullptr;
  std::unique_ptr<Sector> sectors[kSeqCount];

  // Sector last replayed
  bool             have_result = false;
  bool             converged   = false;
  bool             standin     = false;   // closed form applied without passing the LDPC test
  uint32_t         segmask     = kAllSegments;
  std::vector<int> le_det      = std::vector<int>(kN, 0);
  std::vector<int> le_ldpc     = std::vector<int>(kN, 0);
  std::vector<int> hd          = std::vector<int>(kN, 0);

  // Unit-level state
  std::vector<int>     u_y       = std::vector<int>(kN, 0);
  std::vector<uint8_t> u_erased  = std::vector<uint8_t>(kN, 0);
  std::vector<int>     u_la      = std::vector<int>(kN, 0);
  std::vector<int>     u_le_det  = std::vector<int>(kN, 0);
  std::vector<int>     u_lambda  = std::vector<int>(kN, 0);
  LdpcResult           u_run;
  int                  u_s1      = 0;
  int                  u_s3      = 0;

  Model() { reset(false); }

  void reset(bool small) {
    small_build = small;
    lanes       = small ? 4 : 8;
    config_reset(cfg, small);
    eq.reset();
    adapt.reset(cfg);
    accepted  = 0;
    receiving = nullptr;
    for (auto &s : sectors) s.reset();
    have_result = false;
  }

  void push_beat(bool start, const azr_vec_t *adc) {
    int raw[8];
    for (int lane = 0; lane < lanes; ++lane) {
      raw[lane] = static_cast<int>(get_bits(adc, 6 * lane, 6));
      if (raw[lane] & 32) raw[lane] -= 64;
    }
    adapt.beat(cfg, start && cfg.enable, raw, lanes);
    if (start && cfg.enable) {
      if (receiving) receiving->truncated = true;
      auto &slot = sectors[accepted % kSeqCount];
      slot.reset(new Sector);
      receiving = slot.get();
      receiving->marker_clock = clock;
      ++accepted;
    }
    for (int lane = 0; lane < lanes; ++lane) {
      int x = static_cast<int>(get_bits(adc, 6 * lane, 6));
      if (x & 32) x -= 64;
      const int y = eq.step(cfg, x);
      if (!receiving) continue;
      receiving->y[receiving->count]        = static_cast<int8_t>(y);
      receiving->raw_sign[receiving->count] = x < 0;
      if (++receiving->count == kN) {
        receiving->last_clock = clock;
        receiving = nullptr;
      }
    }
  }

  Sector *find(int seq) {
    if (seq < 0 || seq >= kSeqCount) return nullptr;
    return sectors[seq].get();
  }

  int replay(int seq, const azr_vec_t *in, const azr_vec_t *schedule_in, azr_vec_t *out);
  void outer(azr_vec_t *out);
  int full_budget(int seq);

  void frame_seen(int seq, int dest, bool ended);
  void victims();
  std::vector<VictimMarker> victim_markers;
  std::vector<int>          unexpected_overruns;
};

Model &model() {
  static Model *m = new Model;   // lives for the whole simulation
  return *m;
}

int Model::replay(int seq, const azr_vec_t *in, const azr_vec_t *schedule_in, azr_vec_t *out) {
  Sector *s = find(seq);
  if (!s) return -1;
  if (!s->truncated && s->count < kN) return -1;
  const long id = adapt.id_of(seq);
  if (id < 0) return -1;

  const int  out_in  = static_cast<int>(get_bits(in, kFOut[0], kFOut[1]));
  const int  rsn_in  = static_cast<int>(get_bits(in, kFRsn[0], kFRsn[1]));
  const int  gi_in   = static_cast<int>(get_bits(in, kFGi[0], kFGi[1]));
  const bool overrun = out_in == kOutStatusOnly && rsn_in == kRsnOverrun;
  s->reported_rsn    = rsn_in;
  s->overrun_seen    = overrun;

  // Schedule from the status beat, or one global iteration at the first
  // cap when the beat carries none
  Schedule schedule;
  schedule.gi = std::min(gi_in, kGiMax);
  for (int g = 0; g < schedule.gi; ++g) schedule.iters[g] = static_cast<int>(get_bits(in, kFIters + 4 * g, 4));
  if (schedule.gi == 0 && !overrun) {
    schedule.gi       = 1;
    schedule.iters[0] = std::max(cfg.cap_first, 1);
  }

  // Only a stop time or a marker that takes the last free result set cuts a
  // pass, and no run follows the cut pass. The marker cuts only a later pass
  // (RSN 4 with GI 2 or more), because it retires only sectors whose first
  // run has ended. A mask that breaks these rules is replayed as a full pass,
  // so the schedule beat and the values it affects are reported as
  // mismatches.
  const uint32_t mask_in  = schedule_in ? schedule_in[0] : kAllSegments;
  const bool     last_set = rsn_in == kRsnBufFull && gi_in >= 2;
  const bool     cut_ok   = (rsn_in == kRsnLatency || last_set) && !overrun && gi_in > 0 &&
                      gi_in <= kGiMax && schedule.iters[gi_in - 1] == 0;
  schedule.last_mask = cut_ok ? mask_in : kAllSegments;
  segmask            = schedule.last_mask;

  for (int w = 0; w < 4; ++w) out[w] = 0;
  set_bits(out, kFSeq[0], kFSeq[1], static_cast<uint32_t>(seq));
  for (int i = 0; i < 3; ++i) set_bits(out, kFCorr + 16 * i, 16, 0xFFFFu);

  // A sector whose first pass did not run to its end gives no update
  if (gi_in == 0 || (gi_in == 1 && schedule.last_mask != kAllSegments)) adapt.no_update(id);
  int lmsv   = 0;
  int lmssrc = 0;
  adapt.lms_fields(cfg, id, lmsv, lmssrc);
  set_bits(out, kFErased[0], kFErased[1], static_cast<uint32_t>(adapt.erased_count(cfg, id)));
  set_bits(out, kFLmsv[0], kFLmsv[1], static_cast<uint32_t>(lmsv));
  set_bits(out, kFLmsSrc[0], kFLmsSrc[1], static_cast<uint32_t>(lmssrc));

  have_result = false;
  converged   = false;
  standin     = false;
  std::fill(le_det.begin(), le_det.end(), 0);
  std::fill(le_ldpc.begin(), le_ldpc.end(), 0);
  std::fill(hd.begin(), hd.end(), 0);

  if (s->truncated) {
    segmask = kAllSegments;
    set_bits(out, kFOut[0], kFOut[1], kOutStatusOnly);
    set_bits(out, kFRsn[0], kFRsn[1], kRsnTruncated);
    return 0;
  }

  std::vector<int>     y;
  std::vector<uint8_t> erased;
  adapt.sector_input(cfg, id, y, erased);
  SectorResult result;
  replay_sector(cfg, y.data(), schedule, result, erased.data());
  le_det  = result.le_det;
  le_ldpc = result.le_ldpc;
  hd      = result.hd;
  converged = result.converged;
  for (int g = 0; g < result.gi; ++g) set_bits(out, kFIters + 4 * g, 4, static_cast<uint32_t>(result.iters[g]));

  int s1 = 0;
  int s3 = 0;
  if (result.end_pass) bch_syndromes(hd.data(), s1, s3);
  have_result = true;

  set_bits(out, kFGi[0], kFGi[1], static_cast<uint32_t>(result.gi));
  if (overrun) {
    const int last = result.gi - 1;
    const int cap  = std::max(last == 0 ? cfg.cap_first : cfg.cap_later, 1);
    if (result.gi == 0) s->state = kStateNoPass;
    else if (converged) s->state = kStateConverged;
    else if (result.iters[last] == 0) s->state = kStateNoRun;
    else if (result.iters[last] < cap) s->state = kStateRunCut;
    else s->state = kStateFullRun;
  }
  if (overrun) {
    set_bits(out, kFOut[0], kFOut[1], kOutStatusOnly);
    set_bits(out, kFRsn[0], kFRsn[1], kRsnOverrun);
  } else if (converged && s1 == 0 && s3 == 0) {
    set_bits(out, kFOut[0], kFOut[1], kOutClean);
    set_bits(out, kFRsn[0], kFRsn[1], kRsnNone);
    set_bits(out, kFBch[0], kFBch[1], kBchZero);
  } else if (converged) {
    set_bits(out, kFOut[0], kFOut[1], kOutFailed);
    set_bits(out, kFRsn[0], kFRsn[1], kRsnWrongCw);
  } else {
    // The stop reason depends on timing, so it is taken from the design
    const int rsn = rsn_in >= kRsnLimit && rsn_in <= kRsnBufFull ? rsn_in : kRsnLimit;
    set_bits(out, kFRsn[0], kFRsn[1], static_cast<uint32_t>(rsn));
    outer(out);
  }
  return 0;
}

// Outer decoding of an unconverged sector: data from the reported LLRs
void Model::outer(azr_vec_t *out) {
  std::vector<int> llr(kN);
  for (int v = 0; v < kN; ++v) llr[v] = sat(le_det[v] + le_ldpc[v], kLlrMax);
  OuterResult result;
  outer_decode(llr.data(), cfg.bch_bias, cfg.check_limit, result);

  standin = result.standin;

  for (int v = 0; v < kN; ++v) hd[v] = hard(llr[v]);
  for (int i = 0; i < result.count; ++i) {
    hd[result.pos[i]] ^= 1;
    set_bits(out, kFCorr + 16 * i, 16, static_cast<uint32_t>(result.pos[i]));
  }
  set_bits(out, kFOut[0], kFOut[1], result.bch == kBchUncorrectable ? kOutFailed : kOutCorrected);
  set_bits(out, kFBch[0], kFBch[1], static_cast<uint32_t>(result.bch));
}

// Global iteration at which the sector decodes clean with every run at its
// register cap, or 0
int Model::full_budget(int seq) {
  Sector *s = find(seq);
  if (!s || s->truncated || s->count < kN) return 0;
  int cap[kGiMax];
  for (int g = 0; g < kGiMax; ++g) cap[g] = g == 0 ? cfg.cap_first : cfg.cap_later;
  std::vector<int>     y;
  std::vector<uint8_t> erased;
  adapt.sector_input(cfg, adapt.id_of(seq), y, erased);
  SectorResult result;
  decode_sector(cfg, y.data(), kGiMax, cap, false, result, erased.data());
  if (!result.converged) return 0;
  int s1 = 0;
  int s3 = 0;
  bch_syndromes(result.hd.data(), s1, s3);
  return s1 == 0 && s3 == 0 ? result.gi : 0;
}

// First beat of a frame on TVALID, or its last beat taken
void Model::frame_seen(int seq, int dest, bool ended) {
  Sector *s = find(seq);
  if (!s) return;
  if (!ended) {
    if (dest == 0 && s->presented < 0) s->presented = clock;
    return;
  }
  if (dest == 0) s->sector_end = clock;
  s->frames_end = std::max(s->frames_end, clock);
}

// Victim of every marker that finds no free result set. A holder counts as
// not handed off only while it is in its first pass or the sector frame
// before it has not ended, and any other unstarted holder leaves the marker
// and every later one undecided.
void Model::victims() {
  victim_markers.clear();
  unexpected_overruns.clear();
  const int64_t    guard = (cfg.guard_before + lanes - 1) / lanes;
  std::vector<int> holders;
  std::vector<int> expected;
  bool             decided = accepted <= kSeqCount;

  for (int n = 0; decided && n < accepted; ++n) {
    const Sector *sector = find(n);
    if (!sector) break;
    const int64_t marker = sector->marker_clock;
    const int64_t seen   = marker + guard + kPortDelay;
    VictimMarker  result;
    result.marker = n;

    // Sets freed before the block saw the marker. A holder that may or may
    // not have freed its set by then matters only when the count of free
    // sets turns on it.
    std::vector<int> kept;
    int              certain = 0;
    int              doubtful = -1;
    for (int h : holders) {
      const Sector *holder = find(h);
      const int64_t freed  = holder->frames_end < 0 ? kNever : holder->frames_end;
      if (freed + kPortDelay < marker) continue;
      if (freed > seen && !holder->truncated) ++certain;
      else if (doubtful < 0) doubtful = h;
      kept.push_back(h);
    }
    holders = kept;
    const int held = static_cast<int>(holders.size());
    if (held < kResultSets) {
      holders.push_back(n);
      continue;
    }
    if (certain < kResultSets) {
      const Sector *holder = find(doubtful);
      result.undecided     = holder->truncated ? kUndecidedTruncated : kUndecidedRelease;
      result.holder        = doubtful;
    }

    // Oldest holder whose frame has not started
    result.victim = n;
    for (size_t i = 0; result.undecided == kDecided && i < holders.size(); ++i) {
      const Sector *holder = find(holders[i]);
      if (holder->presented >= 0 && holder->presented <= marker) continue;
      const Sector *before = holders[i] > 0 ? find(holders[i] - 1) : nullptr;
      if (holder->last_clock >= 0 && seen < holder->last_clock + kFirstPass) {
        result.victim = holders[i];
        result.rule   = kRuleFirstPass;
      } else if (before && (before->sector_end < 0 || before->sector_end > seen)) {
        result.victim = holders[i];
        result.rule   = kRuleFrameBefore;
      } else {
        result.undecided = kUndecidedHolder;
        result.holder    = holders[i];
      }
      break;
    }
    victim_markers.push_back(result);
    if (result.undecided != kDecided) {
      decided = false;
      break;
    }
    expected.push_back(result.victim);
    if (result.victim != n) {
      holders.erase(std::find(holders.begin(), holders.end(), result.victim));
      holders.push_back(n);
    }
  }

  // Overruns that no marker explains, only when every marker was settled
  if (!decided) return;
  for (int n = 0; n < accepted; ++n) {
    const Sector *sector = find(n);
    if (sector && sector->overrun_seen && std::find(expected.begin(), expected.end(), n) == expected.end())
      unexpected_overruns.push_back(n);
  }
}

}  // namespace

}  // namespace azr

// ============================================================================
// Entry points
// ============================================================================

// Testbench entries beyond the model header
extern "C" int azr_m_full_budget(int seq);
// 1 when the last run of the sector last replayed converged
extern "C" int azr_m_replay_converged(void);
extern "C" int azr_m_replay_standin(void);
// Overrun victims, see Model::victims
extern "C" void azr_m_clock(int64_t cycle);
extern "C" void azr_m_frame_seen(int seq, int dest, int ended);
extern "C" int azr_m_victims(void);
extern "C" void azr_m_victim(int index, int *marker, int *victim, int *rule, int *undecided, int *holder,
                             int *reported_rsn, int *state);
extern "C" int azr_m_unexpected_overrun(int index);
// ============================================================================

using azr::kK;
using azr::kN;
using azr::model;

extern "C" {

void azr_m_reset(int small_build) { model().reset(small_build != 0); }

void azr_m_apb_write(int addr, int data) {
  auto     &m   = model();
  const int was = m.cfg.enable;
  azr::config_write(m.cfg, addr & 0xFFC, static_cast<uint32_t>(data));
  if (!was && m.cfg.enable) m.adapt.enable_rise();
}

void azr_m_push_beat(int start, const azr_vec_t *adc) { model().push_beat(start != 0, adc); }

int azr_m_sectors(void) { return model().accepted; }

int azr_m_sector_complete(int seq) {
  azr::Sector *s = model().find(seq);
  if (!s || s->truncated) return -1;
  return s->count == kN ? 1 : 0;
}

int azr_m_replay(int seq, const azr_vec_t *status_in, const azr_vec_t *schedule_in, azr_vec_t *status_exp) {
  return model().replay(seq, status_in, schedule_in, status_exp);
}

void azr_m_schedule_beat(azr_vec_t *beat) {
  beat[0] = model().segmask;
  for (int w = 1; w < 4; ++w) beat[w] = 0;
}

int azr_m_full_budget(int seq) { return model().full_budget(seq); }

int azr_m_replay_converged(void) { return model().converged ? 1 : 0; }

int azr_m_replay_standin(void) { return model().standin ? 1 : 0; }

void azr_m_clock(int64_t cycle) { model().clock = cycle; }

void azr_m_frame_seen(int seq, int dest, int ended) { model().frame_seen(seq, dest, ended != 0); }

// Markers that found no free result set, the last one undecided when the
// rules could not settle it
int azr_m_victims(void) {
  auto &m = model();
  m.victims();
  return static_cast<int>(m.victim_markers.size());
}

void azr_m_victim(int index, int *marker, int *victim, int *rule, int *undecided, int *holder,
                  int *reported_rsn, int *state) {
  auto                     &m = model();
  const azr::VictimMarker  &r = m.victim_markers.at(index);
  const azr::Sector        *v = r.victim >= 0 ? m.find(r.victim) : nullptr;
  *marker       = r.marker;
  *victim       = r.victim;
  *rule         = r.rule;
  *undecided    = r.undecided;
  *holder       = r.holder;
  *reported_rsn = v ? v->reported_rsn : -1;
  *state        = v ? v->state : azr::kStateNone;
}

// Overrun sectors that no marker made a victim, -1 past the last
int azr_m_unexpected_overrun(int index) {
  auto &m = model();
  return index >= 0 && index < static_cast<int>(m.unexpected_overruns.size()) ? m.unexpected_overruns[index] : -1;
}

void azr_m_data_beat(int b, azr_vec_t *beat) {
  auto &m = model();
  for (int w = 0; w < 4; ++w) beat[w] = 0;
  if (b < 0 || b >= kK / 128) return;
  for (int i = 0; i < 128; ++i)
    if (m.hd[128 * b + i]) beat[i / 32] |= 1u << (i % 32);
}

void azr_m_llr_beat(int b, azr_vec_t *beat) {
  auto &m = model();
  for (int w = 0; w < 4; ++w) beat[w] = 0;
  if (b < 0 || b >= kK / 16) return;
  for (int i = 0; i < 16; ++i) {
    const int v   = 16 * b + i;
    const int llr = azr::sat(m.le_det[v] + m.le_ldpc[v], azr::kLlrMax);
    beat[i / 4] |= (static_cast<uint32_t>(llr) & 0xFFu) << (8 * (i % 4));
  }
}

void azr_enc_sector(const uint8_t *info, uint8_t *codeword) { azr::encode_sector(info, codeword); }

void azr_u_det_set(int k, int y, int erased, int la) {
  if (k < 0 || k >= kN) return;
  auto &m = model();
  m.u_y[k]      = y;
  m.u_erased[k] = erased != 0;
  m.u_la[k]     = la;
}

void azr_u_det_segment(int seg) {
  auto &m = model();
  const azr::DetectorInput in = {m.u_y.data(), m.u_erased.data(), m.u_la.data()};
  azr::detect_segment(m.cfg, in, seg, m.u_le_det.data() + azr::segment_start(seg));
}

int azr_u_det_le(int k) { return k >= 0 && k < kN ? model().u_le_det[k] : 0; }

void azr_u_ldpc_set_lambda(int v, int le_det) {
  if (v >= 0 && v < kN) model().u_lambda[v] = le_det;
}

void azr_u_ldpc_run(int cap, int norm) {
  auto &m = model();
  azr::ldpc_decode(m.u_lambda.data(), cap, norm, m.u_run);
  azr::bch_syndromes(m.u_run.hd.data(), m.u_s1, m.u_s3);
}

int azr_u_ldpc_iters(void) { return model().u_run.iters; }
int azr_u_ldpc_converged(void) { return model().u_run.converged ? 1 : 0; }

int azr_u_ldpc_le_ldpc(int v) {
  auto &m = model();
  return v >= 0 && v < static_cast<int>(m.u_run.le_ldpc.size()) ? m.u_run.le_ldpc[v] : 0;
}

int azr_u_ldpc_hd(int v) {
  auto &m = model();
  return v >= 0 && v < static_cast<int>(m.u_run.hd.size()) ? m.u_run.hd[v] : 0;
}

int azr_u_bch_s1(void) { return model().u_s1; }
int azr_u_bch_s3(void) { return model().u_s3; }

}  // extern "C"
