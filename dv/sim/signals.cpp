#include "signals.h"

#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <sstream>
#include <sys/wait.h>

#include "check.h"

#include "hmp_pulse.h"
#include "hmp_stimulus.h"

namespace sim {

static int16_t clamp16(double value) {
  double rounded = std::floor(value + 0.5);
  if (rounded > 32767.0) return 32767;
  if (rounded < -32768.0) return -32768;
  return static_cast<int16_t>(rounded);
}

std::vector<hmp::Iq> noise_carrier(size_t samples, double rms_dbfs, uint64_t seed) {
  std::mt19937_64 random(seed);
  double sigma = 32767.0 * std::pow(10.0, rms_dbfs / 20.0) / std::sqrt(2.0);
  std::normal_distribution<double> normal(0.0, sigma);
  std::vector<hmp::Iq> out(samples);
  for (auto& sample : out) {
    sample.i = clamp16(normal(random));
    sample.q = clamp16(normal(random));
  }
  return out;
}

std::vector<hmp::Iq> ofdm(int subcarriers, size_t samples, double rms_dbfs, uint64_t seed) {
  int symbols = static_cast<int>((samples + hmp::kOfdmSymbolLength - 1) / hmp::kOfdmSymbolLength);
  return hmp::ofdm_carrier(subcarriers, symbols, rms_dbfs, seed);
}

hmp::PulseTable make_pulse(const std::vector<double>& offsets_hz, const std::vector<double>& bandwidths_hz) {
  return hmp::cfr_pulse(offsets_hz, bandwidths_hz);
}

uint32_t make_threshold(double papr_db, double rms_value) { return hmp::cfr_threshold(papr_db, rms_value); }

hmp::LutBank random_bank(const hmp::Params& params, uint64_t seed, int spread) {
  std::mt19937_64 random(seed);
  std::uniform_int_distribution<int> offset(-spread, spread);
  hmp::LutBank bank(2 * params.mem_depth, std::vector<hmp::Iq>(params.lut_entries));
  for (size_t branch = 0; branch < bank.size(); branch++) {
    for (auto& entry : bank[branch]) {
      int base = branch == 0 ? hmp::kLutUnity : 0;
      int scale = branch == 0 ? 4 : 1;
      entry.i = base + scale * offset(random);
      entry.q = scale * offset(random);
    }
  }
  return bank;
}

uint32_t nco_word(double offset_hz) {
  double turns = offset_hz / 30.72e6;
  turns -= std::floor(turns);
  return static_cast<uint32_t>(std::llround(turns * 4294967296.0) & 0xFFFFFFFFll);
}

double rms(const std::vector<hmp::Iq>& samples, size_t first) {
  double sum = 0.0;
  size_t count = 0;
  for (size_t index = first; index < samples.size(); index++) {
    sum += static_cast<double>(samples[index].i) * samples[index].i +
           static_cast<double>(samples[index].q) * samples[index].q;
    count++;
  }
  return count ? std::sqrt(sum / count) : 0.0;
}

bool write_iq16(const std::string& path, const std::vector<hmp::Iq>& samples) {
  FILE* file = std::fopen(path.c_str(), "wb");
  if (file == nullptr) return false;
  std::vector<int16_t> words;
  words.reserve(2 * samples.size());
  for (const auto& sample : samples) {
    words.push_back(static_cast<int16_t>(std::max(-32768, std::min(32767, sample.i))));
    words.push_back(static_cast<int16_t>(std::max(-32768, std::min(32767, sample.q))));
  }
  size_t written = std::fwrite(words.data(), sizeof(int16_t), words.size(), file);
  std::fclose(file);
  return written == words.size();
}

std::string repository_root() {
  const char* root = std::getenv("HMP_ROOT");
  return root != nullptr ? std::string(root) : std::string(".");
}

int run_script(const std::string& script, const std::string& arguments, std::map<std::string, double>& values,
               std::string& output) {
  std::string path = repository_root() + "/" + script;
  FILE* probe = std::fopen(path.c_str(), "r");
  if (probe == nullptr) {
    output = "script not found: " + path;
    return -1;
  }
  std::fclose(probe);
  const char* python = std::getenv("PYTHON");
  std::string command = std::string(python != nullptr ? python : "python3") + " " + path + " " + arguments + " 2>&1";
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe == nullptr) {
    output = "cannot start: " + command;
    return -1;
  }
  char line[1024];
  while (std::fgets(line, sizeof(line), pipe) != nullptr) {
    output += line;
    std::istringstream stream(line);
    std::string key;
    std::string rest;
    double value = 0.0;
    if (stream >> key >> rest) {
      char* end = nullptr;
      value = std::strtod(rest.c_str(), &end);
      if (end != rest.c_str() && *end == '\0') values[key] = value;
    }
  }
  int status = pclose(pipe);
  return WIFEXITED(status) ? WEXITSTATUS(status) : -1;
}

}  // namespace sim
