#ifndef HMP_ADAPT_REF_H
#define HMP_ADAPT_REF_H

#include <complex>
#include <cstdint>
#include <vector>

#include "hmp_dpd_ref.h"
#include "hmp_model.h"
#include "hmp_pa.h"

namespace hmp {

// Double-precision model of the on-chip adaptation: the same 2M-branch
// predistorter, basis, rows, loading and damped update, learning indirectly
// from its own captures of the PA model. Its captures are ideal: the PA output
// plus white noise, aligned without error and gain-normalized onto v.
// margin m of the LUT hold point H = R + floor(R m) above the capture peak R, in eighths
constexpr int kLutHoldMarginEighths = 2;

struct AdaptRefConfig {
  Params params;
  int hold_eighths = kLutHoldMarginEighths;  // holds at (1 + m) R exactly, never when negative
  int lambda = 14;
  double mu = 1.0;
  int32_t gain_out = kUnityGain;
  double backoff_db = 6.0;
  double noise_rms = 0.0;  // observation noise referred to the PA output, LSB per component
  uint64_t seed = 1;
};

struct AdaptRefResult {
  std::vector<DpdCoefficients> coefficients;  // c_cur after each iteration
  std::vector<double> capture_peak;           // peak R of the aligned capture of each iteration
  std::vector<double> hold;                   // hold point (1 + m) R that the next actuation uses
  std::vector<double> fit_error_db;           // postinverse residual over v, per iteration
  std::vector<bool> coef_range;               // iteration rejected with COEF_RANGE, c_cur kept
};

// coefficient of the coefficient window, 32-bit I and Q with 24 fractional bits
struct FixedCoef {
  int32_t i = 0;
  int32_t q = 0;
  bool operator==(const FixedCoef& other) const { return i == other.i && q == other.q; }
  bool operator!=(const FixedCoef& other) const { return !(*this == other); }
};

// the specification's LUT build of a coefficient vector: entries (the low 14 bits of each component, sign
// extended, where they overflow) and the checks that would reject it; an adaptation build evaluates at
// min(i S, H) with H = R + ((R K) >> 3) from the capture peak R, a firmware BUILD (peak negative) at i S
struct LutBuildResult {
  LutBank bank;
  bool overflow = false;
  bool over_bound = false;
};
int64_t lut_hold_point(int64_t peak, int hold_eighths = kLutHoldMarginEighths);
LutBuildResult lut_build(const Params& params, const std::vector<FixedCoef>& coefficients, uint32_t gain_bound,
                         int64_t peak = -1, int hold_eighths = kLutHoldMarginEighths);

// the specification's damped update c_cur + ((c_ls - c_cur) MU) >> 15, exact; empty when a component leaves the
// 32-bit coefficient format, which rejects the iteration with COEF_RANGE and keeps c_new
std::vector<FixedCoef> damped_update(const std::vector<FixedCoef>& cur, const std::vector<FixedCoef>& ls, uint32_t mu);

// regularized least squares of the specification on aligned samples y and
// reference v, rows first_row to last_row, loading 2^-lambda G_ii
DpdCoefficients regularized_fit(const Params& params, const std::vector<std::complex<double>>& y,
                                const std::vector<std::complex<double>>& v, size_t first_row, size_t last_row,
                                int lambda, double* residual_db = nullptr);

// one iteration per capture start, x the actuator input stream indexed by sample
AdaptRefResult adapt_reference(const AdaptRefConfig& config, const PaModel& pa, const std::vector<Iq>& x,
                               const std::vector<uint64_t>& capture_starts, const DpdCoefficients& initial);

// PA output in LSB, rounded and saturated to 16 bits, for the DAC stream of
// the coefficients on x[first, end) with the PA schedule counted from first
std::vector<Iq> reference_pa_output(const Params& params, const PaModel& pa, const DpdCoefficients& coefficients,
                                    const std::vector<Iq>& x, uint64_t first, uint64_t end, int32_t gain_out,
                                    double backoff_db, double peak = INFINITY);

}  // namespace hmp

#endif
