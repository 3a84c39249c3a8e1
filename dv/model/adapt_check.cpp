#include <Eigen/Dense>
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>

#include "hmp_adapt_ref.h"
#include "hmp_align_ref.h"
#include "hmp_basis_ref.h"
#include "hmp_pa.h"

namespace {

int failures = 0;

void expect(bool ok, const std::string& text) {
  if (!ok) {
    std::printf("FAIL %s\n", text.c_str());
    ++failures;
  }
}

std::vector<hmp::Iq> drive(size_t length, double rms, uint64_t seed) {
  std::mt19937_64 random(seed);
  std::normal_distribution<double> normal(0.0, rms / std::sqrt(2.0));
  std::vector<hmp::Iq> out(length);
  for (auto& sample : out) {
    sample.i = static_cast<int32_t>(std::clamp(std::nearbyint(normal(random)), -32767.0, 32767.0));
    sample.q = static_cast<int32_t>(std::clamp(std::nearbyint(normal(random)), -32767.0, 32767.0));
  }
  return out;
}

// the streaming PA and observation equal the whole-vector models
void streams() {
  const std::vector<hmp::Iq> dac = drive(6000, 6000.0, 3);
  hmp::PaModel pa("default");
  pa.set_reference_rms(6000.0);
  pa.change_at(3000, "strong");
  const std::vector<std::complex<double>> whole = pa.run(dac, 6.0);
  hmp::PaModel::State state;
  size_t differ = 0;
  std::vector<std::complex<double>> streamed;
  for (const auto& sample : dac) streamed.push_back(pa.step(state, sample, 6.0));
  for (size_t n = 0; n < dac.size(); ++n) differ += streamed[n] != whole[n];
  expect(differ == 0, "PaModel::step differs from PaModel::run in " + std::to_string(differ) + " samples");

  const std::vector<hmp::Iq> tail(dac.begin() + 2000, dac.end());
  const std::vector<std::complex<double>> offset = pa.run(tail, 6.0, 2000);
  differ = 0;
  for (size_t n = 3; n < tail.size(); ++n) differ += std::abs(offset[n] - whole[n + 2000]) > 1e-9;
  expect(differ == 0, "PaModel::run from sample 2000 misses the schedule in " + std::to_string(differ) + " samples");

  hmp::ObsConfig config;
  config.delay = 41;
  config.fraction = 0.62;
  config.noise_rms = 1.5;
  config.seed = 9;
  const auto batch = hmp::ObsModel(config).run(whole);
  hmp::ObsStream stream(config);
  differ = 0;
  for (size_t n = 0; n < whole.size(); ++n) {
    const std::array<int32_t, 2> sample = stream.step(whole[n]);
    differ += sample != batch[n];
  }
  expect(differ == 0, "ObsStream differs from ObsModel in " + std::to_string(differ) + " samples");

  bool refused = false;
  try {
    config.delay = 14;
    hmp::ObsStream short_delay(config);
  } catch (const std::invalid_argument&) {
    refused = true;
  }
  expect(refused, "ObsStream accepted a delay below the interpolation taps");
}

double polynomial(const std::vector<hmp::FixedCoef>& c, int branch, int depth, double r, bool imaginary) {
  double value = 0.0;
  const int first = branch < depth ? 0 : 1;
  for (int order = 0; order < 4; ++order) {
    const hmp::FixedCoef& coefficient = c[static_cast<size_t>(4 * branch + order)];
    value += (imaginary ? coefficient.q : coefficient.i) / 16777216.0 * std::pow(r, order + first);
  }
  return value;
}

// Horner on integers stays within one LSB of the exact polynomial, and the checks trip where they should
void lut_builds() {
  for (int entries : {16, 32, 64}) {
    hmp::Params params;
    params.mem_depth = entries == 16 ? 2 : 4;
    params.lut_entries = entries;
    const int depth = params.mem_depth;
    std::vector<hmp::FixedCoef> identity(static_cast<size_t>(8 * depth));
    identity[0].i = 1 << 24;
    hmp::LutBuildResult build = hmp::lut_build(params, identity, 0x8000);
    bool exact = !build.overflow && !build.over_bound;
    for (int branch = 0; branch < 2 * depth; ++branch) {
      for (const auto& entry : build.bank[static_cast<size_t>(branch)]) {
        exact &= entry.i == (branch == 0 ? hmp::kLutUnity : 0) && entry.q == 0;
      }
    }
    expect(exact, "identity coefficients do not build the identity LUT for " + std::to_string(entries) + " entries");

    std::mt19937_64 random(static_cast<uint64_t>(entries));
    std::uniform_int_distribution<int32_t> spread(-(1 << 22), 1 << 22);
    std::vector<hmp::FixedCoef> c(static_cast<size_t>(8 * depth));
    for (auto& coefficient : c) coefficient = {spread(random), spread(random)};
    c[0].i += 1 << 24;
    build = hmp::lut_build(params, c, 0x3FFFF);
    const double step = std::ldexp(1.0, 15 - static_cast<int>(std::log2(entries))) / 32768.0;
    int far = 0;
    for (int branch = 0; branch < 2 * depth; ++branch) {
      for (int entry = 0; entry < entries; ++entry) {
        const hmp::Iq& value = build.bank[static_cast<size_t>(branch)][static_cast<size_t>(entry)];
        const double wanted_i = polynomial(c, branch, depth, entry * step, false) * hmp::kLutUnity;
        const double wanted_q = polynomial(c, branch, depth, entry * step, true) * hmp::kLutUnity;
        far += std::fabs(value.i - wanted_i) > 1.0 || std::fabs(value.q - wanted_q) > 1.0;
      }
    }
    expect(far == 0, std::to_string(far) + " entries more than one LSB from the polynomial");

    // an adaptation build keeps the grid points up to H = R + floor(R m) and holds the value at H above it
    const int64_t grid_step = int64_t{1} << (15 - static_cast<int>(std::log2(entries)));
    const int64_t on_grid = (16 * grid_step + 4) / 5;
    for (const int64_t peak : {int64_t{0}, grid_step * 3 + 17, on_grid, grid_step * (entries / 2), int64_t{46340}}) {
      for (const int eighths : {1, 2, 3, 4, 6, 8}) {
        const hmp::LutBuildResult held = hmp::lut_build(params, c, 0x3FFFF, peak, eighths);
        const int64_t hold = peak + peak * eighths / 8;
        int wrong = 0;
        for (int branch = 0; branch < 2 * depth; ++branch) {
          const hmp::Iq at_hold = [&] {
            int64_t a_i = c[static_cast<size_t>(4 * branch + 3)].i;
            int64_t a_q = c[static_cast<size_t>(4 * branch + 3)].q;
            for (int order = 2; order >= 0; --order) {
              a_i = c[static_cast<size_t>(4 * branch + order)].i + ((a_i * hold) >> 15);
              a_q = c[static_cast<size_t>(4 * branch + order)].q + ((a_q * hold) >> 15);
            }
            if (branch >= depth) {
              a_i = (a_i * hold) >> 15;
              a_q = (a_q * hold) >> 15;
            }
            return hmp::Iq{static_cast<int32_t>(std::floor(a_i / 4096.0 + 0.5)),
                           static_cast<int32_t>(std::floor(a_q / 4096.0 + 0.5))};
          }();
          for (int entry = 0; entry < entries; ++entry) {
            const hmp::Iq& seen = held.bank[static_cast<size_t>(branch)][static_cast<size_t>(entry)];
            const hmp::Iq& free = build.bank[static_cast<size_t>(branch)][static_cast<size_t>(entry)];
            wrong += entry * grid_step <= hold ? seen != free : seen != at_hold;
          }
        }
        expect(wrong == 0, std::to_string(wrong) + " entries of a build held at R " + std::to_string(peak) + " with m " +
                               std::to_string(eighths) + "/8 differ from the free build up to H " +
                               std::to_string(hold) + " or from the value at H");
      }
    }
  }

  // hold points of the default margin of 2/8, the last one on a grid point of the 32-entry build
  expect(hmp::lut_hold_point(8000) == 10000 && hmp::lut_hold_point(46340) == 57925 && hmp::lut_hold_point(7) == 8 &&
             hmp::lut_hold_point(3277) == 4096 && hmp::lut_hold_point(0) == 0,
         "the hold point is not R + ((2 R) >> 3)");
  expect(hmp::lut_hold_point(1000, 3) == 1375 && hmp::lut_hold_point(1001, 8) == 2002 && hmp::lut_hold_point(9, 6) == 15,
         "the hold point does not follow the margin in eighths");

  // the double-precision predistorter held at R: branch polynomials at min(r, R), basis samples unchanged
  {
    hmp::Params params;
    params.mem_depth = 2;
    hmp::DpdCoefficients c(16);
    c[0] = {1.0, 0.1};
    c[1] = {0.4, -0.2};
    c[6] = {-0.3, 0.05};
    c[9] = {0.2, 0.3};
    c[15] = {-0.1, 0.0};
    const std::vector<hmp::Iq> x = drive(3000, 9000.0, 5);
    const double peak = 12000.0;
    const std::vector<std::complex<double>> held = hmp::dpd_actuate(params, c, x, peak);
    double worst = 0.0;
    for (size_t n = 2; n < x.size(); ++n) {
      std::complex<double> sum;
      for (int branch = 0; branch < 4; ++branch) {
        const size_t lag = branch < 2 ? static_cast<size_t>(branch) : static_cast<size_t>(branch - 2) + 1;
        const std::complex<double> sample(x[branch < 2 ? n - lag : n].i, x[branch < 2 ? n - lag : n].q);
        const std::complex<double> past(x[n - lag].i, x[n - lag].q);
        const double r = std::min(std::abs(past), peak) / 32768.0;
        for (int order = 0; order < 4; ++order) {
          sum += c[static_cast<size_t>(4 * branch + order)] * sample * std::pow(r, order + (branch < 2 ? 0 : 1));
        }
      }
      worst = std::max(worst, std::abs(sum - held[n]));
    }
    expect(worst < 1e-6, "dpd_actuate held at R differs from the polynomials at min(r, R) by " + std::to_string(worst));
  }

  // a polynomial that overflows only above R builds in a run and overflows in a BUILD
  {
    hmp::Params params;
    std::vector<hmp::FixedCoef> rising(32);
    rising[0].i = 1 << 24;
    rising[1].i = 3 << 24;
    expect(hmp::lut_build(params, rising, 0x3FFFF).overflow, "a gain of 3.9 at the top of the grid does not overflow");
    const hmp::LutBuildResult held = hmp::lut_build(params, rising, 0x3FFFF, 8000, 2);
    const int64_t at_hold = (((int64_t{3} << 24) * 10000 >> 15) + (int64_t{1} << 24) + 2048) >> 12;
    expect(!held.overflow && held.bank[0][31].i == at_hold && held.bank[0][10].i == at_hold &&
               held.bank[0][9].i < at_hold,
           "a build held at R 8000 overflows or does not hold the value at H 10000 above the grid point 9216");
    const hmp::LutBuildResult wrapped = hmp::lut_build(params, rising, 0x3FFFF);
    const int64_t top = (((int64_t{3} << 24) * 31744 >> 15) + (int64_t{1} << 24) + 2048) >> 12;
    expect(wrapped.bank[0][31].i == hmp::lut_component(static_cast<uint32_t>(top)),
           "an overflowed entry is not written as its low 14 bits");
  }

  hmp::Params params;
  std::vector<hmp::FixedCoef> c(32);
  c[0].i = 5 << 23;
  expect(hmp::lut_build(params, c, 0x3FFFF).overflow, "an entry of 2.5 does not overflow the LUT format");
  c[0].i = 1 << 24;
  c[4].i = 1 << 24;
  hmp::LutBuildResult build = hmp::lut_build(params, c, 0x8000);
  expect(!build.overflow && !build.over_bound, "a static gain of exactly GAIN_BOUND is refused");
  c[4].i += 1 << 18;
  expect(hmp::lut_build(params, c, 0x8000).over_bound, "a static gain above GAIN_BOUND passes");
  c[4].i = (1 << 24) + (1 << 11) - 1;
  expect(!hmp::lut_build(params, c, 0x8000).over_bound, "a gain that rounds to GAIN_BOUND is refused");
  c[4].i += 1;
  expect(hmp::lut_build(params, c, 0x8000).over_bound, "a gain one entry LSB above GAIN_BOUND passes");
  c[0].i = 1 << 24;
  c[4].i = 0;
  expect(!hmp::lut_build(params, c, 0x4000).over_bound, "the identity is refused at a bound of one");
  expect(hmp::lut_build(params, c, 0x3FFF).over_bound, "the identity passes a bound just below one");
}

void updates() {
  using hmp::FixedCoef;
  const std::vector<FixedCoef> cur = {{0, 5}, {100, -100}, {INT32_MAX - 1, INT32_MAX}, {0, 0}};
  const std::vector<FixedCoef> ls = {{-3, 8}, {-100, 101}, {INT32_MAX, INT32_MIN}, {1, -1}};
  expect(hmp::damped_update(cur, ls, 32768) == ls, "MU 1.0 does not give c_ls");
  expect(hmp::damped_update(cur, ls, 0) == cur, "MU 0 does not keep c_cur");
  const std::vector<FixedCoef> half = hmp::damped_update(cur, ls, 16384);
  expect(half[0] == FixedCoef{-2, 6} && half[1] == FixedCoef{0, 0} && half[3] == FixedCoef{0, -1},
         "MU 0.5 does not shift arithmetically");
  expect(hmp::damped_update(cur, ls, 65535).empty(), "an update from INT32_MAX to past INT32_MIN fits the format");

  // range edges of the exact update, with the arithmetic shift rounding down
  struct Edge {
    int32_t cur, ls;
    uint32_t mu;
    bool fits;
  };
  const Edge edges[] = {
      {INT32_MAX - 1, INT32_MAX, 65535, true},   {INT32_MAX - 2, INT32_MAX, 65535, false},
      {INT32_MIN + 1, INT32_MIN, 32768, true},   {INT32_MIN + 1, INT32_MIN, 32769, false},
      {INT32_MIN + 1, INT32_MIN, 65535, false},  {-2113994241, 1 << 24, 65535, true},
      {-2113994242, 1 << 24, 65535, false},      {INT32_MIN, INT32_MAX, 32768, true},
  };
  for (const Edge& edge : edges) {
    const std::vector<FixedCoef> out = hmp::damped_update({{0, edge.cur}}, {{0, edge.ls}}, edge.mu);
    expect(out.empty() != edge.fits, "update from " + std::to_string(edge.cur) + " to " + std::to_string(edge.ls) +
                                         " at MU " + std::to_string(edge.mu) + (edge.fits ? " refused" : " fits"));
  }
}

// the regularized fit finds the coefficients of a noise-free reference, and its loading is relative
void fits() {
  hmp::Params params;
  params.mem_depth = 2;
  std::mt19937_64 random(5);
  std::normal_distribution<double> normal(0.0, 5000.0);
  std::vector<std::complex<double>> y(3000);
  for (auto& sample : y) sample = {normal(random), normal(random)};
  hmp::DpdCoefficients truth(16);
  truth[0] = {1.01, -0.02};
  truth[1] = {0.1, 0.05};
  truth[8] = {-0.04, 0.03};
  const std::vector<std::complex<double>> v = hmp::dpd_actuate(params, truth, y);
  const hmp::DpdCoefficients found = hmp::regularized_fit(params, y, v, 2, y.size() - 1, 40);
  double error = 0.0;
  double power = 0.0;
  for (size_t index = 0; index < truth.size(); ++index) {
    error += std::norm(found[index] - truth[index]);
    power += std::norm(truth[index]);
  }
  expect(10.0 * std::log10(error / power) < -80.0, "regularized_fit misses a noise-free fit");

  // loaded normal equations written out without column scaling
  const int lambda = 6;
  const hmp::DpdCoefficients loaded = hmp::regularized_fit(params, y, v, 2, y.size() - 1, lambda);
  Eigen::MatrixXcd basis(static_cast<Eigen::Index>(y.size() - 2), 16);
  Eigen::VectorXcd target(static_cast<Eigen::Index>(y.size() - 2));
  for (size_t n = 2; n < y.size(); ++n) {
    const Eigen::Index row = static_cast<Eigen::Index>(n - 2);
    for (int column = 0; column < 16; ++column) {
      hmp::DpdCoefficients unit(16);
      unit[static_cast<size_t>(column)] = 1.0;
      std::vector<std::complex<double>> window(y.begin() + static_cast<long>(n) - 2, y.begin() + static_cast<long>(n) + 1);
      basis(row, column) = hmp::dpd_actuate(params, unit, window)[2];
    }
    target(row) = v[n];
  }
  Eigen::MatrixXcd gram = basis.adjoint() * basis;
  const Eigen::VectorXcd diagonal = gram.diagonal();
  gram.diagonal() += diagonal * std::ldexp(1.0, -lambda);
  const Eigen::VectorXcd direct = gram.ldlt().solve(basis.adjoint() * target);
  double drift = 0.0;
  double size = 0.0;
  for (int index = 0; index < 16; ++index) {
    drift += std::norm(direct(index) - loaded[static_cast<size_t>(index)]);
    size += std::norm(direct(index));
  }
  expect(10.0 * std::log10(std::max(drift, 1e-300) / size) < -100.0, "regularized_fit differs from the loaded normal equations");
}

// a delayed, scaled copy of the reference aligns back onto it
void alignment() {
  std::mt19937_64 random(11);
  std::normal_distribution<double> normal(0.0, 6000.0);
  const int length = 2048;
  std::vector<double> smooth_i(length + 16);
  std::vector<double> smooth_q(length + 16);
  for (size_t n = 0; n < smooth_i.size(); ++n) {
    smooth_i[n] = normal(random);
    smooth_q[n] = normal(random);
  }
  std::vector<hmp::Iq> v(length);
  std::vector<hmp::Iq> y(length);
  for (int n = 0; n < length; ++n) {
    // a four-tap average keeps the band well inside the Farrow filter's
    double i = 0.0;
    double q = 0.0;
    for (int k = 0; k < 4; ++k) {
      i += smooth_i[static_cast<size_t>(n + 8 + k)] / 4.0;
      q += smooth_q[static_cast<size_t>(n + 8 + k)] / 4.0;
    }
    v[static_cast<size_t>(n)] = {static_cast<int32_t>(std::nearbyint(i)), static_cast<int32_t>(std::nearbyint(q))};
  }
  for (int n = 0; n < length; ++n) {
    const hmp::Iq source = n >= 5 ? v[static_cast<size_t>(n - 5)] : hmp::Iq{};
    y[static_cast<size_t>(n)] = {source.i / 4, source.q / 4};
  }
  const hmp::AlignResult result = hmp::align_capture(v, y);
  expect(!result.range_reject && result.delay == 5 && std::abs(result.delta) < 3000,
         "alignment finds lag " + std::to_string(result.delay) + " and " + std::to_string(result.delta) +
             " for an observation five samples late");
  expect(result.n_first == 0 && result.n_last == length - 10, "alignment range " + std::to_string(result.n_first) +
                                                                   " to " + std::to_string(result.n_last));
  expect(std::abs(result.gain.i - 8192) < 100 && std::abs(result.gain.q) < 100,
         "alignment gain " + std::to_string(result.gain.i) + " " + std::to_string(result.gain.q) + " for a quarter scale");
  double error = 0.0;
  double power = 0.0;
  for (int n = 16; n < length - 16; ++n) {
    const hmp::Iq& a = result.aligned[static_cast<size_t>(n)];
    const hmp::Iq& b = v[static_cast<size_t>(n)];
    error += std::pow(a.i - b.i, 2) + std::pow(a.q - b.q, 2);
    power += std::pow(b.i, 2) + std::pow(b.q, 2);
  }
  expect(10.0 * std::log10(error / power) < -30.0, "the aligned observation misses the reference");

  std::vector<hmp::Iq> late(length);
  for (int n = 59; n < length; ++n) late[static_cast<size_t>(n)] = y[static_cast<size_t>(n - 59)];
  const hmp::AlignResult edge = hmp::align_capture(v, late);
  expect(edge.range_reject && edge.delay == 64, "a lag of 64 samples is not rejected");

  hmp::DcEstimate dc;
  hmp::ObsPair pair;
  pair.valid = true;
  pair.sample = {hmp::Iq{100, -40}, hmp::Iq{100, -40}};
  for (int cycle = 0; cycle < 20000; ++cycle) dc.step(pair, false, true, 8);
  const hmp::Iq removed = dc.remove(hmp::Iq{100, -40});
  expect(removed.i == 0 && removed.q == 0, "the DC estimate does not settle on a constant input");
  hmp::DcEstimate frozen;
  frozen.step(pair, true, true, 8);
  expect(frozen.i() == 0 && frozen.q() == 0, "the DC estimate moves during a capture");
}

}  // namespace

// the double-precision model keeps c_cur and its hold point when a solution leaves the coefficient format, and
// otherwise holds at (1 + m) R of its own capture
void reference_range() {
  hmp::Params params;
  params.mem_depth = 2;
  params.lut_entries = 16;
  params.capture_len = 1024;
  hmp::AdaptRefConfig config;
  config.params = params;
  config.mu = 0.5;
  config.noise_rms = 0.5;
  const hmp::DpdCoefficients identity = hmp::identity_coefficients(params);
  for (double rms : {6000.0, 100.0}) {
    const std::vector<hmp::Iq> x = drive(6000, rms, 5);
    hmp::PaModel pa("default");
    pa.set_reference_rms(rms);
    const hmp::AdaptRefResult result = hmp::adapt_reference(config, pa, x, {1500, 4000}, identity);
    const bool low = rms < 1000.0;
    bool kept = true;
    for (size_t iteration = 0; iteration < result.coefficients.size(); ++iteration) {
      kept &= result.coefficients[iteration] == identity;
      expect(result.coef_range[iteration] == low, "iteration " + std::to_string(iteration) + " at " +
                                                      std::to_string(rms) + " LSB rms " +
                                                      (low ? "not rejected" : "rejected") + " for COEF_RANGE");
      const double peak = result.capture_peak[iteration];
      const double hold = result.hold[iteration];
      expect(low ? std::isinf(hold) : peak > 2.0 * rms && hold == 1.25 * peak,
             "iteration " + std::to_string(iteration) + " at " + std::to_string(rms) + " LSB rms holds at " +
                 std::to_string(hold) + " for a capture peak of " + std::to_string(peak));
    }
    expect(kept == low, std::string("c_cur ") + (low ? "changed after a COEF_RANGE reject" : "never updated"));
  }
}

// scaled basis ranges and word widths of the specification for every peak magnitude of a 16-bit y'
void basis_ranges() {
  constexpr int64_t kLargestPeak = 46340;
  constexpr int64_t kRows = 4096 - 2;
  constexpr int64_t kReferenceMagnitude = 46341;
  const int64_t low = int64_t{1} << 17;
  const int64_t high = int64_t{1} << 19;
  const hmp::BasisScale silent = hmp::basis_scale(0);
  bool silent_ok = true;
  for (int k = 0; k < hmp::kBasisPowers; ++k) silent_ok &= silent.exponent[k] == 15;
  expect(silent_ok, "a silent range does not give E_k = 15");

  int component_misses = 0;
  int magnitude_misses = 0;
  std::string first_magnitude_miss;
  constexpr int kExponents = hmp::kGramRound + 1;
  std::array<int, kExponents> exponent_cases{};
  std::array<int64_t, kExponents> widest_product{};
  std::array<int64_t, kExponents> widest_gram_sum{};
  std::array<int64_t, kExponents> widest_gram{};
  int64_t widest_cross_product = 0;
  int64_t widest_cross_sum = 0;
  int64_t widest_cross = 0;
  for (int64_t peak = 1; peak <= kLargestPeak; ++peak) {
    const hmp::BasisScale scale = hmp::basis_scale(peak);
    const auto rho = hmp::basis_powers(peak, scale.length);

    // the sample with floor(|y|) = R whose larger component is smallest
    int64_t least = static_cast<int64_t>(std::floor(peak / std::sqrt(2.0))) - 1;
    for (;; ++least) {
      const int64_t rest = std::max<int64_t>(0, peak * peak - least * least);
      int64_t other = static_cast<int64_t>(std::ceil(std::sqrt(static_cast<double>(rest))));
      while (other > 0 && (other - 1) * (other - 1) >= rest) --other;
      while (other * other < rest) ++other;
      if (other <= least && least * least + other * other < (peak + 1) * (peak + 1)) break;
    }

    std::array<int64_t, hmp::kBasisPowers> largest{};
    for (int k = 0; k < hmp::kBasisPowers; ++k) {
      auto scaled = [&](int64_t component) {
        return std::min(std::llabs(hmp::basis_component(component, rho[k], scale.shift[k])),
                        std::llabs(hmp::basis_component(-component, rho[k], scale.shift[k])));
      };
      // above the magnitude of every scaled sample, |y| < R + 1 and a rounding of each component
      largest[k] = (((peak + 1) * rho[k]) >> scale.shift[k]) + 2;
      const int64_t unclamped_top = hmp::basis_round(peak * rho[k], scale.shift[k]);
      if (unclamped_top >= high && ++component_misses <= 4) {
        expect(false, "R " + std::to_string(peak) + " power " + std::to_string(k) + ": a component of R scales to " +
                          std::to_string(unclamped_top) + ", which saturates");
      }
      if (scale.clamped[k]) continue;
      const int64_t smallest_top = scaled(least);
      if (smallest_top < low) {
        if (++component_misses <= 4) {
          expect(false, "R " + std::to_string(peak) + " power " + std::to_string(k) + ": largest component " +
                            std::to_string(smallest_top) + " to " + std::to_string(unclamped_top) +
                            ", outside [2^17, 2^19)");
        }
      }
      if (unclamped_top < 2 * low && ++magnitude_misses == 1) {
        first_magnitude_miss = "R " + std::to_string(peak) + " power " + std::to_string(k) + " with the peak at (R, 0) "
                               "gives " + std::to_string(unclamped_top);
      }
    }
    // A component of conj(a) b is at most |a| |b|, reached with a and b on one axis. The rounding is
    // monotonic and never rounds -x to more than round(x) in magnitude, so every row at that bound, all
    // of one sign, gives the largest partial sum of either sign.
    for (int p = 0; p < hmp::kBasisPowers; ++p) {
      const int64_t cross_product = hmp::basis_product(largest[p], 0, kReferenceMagnitude, 0).re;
      const int64_t cross = kRows * cross_product;
      if (cross > widest_cross_sum) {
        widest_cross_product = cross_product;
        widest_cross_sum = cross;
      }
      widest_cross = std::max(widest_cross, hmp::basis_round(cross, hmp::kCrossRound));
      for (int q = 0; q < hmp::kBasisPowers; ++q) {
        const int exponent = hmp::gram_exponent(scale, p, q);
        const int64_t product = hmp::basis_product(largest[p], 0, largest[q], 0).re;
        const int64_t gram = kRows * hmp::basis_round(product, hmp::kGramRound - exponent);
        ++exponent_cases[exponent];
        if (gram > widest_gram_sum[exponent]) {
          widest_product[exponent] = product;
          widest_gram_sum[exponent] = gram;
        }
        widest_gram[exponent] = std::max(widest_gram[exponent], hmp::basis_round(gram, exponent));
      }
    }
  }
  expect(component_misses == 0, std::to_string(component_misses) + " cases of R and power saturate a scaled "
                                "component or put the largest one of an unclamped power outside [2^17, 2^19)");

  // the widest case of each word kind once more through the model's accumulation, both signs
  auto accumulate = [](int64_t product, int term_shift, int word_shift) {
    hmp::BasisWord word;
    for (int64_t row = 0; row < kRows; ++row) word.add({product, -product}, term_shift);
    return !word.out_of_range(word_shift);
  };
  auto width = [](int64_t value) { return std::log2(static_cast<double>(std::max<int64_t>(value, 1))) + 1.0; };
  std::string gram_text;
  for (int exponent = 0; exponent < kExponents; ++exponent) {
    const std::string kind = "a Gram word of exponent " + std::to_string(exponent);
    expect(exponent_cases[exponent] > 0, "no peak magnitude gives " + kind);
    expect(widest_gram_sum[exponent] < hmp::kSumLimit,
           "a partial sum of " + kind + " can reach 2^47 (" + std::to_string(widest_gram_sum[exponent]) + ")");
    expect(widest_gram[exponent] <= hmp::kWordMax, kind + " can exceed 48 bits");
    expect(accumulate(widest_product[exponent], hmp::kGramRound - exponent, exponent),
           "the model flags the widest case of " + kind);
    char line[160];
    std::snprintf(line, sizeof line, "%sexponent %d %.2f and %.2f bits (%d cases)", exponent ? ", " : "", exponent,
                  width(widest_gram_sum[exponent]), width(widest_gram[exponent]), exponent_cases[exponent]);
    gram_text += line;
  }
  expect(widest_cross_sum < hmp::kSumLimit,
         "a cross-vector partial sum can reach 2^47 (" + std::to_string(widest_cross_sum) + ")");
  expect(widest_cross <= hmp::kWordMax, "a cross-vector word can exceed 48 bits");
  expect(accumulate(widest_cross_product, 0, hmp::kCrossRound), "the model flags the widest cross-vector word");
  std::printf("basis ranges: %d cases of R and power outside the component range, widest partial sum and word with "
              "the sign, Gram words at %s, cross-vector words %.2f and %.2f bits, %d cases of R and power with the "
              "largest magnitude below 2^18%s%s\n",
              component_misses, gram_text.c_str(), width(widest_cross_sum), width(widest_cross), magnitude_misses,
              magnitude_misses ? ", first " : "", first_magnitude_miss.c_str());
}

int main() {
  streams();
  lut_builds();
  updates();
  reference_range();
  fits();
  alignment();
  basis_ranges();
  std::printf(failures ? "adapt_check: %d failures\n" : "adapt_check: passed\n", failures);
  return failures ? 1 : 0;
}
