#include "hmp_dpd_ref.h"

#include <Eigen/Dense>
#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace hmp {

namespace {

constexpr int kOrders = 4;
constexpr double kMagnitudeScale = 32768.0;
constexpr double kGainScale = static_cast<double>(kUnityGain);

int lut_shift(const Params& params) {
  int log2_entries = 0;
  while ((1 << log2_entries) < params.lut_entries) {
    ++log2_entries;
  }
  if ((1 << log2_entries) != params.lut_entries) {
    throw std::invalid_argument("LUT_ENTRIES must be a power of two");
  }
  return 15 - log2_entries;
}

std::vector<std::complex<double>> to_complex(const std::vector<Iq>& x) {
  std::vector<std::complex<double>> out(x.size());
  for (size_t n = 0; n < x.size(); ++n) {
    out[n] = std::complex<double>(x[n].i, x[n].q);
  }
  return out;
}

double power(double base, int exponent) {
  double result = 1.0;
  for (int k = 0; k < exponent; ++k) {
    result *= base;
  }
  return result;
}

// basis value of coefficient 4 b + k at sample n, zero before the stream
std::complex<double> basis(const Params& params, const std::vector<std::complex<double>>& x,
                           const std::vector<double>& r, size_t n, int branch, int order) {
  const int depth = params.mem_depth;
  if (branch < depth) {
    if (n < static_cast<size_t>(branch)) {
      return {};
    }
    const size_t tap = n - static_cast<size_t>(branch);
    return x[tap] * power(r[tap], order);
  }
  const size_t lag = static_cast<size_t>(branch - depth) + 1;
  if (n < lag) {
    return {};
  }
  return x[n] * power(r[n - lag], order + 1);
}

std::vector<double> normalized_magnitudes(const std::vector<std::complex<double>>& x) {
  std::vector<double> r(x.size());
  for (size_t n = 0; n < x.size(); ++n) {
    r[n] = std::abs(x[n]) / kMagnitudeScale;
  }
  return r;
}

}  // namespace

DpdCoefficients identity_coefficients(const Params& params) {
  DpdCoefficients coefficients(static_cast<size_t>(2 * params.mem_depth * kOrders));
  coefficients[0] = 1.0;
  return coefficients;
}

std::vector<std::complex<double>> dpd_actuate(const Params& params, const DpdCoefficients& coefficients,
                                              const std::vector<std::complex<double>>& x, double peak) {
  const int branches = 2 * params.mem_depth;
  if (coefficients.size() != static_cast<size_t>(branches * kOrders)) {
    throw std::invalid_argument("dpd_actuate: coefficient count does not match MEM_DEPTH");
  }
  std::vector<double> r = normalized_magnitudes(x);
  const double limit = peak / kMagnitudeScale;
  for (double& value : r) {
    value = std::min(value, limit);
  }
  std::vector<std::complex<double>> v(x.size());
  for (size_t n = 0; n < x.size(); ++n) {
    std::complex<double> sum;
    for (int branch = 0; branch < branches; ++branch) {
      for (int order = 0; order < kOrders; ++order) {
        sum += coefficients[static_cast<size_t>(kOrders * branch + order)] * basis(params, x, r, n, branch, order);
      }
    }
    v[n] = sum;
  }
  return v;
}

std::vector<std::complex<double>> dpd_actuate(const Params& params, const DpdCoefficients& coefficients,
                                              const std::vector<Iq>& x, double peak) {
  return dpd_actuate(params, coefficients, to_complex(x), peak);
}

DpdCoefficients dpd_fit(const Params& params, const std::vector<std::complex<double>>& input,
                        const std::vector<std::complex<double>>& target) {
  const int branches = 2 * params.mem_depth;
  const int columns = branches * kOrders;
  const size_t first = static_cast<size_t>(params.mem_depth);
  if (input.size() != target.size() || input.size() <= first + static_cast<size_t>(columns)) {
    throw std::invalid_argument("dpd_fit: input and target must be equal and long enough");
  }

  const std::vector<double> r = normalized_magnitudes(input);
  const Eigen::Index rows = static_cast<Eigen::Index>(input.size() - first);
  Eigen::MatrixXcd matrix(rows, columns);
  Eigen::VectorXcd rhs(rows);
  for (Eigen::Index row = 0; row < rows; ++row) {
    const size_t n = first + static_cast<size_t>(row);
    for (int branch = 0; branch < branches; ++branch) {
      for (int order = 0; order < kOrders; ++order) {
        matrix(row, kOrders * branch + order) = basis(params, input, r, n, branch, order);
      }
    }
    rhs(row) = target[n];
  }

  // normal equations on unit-norm columns, which keeps the condition number
  // well inside double precision for these four orders
  Eigen::VectorXd norms = matrix.colwise().norm().transpose();
  for (int column = 0; column < columns; ++column) {
    if (norms(column) > 0.0) {
      matrix.col(column) /= norms(column);
    }
  }
  const Eigen::MatrixXcd gram = matrix.adjoint() * matrix;
  const Eigen::VectorXcd cross = matrix.adjoint() * rhs;
  const Eigen::VectorXcd solution = gram.ldlt().solve(cross);

  DpdCoefficients coefficients(static_cast<size_t>(columns));
  for (int column = 0; column < columns; ++column) {
    coefficients[static_cast<size_t>(column)] = norms(column) > 0.0 ? solution(column) / norms(column) : 0.0;
  }
  return coefficients;
}

LutBank dpd_lut(const Params& params, const DpdCoefficients& coefficients, int entry_bits) {
  const double scale = std::ldexp(1.0, entry_bits - 2);
  const double low = -std::ldexp(1.0, entry_bits - 1);
  const double high = -low - 1.0;
  const int branches = 2 * params.mem_depth;
  const double step = static_cast<double>(1 << lut_shift(params)) / kMagnitudeScale;
  LutBank bank(static_cast<size_t>(branches), std::vector<Iq>(static_cast<size_t>(params.lut_entries)));
  for (int branch = 0; branch < branches; ++branch) {
    const int first_power = branch < params.mem_depth ? 0 : 1;
    for (int entry = 0; entry < params.lut_entries; ++entry) {
      const double r = entry * step;
      std::complex<double> value;
      for (int order = 0; order < kOrders; ++order) {
        value += coefficients[static_cast<size_t>(kOrders * branch + order)] * std::pow(r, order + first_power);
      }
      value *= scale;
      Iq& out = bank[static_cast<size_t>(branch)][static_cast<size_t>(entry)];
      out.i = static_cast<int32_t>(std::clamp(std::nearbyint(value.real()), low, high));
      out.q = static_cast<int32_t>(std::clamp(std::nearbyint(value.imag()), low, high));
    }
  }
  return bank;
}

std::vector<Iq> dpd_dac(const std::vector<std::complex<double>>& v, int32_t gain_out) {
  std::vector<Iq> out(v.size());
  const double gain = gain_out / kGainScale;
  for (size_t n = 0; n < v.size(); ++n) {
    const std::complex<double> z = v[n] * gain;
    out[n].i = static_cast<int32_t>(std::clamp(std::nearbyint(z.real()), -32767.0, 32767.0));
    out[n].q = static_cast<int32_t>(std::clamp(std::nearbyint(z.imag()), -32767.0, 32767.0));
  }
  return out;
}

DpdFit fit_dpd(const Params& params, const PaModel& pa, const std::vector<Iq>& x, double backoff_db,
               int32_t gain_out, int iterations) {
  // a longer stream adds little to 32 coefficients and costs memory
  constexpr size_t kFitLength = size_t{1} << 17;
  std::vector<std::complex<double>> input = to_complex(x);
  input.resize(std::min(input.size(), kFitLength));
  DpdFit fit;
  fit.coefficients = identity_coefficients(params);

  for (int iteration = 0; iteration < iterations; ++iteration) {
    const std::vector<std::complex<double>> v = dpd_actuate(params, fit.coefficients, input);
    const std::vector<std::complex<double>> y = pa.run(dpd_dac(v, gain_out), backoff_db);

    // gain normalization onto the branch sum
    std::complex<double> cross;
    double power = 0.0;
    for (size_t n = 0; n < y.size(); ++n) {
      cross += v[n] * std::conj(y[n]);
      power += std::norm(y[n]);
    }
    if (power <= 0.0) {
      throw std::runtime_error("fit_dpd: silent PA output");
    }
    const std::complex<double> gain = cross / power;
    std::vector<std::complex<double>> normalized(y.size());
    for (size_t n = 0; n < y.size(); ++n) {
      normalized[n] = y[n] * gain;
    }

    const DpdCoefficients previous = fit.coefficients;
    fit.coefficients = dpd_fit(params, normalized, v);
    double change = 0.0;
    double size = 0.0;
    for (size_t k = 0; k < fit.coefficients.size(); ++k) {
      change += std::norm(fit.coefficients[k] - previous[k]);
      size += std::norm(fit.coefficients[k]);
    }
    fit.step.push_back(std::sqrt(change / std::max(size, 1e-300)));

    const std::vector<std::complex<double>> estimate = dpd_actuate(params, fit.coefficients, normalized);
    double error = 0.0;
    double reference = 0.0;
    for (size_t n = static_cast<size_t>(params.mem_depth); n < v.size(); ++n) {
      error += std::norm(estimate[n] - v[n]);
      reference += std::norm(v[n]);
    }
    fit.fit_error_db.push_back(10.0 * std::log10(std::max(error, 1e-300) / reference));
  }

  fit.converged = true;
  for (const auto& coefficient : fit.coefficients) {
    if (!std::isfinite(coefficient.real()) || !std::isfinite(coefficient.imag())) {
      fit.converged = false;
      fit.failure = "a coefficient is not finite";
    }
  }
  if (fit.converged && (fit.step.empty() || !(fit.step.back() <= kFitStepLimit))) {
    fit.converged = false;
    fit.failure = fit.step.empty() ? "no iteration ran"
                                   : "the last iteration moved the coefficients by " +
                                         std::to_string(100.0 * fit.step.back()) + "%";
  }
  fit.bank = dpd_lut(params, fit.coefficients);
  return fit;
}

LutBank fit_fixed_lut(const Params& params, const PaModel& pa, const std::vector<Iq>& x, double backoff_db,
                      int32_t gain_out) {
  return fit_dpd(params, pa, x, backoff_db, gain_out).bank;
}

}  // namespace hmp
