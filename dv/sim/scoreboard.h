#ifndef HMP_SIM_SCOREBOARD_H
#define HMP_SIM_SCOREBOARD_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "firmware.h"
#include "hmp_model.h"

namespace sim {

struct FinalCounts {
  bool valid = false;
  uint32_t underflow[2] = {0, 0};
  uint32_t clips[2] = {0, 0};
  uint32_t dac_saturated = 0;
  bool guard_valid = false;
  uint32_t guard_trips = 0;
};

struct Expected {
  std::vector<hmp::Commit> commits;
  hmp::ChainResult chain;
  std::vector<hmp::ActEvent> act_events;
  hmp::ActResult act;
  std::vector<hmp::Iq> dac;
  std::vector<hmp::GuardEvent> guard_events;
  hmp::GuardResult guard;
  uint64_t guard_trips = 0;
  uint32_t guard_ramp_step = 0x100;
};

class Scoreboard {
 public:
  Scoreboard(Bench& bench, Firmware& firmware, const std::string& run_text);

  // runs the model on what the harness delivered and compares every point
  Expected check(const FinalCounts& counts);

  uint64_t compare_stream(const std::string& board, const std::string& unit, const std::vector<hmp::Iq>& seen,
                          const std::vector<hmp::Iq>& expected,
                          const std::function<std::string(uint64_t)>& stimulus, uint64_t first = 0,
                          bool cascade = false);

  void dump(const std::string& directory, const Expected& expected);

 private:
  void resolve_act(Expected& expected);
  void resolve_guard(Expected& expected);
  void isolate_units(const Expected& expected, const bool failed[5]);
  void check_marks(const Expected& expected);
  void check_histograms(const Expected& expected);
  void check_sample_count();
  void write_case(const std::string& unit, const std::string& text);

  Bench& bench_;
  Firmware& firmware_;
  std::string run_text_;
};

std::string iq_text(const hmp::Iq& sample);

}  // namespace sim

#endif
