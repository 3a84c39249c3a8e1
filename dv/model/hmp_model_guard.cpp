#include <algorithm>

#include "hmp_model.h"

namespace hmp {

namespace {

constexpr uint32_t kBinMax = (1u << 24) - 1;

uint64_t power_of(const Iq& x) {
  const int64_t i = x.i;
  const int64_t q = x.q;
  return static_cast<uint64_t>(i * i + q * q);
}

}  // namespace

GuardResult run_guard(const std::vector<Iq>& z, uint32_t ramp_step, const std::vector<GuardEvent>& events) {
  const size_t pairs = (z.size() + 1) / 2;
  std::vector<GuardEvent> ordered(events);
  std::stable_sort(ordered.begin(), ordered.end(),
                   [](const GuardEvent& a, const GuardEvent& b) { return a.pair_index < b.pair_index; });

  GuardResult result;
  result.dac.assign(z.size(), Iq{});
  result.gain.assign(pairs, 0);
  result.mute.assign(pairs, false);

  enum class Ramp { kNone, kDown, kUp } ramp = Ramp::kNone;
  int64_t gain = kUnityGain;
  size_t next_event = 0;
  const int64_t step = ramp_step & 0x7FFF;

  for (size_t pair = 0; pair < pairs; ++pair) {
    while (next_event < ordered.size() && ordered[next_event].pair_index <= pair) {
      ramp = ordered[next_event].kind == GuardEvent::kRampDown ? Ramp::kDown : Ramp::kUp;
      ++next_event;
    }

    if (ramp == Ramp::kDown) {
      gain = std::max<int64_t>(gain - step, 0);
    } else if (ramp == Ramp::kUp) {
      gain = std::min<int64_t>(gain + step, kUnityGain);
    }
    result.gain[pair] = static_cast<int32_t>(gain);
    result.mute[pair] = ramp == Ramp::kDown && gain == 0;

    for (size_t lane = 0; lane < 2; ++lane) {
      const size_t n = 2 * pair + lane;
      if (n >= z.size()) {
        break;
      }
      result.dac[n].i = saturate(round_shift(z[n].i * gain, 14));
      result.dac[n].q = saturate(round_shift(z[n].q * gain, 14));
    }
  }

  // the two pairs before a RELEASE pair reach dac_data after TRIPPED has cleared, so they never mute
  for (const GuardEvent& event : ordered) {
    if (event.kind != GuardEvent::kRampUp) {
      continue;
    }
    for (uint64_t back = 1; back <= 2 && back <= event.pair_index; ++back) {
      if (event.pair_index - back < pairs) {
        result.mute[event.pair_index - back] = false;
      }
    }
  }
  return result;
}

std::vector<GuardCondition> guard_conditions(const std::vector<Iq>& z, uint64_t start_pair,
                                             const GuardLimits& limits) {
  const int window_log2 = limits.window_log2;
  const uint64_t window = uint64_t{1} << window_log2;
  const uint64_t power_limit = limits.power_limit & 0x7FFFFFFF;
  const uint64_t peak_limit = limits.peak_limit & 0x7FFFFFFF;
  const uint64_t peak_count = limits.peak_count & 0xFFFF;

  std::vector<GuardCondition> conditions;
  auto fire = [&](uint64_t pair, uint32_t cause) {
    if (!conditions.empty() && conditions.back().pair == pair) {
      conditions.back().cause |= cause;
    } else {
      conditions.push_back(GuardCondition{pair, cause});
    }
  };

  uint64_t sum = 0;
  uint64_t count = 0;
  uint64_t filled = 0;
  for (uint64_t n = 2 * start_pair; n < z.size(); ++n) {
    const uint64_t power = power_of(z[n]);
    sum += power;
    if (power > peak_limit) {
      ++count;
      if (count == peak_count + 1) {
        fire(n / 2, 2);
      }
    }
    ++filled;
    if (filled == window) {
      if ((sum >> window_log2) > power_limit) {
        fire(n / 2, 1);
      }
      sum = 0;
      count = 0;
      filled = 0;
    }
  }
  return conditions;
}

int64_t guard_first_trip(const std::vector<Iq>& z, uint64_t start_pair, const GuardLimits& limits) {
  const std::vector<GuardCondition> conditions = guard_conditions(z, start_pair, limits);
  return conditions.empty() ? -1 : static_cast<int64_t>(conditions.front().pair);
}

uint64_t histogram_stamp(const std::vector<int64_t>& source_cycles, int64_t start_cycle) {
  const auto first = std::upper_bound(source_cycles.begin(), source_cycles.end(), start_cycle);
  return 2 * static_cast<uint64_t>(first - source_cycles.begin());
}

std::array<uint32_t, 32> histogram(const std::vector<Iq>& stream, uint64_t first, uint64_t count, int shift) {
  std::array<uint32_t, 32> bins{};
  const uint64_t end = std::min<uint64_t>(first + count, stream.size());
  for (uint64_t n = first; n < end; ++n) {
    const uint64_t bin = std::min<uint64_t>(power_of(stream[n]) >> (shift & 31), 31);
    if (bins[bin] < kBinMax) {
      ++bins[bin];
    }
  }
  return bins;
}

}  // namespace hmp
