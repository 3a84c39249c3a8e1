#ifndef HMP_SIM_COMPANION_H
#define HMP_SIM_COMPANION_H

#include <string>
#include <sys/types.h>
#include <vector>

#include "options.h"

namespace sim {

// this run's command with some options replaced, run by a child process beside it, with its sample files
// and log in a folder below this run's own
class Companion {
 public:
  // options named in `replaced` are dropped with their values before `added` is appended
  Companion(const Options& options, const std::string& board, const std::string& folder,
            const std::vector<std::string>& replaced, const std::vector<std::string>& added);
  ~Companion();
  Companion(const Companion&) = delete;
  Companion& operator=(const Companion&) = delete;

  // waits for the child; true when it exited with status 0 and ended its log with PASS
  bool finish();

  const std::string& directory() const { return directory_; }
  const std::string& log() const { return log_; }
  int status() const { return status_; }

 private:
  std::string board_;
  std::string directory_;
  std::string log_;
  pid_t child_ = -1;
  int status_ = -1;
};

// sample folder of an adaptation run
std::string adaptation_directory(const Options& options);

// adapted and unpredistorted ACLR of one run's sample files, a failed analysis is a miss on `board`
bool run_aclr(const std::string& directory, const std::string& analysis, const std::string& board, double& adapted,
              double& without);

}  // namespace sim

#endif
