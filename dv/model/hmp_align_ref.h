#ifndef HMP_ALIGN_REF_H
#define HMP_ALIGN_REF_H

#include <array>
#include <cstdint>
#include <vector>

#include "hmp_model.h"

namespace hmp {

// observation port pair as driven in one cycle, raw 14-bit samples
struct ObsPair {
  bool valid = false;
  std::array<Iq, 2> sample;
};

// DC removal of the observation, in force between captures
class DcEstimate {
 public:
  // one cycle of the port; frozen while a capture runs
  void step(const ObsPair& pair, bool capture_running, bool enable, int shift);
  Iq remove(const Iq& raw) const;  // the stored sample, sat(y - round(d, 16))
  int64_t i() const { return d_i_; }
  int64_t q() const { return d_q_; }

 private:
  int64_t d_i_ = 0;
  int64_t d_q_ = 0;
};

struct ObsCapture {
  std::vector<Iq> stored;
  uint32_t saturated = 0;
  uint32_t power = 0;
  uint32_t peak = 0;
};

// stored observation and its statistics from the raw samples and the DC estimate in force
ObsCapture store_capture(const std::vector<Iq>& raw, const DcEstimate& dc, int capture_len);

struct AlignResult {
  bool range_reject = false;
  int delay = 0;   // D
  int delta = 0;   // 15 fractional bits
  int n_first = 0;
  int n_last = 0;
  Iq gain;         // 12 fractional bits
  std::vector<Iq> aligned;
};

// the specification's alignment of the stored observation y against the reference v
AlignResult align_capture(const std::vector<Iq>& v, const std::vector<Iq>& y);

// PRESCALE of the specification from the aligned observation and its range, fields 4p+3..4p
uint32_t prescale_of(const std::vector<Iq>& aligned, int n_first, int n_last);

}  // namespace hmp

#endif
