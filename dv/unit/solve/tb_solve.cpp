#include <Eigen/Dense>
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_solve.h"
#include "../common/tb_coverage.h"
#include "hmp_basis_ref.h"
#include "verilated.h"

#ifndef HMP_MEM_DEPTH
#define HMP_MEM_DEPTH 4
#endif
#ifndef HMP_LUT_ENTRIES
#define HMP_LUT_ENTRIES 32
#endif

namespace {

constexpr int kDepth = HMP_MEM_DEPTH;
constexpr int kEntries = HMP_LUT_ENTRIES;
constexpr int kBranches = 2 * kDepth;
constexpr int kCoefs = 4 * kBranches;
constexpr int kCrossBase = 528;
constexpr int kVecBase = 560;
constexpr int kCurBase = kVecBase;
constexpr int kNewBase = kVecBase + 32;
constexpr int kLsBase = kVecBase + 64;
constexpr int kSolveBudget = 40000;
constexpr int kBuildBudget = 4000;
constexpr int kAbortLimit = 64;
constexpr int kPhaseSolve = 5;
constexpr int kPhaseBuild = 6;
constexpr int kPhaseSwap = 7;
constexpr int kPhaseIdle = 0;
constexpr int kReasonPivot = 5;
constexpr int kReasonGainBound = 6;
constexpr int kReasonOverflow = 9;
constexpr int kReasonCoefRange = 10;
constexpr int kLutFrac = 12;
constexpr int64_t kLutMax = 8191;
constexpr double kErrorLimitDb = -40.0;

using Complex = std::complex<double>;
using Cint = std::complex<int64_t>;

std::string cases_path = "build/unit/cases/solve.txt";

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t mask = (bits == 64) ? ~0ull : ((1ull << bits) - 1);
  value &= mask;
  if (bits < 64 && (value >> (bits - 1)) & 1) {
    value |= ~mask;
  }
  return static_cast<int64_t>(value);
}

int64_t clamp_bits(int64_t value, int bits) {
  const int64_t high = (int64_t{1} << (bits - 1)) - 1;
  const int64_t low = -(int64_t{1} << (bits - 1));
  return std::min(high, std::max(low, value));
}

struct Word {
  uint32_t part[3] = {0, 0, 0};
};

Word pack48(int64_t re, int64_t im) {
  const uint64_t r = static_cast<uint64_t>(re) & ((1ull << 48) - 1);
  const uint64_t i = static_cast<uint64_t>(im) & ((1ull << 48) - 1);
  Word word;
  word.part[0] = static_cast<uint32_t>(r);
  word.part[1] = static_cast<uint32_t>(r >> 32) | static_cast<uint32_t>(i << 16);
  word.part[2] = static_cast<uint32_t>(i >> 16);
  return word;
}

Word pack_coef(Cint value) {
  Word word;
  word.part[0] = static_cast<uint32_t>(value.real());
  word.part[1] = static_cast<uint32_t>(value.imag());
  return word;
}

Cint unpack_coef(const Word& word) {
  return Cint(static_cast<int32_t>(word.part[0]), static_cast<int32_t>(word.part[1]));
}

// a capture and its scaled basis, Gram matrix and cross vector as the accumulation leaves them
struct Problem {
  std::vector<Cint> gram;  // full N x N, Hermitian
  std::vector<Cint> cross;
  int prescale[5] = {0, 0, 0, 0, 0};
  std::vector<Complex> y;  // the capture, empty for a matrix made directly
  std::vector<Complex> v;
};

int basis_power(int index) {
  const int branch = index / 4;
  const int order = index % 4;
  return branch < kDepth ? order : order + 1;
}

int64_t floor_sqrt(int64_t value) {
  int64_t root = static_cast<int64_t>(std::sqrt(static_cast<double>(value)));
  while (root * root > value) {
    --root;
  }
  while ((root + 1) * (root + 1) <= value) {
    ++root;
  }
  return root;
}

// the specification's scaled basis over every row of the capture, and the words as they are written
Problem build_problem(const std::vector<Complex>& y, const std::vector<Complex>& v) {
  const int length = static_cast<int>(y.size());
  std::vector<Cint> sample(length);
  std::vector<int64_t> r(length);
  int64_t peak = 0;
  for (int n = 0; n < length; ++n) {
    sample[n] = Cint(std::llround(y[n].real()), std::llround(y[n].imag()));
    r[n] = floor_sqrt(std::norm(sample[n]));
    peak = std::max(peak, r[n]);
  }
  const hmp::BasisScale scale = hmp::basis_scale(peak);
  Problem problem;
  problem.y = y;
  problem.v = v;
  for (int power = 0; power < 5; ++power) {
    problem.prescale[power] = scale.exponent[power];
  }
  std::vector<std::array<int64_t, hmp::kBasisPowers>> rho(length);
  for (int n = 0; n < length; ++n) {
    rho[n] = hmp::basis_powers(r[n], scale.length);
  }
  const int count = kCoefs;
  std::vector<hmp::BasisWord> gram(count * count);
  std::vector<hmp::BasisWord> cross(count);
  std::vector<int> exponent(count * count);
  for (int p = 0; p < count; ++p) {
    for (int q = p; q < count; ++q) {
      exponent[p * count + q] = hmp::gram_exponent(scale, basis_power(p), basis_power(q));
    }
  }
  std::vector<Cint> phi(count);
  for (int n = kDepth; n < length; ++n) {
    for (int index = 0; index < count; ++index) {
      const int branch = index / 4;
      const int power = basis_power(index);
      const int tap = branch < kDepth ? n - branch : n;
      const int magnitude_tap = branch < kDepth ? n - branch : n - (branch - kDepth) - 1;
      const int64_t factor = rho[magnitude_tap][power];
      phi[index] = Cint(hmp::basis_component(sample[tap].real(), factor, scale.shift[power]),
                        hmp::basis_component(sample[tap].imag(), factor, scale.shift[power]));
    }
    const Cint target(std::llround(v[n].real()), std::llround(v[n].imag()));
    for (int p = 0; p < count; ++p) {
      const Cint a = phi[p];
      for (int q = p; q < count; ++q) {
        gram[p * count + q].add(hmp::basis_product(a.real(), a.imag(), phi[q].real(), phi[q].imag()),
                                hmp::kGramRound - exponent[p * count + q]);
      }
      cross[p].add(hmp::basis_product(a.real(), a.imag(), target.real(), target.imag()));
    }
  }
  problem.gram.assign(count * count, Cint(0, 0));
  problem.cross.assign(count, Cint(0, 0));
  for (int p = 0; p < count; ++p) {
    for (int q = p; q < count; ++q) {
      const hmp::BasisWord& sum = gram[p * count + q];
      if (sum.out_of_range(exponent[p * count + q])) {
        throw std::runtime_error("model failure: Gram word " + std::to_string(p) + ", " + std::to_string(q) +
                                 " leaves the specified range");
      }
      const hmp::BasisTerm word = sum.gram_word(exponent[p * count + q]);
      problem.gram[p * count + q] = Cint(word.re, word.im);
    }
    if (cross[p].out_of_range(hmp::kCrossRound)) {
      throw std::runtime_error("model failure: cross-vector word " + std::to_string(p) + " leaves the specified range");
    }
    const hmp::BasisTerm word = cross[p].cross_word();
    problem.cross[p] = Cint(word.re, word.im);
  }
  for (int p = 0; p < count; ++p) {
    for (int q = 0; q < p; ++q) {
      problem.gram[p * count + q] = std::conj(problem.gram[q * count + p]);
    }
  }
  return problem;
}

// double-precision solution of the loaded problem on the unscaled basis of the same capture, the reference of
// the specification's bound for the whole accumulation and solve
std::vector<Complex> capture_solution(const std::vector<Complex>& y, const std::vector<Complex>& v, int lambda) {
  const int length = static_cast<int>(y.size());
  const int count = kCoefs;
  const int rows = length - kDepth;
  std::vector<double> r(length);
  for (int n = 0; n < length; ++n) {
    r[n] = static_cast<double>(floor_sqrt(std::norm(Cint(std::llround(y[n].real()), std::llround(y[n].imag())))));
  }
  Eigen::MatrixXcd matrix = Eigen::MatrixXcd::Zero(rows + count, count);
  Eigen::VectorXcd target = Eigen::VectorXcd::Zero(rows + count);
  for (int n = kDepth; n < length; ++n) {
    for (int index = 0; index < count; ++index) {
      const int branch = index / 4;
      const int tap = branch < kDepth ? n - branch : n;
      const int magnitude_tap = branch < kDepth ? n - branch : n - (branch - kDepth) - 1;
      matrix(n - kDepth, index) = y[tap] * std::pow(r[magnitude_tap] / 32768.0, basis_power(index));
    }
    target(n - kDepth) = Complex(std::round(v[n].real()), std::round(v[n].imag()));
  }
  for (int index = 0; index < count; ++index) {
    matrix(rows + index, index) = std::sqrt(std::ldexp(matrix.col(index).head(rows).squaredNorm(), -lambda));
  }
  const Eigen::VectorXcd solution = matrix.colPivHouseholderQr().solve(target);
  return std::vector<Complex>(solution.data(), solution.data() + count);
}

// double-precision solution of the same regularized problem, in coefficient units
std::vector<Complex> reference_solution(const Problem& problem, int lambda, double* min_pivot_ratio) {
  const int count = kCoefs;
  Eigen::MatrixXcd matrix(count, count);
  Eigen::VectorXcd rhs(count);
  for (int p = 0; p < count; ++p) {
    for (int q = 0; q < count; ++q) {
      const Cint value = problem.gram[p * count + q];
      matrix(p, q) = Complex(static_cast<double>(value.real()), static_cast<double>(value.imag()));
    }
    rhs(p) = Complex(static_cast<double>(problem.cross[p].real()), static_cast<double>(problem.cross[p].imag()));
  }
  Eigen::MatrixXcd loaded = matrix;
  for (int p = 0; p < count; ++p) {
    loaded(p, p) += std::ldexp(matrix(p, p).real(), -lambda);
  }
  // pivots of the unpivoted LDL^H relative to the loading term
  if (min_pivot_ratio != nullptr) {
    Eigen::MatrixXcd work = loaded;
    double ratio = 1e300;
    for (int j = 0; j < count; ++j) {
      const double pivot = work(j, j).real();
      const double load = std::ldexp(matrix(j, j).real(), -lambda);
      ratio = std::min(ratio, load > 0 ? pivot / load : 0.0);
      if (pivot <= 0) {
        break;
      }
      for (int i = j + 1; i < count; ++i) {
        const Complex factor = work(i, j) / pivot;
        for (int k = j + 1; k < count; ++k) {
          work(i, k) -= factor * work(j, k);
        }
      }
    }
    *min_pivot_ratio = ratio;
  }
  const Eigen::VectorXcd scaled = loaded.fullPivLu().solve(rhs);
  std::vector<Complex> result(count);
  for (int i = 0; i < count; ++i) {
    result[i] = scaled(i) * std::ldexp(1.0, problem.prescale[basis_power(i)] - 2);
  }
  return result;
}

double error_db(const std::vector<Complex>& value, const std::vector<Complex>& reference) {
  double error = 0.0;
  double norm = 0.0;
  for (size_t i = 0; i < value.size(); ++i) {
    error += std::norm(value[i] - reference[i]);
    norm += std::norm(reference[i]);
  }
  return 10.0 * std::log10(std::max(error, 1e-300) / std::max(norm, 1e-300));
}

// damped update of the specification, per component, before the range check
int64_t damped(int64_t ls, int64_t cur, int mu) {
  const int64_t step = ((ls - cur) * mu) >> 15;
  return cur + step;
}

bool fits_coef(int64_t value) { return value >= INT32_MIN && value <= INT32_MAX; }

struct BuildResult {
  std::vector<std::vector<Cint>> entries;
  bool overflow = false;
  bool gain_fail = false;
};

// LUT build of the specification, written apart from the RTL; a negative peak is a firmware BUILD,
// and a run holds from H = R + floor(R m) with the margin m in eighths
BuildResult reference_build(const std::vector<Cint>& coef, int gain_bound, int64_t peak = -1,
                            int margin_eighths = 0) {
  BuildResult result;
  const int shift = 15 - static_cast<int>(std::log2(kEntries));
  const int64_t hold = peak + ((peak * margin_eighths) >> 3);
  result.entries.assign(kBranches, std::vector<Cint>(kEntries));
  for (int b = 0; b < kBranches; ++b) {
    for (int i = 0; i < kEntries; ++i) {
      const int64_t grid = static_cast<int64_t>(i) << shift;
      const int64_t x = peak >= 0 ? std::min(grid, hold) : grid;
      int64_t ar = coef[4 * b + 3].real();
      int64_t ai = coef[4 * b + 3].imag();
      for (int o = 2; o >= 0; --o) {
        ar = coef[4 * b + o].real() + ((ar * x) >> 15);
        ai = coef[4 * b + o].imag() + ((ai * x) >> 15);
      }
      if (b >= kDepth) {
        ar = (ar * x) >> 15;
        ai = (ai * x) >> 15;
      }
      const int64_t er = (ar + (1 << (23 - kLutFrac))) >> (24 - kLutFrac);
      const int64_t ei = (ai + (1 << (23 - kLutFrac))) >> (24 - kLutFrac);
      if (er < -kLutMax - 1 || er > kLutMax || ei < -kLutMax - 1 || ei > kLutMax) {
        result.overflow = true;
      }
      result.entries[b][i] = Cint(er, ei);
    }
  }
  for (int i = 0; i < kEntries; ++i) {
    int64_t sr = 0;
    int64_t si = 0;
    for (int b = 0; b < kBranches; ++b) {
      sr += result.entries[b][i].real();
      si += result.entries[b][i].imag();
    }
    if (16 * (sr * sr + si * si) > static_cast<int64_t>(gain_bound) * gain_bound) {
      result.gain_fail = true;
    }
  }
  return result;
}

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed) : name_(name), rng(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    top = std::make_unique<Vtb_solve>(context_.get(), "top");
    top->clk = 0;
    top->rst_n = 0;
    top->cfg_lambda = 14;
    top->cfg_pivot_log2 = 1;
    top->cfg_mu = 0x4000;
    top->cfg_gain_bound = 0x8000;
    top->cfg_adapt_busy = 0;
    top->cfg_peak = 0;
    reset();
  }

  ~Bench() {
    top->final();
    tb::write_coverage(context_.get());
  }

  void fail(const std::string& message) { errors.push_back(name_ + ": " + message); }

  void expect(bool condition, const std::string& message) {
    if (!condition) {
      fail(message);
    }
  }

  void tick() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    context_->timeInc(1);
    top->eval();
    ++cycle;
    if (top->ram_both_enabled) {
      fail("both units drive the Gram RAM in cycle " + std::to_string(cycle));
    }
    const int phase = top->cfg_phase;
    if (top->solve_ram_enable && phase != kPhaseSolve) {
      fail("solve RAM access outside its phase");
    }
    if (top->solve_mac_enable && phase != kPhaseSolve) {
      fail("solve array use outside its phase");
    }
    if ((top->build_ram_enable || top->build_mac_enable) && phase != kPhaseBuild && phase != kPhaseSwap) {
      fail("build RAM or array use outside its phase");
    }
    if (top->lut_swap_req && !granted) {
      fail("swap request before the grant");
    }
    if (top->lut_write) {
      writes.push_back({top->lut_branch, top->lut_entry, top->lut_wdata});
    }
    if (top->lut_mark_stale) {
      ++mark_stale;
    }
    if (top->lut_build_pass) {
      ++build_pass;
    }
  }

  void reset() {
    top->rst_n = 0;
    clear_inputs();
    for (int k = 0; k < 4; ++k) {
      tick();
    }
    top->rst_n = 1;
    tick();
  }

  void clear_inputs() {
    top->solve_start = 0;
    top->solve_abort = 0;
    top->build_start = 0;
    top->build_abort = 0;
    top->build_grant = 0;
    top->lut_swap_ack = 0;
    top->host_write = 0;
    top->cfg_phase = kPhaseIdle;
  }

  void write_word(int addr, const Word& word) {
    top->host_write = 1;
    top->host_addr = addr;
    top->host_wdata[0] = word.part[0];
    top->host_wdata[1] = word.part[1];
    top->host_wdata[2] = word.part[2];
    tick();
    top->host_write = 0;
  }

  Word read_word(int addr) {
    top->host_addr = addr;
    top->eval();
    Word word;
    word.part[0] = top->host_rdata[0];
    word.part[1] = top->host_rdata[1];
    word.part[2] = top->host_rdata[2];
    return word;
  }

  void load_problem(const Problem& problem) {
    const int count = kCoefs;
    for (int p = 0; p < count; ++p) {
      for (int q = p; q < count; ++q) {
        const int addr = p * count - p * (p - 1) / 2 + (q - p);
        const Cint value = problem.gram[p * count + q];
        write_word(addr, pack48(value.real(), value.imag()));
      }
      write_word(kCrossBase + p, pack48(problem.cross[p].real(), problem.cross[p].imag()));
    }
    int prescale = 0;
    for (int power = 0; power < 5; ++power) {
      prescale |= problem.prescale[power] << (4 * power);
    }
    top->cfg_prescale = prescale;
  }

  void load_vector(int base, const std::vector<Cint>& vector) {
    for (int i = 0; i < kCoefs; ++i) {
      write_word(base + i, pack_coef(vector[i]));
    }
  }

  std::vector<Cint> read_vector(int base) {
    std::vector<Cint> vector(kCoefs);
    for (int i = 0; i < kCoefs; ++i) {
      vector[i] = unpack_coef(read_word(base + i));
    }
    return vector;
  }

  // one solve phase, returns the cycles from start to the answer or -1
  int run_solve(bool* rejected, int* reason) {
    top->cfg_phase = kPhaseSolve;
    top->solve_start = 1;
    tick();
    top->solve_start = 0;
    int cycles = 1;
    while (cycles < 4 * kSolveBudget) {
      tick();
      ++cycles;
      if (top->solve_done || top->solve_reject) {
        *rejected = top->solve_reject;
        *reason = top->solve_reason;
        tick();
        expect(!top->solve_done && !top->solve_reject, "done or reject longer than one cycle");
        top->cfg_phase = kPhaseIdle;
        return cycles;
      }
    }
    fail("solve gave no answer");
    top->cfg_phase = kPhaseIdle;
    return -1;
  }

  int abort_phase(bool solve) {
    if (solve) {
      top->solve_abort = 1;
    } else {
      top->build_abort = 1;
    }
    int waited = 0;
    while (waited < 4 * kAbortLimit) {
      tick();
      ++waited;
      if (solve ? top->solve_abort_ack : top->build_abort_ack) {
        break;
      }
      if (solve ? (top->solve_done || top->solve_reject) : (top->build_done || top->build_reject)) {
        fail("done or reject during the abort");
      }
    }
    top->solve_abort = 0;
    top->build_abort = 0;
    for (int k = 0; k < 100; ++k) {
      tick();
      if (top->solve_ram_enable || top->solve_mac_enable || top->build_ram_enable || top->build_mac_enable) {
        fail("RAM or array enable after the abort acknowledge");
        break;
      }
      if (top->solve_done || top->solve_reject || top->build_done || top->build_reject || top->solve_abort_ack ||
          top->build_abort_ack) {
        fail("answer after the abort acknowledge");
        break;
      }
    }
    return waited;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_solve> top;
  std::vector<std::string> errors;
  std::string note;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  bool granted = false;
  int mark_stale = 0;
  int build_pass = 0;
  struct LutWrite {
    int branch;
    int entry;
    uint32_t data;
  };
  std::vector<LutWrite> writes;

 private:
  std::string name_;
};

// stimuli
std::vector<Complex> ofdm_like(std::mt19937_64& rng, int length, double rms, double bandwidth) {
  std::normal_distribution<double> normal(0.0, 1.0);
  const int taps = 33;
  std::vector<double> filter(taps);
  double energy = 0.0;
  for (int k = 0; k < taps; ++k) {
    const double t = k - (taps - 1) / 2.0;
    const double sinc = (t == 0) ? 1.0 : std::sin(M_PI * bandwidth * t) / (M_PI * bandwidth * t);
    const double window = 0.54 - 0.46 * std::cos(2.0 * M_PI * k / (taps - 1));
    filter[k] = sinc * window;
    energy += filter[k] * filter[k];
  }
  std::vector<Complex> white(length + taps);
  for (auto& value : white) {
    value = Complex(normal(rng), normal(rng)) / std::sqrt(2.0);
  }
  std::vector<Complex> out(length);
  for (int n = 0; n < length; ++n) {
    Complex sum = 0.0;
    for (int k = 0; k < taps; ++k) {
      sum += filter[k] * white[n + k];
    }
    sum *= rms / std::sqrt(energy);
    out[n] = Complex(std::clamp(std::round(sum.real()), -32767.0, 32767.0),
                     std::clamp(std::round(sum.imag()), -32767.0, 32767.0));
  }
  return out;
}

// a postinverse-like reference with odd-order and memory terms and a little noise
std::vector<Complex> pa_inverse(std::mt19937_64& rng, const std::vector<Complex>& y) {
  std::normal_distribution<double> normal(0.0, 1.0);
  std::vector<Complex> v(y.size());
  for (size_t n = 0; n < y.size(); ++n) {
    const double r = std::abs(y[n]) / 32768.0;
    Complex value = y[n] * Complex(1.0 + 0.35 * r * r, 0.12 * r) ;
    if (n >= 1) {
      value += 0.05 * y[n - 1] * Complex(0.3, -0.2) + 0.04 * y[n - 1] * std::abs(y[n - 1]) / 32768.0;
    }
    if (n >= 2) {
      value += Complex(0.01, 0.02) * y[n - 2];
    }
    value += Complex(normal(rng), normal(rng)) * 4.0;
    v[n] = Complex(std::clamp(std::round(value.real()), -32767.0, 32767.0),
                   std::clamp(std::round(value.imag()), -32767.0, 32767.0));
  }
  return v;
}

std::vector<Complex> constant_envelope(std::mt19937_64& rng, int length, double amplitude) {
  std::uniform_real_distribution<double> step(-0.4, 0.4);
  std::vector<Complex> out(length);
  double angle = 0.0;
  for (int n = 0; n < length; ++n) {
    angle += step(rng);
    out[n] = Complex(std::round(amplitude * std::cos(angle)), std::round(amplitude * std::sin(angle)));
  }
  return out;
}

std::vector<Cint> random_coefs(std::mt19937_64& rng, double spread) {
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  std::vector<Cint> coef(kCoefs);
  for (int i = 0; i < kCoefs; ++i) {
    const double scale = (i == 0) ? 0.0 : spread;
    coef[i] = Cint(std::llround((i == 0 ? 1.0 : 0.0) * 16777216.0 + scale * unit(rng) * 16777216.0),
                   std::llround(scale * unit(rng) * 16777216.0));
  }
  return coef;
}

struct SolveOutcome {
  bool rejected = false;
  int reason = 0;
  int cycles = 0;
  double error = 0.0;          // against the double-precision solution of the words given to the solve
  double capture_error = 0.0;  // against the double-precision solution on the unscaled basis of the capture
  bool from_capture = false;
  double min_pivot_ratio = 0.0;
};

SolveOutcome solve_case(Bench& bench, const Problem& problem, int lambda, int pivot_log2, int mu, bool check_update) {
  SolveOutcome outcome;
  bench.top->cfg_lambda = lambda;
  bench.top->cfg_pivot_log2 = pivot_log2;
  bench.top->cfg_mu = mu;
  bench.load_problem(problem);
  const std::vector<Cint> current = random_coefs(bench.rng, 0.05);
  bench.load_vector(kCurBase, current);
  bench.load_vector(kNewBase, current);
  outcome.cycles = bench.run_solve(&outcome.rejected, &outcome.reason);
  const std::vector<Complex> reference = reference_solution(problem, lambda, &outcome.min_pivot_ratio);
  if (outcome.rejected) {
    return outcome;
  }
  const std::vector<Cint> ls = bench.read_vector(kLsBase);
  std::vector<Complex> solved(kCoefs);
  for (int i = 0; i < kCoefs; ++i) {
    solved[i] = Complex(static_cast<double>(ls[i].real()), static_cast<double>(ls[i].imag())) / 16777216.0;
  }
  outcome.error = error_db(solved, reference);
  outcome.from_capture = !problem.y.empty();
  if (outcome.from_capture) {
    outcome.capture_error = error_db(solved, capture_solution(problem.y, problem.v, lambda));
  }
  double largest = 0.0;
  for (const auto& value : reference) {
    largest = std::max(largest, std::abs(value));
  }
  // a reference outside the coefficient format cannot be met and makes the stimulus invalid
  bench.expect(largest < 127.0, "stimulus gives a reference coefficient of " + std::to_string(largest));
  if (check_update) {
    const std::vector<Cint> updated = bench.read_vector(kNewBase);
    int wrong = 0;
    for (int i = 0; i < kCoefs; ++i) {
      const Cint expected(damped(ls[i].real(), current[i].real(), mu), damped(ls[i].imag(), current[i].imag(), mu));
      if (expected != updated[i]) {
        ++wrong;
      }
    }
    bench.expect(wrong == 0, "damped update differs in " + std::to_string(wrong) + " coefficients");
    const std::vector<Cint> kept = bench.read_vector(kCurBase);
    bench.expect(kept == current, "the solve changed c_cur");
  }
  return outcome;
}

std::string db_text(double value) {
  char buffer[32];
  std::snprintf(buffer, sizeof buffer, "%.1f dB", value);
  return buffer;
}

void expect_solved(Bench& bench, const SolveOutcome& outcome, const std::string& what) {
  bench.expect(!outcome.rejected, what + ": rejected with reason " + std::to_string(outcome.reason));
  if (outcome.rejected) {
    return;
  }
  bench.expect(outcome.error <= kErrorLimitDb, what + ": normalized error " + db_text(outcome.error));
  bench.expect(!outcome.from_capture || outcome.capture_error <= kErrorLimitDb,
               what + ": normalized error " + db_text(outcome.capture_error) +
                   " against the solution on the unscaled basis of the capture");
  bench.expect(outcome.cycles <= kSolveBudget, what + ": " + std::to_string(outcome.cycles) + " cycles");
}

void test_healthy(Bench& bench) {
  double worst = -1000.0;
  double worst_capture = -1000.0;
  int slowest = 0;
  for (int round = 0; round < 3; ++round) {
    const auto y = ofdm_like(bench.rng, 4096, 5000.0 + 2000.0 * round, 0.6);
    const Problem problem = build_problem(y, pa_inverse(bench.rng, y));
    const SolveOutcome outcome = solve_case(bench, problem, 14, 1, 0x4000 + 0x1000 * round, true);
    expect_solved(bench, outcome, "capture " + std::to_string(round));
    worst = std::max(worst, outcome.error);
    worst_capture = std::max(worst_capture, outcome.capture_error);
    slowest = std::max(slowest, outcome.cycles);
  }
  bench.note = "worst " + db_text(worst) + ", " + db_text(worst_capture) + " against the capture, " +
               std::to_string(slowest) + " cycles";
}

void test_ill_conditioned(Bench& bench) {
  double worst = -1000.0;
  double worst_capture = -1000.0;
  for (int round = 0; round < 2; ++round) {
    // a narrow band makes the memory taps nearly collinear
    const auto y = ofdm_like(bench.rng, 4096, 2500.0 + 2500.0 * round, 0.12);
    const Problem problem = build_problem(y, pa_inverse(bench.rng, y));
    const SolveOutcome outcome = solve_case(bench, problem, 14, 0, 0x8000, true);
    expect_solved(bench, outcome, "narrowband " + std::to_string(round));
    worst = std::max(worst, outcome.error);
    worst_capture = std::max(worst_capture, outcome.capture_error);
  }
  bench.note = "worst " + db_text(worst) + ", " + db_text(worst_capture) + " against the capture";
}

void test_constant_envelope(Bench& bench) {
  const auto y = constant_envelope(bench.rng, 4096, 12000.0);
  const Problem problem = build_problem(y, pa_inverse(bench.rng, y));
  const SolveOutcome rejected = solve_case(bench, problem, 14, 1, 0x4000, false);
  bench.expect(rejected.rejected && rejected.reason == kReasonPivot, "constant envelope not rejected for PIVOT");
  // the loaded problem itself stays solvable when the limit is the loading term
  const SolveOutcome solved = solve_case(bench, problem, 10, 0, 0x4000, true);
  if (!solved.rejected) {
    bench.expect(solved.error <= kErrorLimitDb, "constant envelope at PIVOT_LOG2 0: " + db_text(solved.error));
  }
  bench.note = solved.rejected ? "PIVOT_LOG2 0 also rejects" : "PIVOT_LOG2 0 solves to " + db_text(solved.error);
}

void test_zero_basis(Bench& bench) {
  std::vector<Complex> y(4096, Complex(0, 0));
  const auto v = ofdm_like(bench.rng, 4096, 3000.0, 0.6);
  const Problem problem = build_problem(y, v);
  const SolveOutcome outcome = solve_case(bench, problem, 14, 2, 0x4000, false);
  bench.expect(outcome.rejected && outcome.reason == kReasonPivot, "zero basis not rejected for PIVOT");
}

void test_solve_abort(Bench& bench) {
  const auto y = ofdm_like(bench.rng, 2048, 6000.0, 0.6);
  const Problem problem = build_problem(y, pa_inverse(bench.rng, y));
  bench.load_problem(problem);
  int worst = 0;
  for (int delay : {3, 40, 900, 7000, 16000}) {
    bench.load_problem(problem);
    bench.top->cfg_phase = kPhaseSolve;
    bench.top->solve_start = 1;
    bench.tick();
    bench.top->solve_start = 0;
    for (int k = 0; k < delay; ++k) {
      bench.tick();
    }
    const int waited = bench.abort_phase(true);
    bench.expect(waited <= kAbortLimit, "abort acknowledged after " + std::to_string(waited) + " cycles");
    worst = std::max(worst, waited);
    bench.top->cfg_phase = kPhaseIdle;
  }
  // a solve after the aborts runs normally
  const SolveOutcome outcome = solve_case(bench, problem, 14, 2, 0x4000, true);
  expect_solved(bench, outcome, "solve after aborts");
  // idle unit answers in the next cycle
  bench.top->solve_abort = 1;
  bench.tick();
  bench.expect(bench.top->solve_abort_ack, "idle abort not acknowledged in the next cycle");
  bench.top->solve_abort = 0;
  bench.tick();
  bench.note = "abort acknowledged within " + std::to_string(worst) + " cycles";
}

// An abort that rises in the cycle of the solve's done or reject, as the sequencer raises it when ABORT or a
// guard trip meets that answer, is acknowledged in the next cycle.
void test_abort_at_answer(Bench& bench) {
  const auto y = ofdm_like(bench.rng, 2048, 6000.0, 0.6);
  const Problem solvable = build_problem(y, pa_inverse(bench.rng, y));
  const auto tone = constant_envelope(bench.rng, 4096, 12000.0);
  const Problem collinear = build_problem(tone, pa_inverse(bench.rng, tone));
  bench.top->cfg_lambda = 14;
  bench.top->cfg_pivot_log2 = 1;
  bench.top->cfg_mu = 0x4000;
  for (int round = 0; round < 2; ++round) {
    const std::string what = (round == 0) ? "done" : "PIVOT reject";
    bench.load_problem(round == 0 ? solvable : collinear);
    bench.top->cfg_phase = kPhaseSolve;
    bench.top->solve_start = 1;
    bench.tick();
    bench.top->solve_start = 0;
    int cycles = 1;
    while (!(bench.top->solve_done || bench.top->solve_reject) && cycles < 4 * kSolveBudget) {
      bench.tick();
      ++cycles;
    }
    bench.expect(round == 0 ? bench.top->solve_done : bench.top->solve_reject, "the solve did not answer with " + what);
    bench.top->solve_abort = 1;
    bench.tick();
    bench.expect(bench.top->solve_abort_ack && !bench.top->solve_done && !bench.top->solve_reject,
                 "an abort that met the " + what + " was not acknowledged in the next cycle");
    bench.top->solve_abort = 0;
    bench.tick();
    bench.expect(!bench.top->solve_abort_ack, "the abort acknowledge lasted more than one cycle");
    bench.top->cfg_phase = kPhaseIdle;
    bench.tick();
  }
}

// lambda and pivot sweep behind the defaults in the register map
void test_sweep(Bench& bench) {
  std::string text;
  std::vector<Problem> healthy;
  for (int round = 0; round < 2; ++round) {
    const auto y = ofdm_like(bench.rng, 4096, 4000.0 + 3000.0 * round, 0.6);
    healthy.push_back(build_problem(y, pa_inverse(bench.rng, y)));
  }
  std::vector<Problem> narrow;
  for (int round = 0; round < 2; ++round) {
    const auto y = ofdm_like(bench.rng, 4096, 2500.0 + 2500.0 * round, 0.12);
    narrow.push_back(build_problem(y, pa_inverse(bench.rng, y)));
  }
  const auto flat = constant_envelope(bench.rng, 4096, 12000.0);
  const Problem degenerate = build_problem(flat, pa_inverse(bench.rng, flat));
  for (int lambda : {0, 2, 4, 6, 8, 10, 12, 14, 15, 16, 18, 20, 24}) {
    double worst = -1000.0;
    double worst_capture = -1000.0;
    double ratio_healthy = 1e300;
    double bias = -1000.0;
    for (const Problem& problem : healthy) {
      const SolveOutcome outcome = solve_case(bench, problem, lambda, 0, 0x8000, false);
      worst = std::max(worst, outcome.rejected ? 0.0 : outcome.error);
      worst_capture = std::max(worst_capture, outcome.rejected ? 0.0 : outcome.capture_error);
      ratio_healthy = std::min(ratio_healthy, outcome.min_pivot_ratio);
      const auto loaded = reference_solution(problem, lambda, nullptr);
      const auto plain = reference_solution(problem, 60, nullptr);
      bias = std::max(bias, error_db(loaded, plain));
    }
    double worst_narrow = -1000.0;
    double worst_narrow_capture = -1000.0;
    double ratio_narrow = 1e300;
    for (const Problem& problem : narrow) {
      const SolveOutcome outcome = solve_case(bench, problem, lambda, 0, 0x8000, false);
      worst_narrow = std::max(worst_narrow, outcome.rejected ? 0.0 : outcome.error);
      worst_narrow_capture = std::max(worst_narrow_capture, outcome.rejected ? 0.0 : outcome.capture_error);
      ratio_narrow = std::min(ratio_narrow, outcome.min_pivot_ratio);
    }
    double ratio_flat = 0.0;
    reference_solution(degenerate, lambda, &ratio_flat);
    char line[400];
    std::snprintf(line, sizeof line,
                  "LAMBDA %2d: error %.1f dB wideband, %.1f dB narrowband, against the capture %.1f dB wideband, "
                  "%.1f dB narrowband, loading bias %.1f dB, smallest pivot over loading %.3g wideband, %.3g "
                  "narrowband, %.4g constant envelope\n",
                  lambda, worst, worst_narrow, worst_capture, worst_narrow_capture, bias, ratio_healthy, ratio_narrow,
                  ratio_flat);
    text += line;
  }
  std::printf("%s", text.c_str());
}

// build tests
struct BuildRun {
  bool done = false;
  bool rejected = false;
  int reason = 0;
  int cycles = 0;
};

BuildRun run_build(Bench& bench, int grant_delay, int ack_delay, bool grant = true) {
  BuildRun run;
  bench.writes.clear();
  bench.granted = false;
  bench.mark_stale = 0;
  bench.build_pass = 0;
  bench.top->cfg_phase = kPhaseBuild;
  bench.top->build_start = 1;
  bench.tick();
  bench.top->build_start = 0;
  int cycles = 1;
  while (cycles < 4 * kBuildBudget) {
    bench.tick();
    ++cycles;
    if (bench.top->build_done || bench.top->build_reject) {
      run.done = bench.top->build_done;
      run.rejected = bench.top->build_reject;
      run.reason = bench.top->build_reason;
      break;
    }
  }
  if (!run.done || !grant) {
    run.cycles = cycles;
    bench.top->cfg_phase = kPhaseIdle;
    return run;
  }
  bench.expect(bench.build_pass == 1, "build_pass not given with done");
  // the sequencer answers the registered done pulse in a later cycle
  bench.top->cfg_phase = kPhaseSwap;
  bench.tick();
  ++cycles;
  for (int k = 0; k < grant_delay; ++k) {
    bench.tick();
    ++cycles;
  }
  bench.top->build_grant = 1;
  bench.granted = true;
  bench.tick();
  ++cycles;
  bench.top->build_grant = 0;
  int waited = 0;
  while (!bench.top->lut_swap_req && waited < 16) {
    bench.tick();
    ++waited;
  }
  bench.expect(bench.top->lut_swap_req, "no swap request after the grant");
  const auto before = bench.read_vector(kCurBase);
  for (int k = 0; k < ack_delay; ++k) {
    bench.expect(bench.top->lut_swap_req, "swap request dropped before the acknowledge");
    bench.tick();
    ++cycles;
  }
  bench.expect(bench.read_vector(kCurBase) == before, "c_cur changed before the swap acknowledge");
  bench.top->lut_swap_ack = 1;
  bench.tick();
  ++cycles;
  bench.top->lut_swap_ack = 0;
  bool swapped = false;
  for (int k = 0; k < 1000 && !swapped; ++k) {
    bench.tick();
    ++cycles;
    bench.expect(!bench.top->lut_swap_req, "swap request after the acknowledge");
    swapped = bench.top->build_swapped;
  }
  bench.expect(swapped, "no swapped pulse after the copy");
  run.cycles = cycles;
  bench.top->cfg_phase = kPhaseIdle;
  bench.granted = false;
  return run;
}

void compare_entries(Bench& bench, const BuildResult& expected) {
  int wrong = 0;
  std::vector<std::vector<int>> seen(kBranches, std::vector<int>(kEntries, 0));
  for (const auto& write : bench.writes) {
    if (write.branch >= kBranches || write.entry >= kEntries) {
      bench.fail("write outside the bank");
      continue;
    }
    ++seen[write.branch][write.entry];
    const Cint value = expected.entries[write.branch][write.entry];
    const uint32_t mask = (1u << 14) - 1;
    const uint32_t word = (static_cast<uint32_t>(value.real()) & mask) |
                          ((static_cast<uint32_t>(value.imag()) & mask) << 14);
    if (word != write.data) {
      ++wrong;
    }
  }
  int missing = 0;
  for (int b = 0; b < kBranches; ++b) {
    for (int i = 0; i < kEntries; ++i) {
      missing += seen[b][i] != 1;
    }
  }
  bench.expect(wrong == 0, std::to_string(wrong) + " entries differ from the reference build");
  bench.expect(missing == 0, std::to_string(missing) + " entries not written exactly once");
}

void test_build_random(Bench& bench) {
  int slowest = 0;
  for (int round = 0; round < 4; ++round) {
    const auto coef = random_coefs(bench.rng, 0.15);
    const auto current = random_coefs(bench.rng, 0.05);
    bench.load_vector(kNewBase, coef);
    bench.load_vector(kCurBase, current);
    bench.top->cfg_gain_bound = 0x3FFFF;
    const BuildResult expected = reference_build(coef, 0x3FFFF);
    const BuildRun run = run_build(bench, static_cast<int>(bench.rng() % 50), static_cast<int>(bench.rng() % 30));
    bench.expect(run.done == !expected.overflow, "build outcome differs from the reference");
    compare_entries(bench, expected);
    bench.expect(bench.read_vector(kCurBase) == coef, "c_cur is not c_new after the swap");
    bench.expect(run.cycles <= kBuildBudget, "build and swap took " + std::to_string(run.cycles) + " cycles");
    slowest = std::max(slowest, run.cycles);
  }
  bench.note = std::to_string(slowest) + " cycles with the waits";
}

void test_build_identity(Bench& bench) {
  std::vector<Cint> identity(kCoefs, Cint(0, 0));
  identity[0] = Cint(1 << 24, 0);
  bench.load_vector(kNewBase, identity);
  bench.top->cfg_gain_bound = 0x8000;
  const BuildRun run = run_build(bench, 0, 0);
  bench.expect(run.done, "identity build not passed");
  compare_entries(bench, reference_build(identity, 0x8000));
}

void test_build_overflow(Bench& bench) {
  auto coef = random_coefs(bench.rng, 0.02);
  coef[4 * (kBranches - 1) + 3] = Cint(3 << 24, -(3 << 24));
  bench.load_vector(kNewBase, coef);
  bench.top->cfg_gain_bound = 0x100;
  const BuildResult expected = reference_build(coef, 0x100);
  bench.expect(expected.overflow && expected.gain_fail, "stimulus must overflow and fail the gain bound");
  const BuildRun run = run_build(bench, 0, 0);
  bench.expect(run.rejected && run.reason == kReasonOverflow, "no LUT_OVERFLOW reject");
  bench.expect(bench.mark_stale == 1, "reject without mark_stale");
  bench.expect(bench.build_pass == 0, "build_pass on a reject");
  compare_entries(bench, expected);
}

void test_build_gain_bound(Bench& bench) {
  const auto coef = random_coefs(bench.rng, 0.02);
  bench.load_vector(kNewBase, coef);
  const auto current = bench.read_vector(kCurBase);
  // a bound just below the largest static gain of the build
  const BuildResult loose = reference_build(coef, 0x3FFFF);
  int64_t largest = 0;
  for (int i = 0; i < kEntries; ++i) {
    int64_t sr = 0;
    int64_t si = 0;
    for (int b = 0; b < kBranches; ++b) {
      sr += loose.entries[b][i].real();
      si += loose.entries[b][i].imag();
    }
    largest = std::max(largest, 16 * (sr * sr + si * si));
  }
  const int bound = static_cast<int>(std::floor(std::sqrt(static_cast<double>(largest))));
  bench.top->cfg_gain_bound = bound - 1;
  BuildRun run = run_build(bench, 0, 0);
  bench.expect(run.rejected && run.reason == kReasonGainBound, "no GAIN_BOUND reject");
  bench.expect(bench.mark_stale == 1, "reject without mark_stale");
  bench.expect(bench.read_vector(kCurBase) == current, "c_cur changed after a reject");
  // the exact bound passes
  const bool exact_passes = static_cast<int64_t>(bound + 1) * (bound + 1) > largest;
  bench.top->cfg_gain_bound = bound + 1;
  run = run_build(bench, 0, 0);
  bench.expect(run.done == exact_passes, "bound above the largest gain rejected");
}

// an adaptation build holds every grid point above the hold point at its value there
void test_build_peak(Bench& bench) {
  const int shift = 15 - static_cast<int>(std::log2(kEntries));
  auto coef = random_coefs(bench.rng, 0.02);
  coef[3] = Cint(20 << 24, -(12 << 24));
  bench.load_vector(kNewBase, coef);
  bench.top->cfg_gain_bound = 0x3FFFF;
  const BuildResult full = reference_build(coef, 0x3FFFF);
  bench.expect(full.overflow, "stimulus must overflow at the full grid");
  // the same peak outside a run is ignored
  bench.top->cfg_adapt_busy = 0;
  bench.top->cfg_peak = 9000;
  BuildRun run = run_build(bench, 0, 0);
  bench.expect(run.rejected && run.reason == kReasonOverflow, "BUILD did not evaluate at the grid points");
  compare_entries(bench, full);
  int checked = 0;
  const int64_t top_grid = static_cast<int64_t>(kEntries - 1) << shift;
  const int margin = bench.top->hold_margin_eighths;
  for (int64_t peak : {int64_t{0}, int64_t{1}, int64_t{9000}, int64_t{3} << shift, top_grid, int64_t{46340}}) {
    bench.top->cfg_adapt_busy = 1;
    bench.top->cfg_peak = static_cast<uint32_t>(peak);
    const BuildResult expected = reference_build(coef, 0x3FFFF, peak, margin);
    run = run_build(bench, 0, 0);
    bench.expect(run.done == !expected.overflow, "build outcome at peak " + std::to_string(peak));
    compare_entries(bench, expected);
    ++checked;
  }
  bench.expect(!reference_build(coef, 0x3FFFF, 9000, margin).overflow, "stimulus must fit below the hold point");
  bench.top->cfg_adapt_busy = 0;
  bench.top->cfg_peak = 0;
  bench.note = std::to_string(checked) + " peaks";
}

// coefficients outside the 32-bit format reject with COEF_RANGE and leave every vector as it was
void test_coef_range(Bench& bench) {
  // independent samples within a disc of radius 8000, where a large cubic term still gives a small v
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<Complex> y(4096);
  for (auto& sample : y) {
    const Complex value = std::polar(8000.0 * std::sqrt(unit(bench.rng)), 2.0 * M_PI * unit(bench.rng));
    sample = Complex(std::round(value.real()), std::round(value.imag()));
  }
  auto scaled = [&](double gain) {
    std::vector<Complex> v(y.size());
    for (size_t n = 0; n < y.size(); ++n) {
      const double r = std::floor(std::abs(y[n])) / 32768.0;
      const Complex value = y[n] * (1.0 + gain * r * r * r);
      v[n] = Complex(std::round(value.real()), std::round(value.imag()));
    }
    return build_problem(y, v);
  };
  auto load_vectors = [&](const std::vector<Cint>& current) {
    bench.load_vector(kCurBase, current);
    bench.load_vector(kNewBase, random_coefs(bench.rng, 0.05));
    bench.load_vector(kLsBase, random_coefs(bench.rng, 0.05));
  };
  auto snapshot = [&]() {
    std::vector<std::vector<Cint>> vectors;
    for (int base : {kCurBase, kNewBase, kLsBase}) {
      vectors.push_back(bench.read_vector(base));
    }
    return vectors;
  };
  // the stimuli must lie clearly inside and outside the format in double precision
  for (double gain : {100.0, 200.0}) {
    double ratio = 0.0;
    double largest = 0.0;
    for (const auto& value : reference_solution(scaled(gain), 14, &ratio)) {
      largest = std::max({largest, std::abs(value.real()), std::abs(value.imag())});
    }
    bench.expect((gain < 128.0) ? (largest < 120.0) : (largest > 136.0),
                 "reference coefficients reach " + std::to_string(largest));
  }
  bench.top->cfg_lambda = 14;
  bench.top->cfg_pivot_log2 = 1;
  bool rejected = false;
  int reason = 0;

  // a cubic coefficient of 200 does not fit c_ls
  bench.top->cfg_mu = 0x4000;
  bench.load_problem(scaled(200.0));
  load_vectors(random_coefs(bench.rng, 0.05));
  auto before = snapshot();
  bench.run_solve(&rejected, &reason);
  bench.expect(rejected && reason == kReasonCoefRange,
               "c_ls near 200 not rejected for COEF_RANGE, reason " + std::to_string(rejected ? reason : 0) + ", c_ls " +
                   std::to_string(bench.read_vector(kLsBase)[3].real() / 16777216.0));
  bench.expect(snapshot() == before, "a COEF_RANGE reject changed a coefficient vector");

  // c_ls near 100 fits, a step of MU near two from c_cur of -60 does not
  std::vector<Cint> current = random_coefs(bench.rng, 0.05);
  current[3] = Cint(-(int64_t{60} << 24), 0);
  bench.load_problem(scaled(100.0));
  load_vectors(current);
  bench.top->cfg_mu = 0xFFFF;
  before = snapshot();
  bench.run_solve(&rejected, &reason);
  bench.expect(rejected && reason == kReasonCoefRange, "c_new near 250 not rejected for COEF_RANGE");
  bench.expect(snapshot() == before, "an update reject changed a coefficient vector");

  // the same step at MU one half is exact, on the Gram matrix again because the solve factors it in place
  bench.top->cfg_mu = 0x4000;
  bench.load_problem(scaled(100.0));
  bench.run_solve(&rejected, &reason);
  bench.expect(!rejected, "c_new near 20 rejected with reason " + std::to_string(reason));
  const auto ls = bench.read_vector(kLsBase);
  const auto updated = bench.read_vector(kNewBase);
  int wrong = 0;
  for (int i = 0; i < kCoefs; ++i) {
    const int64_t re = damped(ls[i].real(), current[i].real(), 0x4000);
    const int64_t im = damped(ls[i].imag(), current[i].imag(), 0x4000);
    wrong += !fits_coef(re) || !fits_coef(im) || Cint(re, im) != updated[i];
  }
  bench.expect(wrong == 0, "damped update differs in " + std::to_string(wrong) + " coefficients");
  bench.expect(std::abs(ls[3].real() / 16777216.0 - 100.0) < 20.0, "c_ls is not near the cubic coefficient of 100");
  bench.note = "cubic c_ls " + std::to_string(ls[3].real() / 16777216.0);
}

// COEF_RANGE outcome from the double-precision solution: 1 every c_ls within the -40 dB bound rejects, 0 none
// does, 2 either
int range_outcome(const std::vector<Complex>& reference, double* peak) {
  double power = 0.0;
  *peak = 0.0;
  for (const auto& value : reference) {
    power += std::norm(value);
    *peak = std::max({*peak, std::abs(value.real()), std::abs(value.imag())});
  }
  const double slack = std::sqrt(power * 1e-4) + std::ldexp(1.0, -24);
  const double high = std::ldexp(1.0, 7) - std::ldexp(1.0, -24);
  bool surely = false;
  bool maybe = false;
  for (const auto& value : reference) {
    for (double part : {value.real(), value.imag()}) {
      surely |= part - slack > high || part + slack < -128.0;
      maybe |= part + slack > high || part - slack < -128.0;
    }
  }
  return surely ? 1 : (maybe ? 2 : 0);
}

std::vector<std::vector<Cint>> vector_snapshot(Bench& bench) {
  return {bench.read_vector(kCurBase), bench.read_vector(kNewBase), bench.read_vector(kLsBase)};
}

// low-level captures whose solution leaves the format, and PIVOT ahead of COEF_RANGE
void test_coef_range_capture(Bench& bench) {
  bench.top->cfg_mu = 0x4000;
  bool rejected = false;
  int reason = 0;
  std::string text;
  // Below about 300 LSB rms the prescale limit of 15 rounds the top order to zero, which is a PIVOT case.
  // The pivot of the model's words decides which reject a capture expects.
  int range_cases = 0;
  for (double level : {300.0, 600.0, 1200.0, 800.0}) {
    const auto y = ofdm_like(bench.rng, 4096, level, 0.6);
    const Problem problem = build_problem(y, pa_inverse(bench.rng, y));
    double ratio = 0.0;
    double peak = 0.0;
    const int outcome = range_outcome(reference_solution(problem, 14, &ratio), &peak);
    const bool pivot_case = ratio < 1.0;
    const bool range_case = outcome == 1 && ratio > 2.0;
    range_cases += range_case;
    const std::string expected = pivot_case ? "PIVOT" : "COEF_RANGE";
    bench.expect(pivot_case || range_case,
                 "stimulus at rms " + std::to_string(level) + " is neither a clear PIVOT nor a clear COEF_RANGE case "
                 "(largest component " + std::to_string(peak) + ", pivot over loading " + std::to_string(ratio) + ")");
    bench.top->cfg_lambda = 14;
    bench.top->cfg_pivot_log2 = 1;
    bench.load_problem(problem);
    bench.load_vector(kCurBase, random_coefs(bench.rng, 0.05));
    bench.load_vector(kNewBase, random_coefs(bench.rng, 0.05));
    bench.load_vector(kLsBase, random_coefs(bench.rng, 0.05));
    const auto before = vector_snapshot(bench);
    const int cycles = bench.run_solve(&rejected, &reason);
    bench.expect(rejected && reason == (pivot_case ? kReasonPivot : kReasonCoefRange),
                 "capture at rms " + std::to_string(level) + " with a solution of " + std::to_string(peak) +
                     ": expected " + expected + ", seen " +
                     (rejected ? "reason " + std::to_string(reason) : std::string("no reject")));
    bench.expect(vector_snapshot(bench) == before,
                 expected + " at rms " + std::to_string(level) + " changed c_cur, c_new or c_ls");
    bench.expect(cycles <= kSolveBudget, expected + " solve took " + std::to_string(cycles) + " cycles");
    char ratio_text[32];
    std::snprintf(ratio_text, sizeof ratio_text, "%.3g", ratio);
    text += (text.empty() ? "" : ", ") + std::to_string(static_cast<int>(level)) + " rms " +
            (pivot_case ? std::string("PIVOT") : "largest " + std::to_string(static_cast<int>(peak))) +
            " pivot over loading " + ratio_text;
  }
  bench.expect(range_cases >= 2, "stimulus gave " + std::to_string(range_cases) +
                                     " low-level captures outside the coefficient format, not two");

  // an exactly constant envelope of 25 LSB fails both, and the pivot decides
  std::vector<Complex> circle;
  for (int i = -25; i <= 25; ++i) {
    for (int q = -25; q <= 25; ++q) {
      if (i * i + q * q == 625) {
        circle.emplace_back(i, q);
      }
    }
  }
  std::sort(circle.begin(), circle.end(), [](Complex a, Complex b) { return std::arg(a) < std::arg(b); });
  std::vector<Complex> flat(4096);
  size_t point = 0;
  for (auto& sample : flat) {
    point = (point + circle.size() + bench.rng() % 3 - 1) % circle.size();
    sample = circle[point];
  }
  const Problem problem = build_problem(flat, pa_inverse(bench.rng, flat));
  double ratio = 0.0;
  double peak = 0.0;
  const int outcome = range_outcome(reference_solution(problem, 14, &ratio), &peak);
  bench.expect(outcome == 1 && ratio < 2.0, "low-level constant envelope is not a PIVOT and COEF_RANGE case (largest " +
                                                std::to_string(peak) + ", pivot over loading " +
                                                std::to_string(ratio) + ")");
  bench.load_problem(problem);
  const auto before = vector_snapshot(bench);
  bench.run_solve(&rejected, &reason);
  bench.expect(rejected && reason == kReasonPivot,
               "a capture failing the pivot and the range rejected with " +
                   (rejected ? "reason " + std::to_string(reason) : std::string("no reject")) + ", expected PIVOT");
  bench.expect(vector_snapshot(bench) == before, "PIVOT changed c_cur, c_new or c_ls");
  bench.note = text;
}

// damped update one LSB inside and outside the format at both ends
void test_coef_range_update(Bench& bench) {
  const auto y = ofdm_like(bench.rng, 4096, 6000.0, 0.6);
  const Problem problem = build_problem(y, pa_inverse(bench.rng, y));
  bench.top->cfg_lambda = 14;
  bench.top->cfg_pivot_log2 = 1;
  bench.load_problem(problem);
  const std::vector<Cint> small = random_coefs(bench.rng, 0.05);
  bench.load_vector(kCurBase, small);
  bench.top->cfg_mu = 0x8000;
  bool rejected = false;
  int reason = 0;
  bench.run_solve(&rejected, &reason);
  bench.expect(!rejected, "healthy capture rejected with reason " + std::to_string(reason));
  const std::vector<Cint> ls = bench.read_vector(kLsBase);
  bench.expect(bench.read_vector(kNewBase) == ls, "MU 1.0 does not give c_new = c_ls");

  // the parts with the largest and the smallest c_ls reach the upper and the lower limit at MU near two
  const int mu = 0xFFFF;
  int up = 0;
  int down = 0;
  auto part_of = [&](const std::vector<Cint>& vector, int index) {
    return index % 2 ? vector[index / 2].imag() : vector[index / 2].real();
  };
  for (int index = 0; index < 2 * kCoefs; ++index) {
    up = part_of(ls, index) > part_of(ls, up) ? index : up;
    down = part_of(ls, index) < part_of(ls, down) ? index : down;
  }
  auto update = [&](int64_t cur, int64_t target) { return cur + (((target - cur) * mu) >> 15); };
  struct Edge {
    int index;
    int64_t cur;
    bool fits;
    int64_t expected;
  };
  std::vector<Edge> edges;
  for (int upper = 0; upper < 2; ++upper) {
    const int index = upper ? up : down;
    const int64_t target = part_of(ls, index);
    // the update falls as c_cur rises, so search the c_cur where it crosses the limit
    int64_t low = INT32_MIN;
    int64_t high = INT32_MAX;
    auto below_edge = [&](int64_t cur) {
      return upper ? update(cur, target) > INT32_MAX : update(cur, target) >= INT32_MIN;
    };
    if (below_edge(high) || !below_edge(low)) {
      bench.fail("c_ls part " + std::to_string(target) + " cannot reach the " + (upper ? "upper" : "lower") +
                 " limit");
      continue;
    }
    while (high - low > 1) {
      const int64_t middle = low + (high - low) / 2;
      (below_edge(middle) ? low : high) = middle;
    }
    // upper: low is the last c_cur outside; lower: high is the first c_cur outside
    const int64_t inside_cur = upper ? high : low;
    const int64_t outside_cur = upper ? low : high;
    edges.push_back({index, inside_cur, true, update(inside_cur, target)});
    edges.push_back({index, outside_cur, false, update(outside_cur, target)});
  }
  std::string text;
  for (const Edge& edge : edges) {
    std::vector<Cint> current = small;
    Cint& value = current[edge.index / 2];
    value = edge.index % 2 ? Cint(value.real(), edge.cur) : Cint(edge.cur, value.imag());
    bench.load_problem(problem);
    bench.load_vector(kCurBase, current);
    bench.load_vector(kNewBase, small);
    bench.top->cfg_mu = mu;
    const auto before = vector_snapshot(bench);
    bench.run_solve(&rejected, &reason);
    const std::string what = "c_cur part " + std::to_string(edge.index) + " = " + std::to_string(edge.cur) +
                             ", c_ls " + std::to_string(part_of(ls, edge.index)) + ", MU 0xffff, exact update " +
                             std::to_string(edge.expected);
    if (edge.fits) {
      bench.expect(!rejected, what + ": rejected with reason " + std::to_string(reason));
      bench.expect(bench.read_vector(kLsBase) == ls, what + ": c_ls differs from the same solve at MU 1.0");
      const auto updated = bench.read_vector(kNewBase);
      int wrong = 0;
      for (int i = 0; i < kCoefs; ++i) {
        wrong += Cint(damped(ls[i].real(), current[i].real(), mu), damped(ls[i].imag(), current[i].imag(), mu)) !=
                 updated[i];
      }
      bench.expect(wrong == 0, what + ": c_new differs from the exact update in " + std::to_string(wrong) +
                                   " coefficients");
      bench.expect(part_of(updated, edge.index) == edge.expected, what + ": c_new part reads " +
                                                                     std::to_string(part_of(updated, edge.index)));
      bench.expect(bench.read_vector(kCurBase) == current, what + ": the solve changed c_cur");
    } else {
      bench.expect(rejected && reason == kReasonCoefRange,
                   what + ": expected COEF_RANGE, seen " +
                       (rejected ? "reason " + std::to_string(reason) : std::string("no reject")));
      bench.expect(vector_snapshot(bench) == before, what + ": the reject changed c_cur, c_new or c_ls");
    }
    text += (text.empty() ? "" : ", ") + std::to_string(edge.expected);
  }
  bench.note = "updates " + text;
}

void test_build_abort(Bench& bench) {
  const auto coef = random_coefs(bench.rng, 0.1);
  bench.load_vector(kNewBase, coef);
  const auto current = bench.read_vector(kCurBase);
  bench.top->cfg_gain_bound = 0x3FFFF;
  int worst = 0;
  for (int delay : {1, 17, 300, 800}) {
    bench.mark_stale = 0;
    bench.top->cfg_phase = kPhaseBuild;
    bench.top->build_start = 1;
    bench.tick();
    bench.top->build_start = 0;
    for (int k = 0; k < delay; ++k) {
      bench.tick();
    }
    const int waited = bench.abort_phase(false);
    worst = std::max(worst, waited);
    bench.expect(waited <= kAbortLimit, "abort acknowledged after " + std::to_string(waited) + " cycles");
    bench.expect(bench.mark_stale == 1, "abort without mark_stale");
  }
  // abort while waiting for the grant
  bench.mark_stale = 0;
  const BuildRun run = run_build(bench, 0, 0, false);
  bench.expect(run.done, "build before the grant abort did not pass");
  bench.top->cfg_phase = kPhaseSwap;
  for (int k = 0; k < 20; ++k) {
    bench.tick();
  }
  bench.abort_phase(false);
  bench.expect(bench.mark_stale == 1, "abort before the grant without mark_stale");
  bench.expect(bench.read_vector(kCurBase) == current, "c_cur changed after an abort");
  bench.top->cfg_phase = kPhaseIdle;
  bench.note = "abort acknowledged within " + std::to_string(worst) + " cycles";
}

// The specification bounds the error for LAMBDA 0 to 16. Each solve is compared with the
// double-precision solution of the words it was given; the error against the unscaled basis of the
// capture, which adds the rounding of the specified basis and words, is reported. With little
// loading a solution can leave the coefficient format, and then COEF_RANGE is expected instead.
void test_lambda_range(Bench& bench) {
  std::vector<Problem> problems;
  for (int round = 0; round < 2; ++round) {
    const auto wide = ofdm_like(bench.rng, 4096, 4000.0 + 3000.0 * round, 0.6);
    problems.push_back(build_problem(wide, pa_inverse(bench.rng, wide)));
    const auto narrow = ofdm_like(bench.rng, 4096, 2500.0 + 2500.0 * round, 0.12);
    problems.push_back(build_problem(narrow, pa_inverse(bench.rng, narrow)));
  }
  std::string text;
  double worst = -1000.0;
  int solved = 0;
  int outside = 0;
  for (int lambda = 0; lambda <= 16; ++lambda) {
    double worst_capture = -1000.0;
    for (size_t k = 0; k < problems.size(); ++k) {
      double largest = 0.0;
      const int range = range_outcome(reference_solution(problems[k], lambda, nullptr), &largest);
      const SolveOutcome outcome = solve_case(bench, problems[k], lambda, 0, 0x8000, false);
      const std::string what = "LAMBDA " + std::to_string(lambda) + ", capture " + std::to_string(k) +
                               " with a solution of " + std::to_string(largest);
      if (range == 1 || (range == 2 && outcome.rejected)) {
        bench.expect(outcome.rejected && outcome.reason == kReasonCoefRange,
                     what + ": expected COEF_RANGE, seen " +
                         (outcome.rejected ? "reason " + std::to_string(outcome.reason) : std::string("no reject")));
        ++outside;
        continue;
      }
      bench.expect(!outcome.rejected, what + ": rejected with reason " + std::to_string(outcome.reason));
      if (outcome.rejected) {
        continue;
      }
      bench.expect(outcome.error <= kErrorLimitDb, what + ": normalized error " + db_text(outcome.error));
      bench.expect(outcome.cycles <= kSolveBudget, what + ": " + std::to_string(outcome.cycles) + " cycles");
      worst = std::max(worst, outcome.error);
      worst_capture = std::max(worst_capture, outcome.capture_error);
      ++solved;
    }
    if (lambda == 14 || lambda == 16) {
      text += ", " + db_text(worst_capture) + " against the capture at LAMBDA " + std::to_string(lambda);
    }
  }
  const int cases = 17 * static_cast<int>(problems.size());
  bench.expect(4 * solved >= 3 * cases, "stimulus gave " + std::to_string(solved) + " solutions inside the "
                                        "coefficient format of " + std::to_string(cases) + ", fewer than three in four");
  bench.note = std::to_string(solved) + " solved, worst " + db_text(worst) + text + ", " + std::to_string(outside) +
               " outside the format";
}

struct Test {
  const char* name;
  void (*body)(Bench&);
  uint64_t seed;
};

// LAMBDA 31 with PIVOT_LOG2 0 puts the pivot limit below the loading term, at 2^-31 G_ii
void test_lambda_limit(Bench& bench) {
  const auto y = ofdm_like(bench.rng, 4096, 7000.0, 0.6);
  const Problem problem = build_problem(y, pa_inverse(bench.rng, y));
  const SolveOutcome outcome = solve_case(bench, problem, 31, 0, 0x4000, true);
  expect_solved(bench, outcome, "LAMBDA 31");

  // a diagonal Gram matrix of 2^20 gives pivots that are exact powers of two, the edge of the reciprocal
  Problem diagonal;
  diagonal.gram.assign(kCoefs * kCoefs, Cint(0, 0));
  diagonal.cross.assign(kCoefs, Cint(0, 0));
  for (int i = 0; i < kCoefs; ++i) {
    diagonal.gram[i * kCoefs + i] = Cint(int64_t{1} << 20, 0);
    diagonal.cross[i] = Cint((int64_t{1} << 18) * (1 + i % 3), -(int64_t{1} << 17) * (i % 2));
  }
  const SolveOutcome exact = solve_case(bench, diagonal, 31, 0, 0x4000, true);
  expect_solved(bench, exact, "diagonal Gram matrix at LAMBDA 31");
  bench.note = (outcome.rejected ? std::string("rejected")
                                 : db_text(outcome.error) + ", " + db_text(outcome.capture_error) + " against the capture") +
               ", diagonal " +
               (exact.rejected ? std::string("rejected") : db_text(exact.error));
}

// Two nearly collinear bases with opposite cross terms put a regularized solution of about 2^19
// along their difference, beyond the word of the solution vector and far outside the coefficient
// format, while the pivot ratio of about 2^-19 passes at LAMBDA 31.
void test_vector_range(Bench& bench) {
  Problem problem;
  problem.gram.assign(kCoefs * kCoefs, Cint(0, 0));
  problem.cross.assign(kCoefs, Cint(0, 0));
  for (int i = 0; i < kCoefs; ++i) {
    problem.gram[i * kCoefs + i] = Cint(int64_t{1} << 40, 0);
  }
  problem.gram[1] = Cint((int64_t{1} << 40) - (int64_t{1} << 20), 0);
  problem.gram[kCoefs] = problem.gram[1];
  problem.cross[0] = Cint(int64_t{1} << 38, 0);
  problem.cross[1] = Cint(-(int64_t{1} << 38), 0);
  double ratio = 0.0;
  double largest = 0.0;
  for (const auto& value : reference_solution(problem, 31, &ratio)) {
    largest = std::max({largest, std::abs(value.real()), std::abs(value.imag())});
  }
  bench.expect(largest > 4096.0, "reference coefficients reach only " + std::to_string(largest));

  bench.top->cfg_lambda = 31;
  bench.top->cfg_pivot_log2 = 0;
  bench.top->cfg_mu = 0x4000;
  bench.load_problem(problem);
  const std::vector<Cint> current = random_coefs(bench.rng, 0.05);
  bench.load_vector(kCurBase, current);
  bench.load_vector(kNewBase, current);
  bool rejected = false;
  int reason = 0;
  bench.run_solve(&rejected, &reason);
  bench.expect(rejected && reason == kReasonCoefRange,
               "a solution outside the coefficient format gave reject " + std::to_string(rejected) + ", reason " +
                   std::to_string(reason));
  bench.expect(bench.read_vector(kCurBase) == current, "the solve changed c_cur");
  bench.expect(bench.read_vector(kNewBase) == current, "the rejected solve changed c_new");
}

// an abort that meets an idle build unit, as after a reject in the cycle of ABORT, marks nothing stale
void test_build_idle_abort(Bench& bench) {
  const auto current = bench.read_vector(kCurBase);
  bench.mark_stale = 0;
  bench.top->cfg_phase = kPhaseBuild;
  const int waited = bench.abort_phase(false);
  bench.expect(waited == 1, "idle build abort acknowledged after " + std::to_string(waited) + " cycles");
  bench.expect(bench.mark_stale == 0, "idle build abort marked the shadow stale");
  bench.expect(bench.read_vector(kCurBase) == current, "c_cur changed after an idle abort");
  bench.top->cfg_phase = kPhaseIdle;
}

const Test kTests[] = {
    {"healthy", test_healthy, 1},
    {"ill_conditioned", test_ill_conditioned, 2},
    {"constant_envelope", test_constant_envelope, 3},
    {"zero_basis", test_zero_basis, 4},
    {"solve_abort", test_solve_abort, 5},
    {"build_identity", test_build_identity, 6},
    {"build_random", test_build_random, 7},
    {"build_overflow", test_build_overflow, 8},
    {"build_gain_bound", test_build_gain_bound, 9},
    {"build_abort", test_build_abort, 10},
    {"build_peak", test_build_peak, 12},
    {"coef_range", test_coef_range, 13},
    {"coef_range_capture", test_coef_range_capture, 14},
    {"coef_range_update", test_coef_range_update, 15},
    {"lambda_limit", test_lambda_limit, 16},
    {"build_idle_abort", test_build_idle_abort, 17},
    {"vector_range", test_vector_range, 18},
    {"abort_at_answer", test_abort_at_answer, 19},
    {"lambda_range", test_lambda_range, 20},
};

const Test kMeasurements[] = {
    {"sweep", test_sweep, 11},
};

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> selected;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg == "--test" && k + 1 < argc) {
      selected.push_back(argv[++k]);
    } else if (arg == "--cases" && k + 1 < argc) {
      cases_path = argv[++k];
    } else {
      std::fprintf(stderr, "unknown argument %s\n", arg.c_str());
      return 2;
    }
  }
  int passed = 0;
  int failed = 0;
  int matched = 0;
  auto run = [&](const Test& test) {
    ++matched;
    Bench bench(test.name, test.seed);
    try {
      test.body(bench);
    } catch (const std::exception& error) {
      bench.fail(std::string("exception: ") + error.what());
    }
    if (bench.errors.empty()) {
      ++passed;
      std::printf("PASS %s (MEM_DEPTH %d, LUT_ENTRIES %d%s%s)\n", test.name, kDepth, kEntries,
                  bench.note.empty() ? "" : ", ", bench.note.c_str());
    } else {
      ++failed;
      std::printf("FAIL %s (MEM_DEPTH %d, LUT_ENTRIES %d): %s\n", test.name, kDepth, kEntries,
                  bench.errors.front().c_str());
      std::ofstream file(cases_path, std::ios::app);
      file << "failures of " << test.name << ":\n";
      for (const auto& error : bench.errors) {
        file << "  " << error << "\n";
      }
    }
    std::fflush(stdout);
  };
  for (const auto& test : kTests) {
    if (selected.empty() || std::find(selected.begin(), selected.end(), test.name) != selected.end()) {
      run(test);
    }
  }
  for (const auto& test : kMeasurements) {
    if (std::find(selected.begin(), selected.end(), test.name) != selected.end()) {
      run(test);
    }
  }
  if (!selected.empty() && matched != static_cast<int>(selected.size())) {
    std::printf("unknown test name\n");
    ++failed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
