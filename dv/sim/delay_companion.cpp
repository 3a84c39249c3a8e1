#include "delay_companion.h"

#include <algorithm>
#include <cmath>

#include "check.h"
#include "signals.h"

namespace sim {
namespace {

constexpr double kTargetImprovementDb = 15.0;
constexpr double kOffsetMarginDb = 1.0;

}  // namespace

DelayCompanions::DelayCompanions(const Options& options) : options_(options) {
  for (int64_t delay : options.companion_delays) {
    const std::string cycles = std::to_string(options.adapt_delay + delay);
    companions_.push_back(std::make_unique<Companion>(options, "capture_offset", "delay_companion_" + cycles,
                                                      std::vector<std::string>{"--compare-delay", "--adapt-delay"},
                                                      std::vector<std::string>{"--adapt-delay", cycles}));
  }
}

DelayCompanions::~DelayCompanions() {
  if (requested() && !compared_) checks().miss("capture_offset", "the companion runs with moved captures were not compared");
}

void DelayCompanions::compare(const std::string& analysis) {
  if (!requested()) return;
  compared_ = true;
  std::vector<int64_t> delays = {options_.adapt_delay};
  std::vector<std::string> directories = {adaptation_directory(options_)};
  for (size_t index = 0; index < companions_.size(); index++) {
    Companion& companion = *companions_[index];
    int64_t delay = options_.adapt_delay + options_.companion_delays[index];
    // wait for the child before its status goes into the message
    bool finished = companion.finish();
    checks().expect(finished, "capture_offset",
                    format("the companion run with the ADAPT write %lld cycles later failed with exit %d, log %s",
                           static_cast<long long>(delay), companion.status(), companion.log().c_str()));
    delays.push_back(delay);
    directories.push_back(companion.directory());
  }

  std::vector<double> adapted(delays.size(), NAN);
  for (size_t run = 0; run < delays.size(); run++) {
    double without = NAN;
    if (!run_aclr(directories[run], analysis, "capture_offset", adapted[run], without)) return;
    checks().note(format("ADAPT write delayed by %lld cycles: ACLR %.2f dBc adapted, %.2f dBc without "
                         "predistortion, improvement %.2f dB",
                         static_cast<long long>(delays[run]), adapted[run], without, without - adapted[run]));
    checks().expect(without - adapted[run] >= kTargetImprovementDb, "capture_offset",
                    format("ACLR improvement %.2f dB with the ADAPT write delayed by %lld cycles, target %.1f dB",
                           without - adapted[run], static_cast<long long>(delays[run]), kTargetImprovementDb));
  }
  auto [low, high] = std::minmax_element(adapted.begin(), adapted.end());
  checks().expect(*high - *low <= kOffsetMarginDb, "capture_offset",
                  format("adapted ACLR from %.2f to %.2f dBc over the capture offsets, more than %.1f dB apart", *low,
                         *high, kOffsetMarginDb));
}

}  // namespace sim
