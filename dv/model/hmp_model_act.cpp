#include <algorithm>
#include <stdexcept>

#include "hmp_model.h"

namespace hmp {

namespace {

int log2_exact(int value) {
  int bits = 0;
  while ((1 << bits) < value) {
    ++bits;
  }
  return bits;
}

void check_bank(const Params& params, const LutBank& bank) {
  if (bank.size() != static_cast<size_t>(2 * params.mem_depth)) {
    throw std::invalid_argument("lut bank has the wrong number of branches");
  }
  for (const auto& branch : bank) {
    if (branch.size() != static_cast<size_t>(params.lut_entries)) {
      throw std::invalid_argument("lut branch has the wrong number of entries");
    }
  }
}

}  // namespace

uint32_t magnitude(const Iq& x) {
  const uint64_t power = static_cast<uint64_t>(static_cast<int64_t>(x.i) * x.i + static_cast<int64_t>(x.q) * x.q);
  uint64_t root = 0;
  for (int bit = 16; bit >= 0; --bit) {
    const uint64_t trial = root | (uint64_t{1} << bit);
    if (trial * trial <= power) {
      root = trial;
    }
  }
  return static_cast<uint32_t>(root);
}

int32_t lut_component(uint32_t field) {
  const uint32_t mask = (1u << kLutWidth) - 1u;
  const uint32_t sign = 1u << (kLutWidth - 1);
  return static_cast<int32_t>(((field & mask) ^ sign) - sign);
}

int lut_step_bits(const Params& params) {
  return 15 - log2_exact(params.lut_entries);
}

int lut_fraction_bits(const Params& params) {
  return std::max(kLutFractionMinBits, lut_step_bits(params) - kLutFractionStepGap);
}

Iq lut_interpolate(const Params& params, const std::vector<Iq>& lut, uint32_t r) {
  const int entries = params.lut_entries;
  const int shift = lut_step_bits(params);
  const int fraction_bits = lut_fraction_bits(params);
  const uint32_t step = 1u << shift;
  const uint32_t clamped = std::min<uint32_t>(r, static_cast<uint32_t>(entries - 1) * step);
  const uint32_t index = std::min<uint32_t>(clamped >> shift, static_cast<uint32_t>(entries - 2));
  const int64_t fraction = (static_cast<int64_t>(clamped) - static_cast<int64_t>(index) * step) >>
                           (shift - fraction_bits);

  const Iq& low = lut[index];
  const Iq& high = lut[index + 1];
  Iq out;
  out.i = static_cast<int32_t>(low.i + round_shift((static_cast<int64_t>(high.i) - low.i) * fraction, fraction_bits));
  out.q = static_cast<int32_t>(low.q + round_shift((static_cast<int64_t>(high.q) - low.q) * fraction, fraction_bits));
  return out;
}

ActResult run_actuator(const Params& params, const std::vector<Iq>& in, const LutBank& initial_bank,
                       bool initial_enable, int32_t initial_gain_out, const std::vector<ActEvent>& events) {
  const size_t length = in.size();
  const int depth = params.mem_depth;
  check_bank(params, initial_bank);

  std::vector<ActEvent> ordered(events);
  std::stable_sort(ordered.begin(), ordered.end(),
                   [](const ActEvent& a, const ActEvent& b) { return a.sample_index < b.sample_index; });
  for (const ActEvent& event : ordered) {
    if (event.kind == ActEvent::kSwap) {
      check_bank(params, event.bank);
    }
  }

  std::vector<uint32_t> radius(length);
  for (size_t n = 0; n < length; ++n) {
    radius[n] = magnitude(in[n]);
  }

  ActResult result;
  result.v.assign(length, Iq{});
  result.z.assign(length, Iq{});

  const LutBank* bank = &initial_bank;
  bool enable = initial_enable;
  int64_t gain_out = static_cast<int16_t>(initial_gain_out & 0xFFFF);
  size_t next_event = 0;

  for (size_t n = 0; n < length; ++n) {
    while (next_event < ordered.size() && ordered[next_event].sample_index <= n) {
      const ActEvent& event = ordered[next_event];
      switch (event.kind) {
        case ActEvent::kSwap:
          bank = &event.bank;
          break;
        case ActEvent::kEnable:
          enable = event.enable;
          break;
        case ActEvent::kGainOut:
          gain_out = static_cast<int16_t>(event.gain_out & 0xFFFF);
          break;
      }
      ++next_event;
    }

    bool saturated = false;
    Iq v;
    if (enable) {
      int64_t sum_i = 0;
      int64_t sum_q = 0;

      // diagonal branches
      for (int m = 0; m < depth && static_cast<size_t>(m) <= n; ++m) {
        const Iq& x = in[n - m];
        const Iq gain = lut_interpolate(params, (*bank)[m], radius[n - m]);
        sum_i += static_cast<int64_t>(x.i) * gain.i - static_cast<int64_t>(x.q) * gain.q;
        sum_q += static_cast<int64_t>(x.i) * gain.q + static_cast<int64_t>(x.q) * gain.i;
      }

      // cross-term gains summed before one product
      int64_t cross_i = 0;
      int64_t cross_q = 0;
      for (int j = 0; j < depth; ++j) {
        const uint32_t r = static_cast<size_t>(j) + 1 <= n ? radius[n - j - 1] : 0;
        const Iq gain = lut_interpolate(params, (*bank)[depth + j], r);
        cross_i += gain.i;
        cross_q += gain.q;
      }
      const Iq& x = in[n];
      sum_i += x.i * cross_i - x.q * cross_q;
      sum_q += x.i * cross_q + x.q * cross_i;

      const int64_t a_i = round_shift(sum_i, kLutFrac);
      const int64_t a_q = round_shift(sum_q, kLutFrac);
      saturated = saturates(a_i) || saturates(a_q);
      v.i = saturate(a_i);
      v.q = saturate(a_q);
    } else {
      v = in[n];
    }

    const int64_t z_i = round_shift(gain_out * v.i, 14);
    const int64_t z_q = round_shift(gain_out * v.q, 14);
    saturated = saturated || saturates(z_i) || saturates(z_q);
    result.v[n] = v;
    result.z[n].i = saturate(z_i);
    result.z[n].q = saturate(z_q);
    if (saturated) {
      ++result.saturated;
    }
  }
  return result;
}

LutBank identity_bank(const Params& params) {
  LutBank bank(static_cast<size_t>(2 * params.mem_depth),
               std::vector<Iq>(static_cast<size_t>(params.lut_entries), Iq{}));
  for (auto& entry : bank[0]) {
    entry.i = kLutUnity;
  }
  return bank;
}

}  // namespace hmp
