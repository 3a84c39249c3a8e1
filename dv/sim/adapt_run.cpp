#include <cmath>
#include <sys/stat.h>

#include "adapt.h"
#include "check.h"
#include "delay_companion.h"
#include "gout_companion.h"
#include "hmp_adapt_ref.h"
#include "hmp_regs.h"
#include "signals.h"

namespace sim {

std::map<std::string, Scenario>& extra_scenarios() {
  static std::map<std::string, Scenario> table;
  return table;
}

ScenarioRegistration::ScenarioRegistration(const std::string& name, Scenario scenario) {
  extra_scenarios()[name] = std::move(scenario);
}

namespace {

constexpr int64_t kSettleCycles = 20000;
constexpr int64_t kMeasureSamples = 120000;
constexpr uint64_t kMeasureDelay = 4096;
constexpr double kTargetImprovementDb = 15.0;
constexpr double kDoubleMarginDb = 2.0;

std::vector<hmp::Iq> round_output(const std::vector<std::complex<double>>& values) {
  std::vector<hmp::Iq> out;
  out.reserve(values.size());
  for (const auto& value : values) {
    hmp::Iq sample;
    sample.i = static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, std::floor(value.real() + 0.5))));
    sample.q = static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, std::floor(value.imag() + 0.5))));
    out.push_back(sample);
  }
  return out;
}

void analyze_adaptation(Context& context, Adapt& adapt, const Expected& expected, uint32_t mu) {
  const Options& options = context.options;
  const hmp::Params& params = context.params;
  Bench& bench = context.bench;
  Firmware& firmware = context.firmware;
  const AdaptSetup& setup = adapt.setup();

  uint64_t last_swap = 0;
  for (const auto& change : firmware.act_changes) {
    if (change.sequencer && change.swap_ts_read) last_swap = change.swap_ts;
  }
  uint64_t first = (std::max<uint64_t>(last_swap, 5 * adapt.first_composite()) + kMeasureDelay) & ~1ull;
  uint64_t end = std::min<uint64_t>(first + kMeasureSamples, 5 * adapt.last_composite());
  const std::vector<hmp::Iq>& x = expected.chain.cfr2;
  end = std::min<uint64_t>(end, std::min<uint64_t>(x.size(), bench.dac.samples.size()));
  if (!checks().expect(end > first + 100000, "analysis",
                       format("only %lld samples after the last swap at %llu to measure", static_cast<long long>(end - first),
                              static_cast<unsigned long long>(last_swap)))) {
    return;
  }

  std::string directory = run_directory(options);

  // the same PA and drive for all three; a PA step before the stretch is in the schedule
  hmp::PaModel pa = adapt.pa();
  std::vector<hmp::Iq> stage2 = slice(x, first, end);
  std::vector<hmp::Iq> adapted = round_output(pa.run(slice(bench.dac.samples, first, end), setup.backoff_db, first));
  std::vector<hmp::Iq> bypass =
      round_output(pa.run(hmp::dpd_dac(hmp::dpd_actuate(params, hmp::identity_coefficients(params), stage2),
                                       setup.gain_out),
                          setup.backoff_db, first));

  // double-precision model adapted on its own captures at the chip's capture positions
  hmp::AdaptRefConfig config;
  config.params = params;
  config.lambda = static_cast<int>(firmware.read(HMP_SOLVE_CTRL) & 0x1Fu);
  config.mu = mu / 32768.0;
  config.gain_out = setup.gain_out;
  config.backoff_db = setup.backoff_db;
  config.noise_rms = setup.obs.noise_rms / std::abs(setup.obs.gain);
  config.seed = options.seed * 101 + 7;
  std::vector<uint64_t> starts(adapt.capture_stamps().begin(), adapt.capture_stamps().end());
  checks().expect(static_cast<int>(starts.size()) == options.adapt, "analysis",
                  format("%zu capture positions for %d iterations", starts.size(), options.adapt));
  hmp::AdaptRefResult reference =
      hmp::adapt_reference(config, pa, x, starts, hmp::identity_coefficients(params));
  std::vector<hmp::Iq> ideal = reference.coefficients.empty()
                                   ? bypass
                                   : hmp::reference_pa_output(params, pa, reference.coefficients.back(), x, first, end,
                                                              setup.gain_out, setup.backoff_db, reference.hold.back());
  std::string residuals;
  for (double value : reference.fit_error_db) residuals += format(" %.1f", value);
  std::string peaks;
  for (size_t index = 0; index < reference.hold.size(); ++index) {
    peaks += format(" %.0f/%.0f", reference.capture_peak[index], reference.hold[index]);
  }
  checks().note(format("double-precision model: %zu iterations at MU %.4f, LAMBDA %d, postinverse residual%s dB, "
                       "capture peak R and hold point H%s",
                       reference.coefficients.size(), config.mu, config.lambda, residuals.c_str(), peaks.c_str()));

  // design review R1: with G_out below one the loop converges to the same linearization as at unity
  std::vector<hmp::Iq> unity;
  bool with_unity = setup.gain_out != hmp::kUnityGain && !starts.empty();
  if (with_unity) {
    hmp::PaModel unity_pa = pa;
    unity_pa.set_reference_rms(adapt.drive_rms() * hmp::kUnityGain / setup.gain_out);
    hmp::AdaptRefConfig unity_config = config;
    unity_config.gain_out = hmp::kUnityGain;
    hmp::AdaptRefResult unity_result =
        hmp::adapt_reference(unity_config, unity_pa, x, starts, hmp::identity_coefficients(params));
    unity = hmp::reference_pa_output(params, unity_pa, unity_result.coefficients.back(), x, first, end,
                                     hmp::kUnityGain, setup.backoff_db, unity_result.hold.back());
  }

  std::string rate = " --rate 153600000" + adapt.carrier_text();
  bool ok = write_iq16(directory + "/interp.iq16", slice(bench.interp.samples, first, end));
  ok &= write_iq16(directory + "/cfr2.iq16", stage2);
  ok &= write_iq16(directory + "/dac.iq16", slice(bench.dac.samples, first, end));
  ok &= write_iq16(directory + "/pa.iq16", adapted);
  ok &= write_iq16(directory + "/pa_bypass.iq16", bypass);
  ok &= write_iq16(directory + "/pa_double.iq16", ideal);
  if (with_unity) ok &= write_iq16(directory + "/pa_double_unity.iq16", unity);
  if (!checks().expect(ok, "dump", "could not write the sample files into " + directory)) return;
  checks().note(format("sample files: %s (samples %llu to %llu, after the last swap at %llu)", directory.c_str(),
                       static_cast<unsigned long long>(first), static_cast<unsigned long long>(end),
                       static_cast<unsigned long long>(last_swap)));

  std::string reference_file = " --ref " + directory + "/interp.iq16";
  std::map<std::string, double> cfr_values, dac_values, pa_values, bypass_values, double_values;
  bool cfr = analyze("cfr2", "--in " + directory + "/cfr2.iq16" + reference_file + rate, cfr_values);
  analyze("dac", "--in " + directory + "/dac.iq16" + reference_file + rate, dac_values);
  bool chip = analyze("pa", "--in " + directory + "/pa.iq16" + reference_file + rate, pa_values);
  bool none = analyze("pa without predistortion", "--in " + directory + "/pa_bypass.iq16" + reference_file + rate,
                      bypass_values);
  bool model = analyze("pa with the double-precision model",
                       "--in " + directory + "/pa_double.iq16" + reference_file + rate, double_values);

  double with_dpd = chip ? pa_values["aclr_db"] : NAN;
  double without = none ? bypass_values["aclr_db"] : NAN;
  double ideal_aclr = model ? double_values["aclr_db"] : NAN;
  checks().note(format("ACLR at the PA output: %.2f dBc adapted, %.2f dBc without predistortion, improvement %.2f dB, "
                       "%.2f dBc with the double-precision model",
                       with_dpd, without, without - with_dpd, ideal_aclr));
  checks().expect(chip && model && std::fabs(with_dpd - ideal_aclr) <= kDoubleMarginDb, "aclr_double",
                  format("adapted ACLR %.2f dBc is not within %.1f dB of the double-precision model's %.2f dBc",
                         with_dpd, kDoubleMarginDb, ideal_aclr));

  if (with_unity) {
    std::map<std::string, double> unity_values;
    bool measured = analyze("pa with the double-precision model at unity G_out",
                            "--in " + directory + "/pa_double_unity.iq16" + reference_file + rate, unity_values);
    double unity_aclr = measured ? unity_values["aclr_db"] : NAN;
    checks().expect(chip && measured && std::fabs(with_dpd - unity_aclr) <= kDoubleMarginDb, "aclr_gout",
                    format("adapted ACLR %.2f dBc with G_out %.4f is not within %.1f dB of %.2f dBc at unity G_out",
                           with_dpd, setup.gain_out / static_cast<double>(hmp::kUnityGain), kDoubleMarginDb,
                           unity_aclr));
  }

  // the requirement's figure: default PA at 6 dB back-off, one carrier, six iterations
  bool target_case = setup.pa == "default" && std::fabs(setup.backoff_db - 6.0) < 1e-9 && adapt.carriers() == 1 &&
                     options.adapt >= 6 && options.scenario == "one_carrier";
  if (target_case) {
    checks().expect(chip && none && without - with_dpd >= kTargetImprovementDb, "aclr_target",
                    format("ACLR improvement %.2f dB over no predistortion, target %.1f dB", without - with_dpd,
                           kTargetImprovementDb));
  }
  if (options.cfr_papr_set && cfr) {
    double papr = cfr_values["ccdf_papr_db"];
    double evm = cfr_values.count("evm_pct") ? cfr_values["evm_pct"] : 1e9;
    checks().expect(std::fabs(papr - options.cfr_papr_db) <= 0.3, "cfr_target",
                    format("0.01%% PAPR at the stage-2 output %.2f dB, target %.2f dB within 0.3 dB", papr,
                           options.cfr_papr_db));
    checks().expect(evm <= 4.0, "cfr_target", format("EVM at the stage-2 output %.2f%%, limit 4%%", evm));
  }
}

// one carrier, two carriers or a PA step, adapted by --adapt iterations
void adaptation(Context& context) {
  const Options& options = context.options;
  bool step = options.scenario == "pa_step";
  AdaptSetup setup;
  setup.carriers = options.scenario == "two_carrier" ? 2 : 1;
  if (!checks().expect(setup.carriers <= context.params.num_carriers, "options",
                       "two_carrier needs a two-carrier build")) {
    return;
  }
  setup.papr_db = options.cfr_papr_set ? options.cfr_papr_db : 8.0;
  setup.gain_out = options.gain_out;
  setup.pa = options.pa.empty() ? "default" : options.pa;
  setup.backoff_db = options.backoff_db;
  setup.rms_dbfs = options.drive_dbfs;
  setup.dc_shift = options.dc_shift;
  setup.obs.seed = options.seed * 13 + 1;
  if (!checks().expect(!(step && options.adapt_single), "options", "pa_step checks every iteration, drop --adapt-single")) {
    return;
  }

  GoutCompanion companion(options);
  DelayCompanions delayed(options);
  Adapt adapt(context);
  if (!adapt.start(setup)) return;
  adapt.run(kSettleCycles + options.adapt_delay);
  uint32_t mu = options.mu;
  int iterations = options.adapt;

  // the PA steps halfway through the observation capture of the middle iteration
  int step_iteration = std::max(1, iterations / 2);
  auto during = [&]() {
    if (!adapt.wait_phase(HMP_PHASE_CAPTURE, 200000)) return;
    uint64_t sample = context.bench.dac.samples.size() + static_cast<uint64_t>(context.params.capture_len) / 2;
    adapt.pa_step(sample, "strong");
  };

  if (options.adapt_single) {
    adapt.single_run(iterations, mu);
  } else {
    for (int number = 1; number <= iterations; number++) {
      bool passed = adapt.checked_iteration(mu, number, step && number == step_iteration ? during : std::function<void()>());
      if (!passed && adapt.iterations().back().end.timeout) break;
    }
  }

  std::string errors;
  for (const auto& iteration : adapt.iterations()) {
    errors += iteration.coef_checked ? format(" %.1f", iteration.coef_error_db) : std::string(" -");
  }
  checks().note("coefficient error per checked iteration:" + errors + " dB");

  adapt.run(kMeasureSamples / 2 + static_cast<int64_t>(kMeasureDelay));
  Expected expected = adapt.finish();
  analyze_adaptation(context, adapt, expected, mu);
  if (companion.requested()) companion.compare(" --rate 153600000" + adapt.carrier_text());
  if (delayed.requested()) delayed.compare(" --rate 153600000" + adapt.carrier_text());
}

void pa_step_without_adapt(Context&) {
  checks().miss("options", "pa_step adapts through a PA step and needs --adapt with the number of iterations");
}

ScenarioRegistration pa_step_registration("pa_step", pa_step_without_adapt);

}  // namespace

Scenario adaptation_scenario(const std::string& name) {
  if (name == "one_carrier" || name == "two_carrier" || name == "pa_step") return adaptation;
  return {};
}

}  // namespace sim
