#include "hmp_adapt_ref.h"

#include <Eigen/Dense>
#include <algorithm>
#include <climits>
#include <cmath>
#include <random>
#include <stdexcept>

namespace hmp {

namespace {

constexpr int kOrders = 4;
constexpr size_t kLead = 64;

std::vector<std::complex<double>> to_complex(const std::vector<Iq>& x, size_t first, size_t end) {
  std::vector<std::complex<double>> out;
  out.reserve(end - first);
  for (size_t n = first; n < end; ++n) out.emplace_back(x[n].i, x[n].q);
  return out;
}

Iq round_lsb(std::complex<double> value) {
  Iq sample;
  sample.i = static_cast<int32_t>(std::clamp(std::floor(value.real() + 0.5), -32768.0, 32767.0));
  sample.q = static_cast<int32_t>(std::clamp(std::floor(value.imag() + 0.5), -32768.0, 32767.0));
  return sample;
}

// coefficient format, 32 bits with 24 fractional bits
constexpr double kCoefScale = 16777216.0;
constexpr double kCoefLow = static_cast<double>(INT32_MIN);
constexpr double kCoefHigh = static_cast<double>(INT32_MAX);

bool fits32(int64_t value) { return value >= INT32_MIN && value <= INT32_MAX; }

}  // namespace

int64_t lut_hold_point(int64_t peak, int hold_eighths) {
  return peak + ((peak * hold_eighths) >> 3);
}

LutBuildResult lut_build(const Params& params, const std::vector<FixedCoef>& coefficients, uint32_t gain_bound,
                         int64_t peak, int hold_eighths) {
  const int depth = params.mem_depth;
  int shift = 15;
  while ((1 << (15 - shift)) < params.lut_entries) --shift;
  if (coefficients.size() < static_cast<size_t>(8 * depth)) throw std::invalid_argument("lut_build: too few coefficients");
  const int64_t hold = peak >= 0 ? lut_hold_point(peak, hold_eighths) : -1;
  LutBuildResult build;
  build.bank.assign(static_cast<size_t>(2 * depth), std::vector<Iq>(static_cast<size_t>(params.lut_entries)));
  for (int entry = 0; entry < params.lut_entries; ++entry) {
    const int64_t grid = static_cast<int64_t>(entry) << shift;
    const int64_t x = hold >= 0 ? std::min(grid, hold) : grid;
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (int branch = 0; branch < 2 * depth; ++branch) {
      const FixedCoef* c = &coefficients[static_cast<size_t>(kOrders * branch)];
      int64_t a_i = c[3].i;
      int64_t a_q = c[3].q;
      for (int order = 2; order >= 0; --order) {
        a_i = c[order].i + ((a_i * x) >> 15);
        a_q = c[order].q + ((a_q * x) >> 15);
      }
      if (branch >= depth) {
        a_i = (a_i * x) >> 15;
        a_q = (a_q * x) >> 15;
      }
      const int64_t e_i = round_shift(a_i, 24 - kLutFrac);
      const int64_t e_q = round_shift(a_q, 24 - kLutFrac);
      build.overflow |= e_i < kLutMin || e_i > kLutMax || e_q < kLutMin || e_q > kLutMax;
      Iq& out = build.bank[static_cast<size_t>(branch)][static_cast<size_t>(entry)];
      out.i = lut_component(static_cast<uint32_t>(e_i));
      out.q = lut_component(static_cast<uint32_t>(e_q));
      sum_i += e_i;
      sum_q += e_q;
    }
    const int64_t bound = gain_bound;
    build.over_bound |= 16 * (sum_i * sum_i + sum_q * sum_q) > bound * bound;
  }
  return build;
}

std::vector<FixedCoef> damped_update(const std::vector<FixedCoef>& cur, const std::vector<FixedCoef>& ls, uint32_t mu) {
  std::vector<FixedCoef> out(std::min(cur.size(), ls.size()));
  for (size_t index = 0; index < out.size(); ++index) {
    const int64_t step_i = ((static_cast<int64_t>(ls[index].i) - cur[index].i) * static_cast<int64_t>(mu)) >> 15;
    const int64_t step_q = ((static_cast<int64_t>(ls[index].q) - cur[index].q) * static_cast<int64_t>(mu)) >> 15;
    const int64_t value_i = cur[index].i + step_i;
    const int64_t value_q = cur[index].q + step_q;
    if (!fits32(value_i) || !fits32(value_q)) return {};
    out[index].i = static_cast<int32_t>(value_i);
    out[index].q = static_cast<int32_t>(value_q);
  }
  return out;
}

DpdCoefficients regularized_fit(const Params& params, const std::vector<std::complex<double>>& y,
                                const std::vector<std::complex<double>>& v, size_t first_row, size_t last_row,
                                int lambda, double* residual_db) {
  const int depth = params.mem_depth;
  const int columns = 2 * depth * kOrders;
  if (y.size() != v.size() || last_row >= y.size() || first_row < static_cast<size_t>(depth) ||
      last_row < first_row + static_cast<size_t>(columns)) {
    throw std::invalid_argument("regularized_fit: rows out of range");
  }

  std::vector<double> r(y.size());
  for (size_t n = 0; n < y.size(); ++n) r[n] = std::abs(y[n]) / 32768.0;

  const Eigen::Index rows = static_cast<Eigen::Index>(last_row - first_row + 1);
  Eigen::MatrixXcd basis(rows, columns);
  Eigen::VectorXcd target(rows);
  for (Eigen::Index row = 0; row < rows; ++row) {
    const size_t n = first_row + static_cast<size_t>(row);
    for (int m = 0; m < depth; ++m) {
      double power = 1.0;
      for (int order = 0; order < kOrders; ++order) {
        basis(row, kOrders * m + order) = y[n - static_cast<size_t>(m)] * power;
        power *= r[n - static_cast<size_t>(m)];
      }
    }
    for (int j = 0; j < depth; ++j) {
      double power = r[n - static_cast<size_t>(j) - 1];
      for (int order = 0; order < kOrders; ++order) {
        basis(row, kOrders * (depth + j) + order) = y[n] * power;
        power *= r[n - static_cast<size_t>(j) - 1];
      }
    }
    target(row) = v[n];
  }

  // the loading is relative to each diagonal, so on unit-norm columns it is 2^-lambda on every one
  Eigen::VectorXd norms = basis.colwise().norm().transpose();
  for (int column = 0; column < columns; ++column) {
    if (norms(column) <= 0.0) throw std::runtime_error("regularized_fit: a basis column is zero");
    basis.col(column) /= norms(column);
  }
  Eigen::MatrixXcd gram = basis.adjoint() * basis;
  gram.diagonal().array() += std::ldexp(1.0, -lambda);
  const Eigen::VectorXcd solution = gram.ldlt().solve(basis.adjoint() * target);

  DpdCoefficients coefficients(static_cast<size_t>(columns));
  for (int column = 0; column < columns; ++column) {
    coefficients[static_cast<size_t>(column)] = solution(column) / norms(column);
  }
  if (residual_db != nullptr) {
    const Eigen::VectorXcd error = basis * solution - target;
    *residual_db = 10.0 * std::log10(std::max(error.squaredNorm(), 1e-300) / target.squaredNorm());
  }
  return coefficients;
}

AdaptRefResult adapt_reference(const AdaptRefConfig& config, const PaModel& pa, const std::vector<Iq>& x,
                               const std::vector<uint64_t>& capture_starts, const DpdCoefficients& initial) {
  const Params& params = config.params;
  const size_t length = static_cast<size_t>(params.capture_len);
  std::mt19937_64 generator(config.seed);
  std::normal_distribution<double> noise(0.0, 1.0);
  AdaptRefResult result;
  DpdCoefficients current = initial;
  double hold = INFINITY;

  for (uint64_t start : capture_starts) {
    if (start + length > x.size()) throw std::invalid_argument("adapt_reference: capture beyond the stream");
    const size_t first = start >= kLead ? static_cast<size_t>(start) - kLead : 0;
    const size_t end = static_cast<size_t>(start) + length;
    const std::vector<std::complex<double>> v = dpd_actuate(params, current, to_complex(x, first, end), hold);
    std::vector<std::complex<double>> y = pa.run(dpd_dac(v, config.gain_out), config.backoff_db, first);
    for (auto& sample : y) {
      if (config.noise_rms > 0.0) {
        sample += std::complex<double>(noise(generator), noise(generator)) * config.noise_rms;
      }
    }

    const size_t capture = static_cast<size_t>(start) - first;
    std::complex<double> cross;
    double power = 0.0;
    for (size_t n = capture; n < y.size(); ++n) {
      cross += v[n] * std::conj(y[n]);
      power += std::norm(y[n]);
    }
    if (power <= 0.0) throw std::runtime_error("adapt_reference: silent capture");
    const std::complex<double> gain = cross / power;
    for (auto& sample : y) sample *= gain;

    double residual = 0.0;
    const size_t first_row = std::max(capture, static_cast<size_t>(params.mem_depth));
    const DpdCoefficients solved = regularized_fit(params, y, v, first_row, y.size() - 1, config.lambda, &residual);
    DpdCoefficients updated = current;
    for (size_t index = 0; index < current.size(); ++index) {
      updated[index] += config.mu * (solved[index] - current[index]);
    }

    // COEF_RANGE keeps c_cur
    bool outside = false;
    for (const DpdCoefficients* vector : {&solved, static_cast<const DpdCoefficients*>(&updated)}) {
      for (const auto& value : *vector) {
        for (double part : {value.real(), value.imag()}) {
          outside |= part * kCoefScale < kCoefLow - 0.5 || part * kCoefScale >= kCoefHigh + 0.5;
        }
      }
    }
    if (!outside) current = updated;
    result.coef_range.push_back(outside);

    // hold point from this capture's own peak
    double peak = 0.0;
    for (size_t n = first_row; n < y.size(); ++n) peak = std::max(peak, std::abs(y[n]));
    if (!outside && config.hold_eighths >= 0) hold = (1.0 + config.hold_eighths / 8.0) * peak;
    result.coefficients.push_back(current);
    result.capture_peak.push_back(peak);
    result.hold.push_back(hold);
    result.fit_error_db.push_back(residual);
  }
  return result;
}

std::vector<Iq> reference_pa_output(const Params& params, const PaModel& pa, const DpdCoefficients& coefficients,
                                    const std::vector<Iq>& x, uint64_t first, uint64_t end, int32_t gain_out,
                                    double backoff_db, double peak) {
  end = std::min<uint64_t>(end, x.size());
  const size_t lead_first = first >= kLead ? static_cast<size_t>(first) - kLead : 0;
  const std::vector<std::complex<double>> v =
      dpd_actuate(params, coefficients, to_complex(x, lead_first, static_cast<size_t>(end)), peak);
  const std::vector<std::complex<double>> y = pa.run(dpd_dac(v, gain_out), backoff_db, lead_first);
  std::vector<Iq> out;
  out.reserve(static_cast<size_t>(end - first));
  for (size_t n = static_cast<size_t>(first) - lead_first; n < y.size(); ++n) out.push_back(round_lsb(y[n]));
  return out;
}

}  // namespace hmp
