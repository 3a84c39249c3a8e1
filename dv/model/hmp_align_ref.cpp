#include "hmp_align_ref.h"

#include <algorithm>
#include <cstdlib>

#include "hmp_basis_ref.h"

namespace hmp {

namespace {

constexpr int kLags = 64;
constexpr int kTaps = 8;
constexpr int kObsFull = 8191;

// Farrow coefficients F[k][p], 16 fractional bits
constexpr int32_t kFarrow[kTaps][4] = {
    {11, -1349, 1657, -310},       {-76, 10299, -13536, 3251},   {169, -46783, 69614, -22882},
    {65405, -10344, -109657, 54557}, {-39, 65987, 54013, -54557}, {117, -23798, 968, 22882},
    {-61, 7018, -3782, -3251},     {10, -1035, 727, 310},
};

int64_t envelope(const Iq& x) {
  const int64_t a = std::abs(static_cast<int64_t>(x.i));
  const int64_t b = std::abs(static_cast<int64_t>(x.q));
  const int64_t large = std::max(a, b);
  const int64_t small = std::min(a, b);
  return large + small / 4 + small / 8;
}

int32_t saturate_obs(int64_t value) { return static_cast<int32_t>(std::clamp<int64_t>(value, -kObsFull, kObsFull)); }

int bit_length(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

int32_t gain_component(int64_t x, int64_t power) {
  if (power == 0) return 0;
  const int64_t magnitude = std::llabs(x);
  int64_t value = 32767;
  if (magnitude < 8 * power) value = std::min<int64_t>(32767, ((magnitude << 13) / power + 1) / 2);
  return static_cast<int32_t>(x < 0 ? -value : value);
}

}  // namespace

void DcEstimate::step(const ObsPair& pair, bool capture_running, bool enable, int shift) {
  if (!enable) {
    d_i_ = 0;
    d_q_ = 0;
    return;
  }
  if (capture_running || !pair.valid) return;
  const int64_t sum_i = static_cast<int64_t>(pair.sample[0].i) + pair.sample[1].i;
  const int64_t sum_q = static_cast<int64_t>(pair.sample[0].q) + pair.sample[1].q;
  d_i_ += (sum_i * 32768 - d_i_) >> shift;
  d_q_ += (sum_q * 32768 - d_q_) >> shift;
}

Iq DcEstimate::remove(const Iq& raw) const {
  Iq out;
  out.i = saturate_obs(raw.i - round_shift(d_i_, 16));
  out.q = saturate_obs(raw.q - round_shift(d_q_, 16));
  return out;
}

ObsCapture store_capture(const std::vector<Iq>& raw, const DcEstimate& dc, int capture_len) {
  ObsCapture capture;
  uint64_t sum = 0;
  for (const Iq& sample : raw) {
    const Iq stored = dc.remove(sample);
    capture.stored.push_back(stored);
    const auto full = [](int32_t value) { return value == -8192 || value == -8191 || value == 8191; };
    capture.saturated += full(sample.i) || full(sample.q);
    const uint64_t power = static_cast<uint64_t>(static_cast<int64_t>(stored.i) * stored.i +
                                                 static_cast<int64_t>(stored.q) * stored.q);
    sum += power;
    capture.peak = std::max<uint32_t>(capture.peak, static_cast<uint32_t>(power));
  }
  capture.power = static_cast<uint32_t>(sum >> bit_length(static_cast<uint64_t>(capture_len) - 1));
  return capture;
}

AlignResult align_capture(const std::vector<Iq>& v, const std::vector<Iq>& y) {
  const int length = static_cast<int>(std::min(v.size(), y.size()));
  AlignResult result;
  result.aligned.assign(static_cast<size_t>(length), Iq{});

  // integer delay
  std::vector<int64_t> e_v(static_cast<size_t>(length));
  std::vector<int64_t> e_y(static_cast<size_t>(length));
  for (int n = 0; n < length; ++n) {
    e_v[static_cast<size_t>(n)] = envelope(v[static_cast<size_t>(n)]) / 16;
    e_y[static_cast<size_t>(n)] = envelope(y[static_cast<size_t>(n)]) / 4;
  }
  std::vector<int64_t> correlation(2 * kLags + 1);
  for (int lag = -kLags; lag <= kLags; ++lag) {
    int64_t sum = 0;
    for (int m = kLags; m <= length - kLags - 1; ++m) {
      sum += e_v[static_cast<size_t>(m)] * e_y[static_cast<size_t>(m + lag)];
    }
    correlation[static_cast<size_t>(lag + kLags)] = sum;
  }
  int best = -kLags;
  for (int lag = -kLags; lag <= kLags; ++lag) {
    if (correlation[static_cast<size_t>(lag + kLags)] > correlation[static_cast<size_t>(best + kLags)]) best = lag;
  }
  result.delay = best;
  if (best == -kLags || best == kLags) {
    result.range_reject = true;
    return result;
  }

  // fractional delay
  const int64_t a = correlation[static_cast<size_t>(best - 1 + kLags)];
  const int64_t b = correlation[static_cast<size_t>(best + kLags)];
  const int64_t c = correlation[static_cast<size_t>(best + 1 + kLags)];
  const int64_t r = ((std::llabs(c - a) << 16) / (2 * (2 * b - a - c)) + 1) / 2;
  result.delta = static_cast<int>(c >= a ? r : -r);
  const int base = result.delta >= 0 ? best : best - 1;
  const int64_t mu = result.delta >= 0 ? result.delta : result.delta + 32768;

  // Farrow taps and filter
  int64_t taps[kTaps];
  for (int k = 0; k < kTaps; ++k) {
    int64_t h = kFarrow[k][3];
    for (int p = 2; p >= 0; --p) h = kFarrow[k][p] + ((h * mu + 16384) >> 15);
    taps[k] = h;
  }
  result.n_first = std::max(0, 3 - base);
  result.n_last = std::min(length - 1, length - 5 - base);
  std::vector<Iq> filtered(static_cast<size_t>(length));
  for (int n = result.n_first; n <= result.n_last; ++n) {
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (int k = 0; k < kTaps; ++k) {
      const Iq& sample = y[static_cast<size_t>(n + base - 3 + k)];
      sum_i += taps[k] * sample.i;
      sum_q += taps[k] * sample.q;
    }
    filtered[static_cast<size_t>(n)].i = saturate(round_shift(sum_i, 15));
    filtered[static_cast<size_t>(n)].q = saturate(round_shift(sum_q, 15));
  }

  // complex gain onto v
  int64_t power = 0;
  int64_t x_i = 0;
  int64_t x_q = 0;
  for (int n = 0; n < length; ++n) {
    const Iq& f = filtered[static_cast<size_t>(n)];
    const Iq& reference = v[static_cast<size_t>(n)];
    power += static_cast<int64_t>(f.i) * f.i + static_cast<int64_t>(f.q) * f.q;
    x_i += static_cast<int64_t>(reference.i) * f.i + static_cast<int64_t>(reference.q) * f.q;
    x_q += static_cast<int64_t>(reference.q) * f.i - static_cast<int64_t>(reference.i) * f.q;
  }
  result.gain.i = gain_component(x_i, power);
  result.gain.q = gain_component(x_q, power);
  for (int n = result.n_first; n <= result.n_last; ++n) {
    const Iq& f = filtered[static_cast<size_t>(n)];
    Iq& out = result.aligned[static_cast<size_t>(n)];
    out.i = saturate(round_shift(static_cast<int64_t>(result.gain.i) * f.i - static_cast<int64_t>(result.gain.q) * f.q, 12));
    out.q = saturate(round_shift(static_cast<int64_t>(result.gain.i) * f.q + static_cast<int64_t>(result.gain.q) * f.i, 12));
  }
  return result;
}

uint32_t prescale_of(const std::vector<Iq>& aligned, int n_first, int n_last) {
  uint64_t peak = 0;
  for (int n = std::max(0, n_first); n <= n_last && n < static_cast<int>(aligned.size()); ++n) {
    peak = std::max<uint64_t>(peak, magnitude(aligned[static_cast<size_t>(n)]));
  }
  return basis_prescale(basis_scale(static_cast<int64_t>(peak)));
}

}  // namespace hmp
