#ifndef HMP_SIM_DELAY_COMPANION_H
#define HMP_SIM_DELAY_COMPANION_H

#include <memory>
#include <string>
#include <vector>

#include "companion.h"
#include "options.h"

namespace sim {

// the same adaptation command with the first ADAPT write moved by each delay of --compare-delay, so every
// capture moves by that many cycles, each run by a child process beside this one
class DelayCompanions {
 public:
  explicit DelayCompanions(const Options& options);
  ~DelayCompanions();
  DelayCompanions(const DelayCompanions&) = delete;
  DelayCompanions& operator=(const DelayCompanions&) = delete;

  bool requested() const { return !options_.companion_delays.empty(); }

  // waits for the companions, then holds every run to the improvement target and the runs to each other
  void compare(const std::string& analysis);

 private:
  const Options& options_;
  std::vector<std::unique_ptr<Companion>> companions_;
  bool compared_ = false;
};

}  // namespace sim

#endif
