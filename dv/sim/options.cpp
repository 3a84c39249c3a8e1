#include "options.h"

#include <cmath>
#include <cstdlib>
#include <sstream>

#include "check.h"

#ifndef HMP_NUM_CARRIERS
#error "the build must define the parameters of the simulated design"
#endif

namespace sim {

hmp::Params build_params() {
  hmp::Params params;
  params.num_carriers = HMP_NUM_CARRIERS;
  params.mem_depth = HMP_MEM_DEPTH;
  params.lut_entries = HMP_LUT_ENTRIES;
  params.num_cpg = HMP_NUM_CPG;
  params.capture_len = HMP_CAPTURE_LEN;
  return params;
}

std::string build_config_name() {
  hmp::Params params = build_params();
  return format("carriers=%d,mem=%d,lut=%d,cpg=%d,capture=%d", params.num_carriers, params.mem_depth,
                params.lut_entries, params.num_cpg, params.capture_len);
}

static bool parse_int(const std::string& text, int64_t& value) {
  if (text.empty()) return false;
  char* end = nullptr;
  long long parsed = std::strtoll(text.c_str(), &end, 0);
  if (*end != '\0') return false;
  value = parsed;
  return true;
}

static bool parse_double(const std::string& text, double& value) {
  if (text.empty()) return false;
  char* end = nullptr;
  value = std::strtod(text.c_str(), &end);
  return *end == '\0';
}

std::string parse_params(const std::string& text, hmp::Params& params) {
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    size_t equal = item.find('=');
    if (equal == std::string::npos) return "parameter without a value: " + item;
    std::string key = item.substr(0, equal);
    int64_t value = 0;
    if (!parse_int(item.substr(equal + 1), value)) return "parameter value is not a number: " + item;
    if (key == "lut") {
      params.lut_entries = static_cast<int>(value);
    } else if (key == "mem") {
      params.mem_depth = static_cast<int>(value);
    } else if (key == "cpg") {
      params.num_cpg = static_cast<int>(value);
    } else if (key == "carriers") {
      params.num_carriers = static_cast<int>(value);
    } else if (key == "capture") {
      params.capture_len = static_cast<int>(value);
    } else {
      return "unknown parameter: " + key;
    }
  }
  return "";
}

std::string parse_options(int argc, char** argv, Options& options) {
  options.arguments.assign(argv + 1, argv + argc);
  for (int index = 1; index < argc; index++) {
    std::string name = argv[index];
    if (name.rfind("+verilator", 0) == 0) continue;
    if (name == "--no-figures") {
      options.no_figures = true;
      continue;
    }
    if (name == "--random-init") {
      options.random_init = true;
      continue;
    }
    if (name == "--adapt-single") {
      options.adapt_single = true;
      continue;
    }
    if (index + 1 >= argc) return "option needs a value: " + name;
    std::string value = argv[++index];
    int64_t number = 0;
    if (name == "--scenario") {
      options.scenario = value;
    } else if (name == "--seed") {
      if (!parse_int(value, number) || number < 0) return "bad --seed: " + value;
      options.seed = static_cast<uint64_t>(number);
    } else if (name == "--backoff") {
      if (!parse_double(value, options.backoff_db)) return "bad --backoff: " + value;
    } else if (name == "--params") {
      options.params_text = value;
    } else if (name == "--retune") {
      if (!parse_int(value, number) || number < 0 || number > 1) return "bad --retune: " + value;
      options.retune = static_cast<int>(number);
    } else if (name == "--at") {
      if (!parse_int(value, number) || number < 0) return "bad --at: " + value;
      options.at = number;
    } else if (name == "--cfr-papr") {
      if (!parse_double(value, options.cfr_papr_db)) return "bad --cfr-papr: " + value;
      options.cfr_papr_set = true;
    } else if (name == "--pa") {
      options.pa = value;
    } else if (name == "--adapt") {
      if (!parse_int(value, number) || number < 0) return "bad --adapt: " + value;
      options.adapt = static_cast<int>(number);
    } else if (name == "--mu") {
      double mu = 0.0;
      if (!parse_double(value, mu) || mu <= 0.0 || mu >= 2.0) return "bad --mu: " + value;
      options.mu = static_cast<uint32_t>(std::lround(mu * 32768.0));
    } else if (name == "--gout") {
      double gain = 0.0;
      if (!parse_double(value, gain) || gain <= 0.0 || gain >= 2.0) return "bad --gout: " + value;
      options.gain_out = static_cast<int32_t>(std::lround(gain * hmp::kUnityGain));
    } else if (name == "--compare-gout") {
      double gain = 0.0;
      if (!parse_double(value, gain) || gain <= 0.0 || gain >= 2.0) return "bad --compare-gout: " + value;
      options.companion_gain_out = static_cast<int32_t>(std::lround(gain * hmp::kUnityGain));
    } else if (name == "--adapt-delay") {
      if (!parse_int(value, number) || number < 0 || number > 100000) return "bad --adapt-delay: " + value;
      options.adapt_delay = number;
    } else if (name == "--compare-delay") {
      options.companion_delays.clear();
      size_t start = 0;
      while (start <= value.size()) {
        size_t comma = value.find(',', start);
        std::string item = value.substr(start, comma == std::string::npos ? std::string::npos : comma - start);
        if (!parse_int(item, number) || number <= 0 || number > 100000) return "bad --compare-delay: " + value;
        options.companion_delays.push_back(number);
        if (comma == std::string::npos) break;
        start = comma + 1;
      }
    } else if (name == "--dc-shift") {
      if (!parse_int(value, number) || number < 0 || number > 31) return "bad --dc-shift: " + value;
      options.dc_shift = static_cast<int>(number);
    } else if (name == "--drive") {
      if (!parse_double(value, options.drive_dbfs) || options.drive_dbfs > 0.0 || options.drive_dbfs < -40.0) {
        return "bad --drive: " + value;
      }
      options.drive_set = true;
    } else if (name == "--lambda") {
      if (!parse_int(value, number) || number < 0 || number > 31) return "bad --lambda: " + value;
      options.lambda = static_cast<int>(number);
    } else if (name == "--samples") {
      if (!parse_int(value, number) || number <= 0) return "bad --samples: " + value;
      options.samples = number;
    } else if (name == "--dump") {
      options.dump = value;
    } else if (name == "--port-trace") {
      options.port_trace = value;
    } else if (name == "--frame") {
      if (!parse_int(value, number) || number < 20) return "bad --frame: " + value;
      options.frame_period = static_cast<int>(number);
    } else {
      return "unknown option: " + name;
    }
  }
  return "";
}

std::string Options::text() const {
  std::string text = format("scenario=%s seed=%llu backoff=%.2f", scenario.c_str(),
                            static_cast<unsigned long long>(seed), backoff_db);
  text += " params=" + (params_text.empty() ? std::string("(build)") : params_text);
  if (retune >= 0) text += format(" retune=%d", retune);
  if (at >= 0) text += format(" at=%lld", static_cast<long long>(at));
  if (cfr_papr_set) text += format(" cfr-papr=%.2f", cfr_papr_db);
  if (!pa.empty()) text += " pa=" + pa;
  if (adapt > 0) text += format(" adapt=%d%s mu=%.4f", adapt, adapt_single ? " single" : "", mu / 32768.0);
  if (gain_out != hmp::kUnityGain) text += format(" gout=%.4f", gain_out / static_cast<double>(hmp::kUnityGain));
  if (companion_gain_out > 0) {
    text += format(" compare-gout=%.4f", companion_gain_out / static_cast<double>(hmp::kUnityGain));
  }
  if (adapt_delay > 0) text += format(" adapt-delay=%lld", static_cast<long long>(adapt_delay));
  if (!companion_delays.empty()) {
    text += " compare-delay=";
    for (size_t index = 0; index < companion_delays.size(); index++) {
      text += format("%s%lld", index ? "," : "", static_cast<long long>(companion_delays[index]));
    }
  }
  if (dc_shift >= 0) text += format(" dc-shift=%d", dc_shift);
  if (drive_set) text += format(" drive=%.1f", drive_dbfs);
  if (lambda >= 0) text += format(" lambda=%d", lambda);
  if (samples > 0) text += format(" samples=%lld", static_cast<long long>(samples));
  if (!dump.empty()) text += " dump=" + dump;
  if (!port_trace.empty()) text += " port-trace=" + port_trace;
  if (no_figures) text += " no-figures";
  if (random_init) text += " random-init";
  text += format(" frame=%d", frame_period);
  return text;
}

}  // namespace sim
