#ifndef HMP_SIM_SCENARIOS_H
#define HMP_SIM_SCENARIOS_H

#include <functional>
#include <map>
#include <random>
#include <string>

#include "bench.h"
#include "firmware.h"
#include "options.h"
#include "scoreboard.h"

namespace sim {

struct Context {
  const Options& options;
  hmp::Params params;
  Bench& bench;
  Firmware& firmware;
  Scoreboard& scoreboard;
  std::mt19937_64 random;
};

using Scenario = std::function<void(Context&)>;
const std::map<std::string, Scenario>& scenarios();

}  // namespace sim

#endif
