// ============================================================================
// azr_m_adapt.h : erasure detection and equalizer adaptation
// ============================================================================

#ifndef AZR_M_ADAPT_H
#define AZR_M_ADAPT_H

#include <cstdint>
#include <vector>

#include "azr_m_units.h"

namespace azr {

// Keeps the raw sample stream since reset, the erasure flags and the working
// taps, and derives every sector's equalized samples from them. Sectors are
// named by their index since reset (the sequence number before the modulo).
class Adaptation {
 public:
  void reset(const Config &cfg);

  // An accepted CTRL write that set ENABLE from 0 to 1
  void enable_rise() { reload_pending_ = true; }

  // One valid beat, lane 0 first
  void beat(const Config &cfg, bool accepted, const int *x, int lanes);

  // Latest sector with this sequence number, or -1
  long id_of(int seq) const;

  // Called from a sector's status beat: its first pass did not run to its end
  void no_update(long id);

  // Equalized samples and erasure flags of the positions received
  void sector_input(const Config &cfg, long id, std::vector<int> &y, std::vector<uint8_t> &erased);

  int  erased_count(const Config &cfg, long id);
  void lms_fields(const Config &cfg, long id, int &lmsv, int &lmssrc);

 private:
  struct Record {
    long first      = 0;       // stream index of sample 0
    int  step       = 0;       // LMS_STEP at the marker
    bool no_update  = false;
    bool consumed   = false;   // its update is applied or dropped
    bool have_taps  = false;
    int  taps[10]   = {};      // working taps at sample 0
    int  lmsv       = 0;
    int  lmssrc     = 0;
  };
  struct Reload {
    long index;
    int  taps[10];
  };

  long received(long id) const;
  bool complete(long id) const { return received(id) == kN; }
  bool truncated(long id) const;
  bool flagged(long n) const { return n >= 0 && n < static_cast<long>(flag_.size()) && flag_[n]; }
  void advance(const Config &cfg, long id);
  void gradient(const Config &cfg, long id, int *grad);

  std::vector<int8_t>  x_;
  std::vector<uint8_t> flag_;
  std::vector<Record>  sectors_;
  std::vector<Reload>  reloads_;
  bool                 reload_pending_ = false;

  // Tap state after the markers handled so far
  long next_marker_ = 0;
  long pending_     = 0;       // oldest sector whose update is not yet due
  int  taps_[10]    = {};
  int  lmsv_        = 0;
  int  lmssrc_      = 0;
};

}  // namespace azr

#endif
