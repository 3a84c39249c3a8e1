#ifndef HMP_DPD_REF_H
#define HMP_DPD_REF_H

#include <cmath>
#include <complex>
#include <cstdint>
#include <string>
#include <vector>

#include "hmp_model.h"
#include "hmp_pa.h"

namespace hmp {

// coefficient 4 b + k of branch b; diagonal branch m multiplies
// x(n-m) (r(n-m) / 2^15)^k, cross branch M + j multiplies x(n) (r(n-j-1) / 2^15)^(k+1)
using DpdCoefficients = std::vector<std::complex<double>>;

DpdCoefficients identity_coefficients(const Params& params);

// branch sum v in double, LSB in and out, exact magnitudes, no rounding; each branch polynomial is
// evaluated at min(r, peak), as a LUT held above its hold point
std::vector<std::complex<double>> dpd_actuate(const Params& params, const DpdCoefficients& coefficients,
                                              const std::vector<std::complex<double>>& x, double peak = INFINITY);
std::vector<std::complex<double>> dpd_actuate(const Params& params, const DpdCoefficients& coefficients,
                                              const std::vector<Iq>& x, double peak = INFINITY);

// least-squares postinverse from the basis of `input` to `target`, rows from
// the first sample with full memory
DpdCoefficients dpd_fit(const Params& params, const std::vector<std::complex<double>>& input,
                        const std::vector<std::complex<double>>& target);

// LUT bank of the coefficients on the grid i S, entries with two integer bits (14 bits and 12 fractional bits
// in the specified format), rounded and saturated; other widths are for the width sweep
LutBank dpd_lut(const Params& params, const DpdCoefficients& coefficients, int entry_bits = kLutWidth);

// DAC stream of a branch sum: round(G v / 2^14), symmetric saturation
std::vector<Iq> dpd_dac(const std::vector<std::complex<double>>& v, int32_t gain_out);

struct DpdFit {
  DpdCoefficients coefficients;
  LutBank bank;
  std::vector<double> fit_error_db;  // per iteration, postinverse residual over the branch sum
  std::vector<double> step;          // per iteration, coefficient change relative to the new coefficients
  bool converged = false;
  std::string failure;  // why the fit did not converge
};

// largest relative coefficient change of the last iteration of a converged fit
constexpr double kFitStepLimit = 0.2;

// offline indirect learning against the PA model at the given back-off, on
// the first 131072 samples of x, starting from identity with full steps; the
// fit has converged when every coefficient is finite and the last iteration
// moved the coefficients by at most kFitStepLimit, and the last result is
// returned either way
DpdFit fit_dpd(const Params& params, const PaModel& pa, const std::vector<Iq>& x, double backoff_db,
               int32_t gain_out, int iterations = 4);

LutBank fit_fixed_lut(const Params& params, const PaModel& pa, const std::vector<Iq>& x, double backoff_db,
                      int32_t gain_out);

}  // namespace hmp

#endif
