#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_align.h"
#include "hmp_align_farrow.h"
#include "../common/tb_common.h"
#include "verilated.h"

#ifndef HMP_CAPTURE_LEN
#define HMP_CAPTURE_LEN 4096
#endif
#ifndef HMP_REAL_ARRAY
#define HMP_REAL_ARRAY 0
#endif

namespace {

constexpr int kLen = HMP_CAPTURE_LEN;
constexpr int kWords = kLen / 2;
constexpr int kLanes = 4;
constexpr int kOperandBits = 18;
constexpr int kAccBits = 48;
constexpr int kMacLatency = 4;
constexpr int kReadLatency = 2;
constexpr int kMaxLag = 64;
constexpr int kPhaseAlign = 3;
constexpr int kRejectAlignRange = 4;
// the latest abort acknowledge, 63 cycles after the cycle in which the abort rises
constexpr int kAbortLimit = 63;

// the specification's alignment budget for the default capture, scaled with the capture length
constexpr uint64_t kCycleBudget = 60000ull * kLen / 4096;
constexpr uint64_t kWatchdog = 200000;

// tolerances of the checks against the known delay, gain and double-precision samples
// the delay error of the envelope fit grows as the capture shrinks
const double kDelayTolerance = 0.05 * std::sqrt(4096.0 / kLen);
constexpr double kGainTolerance = 0.01;
constexpr double kTruthErrorDb = -30.0;

constexpr double kBurstHalfWidth = 128.0;

std::string cases_path = "build/unit/cases/align.txt";

using Complex = std::complex<double>;
using Iq = hmp::Iq;
using tb::Abort;
using tb::get_signed;
using tb::put_bits;
using tb::wrap;

int64_t round_shift(int64_t value, int shift) { return (value + (int64_t{1} << (shift - 1))) >> shift; }

int32_t saturate(int64_t value) { return static_cast<int32_t>(std::clamp<int64_t>(value, -32767, 32767)); }

// ---------------------------------------------------------------------------------------------
// alignment as the specification defines it, written without reference to the RTL structure

struct Result {
  bool reject = false;
  int delay = 0;
  int frac = 0;
  int mu = 0;
  int base = 0;
  int gain_i = 0;
  int gain_q = 0;
  int n_first = 0;
  int n_last = 0;
  std::array<int64_t, kFarrowTaps> taps{};
  std::vector<Iq> filtered;
  std::vector<Iq> aligned;
};

int64_t measure(const Iq& x) {
  const int64_t a = std::abs(x.i);
  const int64_t b = std::abs(x.q);
  const int64_t larger = std::max(a, b);
  const int64_t smaller = std::min(a, b);
  return larger + (smaller >> 2) + (smaller >> 3);
}

int gain_component(int64_t numerator, int64_t power) {
  if (power == 0) {
    return 0;
  }
  const __int128 magnitude = numerator < 0 ? -static_cast<__int128>(numerator) : numerator;
  int64_t value = 32767;
  if (magnitude < static_cast<__int128>(power) * 8) {
    const int64_t quotient = static_cast<int64_t>((magnitude << 13) / power);
    value = std::min<int64_t>((quotient + 1) >> 1, 32767);
  }
  return static_cast<int>(numerator < 0 ? -value : value);
}

Result align_model(const std::vector<Iq>& v, const std::vector<Iq>& y) {
  Result result;
  std::vector<int64_t> env_v(kLen);
  std::vector<int64_t> env_y(kLen);
  for (int m = 0; m < kLen; ++m) {
    env_v[m] = measure(v[m]) >> 4;
    env_y[m] = measure(y[m]) >> 2;
  }
  std::vector<int64_t> corr(2 * kMaxLag + 1);
  for (int d = -kMaxLag; d <= kMaxLag; ++d) {
    int64_t sum = 0;
    for (int m = kMaxLag; m <= kLen - kMaxLag - 1; ++m) {
      const int n = m + d;
      sum += env_v[m] * ((n >= 0 && n < kLen) ? env_y[n] : 0);
    }
    corr[d + kMaxLag] = sum;
  }
  int peak = -kMaxLag;
  for (int d = -kMaxLag; d <= kMaxLag; ++d) {
    if (corr[d + kMaxLag] > corr[peak + kMaxLag]) {
      peak = d;
    }
  }
  result.delay = peak;
  if (peak == -kMaxLag || peak == kMaxLag) {
    result.reject = true;
    return result;
  }

  // parabolic vertex, rounded to 15 fractional bits
  const int64_t left = corr[peak - 1 + kMaxLag];
  const int64_t centre = corr[peak + kMaxLag];
  const int64_t right = corr[peak + 1 + kMaxLag];
  const int64_t numerator = right - left;
  const int64_t denominator = 2 * (2 * centre - left - right);
  const int64_t quotient = static_cast<int64_t>((static_cast<__int128>(std::abs(numerator)) << 16) / denominator);
  const int64_t rounded = (quotient + 1) >> 1;
  result.frac = static_cast<int>(numerator < 0 ? -rounded : rounded);
  result.base = result.frac < 0 ? peak - 1 : peak;
  result.mu = result.frac < 0 ? 32768 + result.frac : result.frac;

  for (int k = 0; k < kFarrowTaps; ++k) {
    int64_t tap = kFarrowCoef[k][3];
    for (int p = 2; p >= 0; --p) {
      tap = kFarrowCoef[k][p] + ((tap * result.mu + (1 << 14)) >> 15);
    }
    result.taps[k] = tap;
  }

  result.n_first = std::max(0, 3 - result.base);
  result.n_last = std::min(kLen - 1, kLen - 5 - result.base);
  result.filtered.assign(kLen, Iq{});
  for (int n = result.n_first; n <= result.n_last; ++n) {
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (int k = 0; k < kFarrowTaps; ++k) {
      const Iq& x = y[n + result.base - 3 + k];
      sum_i += result.taps[k] * x.i;
      sum_q += result.taps[k] * x.q;
    }
    result.filtered[n] = Iq{saturate(round_shift(sum_i, 15)), saturate(round_shift(sum_q, 15))};
  }

  int64_t power = 0;
  int64_t cross_i = 0;
  int64_t cross_q = 0;
  for (int n = 0; n < kLen; ++n) {
    const Iq& f = result.filtered[n];
    power += int64_t{f.i} * f.i + int64_t{f.q} * f.q;
    cross_i += int64_t{v[n].i} * f.i + int64_t{v[n].q} * f.q;
    cross_q += int64_t{v[n].q} * f.i - int64_t{v[n].i} * f.q;
  }
  result.gain_i = gain_component(cross_i, power);
  result.gain_q = gain_component(cross_q, power);

  result.aligned.assign(kLen, Iq{});
  for (int n = 0; n < kLen; ++n) {
    const Iq& f = result.filtered[n];
    const int64_t out_i = int64_t{result.gain_i} * f.i - int64_t{result.gain_q} * f.q;
    const int64_t out_q = int64_t{result.gain_i} * f.q + int64_t{result.gain_q} * f.i;
    result.aligned[n] = Iq{saturate(round_shift(out_i, 12)), saturate(round_shift(out_q, 12))};
  }
  return result;
}

// the same alignment in double precision at the reported delay: taps, filter and gain unquantized, except
// that a gain saturated by the specification is used as it is
std::vector<Complex> align_double(const std::vector<Iq>& v, const std::vector<Iq>& y, const Result& result) {
  const double mu = result.mu / 32768.0;
  std::array<double, kFarrowTaps> taps{};
  for (int k = 0; k < kFarrowTaps; ++k) {
    double tap = 0.0;
    for (int p = kFarrowOrder - 1; p >= 0; --p) {
      tap = tap * mu + kFarrowCoef[k][p] / 65536.0;
    }
    taps[k] = tap;
  }
  std::vector<Complex> filtered(kLen);
  for (int n = result.n_first; n <= result.n_last; ++n) {
    Complex sum = 0.0;
    for (int k = 0; k < kFarrowTaps; ++k) {
      const Iq& x = y[n + result.base - 3 + k];
      sum += taps[k] * Complex(x.i, x.q);
    }
    filtered[n] = 2.0 * sum;
  }
  Complex cross = 0.0;
  double power = 0.0;
  for (int n = 0; n < kLen; ++n) {
    cross += Complex(v[n].i, v[n].q) * std::conj(filtered[n]);
    power += std::norm(filtered[n]);
  }
  Complex gain = power > 0.0 ? cross / power : 0.0;
  if (std::abs(result.gain_i) == 32767 || std::abs(result.gain_q) == 32767) {
    gain = Complex(result.gain_i / 4096.0, result.gain_q / 4096.0);
  }
  for (auto& value : filtered) {
    value *= gain;
  }
  return filtered;
}

// ---------------------------------------------------------------------------------------------
// stimulus: a band-limited signal made of tones, so it can be evaluated at any delay

struct Scene {
  double delay = 0.0;
  double level_v = 6000.0;
  double level_y = 1500.0;
  double rotation = 0.0;
  double noise = 0.5;
  int tones = 96;
  double band = 0.065;
  bool burst = false;
};

struct Capture {
  std::vector<Iq> v;
  std::vector<Iq> y;
  Complex expected_gain;
};

Capture make_capture(const Scene& scene, std::mt19937_64& rng) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::vector<double> freq(scene.tones);
  std::vector<Complex> weight(scene.tones);
  double total = 0.0;
  for (int t = 0; t < scene.tones; ++t) {
    freq[t] = (2.0 * unit(rng) - 1.0) * scene.band;
    weight[t] = std::polar(0.5 + unit(rng), 2.0 * M_PI * unit(rng));
    total += std::norm(weight[t]);
  }
  const double scale = 1.0 / std::sqrt(total);
  auto signal = [&](double time) {
    Complex sum = 0.0;
    for (int t = 0; t < scene.tones; ++t) {
      sum += weight[t] * std::polar(1.0, 2.0 * M_PI * freq[t] * time);
    }
    return sum * scale;
  };
  Capture capture;
  capture.v.resize(kLen);
  capture.y.resize(kLen);
  const Complex rotation = std::polar(1.0, scene.rotation);
  // a raised-cosine burst of fixed phase has an envelope correlation that falls on both sides of the delay,
  // so a delay at or past the end of the lag range peaks there; a rotating phase would add envelope ripple
  auto burst = [&](double time) {
    const double offset = (time - kLen / 2.0) / kBurstHalfWidth;
    return Complex(std::abs(offset) < 1.0 ? 0.5 * (1.0 + std::cos(M_PI * offset)) : 0.0, 0.0);
  };
  auto source = [&](double time) { return scene.burst ? burst(time) : signal(time); };
  for (int n = 0; n < kLen; ++n) {
    const Complex reference = scene.level_v * source(n);
    capture.v[n] = Iq{saturate(std::lround(reference.real())), saturate(std::lround(reference.imag()))};
    const Complex observed = scene.level_y * rotation * source(n - scene.delay);
    auto quantize = [&](double value) {
      return static_cast<int32_t>(std::clamp<long>(std::lround(value + scene.noise * gauss(rng)), -8191, 8191));
    };
    capture.y[n] = Iq{quantize(observed.real()), quantize(observed.imag())};
  }
  // y' = g (2 y) lines up with v
  capture.expected_gain = scene.level_v / (2.0 * scene.level_y) * std::conj(rotation);
  return capture;
}

double error_db(const std::vector<Complex>& measured, const std::vector<Complex>& wanted, int first, int last) {
  double error = 0.0;
  double power = 0.0;
  for (int n = first; n <= last; ++n) {
    error += std::norm(measured[n] - wanted[n]);
    power += std::norm(wanted[n]);
  }
  return 10.0 * std::log10(std::max(error, 1e-30) / std::max(power, 1e-30));
}

// ---------------------------------------------------------------------------------------------
// bench: capture rams, array model and the phase handshake

struct Issue {
  uint64_t due = 0;
  unsigned clear = 0;
  std::array<int64_t, kLanes> re{};
  std::array<int64_t, kLanes> im{};
};

struct Bench : tb::BenchBase<Vtb_align> {
  uint64_t cycle = 0;

  std::vector<uint64_t> ref_mem = std::vector<uint64_t>(kWords);
  std::vector<uint64_t> obs_mem = std::vector<uint64_t>(kWords);
  std::deque<std::pair<uint64_t, uint64_t>> ref_reads;
  std::deque<std::pair<uint64_t, uint64_t>> obs_reads;

  std::array<int64_t, kLanes> acc_re{};
  std::array<int64_t, kLanes> acc_im{};
  std::deque<Issue> issues;

  bool running = false;
  bool aborting = false;
  uint64_t start_cycle = 0;
  uint64_t abort_cycle = 0;
  bool saw_done = false;
  bool saw_reject = false;
  bool saw_ack = false;
  int reason = 0;
  uint64_t answer_cycle = 0;

  Bench(const std::string& name, uint64_t seed, bool random_init) : BenchBase(seed, random_init, name.c_str()) {
    top->clk = 0;
    top->rst_n = 0;
    top->eval();
  }

  // failures carry their cycle
  void fail(const std::string& message) {
    if (errors.size() < 50) {
      errors.push_back("cycle " + std::to_string(cycle) + ": " + message);
    }
  }

  void expect(bool condition, const std::string& message) {
    if (!condition) {
      fail(message);
    }
  }

  void load(const Capture& capture) {
    for (int w = 0; w < kWords; ++w) {
      ref_mem[w] = tb::pack_pair(capture.v[2 * w], capture.v[2 * w + 1]);
      obs_mem[w] = tb::pack_pair(capture.y[2 * w], capture.y[2 * w + 1]);
    }
  }

  std::vector<Iq> observation() const {
    std::vector<Iq> samples(kLen);
    for (int w = 0; w < kWords; ++w) {
      samples[2 * w] = tb::unpack_iq(static_cast<uint32_t>(obs_mem[w]));
      samples[2 * w + 1] = tb::unpack_iq(static_cast<uint32_t>(obs_mem[w] >> 32));
    }
    return samples;
  }

  void clock() {
    top->clk = 1;
    top->eval();
    ++cycle;
    if (context->gotError()) {
      fail("assertion failed in the checker");
      context->gotError(false);
    }
    serve();
    top->clk = 0;
    top->eval();
    if (cycle > kWatchdog * 4) {
      throw Abort("watchdog");
    }
  }

  // models of the cycle that has just begun
  void serve() {
    if (!top->rst_n) {
      issues.clear();
      ref_reads.clear();
      obs_reads.clear();
      top->model_acc_valid = 0;
      return;
    }

    // array: results of the issues that are due in this cycle
    bool valid = false;
    while (!issues.empty() && issues.front().due == cycle) {
      const Issue& issue = issues.front();
      for (int l = 0; l < kLanes; ++l) {
        const bool clear = (issue.clear >> l) & 1;
        acc_re[l] = wrap((clear ? 0 : acc_re[l]) + issue.re[l], kAccBits);
        acc_im[l] = wrap((clear ? 0 : acc_im[l]) + issue.im[l], kAccBits);
      }
      valid = true;
      issues.pop_front();
    }
    top->model_acc_valid = valid;
    for (int l = 0; l < kLanes; ++l) {
      put_bits(top->model_acc_re, kAccBits * l, kAccBits, static_cast<uint64_t>(acc_re[l]));
      put_bits(top->model_acc_im, kAccBits * l, kAccBits, static_cast<uint64_t>(acc_im[l]));
    }
    if (HMP_REAL_ARRAY && valid) {
      for (int l = 0; l < kLanes; ++l) {
        expect(get_signed(top->acc_re, kAccBits * l, kAccBits) == acc_re[l] &&
                   get_signed(top->acc_im, kAccBits * l, kAccBits) == acc_im[l],
               "array accumulator of lane " + std::to_string(l) + " differs from the interface definition");
      }
    }
    if (top->mac_enable) {
      expect(running, "array issue outside the phase");
      Issue issue;
      issue.due = cycle + kMacLatency;
      issue.clear = top->mac_clear;
      for (int l = 0; l < kLanes; ++l) {
        const int lsb = kOperandBits * l;
        const int64_t a_re = get_signed(top->mac_a_re, lsb, kOperandBits);
        const int64_t a_im = get_signed(top->mac_a_im, lsb, kOperandBits);
        const int64_t b_re = get_signed(top->mac_b_re, lsb, kOperandBits);
        const int64_t b_im = get_signed(top->mac_b_im, lsb, kOperandBits);
        const int64_t c_re = get_signed(top->mac_c_re, lsb, kOperandBits);
        const int64_t c_im = get_signed(top->mac_c_im, lsb, kOperandBits);
        switch (top->mac_op) {
          case 0:
            issue.re[l] = a_re * b_re - a_im * b_im;
            issue.im[l] = a_re * b_im + a_im * b_re;
            break;
          case 1:
            issue.re[l] = a_re * b_re + a_im * b_im;
            issue.im[l] = a_im * b_re - a_re * b_im;
            break;
          case 2:
            issue.re[l] = a_re * b_re + a_im * b_im;
            issue.im[l] = a_re * c_re + a_im * c_im;
            break;
          default:
            fail("undefined array operation");
        }
      }
      issues.push_back(issue);
    }

    // capture rams: read data of requests made two cycles ago, then this cycle's request
    auto ram = [&](bool enable, bool write, uint32_t addr, uint64_t wdata, std::vector<uint64_t>& mem,
                   std::deque<std::pair<uint64_t, uint64_t>>& reads, const char* name) -> uint64_t {
      uint64_t rdata = 0xDEADBEEFDEADBEEFull ^ cycle;
      while (!reads.empty() && reads.front().first <= cycle) {
        if (reads.front().first == cycle) {
          rdata = reads.front().second;
        }
        reads.pop_front();
      }
      if (enable) {
        expect(running, std::string(name) + " ram access outside the phase");
        if (addr >= static_cast<uint32_t>(kWords)) {
          fail(std::string(name) + " ram address " + std::to_string(addr) + " outside the capture");
        } else if (write) {
          mem[addr] = wdata;
        } else {
          reads.emplace_back(cycle + kReadLatency, mem[addr]);
        }
      }
      return rdata;
    };
    top->ref_rdata = ram(top->ref_enable, top->ref_write, top->ref_addr, top->ref_wdata, ref_mem, ref_reads, "reference");
    top->obs_rdata = ram(top->obs_enable, top->obs_write, top->obs_addr, top->obs_wdata, obs_mem, obs_reads, "observation");
    expect(!(top->ref_enable && top->ref_write), "write to the reference capture");
    expect(!top->phase_swapped, "swapped driven by the alignment");

    // handshake
    const bool done = top->phase_done;
    const bool reject = top->phase_reject;
    const bool ack = top->phase_abort_ack;
    expect(int{done} + int{reject} + int{ack} <= 1, "two answers in one cycle");
    if (done || reject) {
      expect(running && !aborting, "answer without a running phase");
      saw_done = done;
      saw_reject = reject;
      reason = top->phase_reason;
      answer_cycle = cycle;
      running = false;
    }
    if (ack) {
      expect(aborting, "abort acknowledge without an abort");
      expect(cycle - abort_cycle <= kAbortLimit, "abort acknowledge more than 63 cycles after the abort");
      saw_ack = true;
      aborting = false;
      running = false;
    }
    top->phase_start = 0;
    top->phase_abort = aborting;
    top->phase_now = (running || aborting) ? kPhaseAlign : 0;
  }

  void reset(int cycles) {
    top->rst_n = 0;
    top->phase_start = 0;
    top->phase_abort = 0;
    top->phase_now = 0;
    running = false;
    aborting = false;
    for (int k = 0; k < cycles; ++k) {
      clock();
    }
    top->rst_n = 1;
    top->eval();
    // the unit leaves reset one cycle after its rst_n rises
    clock();
  }

  void run(uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; ++k) {
      clock();
    }
  }

  void start() {
    saw_done = false;
    saw_reject = false;
    saw_ack = false;
    running = true;
    start_cycle = cycle;
    top->phase_start = 1;
    top->phase_now = kPhaseAlign;
    top->eval();
    clock();
  }

  // returns the cycles from the start pulse to the answer
  uint64_t wait_answer() {
    while (running) {
      if (cycle - start_cycle > kWatchdog) {
        throw Abort("no answer from the alignment");
      }
      clock();
    }
    return answer_cycle - start_cycle;
  }

  void abort() {
    aborting = true;
    abort_cycle = cycle;
    top->phase_abort = 1;
    top->eval();
    while (aborting) {
      clock();
      if (cycle - abort_cycle > 2 * kAbortLimit) {
        throw Abort("no abort acknowledge");
      }
    }
    top->phase_abort = 0;
  }

  // quiet ports after the answer
  void expect_quiet(int cycles) {
    for (int k = 0; k < cycles; ++k) {
      clock();
      expect(!top->ref_enable && !top->obs_enable && !top->mac_enable, "port active after the answer");
      expect(!top->phase_done && !top->phase_reject, "answer after the phase ended");
    }
  }
};

void expect_stimulus(Bench& bench, bool condition, const std::string& what) {
  if (!condition) {
    bench.fail("stimulus missed its purpose: " + what);
  }
}

// ---------------------------------------------------------------------------------------------
// checks of one alignment

void check_result(Bench& bench, const Capture& capture, const Scene& scene, uint64_t cycles) {
  const Result model = align_model(capture.v, capture.y);
  const int delay = static_cast<int8_t>(bench.top->align_delay);
  bench.expect(delay == model.delay,
               "integer delay " + std::to_string(delay) + ", specification " + std::to_string(model.delay));
  if (model.reject) {
    bench.expect(bench.saw_reject && bench.reason == kRejectAlignRange, "peak at the range end not rejected");
    return;
  }
  bench.expect(bench.saw_done, "alignment did not finish");
  bench.expect(cycles <= kCycleBudget,
               "alignment took " + std::to_string(cycles) + " cycles, budget " + std::to_string(kCycleBudget));

  const int frac = static_cast<int16_t>(bench.top->align_frac);
  const Iq gain = tb::unpack_iq(bench.top->align_gain);
  bench.expect(frac == model.frac, "fraction " + std::to_string(frac) + ", specification " + std::to_string(model.frac));
  bench.expect(gain.i == model.gain_i && gain.q == model.gain_q,
               "gain (" + std::to_string(gain.i) + ", " + std::to_string(gain.q) + "), specification (" +
                   std::to_string(model.gain_i) + ", " + std::to_string(model.gain_q) + ")");
  bench.expect(static_cast<int>(bench.top->n_first) == model.n_first && static_cast<int>(bench.top->n_last) == model.n_last,
               "range " + std::to_string(bench.top->n_first) + " to " + std::to_string(bench.top->n_last) +
                   ", specification " + std::to_string(model.n_first) + " to " + std::to_string(model.n_last));

  // aligned samples, bit-exact
  const std::vector<Iq> aligned = bench.observation();
  int mismatches = 0;
  for (int n = 0; n < kLen; ++n) {
    if (aligned[n].i != model.aligned[n].i || aligned[n].q != model.aligned[n].q) {
      if (mismatches++ < 4) {
        bench.fail("aligned sample " + std::to_string(n) + " (" + std::to_string(aligned[n].i) + ", " +
                   std::to_string(aligned[n].q) + "), specification (" + std::to_string(model.aligned[n].i) + ", " +
                   std::to_string(model.aligned[n].q) + ")");
      }
    }
  }
  bench.expect(mismatches == 0, std::to_string(mismatches) + " aligned samples differ from the specification");

  // against the double-precision alignment at the same delay, and against the known delay and gain
  std::vector<Complex> measured(kLen);
  std::vector<Complex> truth(kLen);
  for (int n = 0; n < kLen; ++n) {
    measured[n] = Complex(aligned[n].i, aligned[n].q);
    truth[n] = Complex(capture.v[n].i, capture.v[n].q);
  }
  const std::vector<Complex> reference = align_double(capture.v, capture.y, model);
  const double double_db = error_db(measured, reference, model.n_first, model.n_last);
  // the bound is four times the rounding noise of the filtered and the aligned samples
  double power = 0.0;
  for (int n = model.n_first; n <= model.n_last; ++n) {
    power += std::norm(reference[n]);
  }
  power /= model.n_last - model.n_first + 1;
  const double gain_power =
      (static_cast<double>(model.gain_i) * model.gain_i + static_cast<double>(model.gain_q) * model.gain_q) /
      (4096.0 * 4096.0);
  const double double_bound_db = 10.0 * std::log10(4.0 * (gain_power + 1.0) / 6.0 / power);
  const double truth_db = error_db(measured, truth, model.n_first, model.n_last);
  const double total_delay = delay + frac / 32768.0;
  const Complex gain_value(gain.i / 4096.0, gain.q / 4096.0);
  const double gain_error = std::abs(gain_value - capture.expected_gain) / std::abs(capture.expected_gain);
  bench.expect(double_db <= double_bound_db, "aligned samples " + std::to_string(double_db) + " dB from double precision, bound " +
                                                std::to_string(double_bound_db));
  bench.expect(std::abs(total_delay - scene.delay) <= kDelayTolerance,
               "delay " + std::to_string(total_delay) + ", known " + std::to_string(scene.delay));
  if (std::abs(capture.expected_gain) < 7.9) {
    bench.expect(gain_error <= kGainTolerance, "gain error " + std::to_string(gain_error));
    bench.expect(truth_db <= kTruthErrorDb, "aligned samples " + std::to_string(truth_db) + " dB from the reference");
  }
  char text[200];
  std::snprintf(text, sizeof text, "delay %.4f (known %.4f), gain error %.2e, %.1f dB to double, %.1f dB to v, %llu cycles",
                total_delay, scene.delay, gain_error, double_db, truth_db, static_cast<unsigned long long>(cycles));
  bench.note = text;
}

void align_once(Bench& bench, const Scene& scene) {
  const Capture capture = make_capture(scene, bench.rng);
  bench.load(capture);
  bench.start();
  const uint64_t cycles = bench.wait_answer();
  check_result(bench, capture, scene, cycles);
  bench.expect_quiet(20);
}

// ---------------------------------------------------------------------------------------------
// tests

Scene scene_at(double delay) {
  Scene scene;
  scene.delay = delay;
  scene.rotation = 0.9;
  return scene;
}

void test_delay(Bench& bench, double delay) {
  bench.reset(2);
  align_once(bench, scene_at(delay));
}

void test_reject(Bench& bench, double delay) {
  bench.reset(2);
  Scene scene = scene_at(delay);
  scene.burst = true;
  const Capture capture = make_capture(scene, bench.rng);
  bench.load(capture);
  const std::vector<Iq> before = bench.observation();
  bench.start();
  const uint64_t cycles = bench.wait_answer();
  check_result(bench, capture, scene, cycles);
  expect_stimulus(bench, bench.saw_reject, "a reject at the end of the lag range");
  const std::vector<Iq> after = bench.observation();
  bool same = true;
  for (int n = 0; n < kLen; ++n) {
    same = same && before[n].i == after[n].i && before[n].q == after[n].q;
  }
  bench.expect(same, "a rejected alignment changed the observation capture");
  bench.expect_quiet(20);
  bench.note = "rejected after " + std::to_string(cycles) + " cycles, delay register " +
               std::to_string(static_cast<int8_t>(bench.top->align_delay));
}

void test_gains(Bench& bench) {
  bench.reset(2);
  const double rotations[] = {0.0, 1.7, -2.6, 3.1};
  const double levels[] = {1500.0, 400.0, 2200.0, 900.0};
  std::string summary;
  for (int k = 0; k < 4; ++k) {
    Scene scene = scene_at(-3.3 + 2.2 * k);
    scene.rotation = rotations[k];
    scene.level_y = levels[k];
    align_once(bench, scene);
    summary += (k ? "; " : "") + bench.note;
  }
  bench.note = summary;
}

void test_gain_saturated(Bench& bench) {
  bench.reset(2);
  Scene scene = scene_at(2.4);
  scene.level_y = 200.0;
  scene.rotation = 0.3;
  align_once(bench, scene);
  const Iq gain = tb::unpack_iq(bench.top->align_gain);
  expect_stimulus(bench, gain.i == 32767, "a saturated gain");
}

// abort a run some cycles after it enters a state, false where the run never reaches it
bool abort_in_state(Bench& bench, const Scene& scene, int state, uint64_t offset, const std::string& point) {
  bench.load(make_capture(scene, bench.rng));
  bench.start();
  while (bench.running && bench.top->unit_state != state) {
    bench.clock();
  }
  bench.run(offset);
  if (!bench.running || bench.top->unit_state != state) {
    bench.fail("abort point " + point + " missed");
    if (bench.running) {
      bench.wait_answer();
    }
    return false;
  }
  bench.abort();
  bench.expect_quiet(80);
  return true;
}

void test_abort(Bench& bench) {
  bench.reset(2);
  // abort while idle, then on entry to every pass of the alignment and in its middle
  bench.abort();
  bench.expect(bench.saw_ack, "no acknowledge for an abort while idle");
  struct Point {
    int state;
    uint64_t offset;
  };
  const Point points[] = {{1, 0}, {1, 1}, {1, 900}, {2, 0}, {2, 5}, {3, 0}, {3, 10}, {4, 0}, {4, 7},
                          {5, 0}, {5, 1}, {5, 1500}, {6, 0}, {6, 700}, {7, 0}, {7, 20}, {8, 0}, {8, 1001}};
  int aborted = 0;
  for (const Point& point : points) {
    const uint64_t offset = point.offset * kLen / 4096;
    const std::string label = std::to_string(point.state) + "+" + std::to_string(offset);
    if (abort_in_state(bench, scene_at(-17.4), point.state, offset, label)) {
      ++aborted;
    }
  }
  align_once(bench, scene_at(11.6));
  bench.note = std::to_string(aborted) + " aborts, then " + bench.note;
}

void test_abort_filter(Bench& bench) {
  bench.reset(2);
  // abort on consecutive cycles of the filter pass, where a sample can be held for the next cycle,
  // at its start and in its middle, where a pair waits for a write slot
  constexpr int kStateFilter = 5;
  const uint64_t middle = 600 * kLen / 4096;
  const uint64_t offsets[] = {2, 3, 4, 5, middle, middle + 1, middle + 2, middle + 3};
  int aborted = 0;
  for (const uint64_t offset : offsets) {
    if (!abort_in_state(bench, scene_at(offset < middle ? -9.3 : 0.0), kStateFilter, offset, "filter+" + std::to_string(offset))) {
      continue;
    }
    ++aborted;
    align_once(bench, scene_at(2.7 * static_cast<double>(offset % 16)));
  }
  bench.note = std::to_string(aborted) + " aborts in the filter pass, last " + bench.note;
}

void test_reset_mid_run(Bench& bench) {
  bench.reset(2);
  bench.load(make_capture(scene_at(21.2), bench.rng));
  bench.start();
  bench.run(36000 * kLen / 4096);
  bench.reset(3);
  bench.expect_quiet(10);
  align_once(bench, scene_at(-21.7));
}

// one cycle of reset as the first reset from random initial state, and in the middle of a run
void test_short_reset(Bench& bench) {
  bench.reset(1);
  bench.load(make_capture(scene_at(-9.3), bench.rng));
  bench.start();
  bench.run(20000 * kLen / 4096);
  bench.reset(1);
  bench.expect_quiet(10);
  align_once(bench, scene_at(17.6));
}

void test_back_to_back(Bench& bench) {
  bench.reset(2);
  std::string summary;
  for (double delay : {4.45, -4.45, 0.0}) {
    align_once(bench, scene_at(delay));
    summary += (summary.empty() ? "" : "; ") + bench.note;
  }
  bench.note = summary;
}

void test_random(Bench& bench) {
  bench.reset(1 + static_cast<int>(bench.rng() % 4));
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  double worst = 0.0;
  for (int k = 0; k < 6; ++k) {
    Scene scene;
    scene.delay = (2.0 * unit(bench.rng) - 1.0) * 63.4;
    scene.rotation = 2.0 * M_PI * unit(bench.rng);
    scene.level_y = 600.0 + 1600.0 * unit(bench.rng);
    scene.level_v = 3000.0 + 5000.0 * unit(bench.rng);
    scene.noise = 2.0 * unit(bench.rng);
    scene.band = 0.03 + 0.05 * unit(bench.rng);
    const Capture capture = make_capture(scene, bench.rng);
    bench.load(capture);
    bench.start();
    const uint64_t cycles = bench.wait_answer();
    check_result(bench, capture, scene, cycles);
    worst = std::max(worst, std::abs(static_cast<int8_t>(bench.top->align_delay) +
                                     static_cast<int16_t>(bench.top->align_frac) / 32768.0 - scene.delay));
    bench.run(1 + bench.rng() % 50);
  }
  bench.note = "largest delay error " + std::to_string(worst);
}

const tb::Test<Bench> kTests[] = {
    {"delay_0", [](Bench& b) { test_delay(b, 0.0); }, 1, false},
    {"delay_plus_40", [](Bench& b) { test_delay(b, 40.0); }, 2, false},
    {"delay_minus_40", [](Bench& b) { test_delay(b, -40.0); }, 3, false},
    {"delay_plus_63", [](Bench& b) { test_delay(b, 63.0); }, 4, false},
    {"delay_minus_63", [](Bench& b) { test_delay(b, -63.0); }, 5, false},
    {"fraction_plus", [](Bench& b) { test_delay(b, 7.3); }, 6, false},
    {"fraction_minus", [](Bench& b) { test_delay(b, -12.62); }, 7, false},
    {"fraction_half", [](Bench& b) { test_delay(b, 0.5); }, 8, false},
    {"fraction_minus_half", [](Bench& b) { test_delay(b, -30.5); }, 9, false},
    {"reject_plus_64", [](Bench& b) { test_reject(b, 64.0); }, 10, false},
    {"reject_minus_64", [](Bench& b) { test_reject(b, -64.0); }, 11, false},
    {"reject_beyond", [](Bench& b) { test_reject(b, 90.0); }, 12, false},
    {"reject_beyond_minus", [](Bench& b) { test_reject(b, -100.0); }, 13, false},
    {"gains", test_gains, 14, false},
    {"gain_saturated", test_gain_saturated, 15, false},
    {"abort", test_abort, 16, false},
    {"abort_filter", test_abort_filter, 21, false},
    {"reset_mid_run", test_reset_mid_run, 17, true},
    {"short_reset", test_short_reset, 22, true},
    {"back_to_back", test_back_to_back, 18, false},
    {"random_init", test_random, 19, true},
    {"random", test_random, 20, true},
};

}  // namespace

int main(int argc, char** argv) {
  const std::string build =
      "CAPTURE_LEN " + std::to_string(kLen) + (HMP_REAL_ARRAY ? ", real array" : ", array model");
  return tb::run_tests(argc, argv, kTests, cases_path, build);
}
