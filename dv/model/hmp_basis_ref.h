#ifndef HMP_BASIS_REF_H
#define HMP_BASIS_REF_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdlib>

namespace hmp {

// scaled Gram basis of the specification
constexpr int kBasisPowers = 5;
constexpr int kBasisPowerBits = 19;
constexpr int kBasisBits = 20;
constexpr int64_t kBasisMax = (int64_t{1} << (kBasisBits - 1)) - 1;
constexpr int kGramRound = 4;
constexpr int kCrossRound = 2;

inline int basis_bit_length(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

// round half up by shift bits, round(a, 0) = a
inline int64_t basis_round(int64_t value, int shift) {
  if (shift == 0) return value;
  if (shift > 62) return 0;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

// rho_0 = 2^18, rho_1 = u = r 2^(19 - L), rho_k = round(rho_(k-1) u, 19)
inline std::array<int64_t, kBasisPowers> basis_powers(int64_t magnitude, int length) {
  std::array<int64_t, kBasisPowers> rho{};
  const int64_t unit = magnitude << (kBasisPowerBits - length);
  rho[0] = int64_t{1} << (kBasisPowerBits - 1);
  rho[1] = unit;
  for (int k = 2; k < kBasisPowers; ++k) rho[k] = basis_round(rho[k - 1] * unit, kBasisPowerBits);
  return rho;
}

struct BasisScale {
  int64_t peak = 0;
  int length = 1;
  std::array<int, kBasisPowers> exponent{};  // E_k, PRESCALE field k
  std::array<int, kBasisPowers> shift{};     // t_k
  std::array<bool, kBasisPowers> clamped{};  // E_k limited to 0 or 15
  std::array<int, kBasisPowers> headroom{};  // h_k
};

// E_k, t_k and h_k from the peak magnitude R of the aligned range
inline BasisScale basis_scale(int64_t peak) {
  BasisScale scale;
  scale.peak = peak;
  scale.length = basis_bit_length(static_cast<uint64_t>(std::max<int64_t>(peak, 1)));
  const auto rho = basis_powers(peak, scale.length);
  for (int k = 0; k < kBasisPowers; ++k) {
    const int offset = k == 0 ? 18 : 19 + k * (15 - scale.length);
    const int bits = basis_bit_length(static_cast<uint64_t>(peak + 1) * static_cast<uint64_t>(rho[k]));
    const int wanted = kBasisPowerBits + offset - bits;
    scale.exponent[k] = std::clamp(wanted, 0, 15);
    scale.clamped[k] = wanted != scale.exponent[k];
    scale.shift[k] = offset - scale.exponent[k];
    scale.headroom[k] = std::clamp(3 + offset - bits, 0, 4);
  }
  return scale;
}

inline uint32_t basis_prescale(const BasisScale& scale) {
  uint32_t fields = 0;
  for (int k = 0; k < kBasisPowers; ++k) fields |= static_cast<uint32_t>(scale.exponent[k]) << (4 * k);
  return fields;
}

// one component of the scaled basis, sat(round(y rho_k, t_k))
inline int64_t basis_component(int64_t component, int64_t power, int shift) {
  return std::clamp<int64_t>(basis_round(component * power, shift), -kBasisMax, kBasisMax);
}

// exponent e_pq of a Gram word from the headroom of both powers
inline int gram_exponent(const BasisScale& scale, int power_p, int power_q) {
  return std::min(4, scale.headroom[power_p] + scale.headroom[power_q]);
}

// Gram and cross-vector words
constexpr int kWordBits = 48;
constexpr int64_t kWordMax = (int64_t{1} << (kWordBits - 1)) - 1;
constexpr int64_t kSumLimit = int64_t{1} << (kWordBits - 1);

struct BasisTerm {
  int64_t re = 0;
  int64_t im = 0;
};

// one row's product conj(a) b, exact
inline BasisTerm basis_product(int64_t a_re, int64_t a_im, int64_t b_re, int64_t b_im) {
  return {a_re * b_re + a_im * b_im, a_re * b_im - a_im * b_re};
}

// A sum over the rows of products rounded by term_shift, rounded again as its word is written. A
// running sum outside the signed 48-bit range, or a rounded word outside it, breaks the range the
// specification gives and is a failure of the model, not of the design.
struct BasisWord {
  int64_t re = 0;
  int64_t im = 0;
  bool sum_out_of_range = false;

  void add(const BasisTerm& product, int term_shift = 0) {
    re += basis_round(product.re, term_shift);
    im += basis_round(product.im, term_shift);
    sum_out_of_range |= std::max(re, im) >= kSumLimit || std::min(re, im) < -kSumLimit;
  }

  BasisTerm rounded(int shift) const { return {basis_round(re, shift), basis_round(im, shift)}; }

  bool out_of_range(int shift) const {
    const BasisTerm word = rounded(shift);
    return sum_out_of_range || std::max(word.re, word.im) > kWordMax || std::min(word.re, word.im) < -kWordMax - 1;
  }

  BasisTerm gram_word(int exponent) const { return rounded(exponent); }
  BasisTerm cross_word() const { return rounded(kCrossRound); }
};

}  // namespace hmp

#endif
