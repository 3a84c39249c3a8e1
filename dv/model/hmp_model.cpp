#include <cstddef>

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

int32_t nco_sine(uint32_t angle) {
  const uint32_t u = angle & 0xFFF;
  const uint32_t quadrant = u >> 10;
  const uint32_t index = u & 0x3FF;
  switch (quadrant) {
    case 0:
      return static_cast<int32_t>(kSineQuarter[index]);
    case 1:
      return static_cast<int32_t>(kSineQuarter[1023 - index]);
    case 2:
      return -static_cast<int32_t>(kSineQuarter[index]);
    default:
      return -static_cast<int32_t>(kSineQuarter[1023 - index]);
  }
}

int32_t nco_cosine(uint32_t angle) { return nco_sine((angle + 1024) & 0xFFF); }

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
    int64_t acc_i = 0;
    int64_t acc_q = 0;
    for (int k = 0; k < taps; ++k) {
      const int64_t coef = kChanCoef[k];
      acc_i += coef * history[k].i;
      acc_q += coef * history[k].q;
    }
    const int64_t a_i = saturate(round_shift(acc_i, 17));
    const int64_t a_q = saturate(round_shift(acc_q, 17));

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
