// ============================================================================
// azr_model_test.cpp : self-test of the reference model
// ============================================================================

#include <algorithm>
#include <array>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "azr_ldpc_code.h"
#include "azr_m_float.h"
#include "azr_m_units.h"
#include "azr_model.h"

namespace {

using azr::kK;
using azr::kN;
using azr::kUserBits;

constexpr int kCosetS1 = 0x1A43;   // BCH_COSET_S1 of the GF package
constexpr int kCosetS3 = 0x2E4B;   // BCH_COSET_S3

int g_failures = 0;
int g_checks   = 0;

void check(bool ok, const char *what) {
  ++g_checks;
  if (!ok) {
    ++g_failures;
    std::printf("FAIL  %s\n", what);
  }
}

double seconds_since(std::chrono::steady_clock::time_point t0) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
}

std::vector<uint8_t> random_info(std::mt19937 &rng) {
  std::vector<uint8_t> info(kUserBits);
  for (auto &b : info) b = rng() & 1u;
  return info;
}

const azr_vec_t kFullPass[4] = {0xFFFFFFFFu, 0, 0, 0};

uint32_t field(const azr_vec_t *v, int lo, int width) {
  uint32_t r = 0;
  for (int i = 0; i < width; ++i) r |= ((v[(lo + i) / 32] >> ((lo + i) % 32)) & 1u) << i;
  return r;
}

// Syndromes straight from the definition, one power at a time
void bch_reference(const std::vector<uint8_t> &word, int &s1, int &s3) {
  s1 = 0;
  s3 = 0;
  for (int j = 0; j < kK; ++j) {
    if (!word[j]) continue;
    const int x = azr::gf_pow_alpha(kK - 1 - j);
    s1 ^= x;
    s3 ^= azr::gf_mul(x, azr::gf_mul(x, x));
  }
}

// ============================================================================
// Encoder
// ============================================================================

void test_encoder(std::mt19937 &rng, std::vector<uint8_t> &codeword_out) {
  auto t0 = std::chrono::steady_clock::now();
  std::vector<uint8_t> cw(kN);
  azr_enc_sector(random_info(rng).data(), cw.data());
  std::printf("encoder set-up and first sector: %.2f s\n", seconds_since(t0));

  // Coset word alone, from the definition and from the model
  std::vector<uint8_t> coset(kK, 0);
  for (int i = 0; i < 32; ++i) coset[kK - 1 - i] = (azr::kBchCoset >> i) & 1u;
  int coset_s1 = 0;
  int coset_s3 = 0;
  bch_reference(coset, coset_s1, coset_s3);
  int model_s1 = 0;
  int model_s3 = 0;
  azr::bch_coset_syndromes(model_s1, model_s3);
  std::printf("coset word syndromes: s1 %04x, s3 %04x\n", coset_s1, coset_s3);
  check(coset_s1 == kCosetS1 && coset_s3 == kCosetS3, "coset syndromes equal the package constants");
  check(model_s1 == coset_s1 && model_s3 == coset_s3, "model coset syndromes");

  // All-zero user bits give the coset word as parity
  std::vector<uint8_t> zero(kUserBits, 0);
  azr_enc_sector(zero.data(), cw.data());
  bool parity = true;
  for (int j = 0; j < kK; ++j) parity &= cw[j] == coset[j];
  check(parity, "all-zero user bits encode to the coset word");

  t0 = std::chrono::steady_clock::now();
  const int sectors = 10;
  for (int n = 0; n < sectors; ++n) {
    const std::vector<uint8_t> info = random_info(rng);
    azr_enc_sector(info.data(), cw.data());
    bool systematic = true;
    for (int j = 0; j < kUserBits; ++j) systematic &= cw[j] == info[j];
    check(systematic, "encoder keeps the information bits");
    check(azr::ldpc_unsatisfied(cw.data()) == 0, "encoded word satisfies every LDPC check");
    int s1 = 0;
    int s3 = 0;
    bch_reference(cw, s1, s3);
    check(s1 == coset_s1 && s3 == coset_s3, "encoded word has the syndromes of the coset word");
    std::vector<int> hd(cw.begin(), cw.end());
    azr::bch_syndromes(hd.data(), s1, s3);
    check(s1 == 0 && s3 == 0, "model BCH syndromes zero on a stored word");

    // One error: s3 equals s1 cubed and s1 names the position
    const int pos = static_cast<int>(rng() % kK);
    hd[pos] ^= 1;
    azr::bch_syndromes(hd.data(), s1, s3);
    check(s1 == azr::gf_pow_alpha(kK - 1 - pos) && s3 == azr::gf_mul(s1, azr::gf_mul(s1, s1)),
          "single-error BCH syndromes");
  }
  std::printf("encoder: %.3f s per sector\n", seconds_since(t0) / sectors);
  check(cw[AZR_LDPC_FREE_PARITY_POS] == 0, "free parity position is zero");
  codeword_out = cw;
}

// ============================================================================
// Sector path
// ============================================================================

constexpr int kTargetReg = 0x00040804;   // g0 4, g1 8, g2 4, so the ideal output fits 6 bits

void push_samples(const std::vector<int> &x, int lanes, bool start_first) {
  for (size_t n = 0; n < x.size(); n += lanes) {
    azr_vec_t beat[2] = {0, 0};
    for (int lane = 0; lane < lanes; ++lane) {
      const uint32_t v = static_cast<uint32_t>(x[n + lane]) & 63u;
      for (int b = 0; b < 6; ++b) {
        const int bit = 6 * lane + b;
        beat[bit / 32] |= ((v >> b) & 1u) << (bit % 32);
      }
    }
    azr_m_push_beat(start_first && n == 0, beat);
  }
}

std::vector<int> ideal_samples(const std::vector<uint8_t> &cw) {
  std::vector<int> x(kN);
  for (int k = 0; k < kN; ++k) {
    const int a0 = 2 * cw[k] - 1;
    const int a1 = k >= 1 ? 2 * cw[k - 1] - 1 : 0;
    const int a2 = k >= 2 ? 2 * cw[k - 2] - 1 : 0;
    x[k] = 4 * a0 + 8 * a1 + 4 * a2;
  }
  return x;
}

bool data_matches(const std::vector<uint8_t> &cw) {
  for (int b = 0; b < kK / 128; ++b) {
    azr_vec_t beat[4];
    azr_m_data_beat(b, beat);
    for (int i = 0; i < 128; ++i)
      if (((beat[i / 32] >> (i % 32)) & 1u) != cw[128 * b + i]) return false;
  }
  return true;
}

void test_sector(const std::vector<uint8_t> &cw, int small_build) {
  const int lanes = small_build ? 4 : 8;
  azr_m_reset(small_build);
  azr_m_apb_write(0x030, kTargetReg);
  azr_m_apb_write(0x000, 0x3);   // enable, LLR mode failed

  // Clean sector
  std::vector<int> x = ideal_samples(cw);
  push_samples(x, lanes, true);
  check(azr_m_sectors() == 1 && azr_m_sector_complete(0) == 1, "clean sector received");

  azr_vec_t in[4]  = {0, 0, 0, 0};
  azr_vec_t exp[4] = {0, 0, 0, 0};
  auto t0 = std::chrono::steady_clock::now();
  check(azr_m_replay(0, in, kFullPass, exp) == 0, "replay of sector 0");
  std::printf("replay of a clean sector: %.3f s\n", seconds_since(t0));
  check(field(exp, 12, 2) == 0 && field(exp, 14, 3) == 0 && field(exp, 17, 2) == 1, "clean outcome");
  check(field(exp, 19, 4) == 1 && field(exp, 23, 4) == 1 && field(exp, 27, 28) == 0, "one global iteration, one LDPC iteration");
  check(field(exp, 55, 16) == 0xFFFF && field(exp, 103, 25) == 0, "unused status fields");
  check(data_matches(cw), "clean sector data");

  // Positive LLR for bit 0 in every reported value
  bool llr_sign = true;
  for (int b = 0; b < kK / 16; ++b) {
    azr_vec_t beat[4];
    azr_m_llr_beat(b, beat);
    for (int i = 0; i < 16; ++i) {
      const int llr = static_cast<int8_t>((beat[i / 4] >> (8 * (i % 4))) & 0xFFu);
      llr_sign &= (llr < 0) == (cw[16 * b + i] == 1) && llr != 0;
    }
  }
  check(llr_sign, "reported LLR signs of a clean sector");

  // Flipped channel values
  std::mt19937 rng(7);
  for (int n = 0; n < 40; ++n) {
    const int k = static_cast<int>(rng() % kN);
    x[k] = -x[k];
  }
  push_samples(x, lanes, true);
  check(azr_m_sectors() == 2 && azr_m_sector_complete(1) == 1, "second sector received");
  t0 = std::chrono::steady_clock::now();
  check(azr_m_replay(1, in, kFullPass, exp) == 0, "replay of sector 1");
  std::printf("replay of a sector with 40 flipped samples: %.3f s, %u LDPC iterations\n", seconds_since(t0),
              field(exp, 23, 4));
  check(field(exp, 0, 12) == 1, "sequence number 1");
  check(field(exp, 12, 2) == 0 && field(exp, 17, 2) == 1, "flipped samples corrected");
  check(data_matches(cw), "corrected sector data");

  // Hopeless sector: random samples
  std::vector<int> noise(kN);
  for (auto &v : noise) v = static_cast<int>(rng() % 41) - 20;
  push_samples(noise, lanes, true);
  azr_vec_t limit_in[4] = {0, 0, 0, 0};
  limit_in[0] = 3u << 14;   // RSN 3 from the design
  check(azr_m_replay(2, limit_in, kFullPass, exp) == 0, "replay of sector 2");
  check(field(exp, 12, 2) == 2 && field(exp, 14, 3) == 3 && field(exp, 17, 2) == 3, "unconverged sector uncorrectable");
  check(field(exp, 55, 16) == 0xFFFF && field(exp, 71, 16) == 0xFFFF && field(exp, 87, 16) == 0xFFFF,
        "uncorrectable sector without corrections");
  check(field(exp, 23, 4) == 8, "unconverged sector uses the cap");
}

// ============================================================================
// Schedules with a cut pass, no end pass and no signal
// ============================================================================

std::vector<int> llr_frame() {
  std::vector<int> llr(kK);
  for (int b = 0; b < kK / 16; ++b) {
    azr_vec_t beat[4];
    azr_m_llr_beat(b, beat);
    for (int i = 0; i < 16; ++i) llr[16 * b + i] = static_cast<int8_t>((beat[i / 4] >> (8 * (i % 4))) & 0xFFu);
  }
  return llr;
}

std::vector<int> data_frame() {
  std::vector<int> hd(kK);
  for (int b = 0; b < kK / 128; ++b) {
    azr_vec_t beat[4];
    azr_m_data_beat(b, beat);
    for (int i = 0; i < 128; ++i) hd[128 * b + i] = (beat[i / 32] >> (i % 32)) & 1u;
  }
  return hd;
}

// Status beat with GI passes, the given ITERS and RSN
void status_beat(azr_vec_t *beat, int rsn, int gi, const std::vector<int> &iters) {
  for (int w = 0; w < 4; ++w) beat[w] = 0;
  beat[0] = static_cast<uint32_t>(rsn) << 14 | static_cast<uint32_t>(gi) << 19;
  for (size_t g = 0; g < iters.size(); ++g) {
    const int bit = 23 + 4 * static_cast<int>(g);
    beat[bit / 32] |= static_cast<uint32_t>(iters[g]) << (bit % 32);
    if (bit % 32 > 28) beat[bit / 32 + 1] |= static_cast<uint32_t>(iters[g]) >> (32 - bit % 32);
  }
}

void test_schedules(const std::vector<uint8_t> &cw) {
  const int lanes = 8;
  azr_m_reset(0);
  azr_m_apb_write(0x030, kTargetReg);
  azr_m_apb_write(0x000, 0x1);

  // Sector 0: noisy enough that one LDPC iteration does not converge
  std::mt19937 rng(31);
  std::vector<int> x = ideal_samples(cw);
  for (auto &v : x) v = std::max(-31, std::min(31, v + static_cast<int>(rng() % 25) - 12));
  push_samples(x, lanes, true);

  // Second path: equalizer from reset, one global iteration, a full second pass
  azr::Config cfg;
  azr::config_reset(cfg, false);
  azr::config_write(cfg, 0x030, kTargetReg);
  azr::Equalizer eq;
  eq.reset();
  std::vector<int> y(kN);
  for (int k = 0; k < kN; ++k) y[k] = eq.step(cfg, x[k]);
  const int cap[1] = {1};
  azr::SectorResult first;
  azr::decode_sector(cfg, y.data(), 1, cap, false, first);
  check(!first.converged, "schedule sector unconverged after one iteration");
  std::vector<uint8_t> erased(kN, 0);
  std::vector<int>     second(kN, 0);
  const azr::DetectorInput in = {y.data(), erased.data(), first.le_ldpc.data()};
  azr::detect_pass(cfg, in, second.data());

  // Cut second pass: masked segments from it, the rest from the first pass
  const uint32_t mask = 0x8F0F00F3u;
  std::vector<int> expected(kK);
  for (int seg = 0; seg < azr::kSegments; ++seg) {
    const bool done = (mask >> seg) & 1u;
    for (int k = azr::segment_start(seg); k < azr::segment_start(seg) + azr::segment_length(seg); ++k)
      if (k < kK) expected[k] = azr::sat((done ? second[k] : first.le_det[k]) + first.le_ldpc[k], azr::kLlrMax);
  }
  azr_vec_t status[4];
  azr_vec_t exp[4];
  azr_vec_t schedule[4] = {mask, 0, 0, 0};
  azr_vec_t beat[4];
  status_beat(status, 3, 2, {1, 0});
  check(azr_m_replay(0, status, schedule, exp) == 0, "replay of a cut pass");
  azr_m_schedule_beat(beat);
  check(beat[0] == mask && beat[1] == 0 && beat[2] == 0 && beat[3] == 0, "cut pass schedule beat echoes SEGMASK");
  check(field(exp, 14, 3) == 3 && field(exp, 19, 4) == 2 && field(exp, 23, 8) == 1, "cut pass status: RSN 3, GI 2, ITERS 1 0");
  check(llr_frame() == expected, "cut pass LLRs: masked segments from the cut pass, others from the pass before");
  const std::vector<int> cut_expected = expected;

  // A later pass cut by a marker that took the last free result set (RSN 4)
  // is replayed like one cut by a stop time
  status_beat(status, 4, 2, {1, 0});
  check(azr_m_replay(0, status, schedule, exp) == 0, "replay of a pass cut by the last free set");
  azr_m_schedule_beat(beat);
  check(beat[0] == mask, "last-set cut schedule beat echoes SEGMASK");
  check(llr_frame() == cut_expected, "last-set cut LLRs as those of a stop time");

  // A partial mask with another reason is replayed as a full pass
  status_beat(status, 2, 2, {1, 0});
  azr_m_replay(0, status, schedule, exp);
  azr_m_schedule_beat(beat);
  for (int k = 0; k < kK; ++k) expected[k] = azr::sat(second[k] + first.le_ldpc[k], azr::kLlrMax);
  check(beat[0] == 0xFFFFFFFFu, "credit schedule beat is a full pass");
  check(llr_frame() == expected, "credit LLRs of a full second pass");

  // A partial mask followed by a run is no cut either
  status_beat(status, 3, 2, {1, 1});
  azr_m_replay(0, status, schedule, exp);
  azr_m_schedule_beat(beat);
  check(beat[0] == 0xFFFFFFFFu, "cut pass followed by a run is not taken as cut");

  // Cut first pass: segments that never ran hold zero
  status_beat(status, 3, 1, {0});
  azr_m_replay(0, status, schedule, exp);
  for (int seg = 0; seg < azr::kSegments; ++seg) {
    const bool done = (mask >> seg) & 1u;
    for (int k = azr::segment_start(seg); k < azr::segment_start(seg) + azr::segment_length(seg); ++k)
      if (k < kK) expected[k] = done ? first.le_det[k] : 0;
  }
  check(llr_frame() == expected, "cut first pass LLRs: masked segments' Le_det, zero elsewhere");

  // No end pass: LLRs are Le_det, data the signs of Le_det with corrections
  status_beat(status, 4, 1, {0});
  check(azr_m_replay(0, status, schedule, exp) == 0, "replay without an end pass");
  for (int k = 0; k < kK; ++k) expected[k] = first.le_det[k];
  check(llr_frame() == expected, "no end pass: LLRs are Le_det alone");
  std::vector<int> hd(kK);
  for (int k = 0; k < kK; ++k) hd[k] = azr::hard(first.le_det[k]);
  for (int i = 0; i < 3; ++i) {
    const uint32_t p = field(exp, 55 + 16 * i, 16);
    if (p < static_cast<uint32_t>(kK)) hd[p] ^= 1;
  }
  check(data_frame() == hd, "no end pass: data are the signs of Le_det with corrections");
  check(field(exp, 19, 4) == 1 && field(exp, 23, 4) == 0 && field(exp, 14, 3) == 4, "no end pass status: GI 1, ITERS 0, RSN 4");

  // A signal-free sector and a fully erased one converge to the all-zero
  // word and fail as a wrong codeword
  std::vector<int> silent(kN, 0);
  push_samples(silent, lanes, true);
  azr_vec_t none[4] = {0, 0, 0, 0};
  check(azr_m_replay(1, none, kFullPass, exp) == 0, "replay of a signal-free sector");
  check(field(exp, 12, 2) == 2 && field(exp, 14, 3) == 7 && field(exp, 17, 2) == 0, "signal-free sector: OUT 2, RSN 7");
  check(data_frame() == std::vector<int>(kK, 0), "signal-free sector delivers the all-zero word");

  azr_m_apb_write(0x068, 0x0000FF00);   // drop-out threshold above every sample
  push_samples(x, lanes, true);
  check(azr_m_replay(2, none, kFullPass, exp) == 0, "replay of an erased sector");
  std::printf("erased sector: OUT %u RSN %u BCH %u ERASED %u\n", field(exp, 12, 2), field(exp, 14, 3),
              field(exp, 17, 2), field(exp, 103, 12));
  check(field(exp, 12, 2) == 2 && field(exp, 14, 3) == 7 && field(exp, 103, 12) == 4095,
        "erased sector: OUT 2, RSN 7, ERASED saturated");
}

// ============================================================================
// Extrinsic scales
// ============================================================================

// The reported LLR after a run must keep the sign of the LDPC's L at every
// scale, because Le_ldpc is stored unscaled, and the data beats must follow
// the reported LLR.
void test_scales(const std::vector<uint8_t> &cw) {
  const int lanes = 8;

  // A sector that converges in its second run and one that does not
  std::mt19937 rng(31);
  std::vector<std::vector<int>> sectors;
  for (int spread : {5, 6}) {
    std::vector<int> x = ideal_samples(cw);
    for (auto &v : x) v = std::max(-31, std::min(31, v + static_cast<int>(rng() % (2 * spread + 1)) - spread));
    sectors.push_back(x);
  }

  const std::vector<int> iters = {2, 4};
  long overruled     = 0;   // information positions where sign(Le_det) differs from sign(L)
  long sign_errors   = 0;
  long data_errors   = 0;
  long replay_errors = 0;
  int  unconverged   = 0;
  std::vector<int> unit_llr;
  std::vector<int> half_llr;
  auto t0 = std::chrono::steady_clock::now();

  for (int det = 4; det <= 8; ++det) {
    for (int ldpc = 4; ldpc <= 8; ++ldpc) {
      const int scale = det | ldpc << 8;
      azr_m_reset(0);
      azr_m_apb_write(0x030, kTargetReg);
      azr_m_apb_write(0x070, scale);
      azr_m_apb_write(0x000, 0x1);
      azr::Config cfg;
      azr::config_reset(cfg, false);
      azr::config_write(cfg, 0x030, kTargetReg);
      cfg.det_scale  = det;
      cfg.ldpc_scale = ldpc;

      for (size_t n = 0; n < sectors.size(); ++n) {
        const std::vector<int> &x = sectors[n];

        // Sector path
        push_samples(x, lanes, true);
        azr_vec_t status[4];
        azr_vec_t exp[4];
        status_beat(status, 1, 2, iters);
        check(azr_m_replay(static_cast<int>(n), status, kFullPass, exp) == 0, "replay at a scale");
        const std::vector<int> llr  = llr_frame();
        const std::vector<int> data = data_frame();
        if (n == 1 && det == 8 && ldpc == 8) unit_llr = llr;
        if (n == 1 && det == 4 && ldpc == 4) half_llr = llr;

        // Unit path, two global iterations
        std::vector<int>     y(x.begin(), x.end());
        std::vector<uint8_t> erased(kN, 0);
        std::vector<int>     la(kN, 0);
        std::vector<int>     le_det(kN, 0);
        const azr::DetectorInput in = {y.data(), erased.data(), la.data()};
        azr::LdpcResult run;
        for (int g = 0; g < 2; ++g) {
          azr::detect_pass(cfg, in, le_det.data());
          azr::ldpc_decode(le_det.data(), iters[g], cfg.norm, run);
          la = run.le_ldpc;
          if (run.converged) break;
        }
        unconverged += !run.converged;

        // Signs, data and the replayed values
        std::vector<int> corrected(kK, 0);
        for (int i = 0; i < 3; ++i) {
          const uint32_t p = field(exp, 55 + 16 * i, 16);
          if (p < static_cast<uint32_t>(kK)) corrected[p] = 1;
        }
        for (int v = 0; v < kK; ++v) {
          overruled += azr::hard(le_det[v]) != azr::hard(run.post[v]);
          sign_errors += azr::hard(llr[v]) != azr::hard(run.post[v]);
          data_errors += data[v] != (azr::hard(llr[v]) ^ corrected[v]);
          replay_errors += llr[v] != azr::sat(le_det[v] + run.le_ldpc[v], azr::kLlrMax);
        }
      }
    }
  }
  std::printf("scales 4/8 to 8/8: %d of 50 sectors unconverged, %ld positions overruled by the LDPC, %.2f s\n",
              unconverged, overruled, seconds_since(t0));
  check(unconverged > 0 && unconverged < 50, "scale sectors both converge and fail");
  check(overruled > 0, "scale sectors have positions where the LDPC overrules the detector");
  check(sign_errors == 0, "reported LLR sign equals the sign of L at every scale");
  check(data_errors == 0, "data beats follow the reported LLR at every scale");
  check(replay_errors == 0, "replayed LLRs equal the scaled unit path at every scale");
  check(unit_llr != half_llr, "scale 4/8 changes the reported LLRs");
}

// ============================================================================
// Marker acceptance and truncation
// ============================================================================

void test_markers() {
  const int lanes = 8;
  azr_m_reset(0);

  std::vector<int> x(kN, 5);
  push_samples(x, lanes, true);   // disabled, ignored
  check(azr_m_sectors() == 0 && azr_m_sector_complete(0) == -1, "marker ignored while disabled");

  azr_m_apb_write(0x000, 0x1);
  std::vector<int> half(kN / 2, 3);
  push_samples(half, lanes, true);
  check(azr_m_sectors() == 1 && azr_m_sector_complete(0) == 0, "sector 0 being received");
  push_samples(x, lanes, true);
  check(azr_m_sectors() == 2 && azr_m_sector_complete(0) == -1, "sector 0 truncated");
  check(azr_m_sector_complete(1) == 1, "sector 1 complete");

  azr_vec_t in[4]  = {0, 0, 0, 0};
  azr_vec_t exp[4] = {0, 0, 0, 0};
  check(azr_m_replay(0, in, nullptr, exp) == 0, "replay of a truncated sector");
  check(field(exp, 0, 12) == 0 && field(exp, 12, 2) == 3 && field(exp, 14, 3) == 5 && field(exp, 19, 4) == 0,
        "truncated status");

  // Samples outside sectors are not stored, and a disabled marker starts nothing
  push_samples(x, lanes, false);
  azr_m_apb_write(0x000, 0x0);
  push_samples(half, lanes, true);
  check(azr_m_sectors() == 2, "no sector after disable");
  check(azr_m_replay(2, in, kFullPass, exp) == -1, "unknown sequence number");

  // A sector being received continues after the enable is cleared
  azr_m_apb_write(0x000, 0x1);
  push_samples(half, lanes, true);
  azr_m_apb_write(0x000, 0x0);
  push_samples(half, lanes, true);
  check(azr_m_sectors() == 3 && azr_m_sector_complete(2) == 1, "sector completes after disable");
}

// ============================================================================
// Detector cross-check
// ============================================================================

// Second formulation of one segment, looping over (state, new bit) pairs
std::vector<int> detector_reference(const azr::Config &cfg, const std::vector<int> &y, const std::vector<int> &la,
                                    int seg) {
  auto floor_shift = [](int v, int s) { return static_cast<int>(std::floor(v / static_cast<double>(1 << s))); };
  auto sym = [](int bit) { return bit ? 1 : -1; };
  auto ys  = [&](int k) { return k < 0 ? 0 : y[k]; };
  auto scaled_prior = [&](int k) { return floor_shift(cfg.ldpc_scale * la[k] + 4, 3); };

  // gamma for state s (bits b_k-1..b_k-4 from its msb) and new bit b
  auto gamma = [&](int k, int s, int b) {
    const int bits[5] = {b, (s >> 3) & 1, (s >> 2) & 1, (s >> 1) & 1, s & 1};
    const int p = 4 * bits[0] + 2 * bits[1] + bits[2];
    const azr::NpCoef &np = cfg.np[p];
    int sv[3];
    for (int d = 0; d < 3; ++d)
      sv[d] = cfg.target[0] * sym(bits[d]) + cfg.target[1] * sym(bits[d + 1]) + cfg.target[2] * sym(bits[d + 2]);
    const int c = sv[0] - floor_shift(np.a1 * sv[1] + np.a2 * sv[2] + 64, 7);
    const int z = ys(k) - floor_shift(np.a1 * ys(k - 1) + np.a2 * ys(k - 2) + 64, 7);
    const int e = std::min(std::abs(z - c), 255);
    const int ch = std::min(((np.weight * e * e) >> 10) + np.offset, 1023);
    const int a = scaled_prior(k);
    return ch + (b ? std::max(a, 0) : std::max(-a, 0));
  };

  const int start = azr::segment_start(seg);
  const int end   = start + azr::segment_length(seg);
  std::vector<std::array<int, 16>> alpha(kN + 1);
  std::array<int, 16> a{};
  for (int k = std::max(start - 32, 0); k < end; ++k) {
    alpha[k] = a;
    std::array<int, 16> next;
    next.fill(1 << 30);
    for (int s = 0; s < 16; ++s)
      for (int b = 0; b < 2; ++b) {
        const int t = 8 * b + (s >> 1);
        next[t] = std::min(next[t], a[s] + gamma(k, s, b));
      }
    for (int t = 0; t < 16; ++t) next[t] -= a[0];
    a = next;
  }

  std::vector<int> le(end - start);
  for (int w = start; w < end; w += 64) {
    const int e = std::min(w + 96, kN);
    std::array<int, 16> beta{};
    for (int k = e - 1; k >= w; --k) {
      std::array<int, 16> prev;
      int best[2] = {1 << 30, 1 << 30};
      for (int s = 0; s < 16; ++s) {
        prev[s] = 1 << 30;
        for (int b = 0; b < 2; ++b) {
          const int t = 8 * b + (s >> 1);
          const int g = gamma(k, s, b);
          prev[s] = std::min(prev[s], g + beta[t]);
          best[b] = std::min(best[b], alpha[k][s] + g + beta[t]);
        }
      }
      if (k < w + 64) {
        const int extrinsic = floor_shift(cfg.det_scale * (best[1] - best[0] - scaled_prior(k)) + 4, 3);
        le[k - start]       = std::max(-63, std::min(63, extrinsic));
      }
      for (int s = 0; s < 16; ++s) prev[s] -= beta[0];
      beta = prev;
    }
  }
  return le;
}

void test_detector(std::mt19937 &rng) {
  // SCALE words of the trials, 0 and 15 acting as 8
  const uint32_t scales[8] = {0x0808, 0x0808, 0x0808, 0x0808, 0x0305, 0x0F04, 0x0700, 0x0106};
  for (int trial = 0; trial < 8; ++trial) {
    azr_m_reset(0);
    const int target = static_cast<int>(rng() & 0xFFFFFFu);
    azr_m_apb_write(0x030, target);
    azr::Config cfg;
    azr::config_reset(cfg, false);
    azr::config_write(cfg, 0x030, static_cast<uint32_t>(target));
    azr_m_apb_write(0x070, static_cast<int>(scales[trial]));
    const int det_field  = static_cast<int>(scales[trial] & 15);
    const int ldpc_field = static_cast<int>((scales[trial] >> 8) & 15);
    cfg.det_scale  = det_field >= 1 && det_field <= 8 ? det_field : 8;
    cfg.ldpc_scale = ldpc_field >= 1 && ldpc_field <= 8 ? ldpc_field : 8;

    std::vector<int> y(kN);
    std::vector<int> la(kN);
    for (int k = 0; k < kN; ++k) {
      y[k]  = static_cast<int>(rng() % 255) - 127;
      la[k] = trial == 0 ? 0 : static_cast<int>(rng() % 255) - 127;
      azr_u_det_set(k, y[k], 0, la[k]);
    }
    // NP words, decoded here by hand
    for (int p = 0; p < 8; ++p) {
      const uint32_t word = static_cast<uint32_t>(rng());
      azr_m_apb_write(0x040 + 4 * p, static_cast<int>(word));
      cfg.np[p] = azr::NpCoef{static_cast<int8_t>(word & 0xFF), static_cast<int8_t>((word >> 8) & 0xFF),
                              static_cast<int>((word >> 16) & 0xFF), static_cast<int>(word >> 24)};
    }
    for (int seg : {0, 1, 17, 28, 31}) {
      azr_u_det_segment(seg);
      const std::vector<int> le = detector_reference(cfg, y, la, seg);
      bool same = true;
      for (int n = 0; n < azr::segment_length(seg); ++n) same &= azr_u_det_le(azr::segment_start(seg) + n) == le[n];
      check(same, "detector segment matches the second formulation");
    }
  }
}

// ============================================================================
// Unit entry points against the sector path
// ============================================================================

void test_units(const std::vector<uint8_t> &cw) {
  azr_m_reset(0);
  azr_m_apb_write(0x030, kTargetReg);
  const std::vector<int> x = ideal_samples(cw);

  std::mt19937 rng(11);
  std::vector<int> y(kN);
  std::vector<int> la(kN);
  for (int k = 0; k < kN; ++k) {
    y[k]  = x[k] + static_cast<int>(rng() % 7) - 3;
    la[k] = static_cast<int>(rng() % 61) - 30;
    azr_u_det_set(k, y[k], 0, la[k]);
  }
  for (int seg = 31; seg >= 0; --seg) azr_u_det_segment(seg);

  azr::Config cfg;
  azr::config_reset(cfg, false);
  azr::config_write(cfg, 0x030, kTargetReg);
  std::vector<uint8_t> erased(kN, 0);
  std::vector<int>     le(kN, 0);
  const azr::DetectorInput in = {y.data(), erased.data(), la.data()};
  azr::detect_pass(cfg, in, le.data());
  bool same = true;
  for (int k = 0; k < kN; ++k) same &= azr_u_det_le(k) == le[k];
  check(same, "segment jobs match a full pass");

  // Erased positions give zero
  azr_u_det_set(100, y[100], 1, la[100]);
  azr_u_det_segment(0);
  check(azr_u_det_le(100) == 0, "erased position Le_det zero");

  // LDPC unit: strong channel values converge at once
  for (int v = 0; v < kN; ++v) azr_u_ldpc_set_lambda(v, cw[v] ? -40 : 40);
  azr_u_ldpc_run(8, 6);
  check(azr_u_ldpc_converged() == 1 && azr_u_ldpc_iters() == 1, "LDPC unit converges in one iteration");
  bool hd_ok = true;
  for (int v = 0; v < kN; ++v) hd_ok &= azr_u_ldpc_hd(v) == cw[v];
  check(hd_ok, "LDPC unit hard decisions");
  check(azr_u_bch_s1() == 0 && azr_u_bch_s3() == 0, "LDPC unit BCH syndromes");

  // Cap of zero runs one iteration
  azr_u_ldpc_run(0, 6);
  check(azr_u_ldpc_iters() == 1, "LDPC cap zero acts as one");
}

}  // namespace

// ============================================================================
// Floating-point reference
// ============================================================================

void test_float(const std::vector<uint8_t> &cw, double sigma) {
  std::mt19937 rng(23);
  std::normal_distribution<double> noise(0.0, sigma);
  std::vector<int> x = ideal_samples(cw);
  for (auto &v : x) v = std::max(-31, std::min(31, static_cast<int>(std::lround(v + noise(rng)))));

  azr::FloatParams par;
  par.target[0] = 4;
  par.target[1] = 8;
  par.target[2] = 4;
  for (double &s2 : par.sigma2) s2 = sigma * sigma + 1.0 / 12;
  std::vector<double> y(x.begin(), x.end());
  azr::FloatResult result;
  auto t0 = std::chrono::steady_clock::now();
  azr::float_decode(par, y.data(), result);
  const double float_time = seconds_since(t0);
  int float_errors = 0;
  for (int v = 0; v < kK; ++v) float_errors += result.hd[v] != cw[v];

  // Fixed point with the weight 512 / sigma^2 of the same noise
  azr_m_reset(0);
  azr_m_apb_write(0x030, kTargetReg);
  const int weight = std::min(255, static_cast<int>(std::lround(512.0 / (sigma * sigma))));
  for (int p = 0; p < 8; ++p) azr_m_apb_write(0x040 + 4 * p, weight << 16);
  azr_m_apb_write(0x000, 0x1);
  push_samples(x, 8, true);
  azr_vec_t in[4]  = {0, 0, 0, 0};
  azr_vec_t exp[4] = {0, 0, 0, 0};
  azr_m_replay(0, in, kFullPass, exp);
  int fixed_errors = 0;
  for (int b = 0; b < kK / 128; ++b) {
    azr_vec_t beat[4];
    azr_m_data_beat(b, beat);
    for (int i = 0; i < 128; ++i) fixed_errors += ((beat[i / 32] >> (i % 32)) & 1u) != cw[128 * b + i];
  }
  std::printf("sigma %.2f: float %s after %d global iterations (%d bit errors, %.2f s), fixed %s after %u LDPC iterations (%d bit errors)\n",
              sigma, result.converged ? "converged" : "failed", result.global_done, float_errors, float_time,
              field(exp, 12, 2) == 0 ? "clean" : "failed", field(exp, 23, 4), fixed_errors);
  check(result.converged && float_errors == 0, "float reference decodes a noisy sector");
  check(field(exp, 12, 2) == 0 && fixed_errors == 0, "fixed-point model decodes the same sector");
}

int main() {
  std::mt19937 rng(1);
  std::vector<uint8_t> cw;

  test_encoder(rng, cw);
  test_sector(cw, 0);
  test_sector(cw, 1);
  test_schedules(cw);
  test_scales(cw);
  test_markers();
  test_units(cw);
  test_detector(rng);
  test_float(cw, 2.0);

  std::printf("%d checks, %d failed\n", g_checks, g_failures);
  return g_failures ? 1 : 0;
}
