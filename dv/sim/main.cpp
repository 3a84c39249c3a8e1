#include <cstdio>
#include <exception>

#include "adapt.h"
#include "bench.h"
#include "check.h"
#include "firmware.h"
#include "options.h"
#include "scenarios.h"
#include "scoreboard.h"

int main(int argc, char** argv) {
  sim::Options options;
  std::string error = sim::parse_options(argc, argv, options);
  if (!error.empty()) {
    std::printf("hmp_sim: %s\n", error.c_str());
    std::printf("scenarios:");
    for (const auto& [name, scenario] : sim::scenarios()) std::printf(" %s", name.c_str());
    for (const auto& [name, scenario] : sim::extra_scenarios()) std::printf(" %s", name.c_str());
    std::printf("\n");
    return 2;
  }
  std::printf("options: %s\n", options.text().c_str());
  std::printf("build: %s\n", sim::build_config_name().c_str());

  sim::Scenario scenario;
  if (options.drive_set && options.adapt == 0) {
    std::printf("hmp_sim: --drive sets the level of an adaptation run and needs --adapt\n");
    return 2;
  }
  if (options.lambda >= 0 && options.scenario != "wideband_capture") {
    std::printf("hmp_sim: --lambda sets SOLVE_CTRL of the wideband_capture scenario only\n");
    return 2;
  }
  if (options.companion_gain_out > 0 && options.adapt == 0) {
    std::printf("hmp_sim: --compare-gout runs a second adaptation and needs --adapt\n");
    return 2;
  }
  if (options.dc_shift >= 0 && options.adapt == 0) {
    std::printf("hmp_sim: --dc-shift sets the DC removal of an adaptation run and needs --adapt\n");
    return 2;
  }
  if ((options.adapt_delay > 0 || !options.companion_delays.empty()) && options.adapt == 0) {
    std::printf("hmp_sim: --adapt-delay and --compare-delay move the captures of an adaptation run and need --adapt\n");
    return 2;
  }
  if (options.adapt > 0) {
    scenario = sim::adaptation_scenario(options.scenario);
    if (!scenario) {
      std::printf("hmp_sim: scenario %s has no adaptation run for --adapt\n", options.scenario.c_str());
      return 2;
    }
  } else if (sim::scenarios().count(options.scenario)) {
    scenario = sim::scenarios().at(options.scenario);
  } else if (sim::extra_scenarios().count(options.scenario)) {
    scenario = sim::extra_scenarios().at(options.scenario);
  } else {
    std::printf("hmp_sim: unknown scenario %s\n", options.scenario.c_str());
    return 2;
  }

  hmp::Params params = sim::build_params();
  if (!options.params_text.empty()) {
    hmp::Params requested = params;
    std::string params_error = sim::parse_params(options.params_text, requested);
    bool match = params_error.empty() && requested.num_carriers == params.num_carriers &&
                 requested.mem_depth == params.mem_depth && requested.lut_entries == params.lut_entries &&
                 requested.num_cpg == params.num_cpg && requested.capture_len == params.capture_len;
    if (!match) {
      std::printf("FAIL: --params %s does not match this build (%s)%s%s\n", options.params_text.c_str(),
                  sim::build_config_name().c_str(), params_error.empty() ? "" : ": ", params_error.c_str());
      return 1;
    }
  }

  sim::Bench bench(options, params);
  sim::Firmware firmware(bench);
  sim::Scoreboard scoreboard(bench, firmware, options.text());
  sim::Context context{options, params, bench, firmware, scoreboard, std::mt19937_64(options.seed)};
  try {
    scenario(context);
  } catch (const std::exception& exception) {
    sim::checks().miss("harness", std::string("exception: ") + exception.what());
  }

  int64_t latency = bench.latency();
  if (latency >= 0) {
    std::printf("latency: %lld cycles from a carrier slot to the DAC pair holding its samples\n",
                static_cast<long long>(latency));
  } else {
    std::printf("latency: not measured, no DAC pair was seen\n");
  }
  std::printf("cycles per adaptation iteration: %s\n", sim::adaptation_cycles_text().c_str());
  std::printf("cycles simulated: %lld\n", static_cast<long long>(bench.cycle() + 1));
  sim::checks().summary();
  uint64_t misses = sim::checks().misses();
  if (misses > 0) {
    std::printf("FAIL: %llu failed checks\n", static_cast<unsigned long long>(misses));
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
