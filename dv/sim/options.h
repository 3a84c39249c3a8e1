#ifndef HMP_SIM_OPTIONS_H
#define HMP_SIM_OPTIONS_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "hmp_model.h"

namespace sim {

struct Options {
  std::string scenario = "one_carrier";
  uint64_t seed = 1;
  double backoff_db = 6.0;
  std::string params_text;
  int retune = -1;
  int64_t at = -1;
  double cfr_papr_db = 0.0;
  bool cfr_papr_set = false;
  std::string pa;
  int adapt = 0;
  bool adapt_single = false;
  uint32_t mu = 0x6000;
  int32_t gain_out = hmp::kUnityGain;
  int32_t companion_gain_out = 0;  // G_out of the companion run of --compare-gout, 0 for none
  int64_t adapt_delay = 0;  // cycles added before the first ADAPT write
  std::vector<int64_t> companion_delays;  // further ADAPT delays of the companion runs of --compare-delay
  int dc_shift = -1;  // OBS_CTRL.DC_SHIFT written before the adaptation, -1 keeps the reset value
  double drive_dbfs = -10.0;  // composite rms of the adaptation scenarios
  bool drive_set = false;
  int lambda = -1;  // SOLVE_CTRL.LAMBDA of the wideband capture scenario, -1 keeps the reset value
  int64_t samples = 0;
  std::string dump;
  std::string port_trace;  // every port value in every cycle, for the netlist test
  bool no_figures = false;  // bit-exact checks only, for runs too short for the figures
  bool random_init = false;
  int frame_period = 2000;
  std::vector<std::string> arguments;  // the command line as given, for a companion run

  std::string text() const;
};

// returns an empty string on success, else the reason
std::string parse_options(int argc, char** argv, Options& options);
std::string parse_params(const std::string& text, hmp::Params& params);

// parameters the simulator was built with
hmp::Params build_params();
std::string build_config_name();

}  // namespace sim

#endif
