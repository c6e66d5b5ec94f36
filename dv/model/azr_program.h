// ============================================================================
// azr_program.h : registers programmed from a channel's design
// ============================================================================

#pragma once

#include <cstdint>

#include "azr_channel.h"
#include "azr_m_units.h"

inline uint32_t azr_byte_of(int value, int lane) {
  return (static_cast<uint32_t>(value) & 0xffu) << (8 * lane);
}

// Registers as the testbench programs them from the channel's design
inline void azr_program(const azr_eq_design &d, long ldpc, azr::Config &cfg, long scale = 0x00000808) {
  azr::config_reset(cfg, false);
  azr::config_write(cfg, 0x020, azr_byte_of(d.fir[0], 0) | azr_byte_of(d.fir[1], 1) |
                                    azr_byte_of(d.fir[2], 2) | azr_byte_of(d.fir[3], 3));
  azr::config_write(cfg, 0x024, azr_byte_of(d.fir[4], 0) | azr_byte_of(d.fir[5], 1) |
                                    azr_byte_of(d.fir[6], 2) | azr_byte_of(d.fir[7], 3));
  azr::config_write(cfg, 0x028, azr_byte_of(d.fir[8], 0) | azr_byte_of(d.fir[9], 1));
  azr::config_write(cfg, 0x030, azr_byte_of(d.target[0], 0) | azr_byte_of(d.target[1], 1) |
                                    azr_byte_of(d.target[2], 2));
  for (int p = 0; p < 8; ++p)
    azr::config_write(cfg, 0x040 + 4 * p, azr_byte_of(d.np_a1[p], 0) | azr_byte_of(d.np_a2[p], 1) |
                                              azr_byte_of(d.np_weight[p], 2) |
                                              azr_byte_of(d.np_offset[p], 3));
  azr::config_write(cfg, 0x060, static_cast<uint32_t>(ldpc));
  azr::config_write(cfg, 0x070, static_cast<uint32_t>(scale));
}
