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

// scenarios of other files, registered by a static ScenarioRegistration before main runs
std::map<std::string, Scenario>& extra_scenarios();
struct ScenarioRegistration {
  ScenarioRegistration(const std::string& name, Scenario scenario);
};

// the adaptation run of --adapt for a scenario, empty if that scenario has none
Scenario adaptation_scenario(const std::string& name);

}  // namespace sim

#endif
