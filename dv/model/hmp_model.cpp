#include <cstddef>
#include <vector>

#include "hmp_coef.h"
#include "hmp_model.h"

namespace hmp {

int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) {
    return value;
  }
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

int32_t saturate(int64_t value) {
  if (value > 32767) {
    return 32767;
  }
  if (value < -32767) {
    return -32767;
  }
  return static_cast<int32_t>(value);
}

bool saturates(int64_t value) { return value > 32767 || value < -32767; }

NcoValue nco_lookup(uint32_t angle) {
  const uint32_t u = angle & 0xFFF;
  const uint32_t quadrant = u >> 10;
  const uint32_t index = u & 0x3FF;
  const bool second = (index & 0x200) != 0;
  const uint32_t j = second ? 1023 - index : index;
  const int32_t s_value = static_cast<int32_t>(kNcoOctant[j] & 0x7FFF);
  const int32_t c_value = static_cast<int32_t>((kNcoOctant[j] >> 15) & 0x7FFF);
  const int32_t s0 = second ? c_value : s_value;
  const int32_t c0 = second ? s_value : c_value;
  switch (quadrant) {
    case 0:
      return {s0, c0};
    case 1:
      return {c0, -s0};
    case 2:
      return {-s0, -c0};
    default:
      return {-c0, s0};
  }
}

int32_t nco_sine(uint32_t angle) { return nco_lookup(angle).sine; }

int32_t nco_cosine(uint32_t angle) { return nco_lookup(angle).cosine; }

std::vector<int> signed_digits(int64_t value) {
  std::vector<int> digits;
  while (value != 0) {
    int digit = 0;
    if (value & 1) {
      digit = 2 - static_cast<int>(value & 3);
      value -= digit;
    }
    digits.push_back(digit);
    value /= 2;
  }
  return digits;
}

int64_t truncated_term(int64_t folded, int bit) {
  if (bit >= kChanExactBit) {
    return folded * (int64_t{1} << bit);
  }
  const int64_t shift = kChanExactBit - bit;
  return (folded >> shift) * (int64_t{1} << kChanExactBit);
}

int64_t channel_sum(const std::vector<Iq>& history, int32_t Iq::*component) {
  const int taps = static_cast<int>(kChanTaps);
  const int half = (taps - 1) / 2;
  int64_t sum = 0;
  for (int k = 0; k <= half; ++k) {
    const int64_t folded =
        k < half ? int64_t{history[k].*component} + history[taps - 1 - k].*component : int64_t{history[k].*component};
    const std::vector<int> digits = signed_digits(kChanCoef[k]);
    for (size_t bit = 0; bit < digits.size(); ++bit) {
      if (digits[bit] != 0) {
        sum += digits[bit] * truncated_term(folded, static_cast<int>(bit));
      }
    }
  }
  return sum;
}

// carrier path

CarrierModel::CarrierModel(const Params& params) : params_(params) {
  for (auto& history : history_) {
    history.assign(static_cast<size_t>(kChanTaps), Iq{});
  }
}

void CarrierModel::commit(const CarrierConfig& config) { config_ = config; }

Iq CarrierModel::step(const SlotInput& input) {
  const int taps = static_cast<int>(kChanTaps);
  int64_t sum_i = 0;
  int64_t sum_q = 0;

  for (int carrier = 0; carrier < 2; ++carrier) {
    const bool built = carrier < params_.num_carriers;
    const bool live = built && config_.enable[carrier] && input.present[carrier];

    // nco steps in every slot, so a re-enabled carrier keeps its phase
    phase_[carrier] += config_.freq[carrier];

    // shift the new sample in, newest at index 0
    auto& history = history_[carrier];
    for (int k = taps - 1; k > 0; --k) {
      history[k] = history[k - 1];
    }
    history[0] = live ? input.sample[carrier] : Iq{};

    if (!built) {
      continue;
    }

    // channel filter
    const int64_t a_i = saturate(round_shift(channel_sum(history, &Iq::i), 17));
    const int64_t a_q = saturate(round_shift(channel_sum(history, &Iq::q), 17));

    // mixer
    const uint32_t angle = phase_[carrier] >> 20;
    const int64_t sin_value = nco_sine(angle);
    const int64_t cos_value = nco_cosine(angle);
    const int64_t m_i = saturate(round_shift(a_i * cos_value - a_q * sin_value, 15));
    const int64_t m_q = saturate(round_shift(a_i * sin_value + a_q * cos_value, 15));

    // gain
    const int64_t gain = static_cast<int16_t>(config_.gain[carrier] & 0xFFFF);
    sum_i += gain * m_i;
    sum_q += gain * m_q;
  }

  Iq out;
  out.i = saturate(round_shift(sum_i, 14));
  out.q = saturate(round_shift(sum_q, 14));
  return out;
}

// interpolator

InterpModel::InterpModel() : history_(static_cast<size_t>(kInterpPhaseTaps), Iq{}) {}

std::array<Iq, 5> InterpModel::step(const Iq& composite) {
  const int taps = static_cast<int>(kInterpPhaseTaps);
  for (int k = taps - 1; k > 0; --k) {
    history_[k] = history_[k - 1];
  }
  history_[0] = composite;

  std::array<Iq, 5> out;
  for (int phase = 0; phase < 5; ++phase) {
    int64_t acc_i = 0;
    int64_t acc_q = 0;
    for (int k = 0; k < taps; ++k) {
      const int64_t coef = kInterpCoef[5 * k + phase];
      acc_i += coef * history_[k].i;
      acc_q += coef * history_[k].q;
    }
    out[phase].i = saturate(round_shift(acc_i, 17));
    out[phase].q = saturate(round_shift(acc_q, 17));
  }
  return out;
}

}  // namespace hmp
