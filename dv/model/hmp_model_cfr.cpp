#include <algorithm>
#include <cstddef>

#include "hmp_coef.h"
#include "hmp_model.h"

namespace hmp {

namespace {

constexpr uint32_t kThreshOff = 65535;
constexpr uint64_t kGeneratorBusyPairs = 129;

struct Pulse {
  uint64_t sample = 0;
  Iq amplitude;
  size_t table = 0;
};

uint64_t power_of(const Iq& x) {
  const int64_t i = x.i;
  const int64_t q = x.q;
  return static_cast<uint64_t>(i * i + q * q);
}

}  // namespace

uint32_t cfr_scale(uint32_t power, uint32_t thresh) {
  if (power == 0) {
    return 65535;
  }

  // normalize into [2^30, 2^32)
  uint64_t normalized = power;
  int k = 0;
  while (normalized < (uint64_t{1} << 30) && k < 15) {
    normalized <<= 2;
    ++k;
  }

  // seed and one newton step
  const uint64_t seed = kRsqrtSeed[normalized >> 27];
  const uint64_t m = normalized >> 18;
  const uint64_t t = (m * seed * seed) >> 14;
  const uint64_t u = 3 * 65536 - t;
  const uint64_t y1 = (seed * u) >> 9;

  const uint64_t q = (static_cast<uint64_t>(thresh) * y1) >> (16 - k);
  return static_cast<uint32_t>(std::min<uint64_t>(q, 65535));
}

Iq cfr_clip(const Iq& x, uint32_t scale) {
  Iq clip;
  clip.i = static_cast<int32_t>(round_shift(static_cast<int64_t>(x.i) * scale, 16));
  clip.q = static_cast<int32_t>(round_shift(static_cast<int64_t>(x.q) * scale, 16));
  return clip;
}

Iq cfr_amplitude(const Iq& x, const Iq& clip, int amplitude_bits) {
  const int shift = 16 - amplitude_bits;
  const int64_t limit = (int64_t{1} << (amplitude_bits - 1)) - 1;
  Iq amplitude;
  amplitude.i = static_cast<int32_t>(std::clamp<int64_t>(round_shift(x.i - clip.i, shift), -limit, limit));
  amplitude.q = static_cast<int32_t>(std::clamp<int64_t>(round_shift(x.q - clip.q, shift), -limit, limit));
  return amplitude;
}

CfrResult run_cfr_stage(const Params& params, const std::vector<Iq>& in, const std::vector<CfrEvent>& events,
                        const CfrWidths& widths) {
  const size_t length = in.size();
  const int tap_shift = 16 - widths.tap_bits;
  const int sum_shift = widths.tap_bits + widths.amplitude_bits - 17;
  CfrResult result;
  result.out.assign(length, Iq{});

  std::vector<CfrEvent> ordered(events);
  std::stable_sort(ordered.begin(), ordered.end(),
                   [](const CfrEvent& a, const CfrEvent& b) { return a.sample_index < b.sample_index; });

  // threshold and table in force per sample
  std::vector<uint32_t> thresh(length);
  std::vector<size_t> table_of(length);
  std::vector<PulseTable> tables(1);
  CfrConfig config;
  bool table_valid = false;
  size_t next_event = 0;
  for (size_t n = 0; n < length; ++n) {
    while (next_event < ordered.size() && ordered[next_event].sample_index <= n) {
      const CfrEvent& event = ordered[next_event];
      config = event.config;
      if (event.table_flip) {
        tables.push_back(event.table);
        table_valid = true;
      }
      ++next_event;
    }
    thresh[n] = (config.enable && table_valid) ? (config.thresh & 0xFFFF) : kThreshOff;
    table_of[n] = tables.size() - 1;
  }

  std::vector<uint64_t> power(length);
  for (size_t n = 0; n < length; ++n) {
    power[n] = power_of(in[n]);
  }

  // qualification and allocation in sample order
  std::vector<Iq> clipped_in(in);
  std::vector<Pulse> pulses;
  std::vector<uint64_t> free_from(static_cast<size_t>(params.num_cpg), 0);
  for (size_t n = 0; n < length; ++n) {
    const uint64_t limit = static_cast<uint64_t>(thresh[n]) * thresh[n];
    const uint64_t before = n == 0 ? 0 : power[n - 1];
    const uint64_t after = n + 1 < length ? power[n + 1] : 0;
    if (!(power[n] > limit && power[n] >= before && power[n] > after)) {
      continue;
    }

    const Iq clip = cfr_clip(in[n], cfr_scale(static_cast<uint32_t>(power[n]), thresh[n]));
    const uint64_t pair = n / 2;
    int generator = -1;
    for (int g = 0; g < params.num_cpg; ++g) {
      if (free_from[g] <= pair) {
        generator = g;
        break;
      }
    }

    if (generator < 0) {
      clipped_in[n] = clip;
      ++result.clips;
      result.clipped.push_back(n);
      continue;
    }

    free_from[generator] = pair + kGeneratorBusyPairs;
    Pulse pulse;
    pulse.sample = n;
    pulse.amplitude = cfr_amplitude(in[n], clip, widths.amplitude_bits);
    pulse.table = table_of[n];
    pulses.push_back(pulse);
    result.peaks.push_back(n);
    result.generator.push_back(generator);
  }

  // main path and pulse sum
  std::vector<int64_t> acc_i(length);
  std::vector<int64_t> acc_q(length);
  for (size_t n = 0; n < length; ++n) {
    acc_i[n] = static_cast<int64_t>(clipped_in[n].i) << sum_shift;
    acc_q[n] = static_cast<int64_t>(clipped_in[n].q) << sum_shift;
  }
  for (const Pulse& pulse : pulses) {
    const PulseTable& table = tables[pulse.table];
    const int64_t c_i = pulse.amplitude.i;
    const int64_t c_q = pulse.amplitude.q;
    for (int t = 0; t < kPulseTaps; ++t) {
      const int64_t n = static_cast<int64_t>(pulse.sample) + t - kPulseCenter;
      if (n < 0 || n >= static_cast<int64_t>(length)) {
        continue;
      }
      const int64_t h_i = table[t].i >> tap_shift;
      const int64_t h_q = table[t].q >> tap_shift;
      acc_i[n] -= c_i * h_i - c_q * h_q;
      acc_q[n] -= c_i * h_q + c_q * h_i;
    }
  }
  for (size_t n = 0; n < length; ++n) {
    result.out[n].i = saturate(round_shift(acc_i[n], sum_shift));
    result.out[n].q = saturate(round_shift(acc_q[n], sum_shift));
  }
  return result;
}

}  // namespace hmp
