#ifndef HMP_SIM_SCENARIOS_H
#define HMP_SIM_SCENARIOS_H

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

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

// carriers off at a commit and the chain drained, then the final counters read back
FinalCounts drain_counts(Context& context, bool guard_counts);

// the folder of the run's sample files (--dump, or one per scenario and seed under build/sim/run), created
std::string run_directory(const Options& options);

std::vector<hmp::Iq> slice(const std::vector<hmp::Iq>& stream, uint64_t first, uint64_t end);

// analyze.py on a sample file; without its ACLR and CCDF figures the analysis check fails
bool analyze(const std::string& label, const std::string& arguments, std::map<std::string, double>& values);

}  // namespace sim

#endif
