#ifndef HMP_SIM_GOUT_COMPANION_H
#define HMP_SIM_GOUT_COMPANION_H

#include <string>
#include <sys/types.h>

#include "options.h"

namespace sim {

// the same adaptation command at the G_out of --compare-gout, run by a child process beside this one
class GoutCompanion {
 public:
  explicit GoutCompanion(const Options& options);
  ~GoutCompanion();
  GoutCompanion(const GoutCompanion&) = delete;
  GoutCompanion& operator=(const GoutCompanion&) = delete;

  bool requested() const { return options_.companion_gain_out > 0; }

  // waits for the companion, then holds both runs to the ACLR improvement target and to each other
  void compare(const std::string& analysis);

 private:
  int wait();

  const Options& options_;
  std::string directory_;
  std::string companion_directory_;
  pid_t child_ = -1;
  bool compared_ = false;
};

// sample folder of an adaptation run
std::string adaptation_directory(const Options& options);

}  // namespace sim

#endif
