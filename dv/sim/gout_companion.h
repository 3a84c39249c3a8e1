#ifndef HMP_SIM_GOUT_COMPANION_H
#define HMP_SIM_GOUT_COMPANION_H

#include <memory>
#include <string>

#include "companion.h"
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
  const Options& options_;
  std::unique_ptr<Companion> companion_;
  bool compared_ = false;
};

}  // namespace sim

#endif
