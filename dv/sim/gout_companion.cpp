#include "gout_companion.h"

#include <cmath>

#include "check.h"
#include "signals.h"

namespace sim {
namespace {

constexpr double kTargetImprovementDb = 15.0;
constexpr double kPairMarginDb = 2.0;

double gain_value(int32_t gain) { return gain / static_cast<double>(hmp::kUnityGain); }

}  // namespace

GoutCompanion::GoutCompanion(const Options& options) : options_(options) {
  if (!requested()) return;
  companion_ = std::make_unique<Companion>(options, "gout_pair", "gout_companion",
                                           std::vector<std::string>{"--compare-gout", "--gout"},
                                           std::vector<std::string>{"--gout", format("%.6f", gain_value(options.companion_gain_out))});
}

GoutCompanion::~GoutCompanion() {
  if (requested() && !compared_) {
    checks().miss("gout_pair", format("the companion run at G_out %.4f was not compared",
                                      gain_value(options_.companion_gain_out)));
  }
}

void GoutCompanion::compare(const std::string& analysis) {
  if (!companion_) return;
  compared_ = true;
  double gains[2] = {gain_value(options_.gain_out), gain_value(options_.companion_gain_out)};
  bool passed = companion_->finish();
  checks().expect(passed, "gout_pair",
                  format("the companion run at G_out %.4f failed with exit %d, log %s", gains[1], companion_->status(),
                         companion_->log().c_str()));

  double adapted[2] = {NAN, NAN};
  double without[2] = {NAN, NAN};
  const std::string directories[2] = {adaptation_directory(options_), companion_->directory()};
  bool measured = true;
  for (int run = 0; run < 2; run++) measured &= run_aclr(directories[run], analysis, "gout_pair", adapted[run], without[run]);
  if (!measured) return;

  for (int run = 0; run < 2; run++) {
    checks().note(format("G_out %.4f: ACLR %.2f dBc adapted, %.2f dBc without predistortion, improvement %.2f dB",
                         gains[run], adapted[run], without[run], without[run] - adapted[run]));
    checks().expect(without[run] - adapted[run] >= kTargetImprovementDb, "gout_pair",
                    format("ACLR improvement %.2f dB at G_out %.4f, target %.1f dB", without[run] - adapted[run],
                           gains[run], kTargetImprovementDb));
  }
  checks().expect(std::fabs(adapted[0] - adapted[1]) <= kPairMarginDb, "gout_pair",
                  format("adapted ACLR %.2f dBc at G_out %.4f and %.2f dBc at G_out %.4f differ by more than %.1f dB",
                         adapted[0], gains[0], adapted[1], gains[1], kPairMarginDb));
}

}  // namespace sim
