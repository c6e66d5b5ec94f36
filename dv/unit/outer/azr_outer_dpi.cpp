// ============================================================================
// azr_outer_dpi.cpp : outer decoder sectors and model results
// ============================================================================

#include <cstdint>
#include <random>
#include <vector>

#include "azr_m_outer.h"
#include "azr_m_units.h"

namespace {

constexpr int kPositions = 37120;
constexpr int kInfo      = 33024;

std::vector<int> led_of(kPositions), lel_of(kPositions), reported(kPositions);
std::vector<uint8_t> info(azr::kUserBits), codeword(kPositions);
azr::OuterResult result;
int sector_kind = 0;

int element(int position) { return azr::gf_pow_alpha(33023 - position); }

}  // namespace

// ============================================================================
// Sector kinds
// ============================================================================
//  0  zero to four errors of small |r| among decoys
//  1  errors at strong positions
//  2  parity-position error with information errors
//  3  three errors whose elements sum to zero (s1 = 0)
//  4  adjacent pair
//  5  three errors of small |r|
//  6  four errors
//  7  no error, reliabilities only

extern "C" {

int azr_outer_gen(int seed, int bias, int check_limit, int no_ldpc) {
  std::mt19937 rng(static_cast<unsigned>(seed));
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); };

  // Stored word of random user bits; r below agrees with it where positive
  for (auto &b : info) b = static_cast<uint8_t>(rng() & 1u);
  azr::encode_sector(info.data(), codeword.data());
  std::vector<int> r(kPositions);
  for (int v = 0; v < kPositions; ++v) r[v] = 16 + pick(112);

  // Decoys
  int decoys = pick(32);
  for (int i = 0; i < decoys; ++i) r[pick(kInfo)] = pick(12);

  auto weak = [&]() { return -1 - pick(14); };
  sector_kind = pick(8);
  switch (sector_kind) {
    case 0: {
      int errors = pick(5);
      for (int i = 0; i < errors; ++i) r[pick(kInfo)] = weak();
      break;
    }
    case 1: {
      int errors = 1 + pick(3);
      for (int i = 0; i < errors; ++i) r[pick(kInfo)] = (i == 0 || pick(2)) ? -40 - pick(80) : weak();
      break;
    }
    case 2: {
      r[kInfo + pick(kPositions - kInfo)] = weak();
      int errors = pick(3);
      for (int i = 0; i < errors; ++i) r[pick(kInfo)] = weak();
      break;
    }
    case 3: {
      for (int tries = 0; tries < 64; ++tries) {
        int a = pick(kInfo);
        int b = pick(kInfo);
        int c = azr::outer_position(element(a) ^ element(b));
        if (a == b || c == azr::kNoPos || c == a || c == b) continue;
        r[a] = weak();
        r[b] = pick(2) ? weak() : -60;
        r[c] = weak();
        break;
      }
      break;
    }
    case 4: {
      int a = pick(kInfo - 1);
      r[a] = weak();
      r[a + 1] = weak();
      break;
    }
    case 5: {
      for (int i = 0; i < 3; ++i) r[pick(kInfo)] = weak();
      break;
    }
    case 6: {
      for (int i = 0; i < 4; ++i) r[pick(kInfo)] = weak();
      break;
    }
    default:
      break;
  }

  for (int v = 0; v < kPositions; ++v) {
    if (codeword[v]) r[v] = -r[v];
  }

  // Split into detector and LDPC parts, as the sector buffer holds them
  for (int v = 0; v < kPositions; ++v) {
    int led = azr::sat(r[v] / 2, 63);
    if (pick(3) == 0) led = pick(127) - 63;
    int lel = azr::sat(r[v] - led, 127);
    if (no_ldpc) {
      led = azr::sat(r[v], 63);
      lel = pick(255) - 127;
    }
    led_of[v] = led;
    lel_of[v] = lel;
    reported[v] = no_ldpc ? led : azr::sat(led + lel, 127);
  }
  azr::outer_decode(reported.data(), bias, check_limit, result);
  return sector_kind;
}

int azr_outer_led(int v) { return led_of[v]; }
int azr_outer_lel(int v) { return lel_of[v]; }
int azr_outer_hard(int v) { return azr::hard(reported[v]); }
int azr_outer_bch() { return result.bch; }
int azr_outer_pos(int i) { return result.pos[i] == azr::kNoPos ? 0xFFFF : result.pos[i]; }
int azr_outer_s1() { return result.s1; }
int azr_outer_candidates() { return static_cast<int>(result.ranked.size()); }
int azr_outer_unsatisfied() { return result.unsatisfied; }

}  // extern "C"
