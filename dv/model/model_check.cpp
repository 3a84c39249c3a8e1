#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "hmp_coef.h"
#include "hmp_model.h"

using namespace hmp;

namespace {

int passed = 0;
int failed = 0;

void report(const std::string& name, bool ok, const std::string& detail) {
  std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.c_str());
  if (ok) {
    ++passed;
  } else {
    ++failed;
  }
}

std::string iq_text(const Iq& x) { return "(" + std::to_string(x.i) + ", " + std::to_string(x.q) + ")"; }

// reference rounding by floating-point division, independent of round_shift
int64_t round_ref(long double value, int shift) {
  return static_cast<int64_t>(std::floor(value / std::ldexp(1.0L, shift) + 0.5L));
}

int64_t sat_ref(int64_t value) { return value > 32767 ? 32767 : (value < -32767 ? -32767 : value); }

int32_t sine_ref(int angle) { return static_cast<int32_t>(std::lround(32767.0 * std::sin(2.0 * M_PI * (angle + 0.5) / 4096.0))); }

int32_t cosine_ref(int angle) { return static_cast<int32_t>(std::lround(32767.0 * std::cos(2.0 * M_PI * (angle + 0.5) / 4096.0))); }

// signed digits by the 3n xor n construction, independent of the model's digit loop: digit d is +1 where
// bit d+1 of (3n xor n) and of 3n are set, -1 where it is set in (3n xor n) and in n
std::vector<int> digits_ref(int64_t value) {
  const int sign = value < 0 ? -1 : 1;
  const uint64_t n = static_cast<uint64_t>(value < 0 ? -value : value);
  const uint64_t triple = 3 * n;
  const uint64_t changed = triple ^ n;
  std::vector<int> digits(40, 0);
  for (int d = 0; d < 40; ++d) {
    const uint64_t bit = uint64_t{1} << (d + 1);
    if (changed & bit) {
      digits[d] = sign * ((triple & bit) ? 1 : -1);
    }
  }
  return digits;
}

// channel filter sum with the truncation rule, in long double floor arithmetic
int64_t chan_sum_ref(const std::vector<int64_t>& x) {
  const int taps = kChanTaps;
  const int half = (taps - 1) / 2;
  long double sum = 0;
  for (int k = 0; k <= half; ++k) {
    const int64_t v = k < half ? x[k] + x[taps - 1 - k] : x[k];
    const std::vector<int> digits = digits_ref(kChanCoef[k]);
    for (int d = 0; d < 40; ++d) {
      if (digits[d] == 0) {
        continue;
      }
      const long double term = d >= 10 ? std::ldexp(static_cast<long double>(v), d)
                                       : std::floor(std::ldexp(static_cast<long double>(v), d - 10)) * 1024.0L;
      sum += digits[d] * term;
    }
  }
  return static_cast<int64_t>(sum);
}

// filter output for one component of a history, newest sample first
int64_t chan_ref(const std::vector<int64_t>& x) { return sat_ref(round_ref(static_cast<long double>(chan_sum_ref(x)), 17)); }

std::vector<Iq> random_stream(size_t length, int32_t amplitude, uint32_t seed) {
  std::mt19937 generator(seed);
  std::uniform_int_distribution<int32_t> value(-amplitude, amplitude);
  std::vector<Iq> stream(length);
  for (auto& x : stream) {
    x.i = value(generator);
    x.q = value(generator);
  }
  return stream;
}

// a pulse with real and imaginary taps, peak 32767 at the centre
PulseTable test_pulse() {
  PulseTable table;
  for (int t = 0; t < kPulseTaps; ++t) {
    const double offset = t - kPulseCenter;
    const double window = 0.5 + 0.5 * std::cos(M_PI * offset / 128.0);
    const double shape = offset == 0 ? 1.0 : std::sin(0.3 * offset) / (0.3 * offset);
    table[t].i = static_cast<int32_t>(std::lround(32767.0 * window * shape));
    table[t].q = offset == 0 ? 0 : static_cast<int32_t>(std::lround(3000.0 * window * std::sin(0.05 * offset)));
  }
  return table;
}

std::vector<CfrEvent> enable_events(uint32_t thresh, const PulseTable& table) {
  CfrEvent event;
  event.config.enable = true;
  event.config.thresh = thresh;
  event.table_flip = true;
  event.table = table;
  return {event};
}

void check_rounding() {
  struct Case {
    int64_t value;
    int shift;
    int64_t expected;
  };
  const Case cases[] = {{5, 1, 3}, {-5, 1, -2}, {-3, 1, -1}, {3, 1, 2}, {-6, 2, -1}, {-7, 2, -2},
                        {16383, 15, 0}, {16384, 15, 1}, {-16384, 15, 0}, {-16385, 15, -1}, {7, 0, 7}};
  bool ok = true;
  std::string detail = "11 round half up cases";
  for (const Case& c : cases) {
    if (round_shift(c.value, c.shift) != c.expected) {
      ok = false;
      detail = "round(" + std::to_string(c.value) + ", " + std::to_string(c.shift) + ") = " +
               std::to_string(round_shift(c.value, c.shift));
    }
  }
  report("round_shift", ok, detail);

  const bool sat_ok = saturate(-32768) == -32767 && saturate(40000) == 32767 && saturate(-32767) == -32767 &&
                      saturate(12) == 12 && saturates(-32768) && saturates(32768) && !saturates(-32767) &&
                      !saturates(32767);
  report("saturate", sat_ok, "symmetric clamp to +-32767");
}

void check_tables() {
  int sine_errors = 0;
  for (int i = 0; i < 1024; ++i) {
    sine_errors += kSineQuarter[i] != sine_ref(i);
  }
  int seed_errors = 0;
  for (int i = 8; i < 32; ++i) {
    seed_errors += kRsqrtSeed[i] != std::lround(256.0 / std::sqrt((i + 0.5) / 32.0));
  }
  report("coefficient tables", sine_errors == 0 && seed_errors == 0,
         std::to_string(sine_errors) + " sine and " + std::to_string(seed_errors) + " seed entries off their definition");

  int nco_errors = 0;
  for (int angle = 0; angle < 4096; ++angle) {
    nco_errors += nco_sine(angle) != sine_ref(angle);
    nco_errors += nco_cosine(angle) != cosine_ref(angle);
  }
  report("nco quadrants", nco_errors == 0,
         std::to_string(nco_errors) + " of 8192 values off round(32767 sin/cos(2 pi (u + 0.5) / 4096))");

  int octant_errors = 0;
  for (int j = 0; j < 512; ++j) {
    const double theta = 2.0 * M_PI * (j + 0.5) / 4096.0;
    const int64_t sine = static_cast<int64_t>(std::floor(32767.0 * std::sin(theta) + 0.5));
    const int64_t cosine = static_cast<int64_t>(std::floor(32767.0 * std::cos(theta) + 0.5));
    octant_errors += static_cast<int64_t>(kNcoOctant[j]) != cosine * 32768 + sine;
  }
  report("nco octant table", octant_errors == 0,
         std::to_string(octant_errors) + " of 512 words off C[j] 2^15 + S[j] at theta = 2 pi (j + 0.5) / 4096");

  // every digit form reproduces its coefficient, and the count of truncated digit terms is within the bound
  int digit_errors = 0;
  int low_digits = 0;
  for (int k = 0; k <= (kChanTaps - 1) / 2; ++k) {
    const std::vector<int> model = signed_digits(kChanCoef[k]);
    const std::vector<int> reference = digits_ref(kChanCoef[k]);
    int64_t value = 0;
    for (size_t d = 0; d < reference.size(); ++d) {
      const int digit = d < model.size() ? model[d] : 0;
      digit_errors += digit != reference[d];
      digit_errors += d + 1 < reference.size() && reference[d] != 0 && reference[d + 1] != 0;
      value += reference[d] * (int64_t{1} << d);
      low_digits += d < 10 && reference[d] != 0;
    }
    digit_errors += value != kChanCoef[k];
  }
  report("channel filter digits", digit_errors == 0 && low_digits <= 64,
         std::to_string(digit_errors) + " digit errors against the non-adjacent form, " + std::to_string(low_digits) +
             " digits below bit 10 (at most 64)");
}

void check_carrier_impulse() {
  const int64_t amplitude = 32767;
  const int64_t cos0 = cosine_ref(0);
  const int64_t sin0 = sine_ref(0);
  int errors = 0;
  std::string detail;
  for (int carrier = 0; carrier < 2; ++carrier) {
    Params params;
    CarrierModel model(params);
    CarrierConfig config;
    config.enable[carrier] = true;
    model.commit(config);
    for (int c = 0; c < kChanTaps + 8; ++c) {
      SlotInput slot;
      slot.present = {true, true};
      if (c == 0) {
        slot.sample[carrier] = {static_cast<int32_t>(amplitude), 0};
      }
      const Iq out = model.step(slot);
      std::vector<int64_t> history(kChanTaps, 0);
      if (c < kChanTaps) {
        history[c] = amplitude;
      }
      const int64_t a = chan_ref(history);
      const Iq expected{static_cast<int32_t>(sat_ref(round_ref(static_cast<long double>(a) * cos0, 15))),
                        static_cast<int32_t>(sat_ref(round_ref(static_cast<long double>(a) * sin0, 15)))};
      if (out != expected) {
        if (errors == 0) {
          detail = "carrier " + std::to_string(carrier) + " c=" + std::to_string(c) + " got " + iq_text(out) +
                   " want " + iq_text(expected);
        }
        ++errors;
      }
    }
  }
  report("carrier impulse", errors == 0,
         errors == 0 ? std::to_string(kChanTaps) + " taps reproduced on both carriers at unity gain, word 0" : detail);

  // both carriers with signed gains, the register value 0xC000 being -1
  {
    Params params;
    CarrierModel model(params);
    CarrierConfig config;
    config.enable = {true, true};
    config.gain = {0xC000, 12000};
    model.commit(config);
    int sum_errors = 0;
    for (int c = 0; c < kChanTaps + 2; ++c) {
      SlotInput slot;
      slot.present = {true, true};
      if (c == 0) {
        slot.sample[0] = {30000, -20000};
        slot.sample[1] = {-11000, 25000};
      }
      const Iq out = model.step(slot);
      long double sum[2] = {0, 0};
      const int64_t inputs[2][2] = {{30000, -20000}, {-11000, 25000}};
      const long double gains[2] = {-16384, 12000};
      for (int q = 0; q < 2; ++q) {
        std::vector<int64_t> history_i(kChanTaps, 0);
        std::vector<int64_t> history_q(kChanTaps, 0);
        if (c < kChanTaps) {
          history_i[c] = inputs[q][0];
          history_q[c] = inputs[q][1];
        }
        const int64_t a_i = chan_ref(history_i);
        const int64_t a_q = chan_ref(history_q);
        const int64_t m_i = sat_ref(round_ref(static_cast<long double>(a_i) * cos0 - static_cast<long double>(a_q) * sin0, 15));
        const int64_t m_q = sat_ref(round_ref(static_cast<long double>(a_i) * sin0 + static_cast<long double>(a_q) * cos0, 15));
        sum[0] += gains[q] * m_i;
        sum[1] += gains[q] * m_q;
      }
      sum_errors += out != Iq{static_cast<int32_t>(sat_ref(round_ref(sum[0], 14))),
                              static_cast<int32_t>(sat_ref(round_ref(sum[1], 14)))};
    }
    report("carrier gains and sum", sum_errors == 0,
           "two impulses at gains -1 (0xC000) and 0.73, " + std::to_string(sum_errors) + " misses");
  }

  // one-carrier build ignores carrier 1, and an absent sample feeds zero
  Params single;
  single.num_carriers = 1;
  CarrierModel model(single);
  CarrierConfig config;
  config.enable = {true, true};
  model.commit(config);
  int leaks = 0;
  for (int c = 0; c < kChanTaps + 4; ++c) {
    SlotInput slot;
    slot.present = {c != 0, true};
    slot.sample[0] = {20000, 20000};
    slot.sample[1] = {30000, -30000};
    const Iq out = model.step(slot);
    if (c == 0 && out != Iq{}) {
      ++leaks;
    }
  }
  SlotInput silent;
  silent.present = {false, true};
  silent.sample[1] = {30000, -30000};
  for (int c = 0; c < kChanTaps; ++c) {
    model.step(silent);
  }
  leaks += model.step(silent) != Iq{};
  report("carrier absent and one-carrier build", leaks == 0, std::to_string(leaks) + " nonzero composite samples");

  // random full-scale traffic: the truncated sum against the reference and within 2^16 of the exact sum
  {
    Params params;
    CarrierModel random_model(params);
    CarrierConfig random_config;
    random_config.enable[0] = true;
    random_model.commit(random_config);
    std::vector<Iq> stream = random_stream(20000, 32767, 29);
    for (size_t c = 0; c < stream.size(); c += 97) {
      stream[c] = {-32768, -32768};
    }
    std::vector<int64_t> history_i(kChanTaps, 0);
    std::vector<int64_t> history_q(kChanTaps, 0);
    int filter_errors = 0;
    int64_t worst = 0;
    for (size_t c = 0; c < stream.size(); ++c) {
      const Iq sample = stream[c];
      SlotInput slot;
      slot.present = {true, false};
      slot.sample[0] = sample;
      const Iq out = random_model.step(slot);
      history_i.insert(history_i.begin(), sample.i);
      history_q.insert(history_q.begin(), sample.q);
      history_i.pop_back();
      history_q.pop_back();
      int64_t exact = 0;
      for (int k = 0; k < kChanTaps; ++k) {
        exact += int64_t{kChanCoef[k]} * history_i[k];
      }
      worst = std::max<int64_t>(worst, std::llabs(chan_sum_ref(history_i) - exact));
      // word 0 rotates by half a table step, so compare the filter output through the mixer
      const int64_t a_i = chan_ref(history_i);
      const int64_t a_q = chan_ref(history_q);
      const Iq expected{
          static_cast<int32_t>(sat_ref(round_ref(static_cast<long double>(a_i) * cosine_ref(0) -
                                                     static_cast<long double>(a_q) * sine_ref(0), 15))),
          static_cast<int32_t>(sat_ref(round_ref(static_cast<long double>(a_i) * sine_ref(0) +
                                                     static_cast<long double>(a_q) * cosine_ref(0), 15)))};
      filter_errors += out != expected;
    }
    report("channel filter truncation", filter_errors == 0 && worst < 65536,
           std::to_string(filter_errors) + " misses on 20000 random samples, largest |F - exact sum| " +
               std::to_string(worst) + " (bound 65536)");
  }
}

void check_quarter_turn() {
  Params params;
  CarrierModel model(params);
  CarrierConfig config;
  config.enable[0] = true;
  model.commit(config);

  const int64_t level = 10000;
  const int64_t a = chan_ref(std::vector<int64_t>(kChanTaps, level));

  SlotInput slot;
  slot.present = {true, false};
  slot.sample[0] = {static_cast<int32_t>(level), 0};
  const int settle = kChanTaps + 2;
  for (int c = 0; c < settle; ++c) {
    model.step(slot);
  }

  // the marked sample already uses the new word: ph = 2^30 there
  config.freq[0] = 1u << 30;
  model.commit(config);
  int exact_errors = 0;
  int rotation_errors = 0;
  Iq previous;
  std::string detail;
  for (int c = 0; c < 64; ++c) {
    const Iq out = model.step(slot);
    const int angle = ((c + 1) % 4) * 1024;
    const Iq expected{static_cast<int32_t>(sat_ref(round_ref(static_cast<long double>(a) * cosine_ref(angle), 15))),
                      static_cast<int32_t>(sat_ref(round_ref(static_cast<long double>(a) * sine_ref(angle), 15)))};
    if (out != expected) {
      if (exact_errors == 0) {
        detail = "c=" + std::to_string(c) + " got " + iq_text(out) + " want " + iq_text(expected);
      }
      ++exact_errors;
    }
    if (c > 0 && (std::abs(out.i + previous.q) > 1 || std::abs(out.q - previous.i) > 1)) {
      ++rotation_errors;
    }
    previous = out;
  }
  report("nco quarter turn", exact_errors == 0 && rotation_errors == 0,
         exact_errors == 0 && rotation_errors == 0
             ? "word 2^30 multiplies by j every sample from the marked sample on, within 1 LSB of rounding"
             : detail + ", " + std::to_string(rotation_errors) + " rotation misses");
}

void check_interp_impulse() {
  int errors = 0;
  std::string detail;
  for (const int64_t amplitude : {int64_t{16384}, int64_t{32767}, int64_t{-32767}}) {
    InterpModel model;
    const int total = 5 * kInterpPhaseTaps;
    std::vector<Iq> out;
    for (int c = 0; c < kInterpPhaseTaps + 2; ++c) {
      const Iq in = c == 0 ? Iq{static_cast<int32_t>(amplitude), static_cast<int32_t>(-amplitude / 2)} : Iq{};
      for (const Iq& y : model.step(in)) {
        out.push_back(y);
      }
    }
    for (size_t n = 0; n < out.size(); ++n) {
      const long double coef = static_cast<int>(n) < total ? kInterpCoef[n] : 0;
      const Iq expected{static_cast<int32_t>(sat_ref(round_ref(coef * amplitude, 17))),
                        static_cast<int32_t>(sat_ref(round_ref(coef * (-amplitude / 2), 17)))};
      if (out[n] != expected) {
        if (errors == 0) {
          detail = "n=" + std::to_string(n) + " got " + iq_text(out[n]) + " want " + iq_text(expected);
        }
        ++errors;
      }
    }
  }
  report("interpolator impulse", errors == 0,
         errors == 0 ? "5 phases x " + std::to_string(kInterpPhaseTaps) + " taps reproduced at three amplitudes" : detail);
}

void check_cfr_scale() {
  // sweep T and |x| with p > T^2, the only inputs a peak can give
  std::mt19937 generator(7);
  double worst = 0.0;
  uint32_t worst_power = 0;
  uint32_t worst_thresh = 0;
  int above = 0;
  const uint32_t thresholds[] = {1, 2, 3, 100, 1000, 4096, 10000, 16384, 23170, 30000, 32767, 46340};
  for (const uint32_t thresh : thresholds) {
    const uint64_t low = static_cast<uint64_t>(thresh) * thresh + 1;
    const uint64_t high = 2ull * 32767 * 32767;
    if (low > high) {
      continue;
    }
    std::uniform_int_distribution<uint64_t> draw(low, high);
    for (int trial = 0; trial < 200000; ++trial) {
      const uint64_t power = trial < 64 ? low + trial : draw(generator);
      const uint32_t scale = cfr_scale(static_cast<uint32_t>(power), thresh);
      const double exact = std::min(65535.0, 65536.0 * thresh / std::sqrt(static_cast<double>(power)));
      const double error = std::fabs(scale - exact);
      above += scale > 65535;
      if (error > worst) {
        worst = error;
        worst_power = static_cast<uint32_t>(power);
        worst_thresh = thresh;
      }
    }
  }

  // every normalization shift k with p just above T^2
  for (int k = 0; k <= 15; ++k) {
    for (uint64_t power = (1ull << (30 - 2 * k)); power < (4ull << (30 - 2 * k)) && power < (1ull << 31);
         power += std::max<uint64_t>(1, (3ull << (30 - 2 * k)) / 4096)) {
      const uint32_t thresh = static_cast<uint32_t>(std::sqrt(static_cast<double>(power - 1)));
      const uint32_t scale = cfr_scale(static_cast<uint32_t>(power), thresh);
      const double exact = std::min(65535.0, 65536.0 * thresh / std::sqrt(static_cast<double>(power)));
      const double error = std::fabs(scale - exact);
      if (error > worst) {
        worst = error;
        worst_power = static_cast<uint32_t>(power);
        worst_thresh = thresh;
      }
    }
  }

  // y1 lies from 1.33e-3 below to 1.3e-4 above 2^32 / sqrt(P) with the 24-entry seed and a 14-bit m, which is
  // 87 LSB of q near full scale, and the final shift truncates under 1
  const double bound = 88.0;
  char detail[160];
  std::snprintf(detail, sizeof detail, "worst |q - 65536 T/|x|| = %.3f LSB at p=%u T=%u, bound %.1f", worst,
                worst_power, worst_thresh, bound);
  report("cfr_scale accuracy", worst <= bound && above == 0, detail);
}

// expected stage output for isolated pulses, by long double arithmetic: the amplitudes c = x - clip are
// rounded to kCfrAmplitudeBits and the taps truncated to their top kCfrTapBits
std::vector<Iq> pulse_reference(const std::vector<Iq>& clipped, const std::vector<size_t>& peaks,
                                const std::vector<Iq>& amplitudes, const PulseTable& table) {
  const int amplitude_shift = 16 - kCfrAmplitudeBits;
  const long double tap_step = std::ldexp(1.0L, 16 - kCfrTapBits);
  const int sum_shift = kCfrTapBits + kCfrAmplitudeBits - 17;
  const int64_t limit = (int64_t{1} << (kCfrAmplitudeBits - 1)) - 1;
  const auto amplitude_of = [&](int32_t value) {
    return static_cast<long double>(std::clamp(round_ref(value, amplitude_shift), -limit, limit));
  };
  std::vector<long double> acc_i(clipped.size());
  std::vector<long double> acc_q(clipped.size());
  for (size_t n = 0; n < clipped.size(); ++n) {
    acc_i[n] = clipped[n].i * std::ldexp(1.0L, sum_shift);
    acc_q[n] = clipped[n].q * std::ldexp(1.0L, sum_shift);
  }
  for (size_t e = 0; e < peaks.size(); ++e) {
    for (int t = 0; t < kPulseTaps; ++t) {
      const long long n = static_cast<long long>(peaks[e]) + t - kPulseCenter;
      if (n < 0 || n >= static_cast<long long>(clipped.size())) {
        continue;
      }
      const long double c_i = amplitude_of(amplitudes[e].i);
      const long double c_q = amplitude_of(amplitudes[e].q);
      const long double h_i = std::floor(table[t].i / tap_step);
      const long double h_q = std::floor(table[t].q / tap_step);
      acc_i[n] -= c_i * h_i - c_q * h_q;
      acc_q[n] -= c_i * h_q + c_q * h_i;
    }
  }
  std::vector<Iq> out(clipped.size());
  for (size_t n = 0; n < clipped.size(); ++n) {
    out[n].i = static_cast<int32_t>(sat_ref(round_ref(acc_i[n], sum_shift)));
    out[n].q = static_cast<int32_t>(sat_ref(round_ref(acc_q[n], sum_shift)));
  }
  return out;
}

Iq clip_reference(const Iq& x, uint32_t scale) {
  return {static_cast<int32_t>(round_ref(static_cast<long double>(x.i) * scale, 16)),
          static_cast<int32_t>(round_ref(static_cast<long double>(x.q) * scale, 16))};
}

void check_single_peak() {
  Params params;
  const PulseTable table = test_pulse();
  const uint32_t thresh = 10000;
  const size_t peak = 301;
  std::vector<Iq> in(800);
  in[peak] = {20000, -7000};
  in[peak - 1] = {9000, 1000};
  in[peak + 1] = {12000, -3000};

  const CfrResult result = run_cfr_stage(params, in, enable_events(thresh, table));

  const uint32_t power = 20000u * 20000u + 7000u * 7000u;
  const uint32_t scale = cfr_scale(power, thresh);
  const double exact = 65536.0 * thresh / std::sqrt(static_cast<double>(power));
  const Iq clip = clip_reference(in[peak], scale);
  const Iq amplitude{in[peak].i - clip.i, in[peak].q - clip.q};
  const std::vector<Iq> expected = pulse_reference(in, {peak}, {amplitude}, table);

  int errors = 0;
  std::string detail;
  for (size_t n = 0; n < in.size(); ++n) {
    if (result.out[n] != expected[n]) {
      if (errors == 0) {
        detail = "n=" + std::to_string(n) + " got " + iq_text(result.out[n]) + " want " + iq_text(expected[n]);
      }
      ++errors;
    }
  }
  const bool allocation = result.peaks == std::vector<uint64_t>{peak} && result.generator == std::vector<int>{0} &&
                          result.clips == 0;
  const bool ok = errors == 0 && allocation && std::fabs(scale - exact) <= 4.0;
  report("cfr single peak", ok,
         ok ? "output is x 2^" + std::to_string(kCfrTapBits + kCfrAmplitudeBits - 17) + " - c' h' centred on sample " +
                  std::to_string(peak) + ", c=" + iq_text(amplitude) +
                  ", |out| at the peak " + std::to_string(std::hypot(result.out[peak].i, result.out[peak].q)) +
                  " for T " + std::to_string(thresh)
            : detail + (allocation ? "" : ", wrong allocation"));

  // disabled stage, or one whose table never flipped, passes the input
  std::vector<CfrEvent> no_table = enable_events(thresh, table);
  no_table[0].table_flip = false;
  std::vector<CfrEvent> disabled = enable_events(thresh, table);
  disabled[0].config.enable = false;
  const CfrResult quiet_table = run_cfr_stage(params, in, no_table);
  const CfrResult quiet_disabled = run_cfr_stage(params, in, disabled);
  report("cfr off without table or enable",
         quiet_table.out == in && quiet_disabled.out == in && quiet_table.peaks.empty() && quiet_disabled.peaks.empty(),
         "T = 65535 passes the stream unchanged");
}

// rounding of the pulse amplitude to its word width, including both ends of the sample range
void check_cfr_amplitude() {
  const int shift = 16 - kCfrAmplitudeBits;
  const int64_t limit = (int64_t{1} << (kCfrAmplitudeBits - 1)) - 1;
  int errors = 0;
  std::string detail;
  for (int32_t value = -32768; value <= 32767; ++value) {
    const Iq x{value, -1 - value};
    const Iq got = cfr_amplitude(x, Iq{}, kCfrAmplitudeBits);
    const int64_t want_i = std::clamp(round_ref(x.i, shift), -limit, limit);
    const int64_t want_q = std::clamp(round_ref(x.q, shift), -limit, limit);
    if (got.i != want_i || got.q != want_q) {
      if (errors == 0) {
        detail = ", first at c=" + iq_text(x) + " got " + iq_text(got);
      }
      ++errors;
    }
  }
  report("cfr amplitude rounding", errors == 0,
         "c to " + std::to_string(kCfrAmplitudeBits) + " bits over every 16-bit value, " + std::to_string(errors) +
             " misses" + detail);
}

void check_peak_rule() {
  Params params;
  const PulseTable table = test_pulse();
  std::vector<Iq> in(600);

  // plateau: the first of two equal samples is the peak, p[n] >= p[n-1] and p[n] > p[n+1]
  in[100] = {15000, 0};
  in[101] = {15000, 0};
  // rising into a larger neighbour is not a peak
  in[200] = {15000, 0};
  in[201] = {16000, 0};
  // sample 0 compares with p[-1] = 0
  in[0] = {20000, 0};
  // equal to the threshold does not qualify
  in[400] = {10000, 0};
  const CfrResult result = run_cfr_stage(params, in, enable_events(10000, table));
  const std::vector<uint64_t> expected{0, 101, 201};
  std::string found;
  for (uint64_t n : result.peaks) {
    found += " " + std::to_string(n);
  }
  report("cfr peak rule", result.peaks == expected, "peaks at" + found + ", expected 0 101 201");
}

void check_allocation(int generators) {
  Params params;
  params.num_cpg = generators;

  // a zero table leaves x' on the output, so hard clips can be read directly
  PulseTable zero{};
  std::vector<Iq> in(2000);
  std::vector<uint64_t> samples;
  for (int e = 0; e <= generators; ++e) {
    samples.push_back(static_cast<uint64_t>(40 + 24 * e));
  }
  for (uint64_t n : samples) {
    in[n] = {static_cast<int32_t>(20000 + n), 5000};
  }
  const CfrResult result = run_cfr_stage(params, in, enable_events(12000, zero));
  const uint64_t last = samples.back();
  const Iq clip = clip_reference(in[last], cfr_scale(static_cast<uint32_t>(int64_t{in[last].i} * in[last].i + 5000 * 5000), 12000));
  bool ok = result.clips == 1 && result.clipped == std::vector<uint64_t>{last} &&
            result.peaks.size() == static_cast<size_t>(generators) && result.out[last] == clip;
  for (int g = 0; g < generators && ok; ++g) {
    ok = result.generator[g] == g;
  }
  report("cfr overflow, " + std::to_string(generators) + " generators", ok,
         std::to_string(generators + 1) + " peaks in " + std::to_string((last - samples.front()) / 2 + 1) +
             " pairs gave " + std::to_string(result.clips) + " hard clip to " + iq_text(result.out[last]));

  // generator of the peak in pair j is free for pair j + 129, not j + 128
  std::vector<Iq> again(1200);
  std::vector<uint64_t> busy;
  for (int e = 0; e < generators; ++e) {
    busy.push_back(static_cast<uint64_t>(20 + 10 * e));
  }
  for (uint64_t n : busy) {
    again[n] = {20000, 0};
  }
  const uint64_t early = 2 * (10 + 128);
  const uint64_t free = 2 * (10 + 129);
  again[early] = {20000, 0};
  again[free] = {20000, 0};
  const CfrResult boundary = run_cfr_stage(params, again, enable_events(12000, zero));
  const bool boundary_ok = boundary.clipped == std::vector<uint64_t>{early} && boundary.peaks.back() == free &&
                           boundary.generator.back() == 0;
  report("cfr generator reuse at j + 129, " + std::to_string(generators) + " generators", boundary_ok,
         "peak in pair 138 clipped, peak in pair 139 on generator " + std::to_string(boundary.generator.back()));
}

void check_overlapping_pulses() {
  Params params;
  params.num_cpg = 2;
  const PulseTable table = test_pulse();
  const uint32_t thresh = 9000;
  std::vector<Iq> in(900);
  const std::vector<size_t> peaks{300, 340, 371};
  in[300] = {14000, 9000};
  in[340] = {-12000, 12500};
  in[371] = {3000, -21000};
  in[372] = {2000, -18000};

  std::vector<Iq> clipped = in;
  std::vector<Iq> amplitudes;
  for (size_t e = 0; e < peaks.size(); ++e) {
    const Iq& x = in[peaks[e]];
    const Iq clip = clip_reference(x, cfr_scale(static_cast<uint32_t>(int64_t{x.i} * x.i + int64_t{x.q} * x.q), thresh));
    if (e < 2) {
      amplitudes.push_back({x.i - clip.i, x.q - clip.q});
    } else {
      clipped[peaks[e]] = clip;
    }
  }
  const std::vector<Iq> expected = pulse_reference(clipped, {peaks[0], peaks[1]}, amplitudes, table);
  const CfrResult result = run_cfr_stage(params, in, enable_events(thresh, table));
  int errors = 0;
  for (size_t n = 0; n < in.size(); ++n) {
    errors += result.out[n] != expected[n];
  }
  report("cfr overlapping pulses and a clip", errors == 0 && result.clips == 1 && result.generator == std::vector<int>{0, 1},
         "two pulses summed before one rounding, third peak hard-clipped under them, " + std::to_string(errors) +
             " misses");
}

void check_cfr_events() {
  Params params;
  const PulseTable first = test_pulse();
  PulseTable second{};
  second[kPulseCenter] = {16384, 0};
  std::vector<Iq> in(1200);
  in[300] = {20000, 0};
  in[700] = {20000, 0};

  std::vector<CfrEvent> events = enable_events(10000, first);
  CfrEvent change;
  change.sample_index = 600;
  change.config.enable = true;
  change.config.thresh = 15000;
  change.table_flip = true;
  change.table = second;
  events.push_back(change);
  const CfrResult result = run_cfr_stage(params, in, events);

  const Iq c1 = Iq{20000, 0};
  const Iq clip1 = clip_reference(c1, cfr_scale(20000u * 20000u, 10000));
  const Iq clip2 = clip_reference(c1, cfr_scale(20000u * 20000u, 15000));
  std::vector<Iq> expected = pulse_reference(in, {300}, {{c1.i - clip1.i, 0}}, first);
  const std::vector<Iq> later = pulse_reference(in, {700}, {{c1.i - clip2.i, 0}}, second);
  for (size_t n = 500; n < in.size(); ++n) {
    expected[n] = later[n];
  }
  report("cfr threshold and table switch", result.out == expected && result.peaks.size() == 2,
         "peak before the event on the old table and threshold, after it on the new ones");
}

void check_identity_lut() {
  int errors = 0;
  for (const int depth : {2, 4}) {
    for (const int entries : {16, 32, 64}) {
      Params params;
      params.mem_depth = depth;
      params.lut_entries = entries;
      const std::vector<Iq> in = random_stream(4000, 32767, 11 + depth + entries);
      const ActResult on = run_actuator(params, in, identity_bank(params), true, kUnityGain, {});
      const ActResult half = run_actuator(params, in, identity_bank(params), true, 8192, {});
      for (size_t n = 0; n < in.size(); ++n) {
        const Iq expected_half{static_cast<int32_t>(round_ref(in[n].i * 8192.0L, 14)),
                               static_cast<int32_t>(round_ref(in[n].q * 8192.0L, 14))};
        errors += on.v[n] != in[n] || on.z[n] != in[n] || half.z[n] != expected_half;
      }
      errors += on.saturated != 0;
    }
  }
  report("identity lut", errors == 0, "v = x and z = round(G x, 14) over 6 builds, " + std::to_string(errors) + " misses");
}

void check_magnitude_and_lut() {
  int errors = 0;
  const std::vector<Iq> in = random_stream(100000, 32767, 3);
  for (const Iq& x : in) {
    const long double root = std::sqrt(static_cast<long double>(int64_t{x.i} * x.i + int64_t{x.q} * x.q));
    errors += magnitude(x) != static_cast<uint32_t>(std::floor(root));
  }
  errors += magnitude({-32768, -32768}) != 46340 || magnitude({32767, 32767}) != 46339 || magnitude({3, 4}) != 5;
  report("magnitude", errors == 0, "floor(sqrt(p)) on 100003 samples, " + std::to_string(errors) + " misses");

  // a ramp lut interpolates to 100 (i + f / 2^F) with the parts of a step truncated, and clamps past the last entry;
  // the fraction has 5 bits at 16 entries and 4 above
  int lut_errors = 0;
  for (const int entries : {16, 32, 64}) {
    Params params;
    params.lut_entries = entries;
    const int step = 1 << (15 - static_cast<int>(std::log2(entries)));
    const long double parts = entries == 16 ? 32.0L : 16.0L;
    std::vector<Iq> lut(entries);
    for (int i = 0; i < entries; ++i) {
      lut[i] = {100 * i - 3000, -37 * i};
    }
    for (uint32_t r = 0; r <= 46341; r += 7) {
      const long double rc = std::min<long double>(r, static_cast<long double>(entries - 1) * step);
      const long double fraction = std::floor(rc * parts / step);
      const Iq expected{static_cast<int32_t>(-3000 + std::floor(100.0L * fraction / parts + 0.5L)),
                        static_cast<int32_t>(std::floor(-37.0L * fraction / parts + 0.5L))};
      lut_errors += lut_interpolate(params, lut, r) != expected;
    }

    // full-scale steps between the extremes of the entry format
    std::vector<Iq> extreme(entries);
    for (int i = 0; i < entries; ++i) {
      extreme[i] = i % 2 ? Iq{kLutMax, kLutMin} : Iq{kLutMin, kLutMax};
    }
    for (uint32_t r = 0; r < static_cast<uint32_t>(entries) * step; r += 13) {
      const long double rc = std::min<long double>(r, static_cast<long double>(entries - 1) * step);
      const long double i = std::min<long double>(std::floor(rc / step), entries - 2);
      const long double f = std::floor((rc - i * step) * parts / step);
      const Iq& low = extreme[static_cast<size_t>(i)];
      const Iq& high = extreme[static_cast<size_t>(i) + 1];
      const Iq expected{static_cast<int32_t>(low.i + std::floor((high.i - low.i) * f / parts + 0.5L)),
                        static_cast<int32_t>(low.q + std::floor((high.q - low.q) * f / parts + 0.5L))};
      const Iq seen = lut_interpolate(params, extreme, r);
      lut_errors += seen != expected || seen.i < kLutMin || seen.i > kLutMax || seen.q < kLutMin || seen.q > kLutMax;
    }
  }
  report("lut interpolation", lut_errors == 0,
         "ramp and full-scale luts at 16, 32, 64 entries, 5 and 4-bit fractions, " + std::to_string(lut_errors) + " misses");

  // the window and build-port fields keep bits [13:0] and ignore the two above
  const bool fields_ok = lut_component(0x1FFFu) == 8191 && lut_component(0x2000u) == -8192 &&
                         lut_component(0xC000u) == 0 && lut_component(0x7FFFu) == -1 && lut_component(0x1000u) == 4096 &&
                         lut_component(0xFFFF0000u) == 0;
  report("lut entry fields", fields_ok, "14-bit components with bits [15:14] ignored");
}

void check_branches() {
  Params params;
  const int depth = params.mem_depth;
  const std::vector<Iq> in = random_stream(3000, 20000, 5);

  // diagonal branch m delays by m, cross branch j scales x(n) by its value at r(n - j - 1)
  int errors = 0;
  for (int m = 0; m < depth; ++m) {
    LutBank bank(2 * depth, std::vector<Iq>(params.lut_entries));
    for (auto& entry : bank[m]) {
      entry = {kLutUnity, 0};
    }
    const ActResult result = run_actuator(params, in, bank, true, kUnityGain, {});
    for (size_t n = 0; n < in.size(); ++n) {
      errors += result.v[n] != (n >= static_cast<size_t>(m) ? in[n - m] : Iq{});
    }
  }
  report("diagonal branches", errors == 0, "branch m alone at unity gives v(n) = x(n - m), " + std::to_string(errors) + " misses");

  int cross_errors = 0;
  const int step = 1 << (15 - static_cast<int>(std::log2(params.lut_entries)));
  for (int j = 0; j < depth; ++j) {
    LutBank bank(2 * depth, std::vector<Iq>(params.lut_entries));
    for (int i = 0; i < params.lut_entries; ++i) {
      bank[depth + j][i] = {2000 + 50 * i, -13 * i};
    }
    const ActResult result = run_actuator(params, in, bank, true, kUnityGain, {});
    for (size_t n = 0; n < in.size(); ++n) {
      long double r = 0;
      if (n >= static_cast<size_t>(j) + 1) {
        const Iq& past = in[n - j - 1];
        r = std::floor(std::sqrt(static_cast<long double>(int64_t{past.i} * past.i + int64_t{past.q} * past.q)));
      }
      r = std::min<long double>(r, static_cast<long double>(params.lut_entries - 1) * step);
      const long double sixteenths = std::floor(r * 16.0L / step);
      const long double g_i = 2000 + std::floor(50.0L * sixteenths / 16.0L + 0.5L);
      const long double g_q = std::floor(-13.0L * sixteenths / 16.0L + 0.5L);
      const Iq expected{static_cast<int32_t>(sat_ref(round_ref(in[n].i * g_i - in[n].q * g_q, 12))),
                        static_cast<int32_t>(sat_ref(round_ref(in[n].i * g_q + in[n].q * g_i, 12)))};
      cross_errors += result.v[n] != expected;
    }
  }
  report("cross-term branches", cross_errors == 0,
         "branch M + j alone gives round(x(n) L(r(n - j - 1)), 12), " + std::to_string(cross_errors) + " misses");
}

void check_act_events() {
  Params params;
  const int depth = params.mem_depth;
  const std::vector<Iq> in = random_stream(400, 30000, 9);

  // new bank from sample 100 on applies to the delayed samples too
  LutBank memory(2 * depth, std::vector<Iq>(params.lut_entries));
  for (auto& entry : memory[1]) {
    entry = {kLutUnity, 0};
  }
  LutBank loud = identity_bank(params);
  for (auto& entry : loud[0]) {
    entry = {kLutMax, 0};
  }
  std::vector<ActEvent> events(4);
  events[0].sample_index = 100;
  events[0].kind = ActEvent::kSwap;
  events[0].bank = memory;
  events[1].sample_index = 200;
  events[1].kind = ActEvent::kGainOut;
  events[1].gain_out = -8192;
  events[2].sample_index = 300;
  events[2].kind = ActEvent::kEnable;
  events[2].enable = false;
  events[3].sample_index = 50;
  events[3].kind = ActEvent::kSwap;
  events[3].bank = loud;
  const ActResult result = run_actuator(params, in, identity_bank(params), true, kUnityGain, events);

  int errors = 0;
  uint64_t saturated = 0;
  for (size_t n = 0; n < in.size(); ++n) {
    Iq v = in[n];
    bool sat = false;
    if (n >= 50 && n < 100) {
      const int64_t a_i = round_ref(in[n].i * static_cast<long double>(kLutMax), 12);
      const int64_t a_q = round_ref(in[n].q * static_cast<long double>(kLutMax), 12);
      sat = sat_ref(a_i) != a_i || sat_ref(a_q) != a_q;
      v = {static_cast<int32_t>(sat_ref(a_i)), static_cast<int32_t>(sat_ref(a_q))};
    } else if (n >= 100 && n < 300) {
      v = in[n - 1];
    }
    const long double gain = n >= 200 ? -8192.0L : 16384.0L;
    const Iq z{static_cast<int32_t>(round_ref(v.i * gain, 14)), static_cast<int32_t>(round_ref(v.q * gain, 14))};
    errors += result.v[n] != v || result.z[n] != z;
    saturated += sat;
  }
  report("actuator events", errors == 0 && saturated == result.saturated && saturated > 0,
         "swap, gain and bypass at their samples, " + std::to_string(errors) + " misses, " +
             std::to_string(result.saturated) + " saturated samples, expected " + std::to_string(saturated));
}

void check_guard() {
  const std::vector<Iq> z = random_stream(2 * 1200, 32767, 13);
  int errors = 0;
  std::string detail = "zero after ceil(16384 / step) pairs for steps 1, 3, 256, 1000, 16384, 32767";
  for (const uint32_t step : {1u, 3u, 256u, 1000u, 16384u, 32767u}) {
    const uint64_t start = 40;
    const uint64_t pairs_to_zero = (16384 + step - 1) / step;
    const uint64_t release = start + pairs_to_zero + 20;
    std::vector<Iq> stream = z;
    stream.resize(std::max<size_t>(stream.size(), 2 * (release + pairs_to_zero + 10)), Iq{1000, -1000});
    const GuardResult result =
        run_guard(stream, step, {{start, GuardEvent::kRampDown}, {release, GuardEvent::kRampUp}});
    const uint64_t zero_pair = start + pairs_to_zero - 1;
    bool ok = result.gain[zero_pair] == 0 && result.gain[zero_pair - 1] > 0 && result.mute[zero_pair] &&
              !result.mute[zero_pair - 1] && result.gain[start - 1] == kUnityGain &&
              result.gain[start] == static_cast<int32_t>(std::max<int64_t>(16384 - int64_t{step}, 0));
    // the two pairs before the RELEASE pair reach dac_data after TRIPPED cleared
    ok = ok && result.mute[release - 3] && !result.mute[release - 2] && !result.mute[release - 1] &&
         !result.mute[release] &&
         result.gain[release + pairs_to_zero - 1] == kUnityGain && result.gain[release + pairs_to_zero - 2] < kUnityGain;
    for (size_t n = 0; n < stream.size() && ok; ++n) {
      const long double g = result.gain[n / 2];
      const Iq expected{static_cast<int32_t>(sat_ref(round_ref(stream[n].i * g, 14))),
                        static_cast<int32_t>(sat_ref(round_ref(stream[n].q * g, 14)))};
      ok = result.dac[n] == expected && (n >= 2 * start || result.dac[n] == stream[n]);
    }
    if (!ok) {
      ++errors;
      detail = "step " + std::to_string(step) + " misses";
    }
  }
  report("guard ramp", errors == 0, detail);

  // RELEASE in the ramp to mute turns it round at the RELEASE pair from the gain reached there
  int turn_errors = 0;
  std::string turn_detail = "RELEASE on the first, a middle and the last pair of the ramp, steps 256 and 1000";
  for (const uint32_t step : {256u, 1000u}) {
    const uint64_t start = 40;
    const uint64_t pairs_to_zero = (16384 + step - 1) / step;
    for (const uint64_t offset : {uint64_t{1}, pairs_to_zero / 2, pairs_to_zero - 1, pairs_to_zero,
                                  pairs_to_zero + 1, pairs_to_zero + 2}) {
      const uint64_t release = start + offset;
      const GuardResult result =
          run_guard(z, step, {{start, GuardEvent::kRampDown}, {release, GuardEvent::kRampUp}});
      bool ok = true;
      int64_t expected = kUnityGain;
      for (uint64_t pair = start; pair < release + pairs_to_zero + 4 && ok; ++pair) {
        expected = pair < release ? std::max<int64_t>(expected - step, 0) : std::min<int64_t>(expected + step, kUnityGain);
        ok = result.gain[pair] == expected;
      }
      // zero gain only on a pair that reaches dac_data while still tripped mutes
      for (uint64_t pair = start; pair < release + 4 && ok; ++pair) {
        ok = result.mute[pair] == (pair + 2 < release && result.gain[pair] == 0);
      }
      if (!ok) {
        ++turn_errors;
        turn_detail = "step " + std::to_string(step) + ", RELEASE " + std::to_string(offset) + " pairs into the ramp";
      }
    }
  }
  report("guard release in ramp", turn_errors == 0, turn_detail);

  // power trip at the end of the first window above the limit
  std::vector<Iq> quiet(4096, Iq{100, 0});
  for (size_t n = 1000; n < quiet.size(); ++n) {
    quiet[n] = {3000, 0};
  }
  GuardLimits power;
  power.window_log2 = 4;
  power.power_limit = 2000000;
  power.peak_count = 100;
  const int64_t power_trip = guard_first_trip(quiet, 3, power);
  // windows start at sample 6, the window holding sample 1000 is [998, 1014), mean (2 x 10^4 + 14 x 9 x 10^6) / 16
  const int64_t power_expected = 1013 / 2;

  GuardLimits peak;
  peak.window_log2 = 6;
  peak.peak_limit = 10000 * 10000;
  peak.peak_count = 2;
  std::vector<Iq> spikes(1024, Iq{0, 0});
  spikes[10] = {10001, 0};
  spikes[40] = {0, -12000};
  spikes[70] = {15000, 0};  // next window, count restarts
  spikes[80] = {15000, 0};
  spikes[91] = {15000, 15000};
  spikes[95] = {10000, 0};  // equal to the limit does not count
  spikes[100] = {20000, 0};
  const int64_t peak_trip = guard_first_trip(spikes, 0, peak);
  report("guard trip rules", power_trip == power_expected && peak_trip == 45,
         "power trip in pair " + std::to_string(power_trip) + " (expected " + std::to_string(power_expected) +
             "), peak trip in pair " + std::to_string(peak_trip) + " (expected 45)");
}

void check_histogram() {
  std::vector<Iq> stream = {{0, 0}, {1, 1}, {2, 0}, {3, 0}, {4, 0}, {32767, 32767}, {100, 0}, {0, 5}};
  const std::array<uint32_t, 32> bins = histogram(stream, 1, 6, 2);
  // powers 2, 4, 9, 16, 2147352578, 10000 shifted by 2: bins 0, 1, 2, 4, 31, 31
  std::array<uint32_t, 32> expected{};
  expected[0] = 1;
  expected[1] = 1;
  expected[2] = 1;
  expected[4] = 1;
  expected[31] = 2;
  report("histogram", bins == expected, "six samples, shift 2, clamp at bin 31");
}

void check_chain() {
  Params params;
  std::vector<SlotInput> slots(400);
  std::mt19937 generator(21);
  std::uniform_int_distribution<int32_t> value(-12000, 12000);
  for (auto& slot : slots) {
    slot.present = {true, true};
    slot.sample[0] = {value(generator), value(generator)};
    slot.sample[1] = {value(generator), value(generator)};
  }

  Commit start;
  start.composite_index = 0;
  start.carrier.enable = {true, true};
  start.carrier.freq = {0x10000000u, 0xF0000000u};
  start.carrier.gain = {8192, 8192};
  Commit change = start;
  change.composite_index = 200;
  change.gain_out = 12000;
  change.carrier.gain = {4096, 12000};

  ActEvent enable;
  enable.sample_index = 0;
  enable.kind = ActEvent::kEnable;
  enable.enable = true;
  const ChainResult result = run_chain(params, slots, {start, change}, identity_bank(params), {enable});

  // stand-alone units in sequence give the same stream
  CarrierModel carrier(params);
  InterpModel interp;
  std::vector<Iq> composite;
  std::vector<Iq> fast;
  for (size_t c = 0; c < slots.size(); ++c) {
    carrier.commit(c < 200 ? start.carrier : change.carrier);
    composite.push_back(carrier.step(slots[c]));
    for (const Iq& y : interp.step(composite.back())) {
      fast.push_back(y);
    }
  }
  int errors = 0;
  for (size_t n = 0; n < fast.size(); ++n) {
    const long double gain = n >= 1000 ? 12000.0L : 16384.0L;
    const Iq z{static_cast<int32_t>(round_ref(fast[n].i * gain, 14)),
               static_cast<int32_t>(round_ref(fast[n].q * gain, 14))};
    errors += result.cfr1[n] != fast[n] || result.cfr2[n] != fast[n] || result.v[n] != fast[n] || result.z[n] != z;
  }
  const bool ok = errors == 0 && result.composite == composite && result.interp == fast &&
                  result.interp.size() == 5 * slots.size() && result.clips[0] == 0 && result.clips[1] == 0;
  report("chain commit at 5c", ok,
         "carrier values from composite 200 and DPD_GOUT from fast sample 1000, CFR off, " + std::to_string(errors) +
             " misses");

  // cfr values of a commit switch at fast sample 5c
  Commit loud = start;
  loud.carrier.gain = {16384, 16384};
  Commit cfr_on = loud;
  cfr_on.composite_index = 150;
  cfr_on.cfr[0] = {true, 9000};
  cfr_on.cfr[1] = {true, 9000};
  cfr_on.table_flip = {true, true};
  cfr_on.table[0] = test_pulse();
  cfr_on.table[1] = test_pulse();
  const ChainResult clipped = run_chain(params, slots, {loud, cfr_on}, identity_bank(params), {});
  bool before_same = true;
  for (size_t n = 0; n < 750 - kPulseCenter; ++n) {
    before_same = before_same && clipped.cfr1[n] == clipped.interp[n];
  }
  const CfrResult stage = run_cfr_stage(params, clipped.interp, {CfrEvent{750, cfr_on.cfr[0], true, cfr_on.table[0]}});
  bool after_peak = false;
  for (uint64_t n : stage.peaks) {
    after_peak = after_peak || n < 750;
  }
  report("chain cfr commit", before_same && !after_peak && !stage.peaks.empty() && clipped.cfr1 == stage.out,
         std::to_string(stage.peaks.size()) + " stage 1 peaks, all at or after fast sample 750");
}

}  // namespace

int main() {
  check_rounding();
  check_tables();
  check_carrier_impulse();
  check_quarter_turn();
  check_interp_impulse();
  check_cfr_scale();
  check_single_peak();
  check_cfr_amplitude();
  check_peak_rule();
  for (const int generators : {2, 4, 8}) {
    check_allocation(generators);
  }
  check_overlapping_pulses();
  check_cfr_events();
  check_identity_lut();
  check_magnitude_and_lut();
  check_branches();
  check_act_events();
  check_guard();
  check_histogram();
  check_chain();

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
