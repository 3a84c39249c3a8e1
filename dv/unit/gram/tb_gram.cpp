#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <functional>
#include <initializer_list>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_gram.h"
#include "../common/tb_common.h"
#include "hmp_basis_ref.h"
#include "verilated.h"

#ifndef HMP_MEM_DEPTH
#define HMP_MEM_DEPTH 4
#endif
#ifndef HMP_CAPTURE_LEN
#define HMP_CAPTURE_LEN 4096
#endif

namespace {

constexpr int kDepth = HMP_MEM_DEPTH;
constexpr int kCapture = HMP_CAPTURE_LEN;
constexpr int kWords = kCapture / 2;
constexpr int kBranches = 2 * kDepth;
constexpr int kCoefs = 4 * kBranches;
constexpr int kGramEntries = kCoefs * (kCoefs + 1) / 2;
constexpr int kCrossBase = 528;
constexpr int kVectorBase = 560;
constexpr int kPowers = hmp::kBasisPowers;
constexpr int kLanes = 4;
constexpr int kMacWidth = 18;
constexpr int kAccWidth = 48;
constexpr int kMacLatency = 4;
constexpr int kWindowLimit = 8;
// the latest abort acknowledge, 63 cycles after the cycle in which the abort rises
constexpr int kAbortLimit = 63;
constexpr uint64_t kDefaultBudget = 600000;

// phase codes of the specification
constexpr int kPhaseIdle = 0;
constexpr int kPhaseAlign = 3;
constexpr int kPhaseAccum = 4;
constexpr int kPhaseSolve = 5;
constexpr int kPhaseBuild = 6;
constexpr int kPhaseSwap = 7;

constexpr int kOpMul = 0;
constexpr int kOpMulConj = 1;
constexpr int kOpCorr = 2;

std::string cases_path = "build/unit/cases/gram.txt";

using tb::Abort;
using tb::get_signed;
using tb::put_bits;
using tb::wrap;

struct Complex {
  int64_t re = 0;
  int64_t im = 0;
  bool operator==(const Complex& other) const { return re == other.re && im == other.im; }
};

std::string text(const Complex& value) {
  return "(" + std::to_string(value.re) + ", " + std::to_string(value.im) + ")";
}

// ---------------------------------------------------------------------------
// fixed-point basis and Gram matrix, written from the specification

uint32_t floor_sqrt(uint64_t value) {
  uint64_t root = static_cast<uint64_t>(std::sqrt(static_cast<double>(value)));
  while (root * root > value) {
    --root;
  }
  while ((root + 1) * (root + 1) <= value) {
    ++root;
  }
  return static_cast<uint32_t>(root);
}

using Sample = hmp::Iq;

struct Reference {
  hmp::BasisScale scale;
  std::vector<Complex> gram;      // upper triangle, word order
  std::vector<Complex> gram_sum;  // the sums of the rounded products before the final rounding
  std::vector<int> exponent;      // e_pq of every Gram word
  std::vector<Complex> cross;     // per coefficient
  std::vector<Complex> cross_sum;
  int rows = 0;
  int64_t largest_basis = 0;      // largest scaled basis component
  int64_t largest_sum = 0;        // largest component of a Gram or cross-vector sum
  std::vector<int> out_of_range;  // words whose model sum or rounded word leaves the specified range
};

int gram_word(int p, int q) { return p * kCoefs - p * (p - 1) / 2 + (q - p); }

Reference reference_model(const std::vector<Sample>& y, const std::vector<Sample>& v, int first, int last) {
  Reference result;
  std::vector<uint32_t> magnitude(y.size());
  for (size_t n = 0; n < y.size(); ++n) {
    magnitude[n] = floor_sqrt(static_cast<uint64_t>(int64_t{y[n].i} * y[n].i + int64_t{y[n].q} * y[n].q));
  }
  int64_t peak = 0;
  for (int n = first; n <= last; ++n) {
    peak = std::max<int64_t>(peak, magnitude[n]);
  }
  result.scale = hmp::basis_scale(peak);
  const hmp::BasisScale& scale = result.scale;
  std::vector<hmp::BasisWord> gram(kGramEntries);
  std::vector<hmp::BasisWord> cross(kCoefs);
  std::vector<std::array<int64_t, kPowers>> rho(y.size());
  for (int n = first; n <= last; ++n) {
    rho[n] = hmp::basis_powers(magnitude[n], scale.length);
  }

  // power of r in every basis, and the exponent and term shift of every Gram word
  std::vector<int> power_of(kCoefs);
  for (int b = 0; b < kBranches; ++b) {
    for (int o = 0; o < 4; ++o) {
      power_of[4 * b + o] = b < kDepth ? o : o + 1;
    }
  }
  std::vector<int> term_shift(kGramEntries);
  result.exponent.resize(kGramEntries);
  for (int p = 0; p < kCoefs; ++p) {
    for (int q = p; q < kCoefs; ++q) {
      const int exponent = hmp::gram_exponent(scale, power_of[p], power_of[q]);
      result.exponent[gram_word(p, q)] = exponent;
      term_shift[gram_word(p, q)] = hmp::kGramRound - exponent;
    }
  }

  std::vector<Complex> phi(kCoefs);
  for (int n = first + kDepth; n <= last; ++n) {
    ++result.rows;
    for (int b = 0; b < kBranches; ++b) {
      for (int o = 0; o < 4; ++o) {
        int sample = n;
        int rho_sample = n;
        int power = o;
        if (b < kDepth) {
          sample = n - b;
          rho_sample = n - b;
        } else {
          rho_sample = n - (b - kDepth) - 1;
          power = o + 1;
        }
        const int64_t factor = rho[rho_sample][power];
        Complex& value = phi[4 * b + o];
        value.re = hmp::basis_component(y[sample].i, factor, scale.shift[power]);
        value.im = hmp::basis_component(y[sample].q, factor, scale.shift[power]);
        result.largest_basis = std::max({result.largest_basis, std::abs(value.re), std::abs(value.im)});
      }
    }

    for (int p = 0; p < kCoefs; ++p) {
      const Complex& a = phi[p];
      for (int q = p; q < kCoefs; ++q) {
        const int word = gram_word(p, q);
        gram[word].add(hmp::basis_product(a.re, a.im, phi[q].re, phi[q].im), term_shift[word]);
      }
      cross[p].add(hmp::basis_product(a.re, a.im, v[n].i, v[n].q));
    }
  }

  // every sum rounded once more as its word is written
  auto take = [&result](const hmp::BasisWord& sum, int shift, int address) {
    if (sum.out_of_range(shift)) {
      result.out_of_range.push_back(address);
    }
    result.largest_sum = std::max({result.largest_sum, std::abs(sum.re), std::abs(sum.im)});
    const hmp::BasisTerm word = sum.rounded(shift);
    return Complex{word.re, word.im};
  };
  for (int w = 0; w < kGramEntries; ++w) {
    result.gram.push_back(take(gram[w], result.exponent[w], w));
    result.gram_sum.push_back({gram[w].re, gram[w].im});
  }
  for (int p = 0; p < kCoefs; ++p) {
    result.cross.push_back(take(cross[p], hmp::kCrossRound, kCrossBase + p));
    result.cross_sum.push_back({cross[p].re, cross[p].im});
  }
  return result;
}

// ---------------------------------------------------------------------------

class Bench : public tb::BenchBase<Vtb_gram> {
 public:
  Bench(const std::string&, uint64_t seed, bool random_init) : BenchBase(seed, random_init) { clear_inputs(); }

  void expect(bool condition, const std::string& message) {
    if (!condition) {
      fail(message);
    }
  }

  void clear_inputs() {
    top->rst_n = 0;
    top->phase_start = 0;
    top->phase_abort = 0;
    top->phase_grant = 0;
    top->cfg_phase = kPhaseIdle;
    top->cfg_n_first = 0;
    top->cfg_n_last = kCapture - 1;
    top->load_enable = 0;
    top->load_obs = 0;
    top->load_addr = 0;
    top->load_data = 0;
    top->ram_garbage = 0xA5A5'5A5A'F00D'BEEFULL;
    top->mac_client = 0;
    top->mac_spoil = 0;
    top->mac_enable = 0;
    top->mac_op = 0;
    top->mac_clear = 0;
    top->solve_enable = 0;
    top->solve_write = 0;
    top->lutgen_enable = 0;
    top->lutgen_write = 0;
    top->gram_req = 0;
    top->gram_write = 0;
    top->coef_req = 0;
    top->coef_write = 0;
  }

  // one cycle: inputs settle, outputs are observed, then the rising edge
  void cycle() {
    top->clk = 0;
    top->eval();
    observe();
    top->clk = 1;
    top->eval();
    leaves_rst_n = top->rst_n;
    ++cycles;
    if (context->gotError()) {
      fail("assertion failed at cycle " + std::to_string(cycles));
      context->gotError(false);
      context->gotFinish(false);
    }
    if (cycles > watchdog) {
      throw Abort("watchdog at cycle " + std::to_string(cycles));
    }
  }

  void run(int count) {
    for (int k = 0; k < count; ++k) {
      cycle();
    }
  }

  void reset() {
    top->rst_n = 0;
    run(4);
    top->rst_n = 1;
  }

  // rst_n low in exactly one cycle
  void short_reset() {
    top->rst_n = 0;
    run(1);
    top->rst_n = 1;
  }

  void observe() {
    if (top->phase_done) {
      ++done_count;
    }
    if (top->phase_reject) {
      ++reject_count;
    }
    if (top->phase_abort_ack) {
      ++abort_ack_count;
    }
    if (leaves_rst_n && top->capture_write) {
      fail_once(capture_write_reported, "capture ram written or addressed out of range at cycle " +
                                            std::to_string(cycles));
    }
    if (observer) {
      observer();
    }
  }

  // capture rams
  void load(const std::vector<Sample>& samples, bool observation) {
    top->load_enable = 1;
    top->load_obs = observation ? 1 : 0;
    for (int w = 0; w < kWords; ++w) {
      top->load_addr = w;
      top->load_data = tb::pack_pair(samples[2 * w], samples[2 * w + 1]);
      cycle();
    }
    top->load_enable = 0;
  }

  // gram ram through the solve port, one read a cycle
  std::vector<Complex> read_words(const std::vector<int>& words) {
    top->cfg_phase = kPhaseSolve;
    std::vector<Complex> values(words.size());
    for (size_t k = 0; k < words.size() + 2; ++k) {
      top->solve_enable = k < words.size();
      top->solve_write = 0;
      top->solve_addr = k < words.size() ? words[k] : 0;
      top->clk = 0;
      top->eval();
      if (k >= 2) {
        values[k - 2].re = get_signed(top->solve_rdata, 0, 48);
        values[k - 2].im = get_signed(top->solve_rdata, 48, 48);
      }
      cycle();
    }
    top->solve_enable = 0;
    top->cfg_phase = kPhaseIdle;
    cycle();
    return values;
  }

  // one window access, answered within the limit
  struct WindowResult {
    bool err = false;
    uint32_t data = 0;
    int wait = 0;
  };

  WindowResult window(bool gram, bool write, uint32_t addr, uint32_t data = 0) {
    WindowResult result;
    if (gram) {
      top->gram_req = 1;
      top->gram_write = write;
      top->gram_addr = addr;
    } else {
      top->coef_req = 1;
      top->coef_write = write;
      top->coef_addr = addr;
      top->coef_wdata = data;
    }
    bool acked = false;
    for (int k = 0; k <= kWindowLimit && !acked; ++k) {
      top->clk = 0;
      top->eval();
      const bool ack = gram ? top->gram_ack : top->coef_ack;
      const bool other_ack = gram ? top->coef_ack : top->gram_ack;
      expect(!other_ack, "acknowledge on the idle window");
      if (ack) {
        acked = true;
        result.err = gram ? top->gram_err : top->coef_err;
        result.data = gram ? top->gram_rdata : top->coef_rdata;
        result.wait = k;
      }
      cycle();
    }
    top->gram_req = 0;
    top->coef_req = 0;
    top->gram_write = 0;
    top->coef_write = 0;
    if (!acked) {
      fail("window access to " + std::to_string(addr) + " not answered within " + std::to_string(kWindowLimit) +
           " cycles");
    }
    cycle();
    return result;
  }

  uint32_t coef_addr(int vector, int index, int part) { return (vector << 6) | (index << 1) | part; }
  uint32_t gram_addr(int slice, int word) { return (slice << 10) | word; }

  void wait_init() {
    int count = 0;
    while (top->cfg_vec_init) {
      cycle();
      if (++count > 200) {
        throw Abort("vec_init still high 200 cycles after reset");
      }
    }
  }

  // accumulation phase from start to done
  uint64_t accumulate(int first, int last) {
    top->cfg_n_first = first;
    top->cfg_n_last = last;
    top->cfg_phase = kPhaseAccum;
    cycle();
    const int done_before = done_count;
    top->phase_start = 1;
    cycle();
    top->phase_start = 0;
    const uint64_t started = cycles;
    while (done_count == done_before) {
      cycle();
    }
    const uint64_t elapsed = cycles - started;
    expect(reject_count == 0, "reject from the accumulation");
    top->cfg_phase = kPhaseIdle;
    cycle();
    return elapsed;
  }

  uint64_t cycles = 0;
  uint64_t watchdog = 20'000'000;
  int done_count = 0;
  int reject_count = 0;
  int abort_ack_count = 0;
  bool capture_write_reported = false;
  // the unit's reset leaves, rst_n a cycle late, unknown and so taken as low before the first clock
  bool leaves_rst_n = false;
  std::function<void()> observer;
};

// ---------------------------------------------------------------------------
// stimulus

enum class Signal { uniform, full_scale, small, gaussian, silent };

std::vector<Sample> make_signal(std::mt19937_64& rng, Signal kind) {
  std::vector<Sample> samples(kCapture);
  std::uniform_int_distribution<int32_t> uniform(-32768, 32767);
  std::uniform_int_distribution<int32_t> tiny(-24, 24);
  std::uniform_real_distribution<double> angle(0.0, 2.0 * M_PI);
  std::normal_distribution<double> normal(0.0, 5000.0);
  for (auto& sample : samples) {
    switch (kind) {
      case Signal::uniform:
        sample = {uniform(rng), uniform(rng)};
        break;
      case Signal::full_scale: {
        // corners and the full-scale circle
        const int pick = static_cast<int>(rng() % 4);
        if (pick == 0) {
          sample = {-32768, -32768};
        } else if (pick == 1) {
          sample = {32767, -32768};
        } else {
          const double phase = angle(rng);
          sample = {static_cast<int32_t>(std::lround(32767.0 * std::cos(phase))),
                    static_cast<int32_t>(std::lround(32767.0 * std::sin(phase)))};
        }
        break;
      }
      case Signal::small:
        sample = {tiny(rng), tiny(rng)};
        break;
      case Signal::gaussian:
        sample = {std::clamp<int32_t>(static_cast<int32_t>(std::lround(normal(rng))), -32768, 32767),
                  std::clamp<int32_t>(static_cast<int32_t>(std::lround(normal(rng))), -32768, 32767)};
        break;
      case Signal::silent:
        sample = {0, 0};
        break;
    }
  }
  return samples;
}

// one accumulation checked word by word, returns the cycle count
uint64_t check_accumulation(Bench& bench, const std::vector<Sample>& y, const std::vector<Sample>& v, int first,
                            int last, const std::string& label, Reference* model = nullptr) {
  bench.load(y, true);
  bench.load(v, false);
  const uint64_t elapsed = bench.accumulate(first, last);
  const Reference expected = reference_model(y, v, first, last);
  if (!expected.out_of_range.empty()) {
    bench.fail(label + ": model failure, " + std::to_string(expected.out_of_range.size()) +
               " words leave the specified signed 48-bit range of a running sum or a rounded word, first word " +
               std::to_string(expected.out_of_range.front()));
  }
  if (model != nullptr) {
    *model = expected;
  }

  const uint32_t prescale = bench.top->cfg_prescale;
  for (int k = 0; k < kPowers; ++k) {
    const int got = static_cast<int>((prescale >> (4 * k)) & 0xF);
    bench.expect(got == expected.scale.exponent[k], label + ": PRESCALE " + std::to_string(k) + " is " +
                                                        std::to_string(got) + ", expected " +
                                                        std::to_string(expected.scale.exponent[k]));
  }

  std::vector<int> words;
  for (int w = 0; w < kGramEntries; ++w) {
    words.push_back(w);
  }
  for (int p = 0; p < kCoefs; ++p) {
    words.push_back(kCrossBase + p);
  }
  const auto values = bench.read_words(words);
  int mismatches = 0;
  for (size_t k = 0; k < words.size(); ++k) {
    const Complex& want =
        (words[k] < kCrossBase) ? expected.gram[words[k]] : expected.cross[words[k] - kCrossBase];
    if (!(values[k] == want)) {
      if (++mismatches <= 4) {
        bench.fail(label + ": word " + std::to_string(words[k]) + " is " + text(values[k]) + ", expected " +
                   text(want));
      }
    }
  }
  if (mismatches > 4) {
    bench.fail(label + ": " + std::to_string(mismatches) + " words differ");
  }

  // a few words again through the gram window
  for (int k = 0; k < 6; ++k) {
    const int index = static_cast<int>(bench.rng() % words.size());
    const int word = words[index];
    const Complex& want = (word < kCrossBase) ? expected.gram[word] : expected.cross[word - kCrossBase];
    const uint64_t low = static_cast<uint64_t>(want.re) & ((1ULL << 48) - 1);
    const uint64_t high = static_cast<uint64_t>(want.im) & ((1ULL << 48) - 1);
    const uint32_t slices[3] = {static_cast<uint32_t>(low), static_cast<uint32_t>((low >> 32) | (high << 16)),
                                static_cast<uint32_t>(high >> 16)};
    for (int slice = 0; slice < 3; ++slice) {
      const auto result = bench.window(true, false, bench.gram_addr(slice, word));
      bench.expect(!result.err && result.data == slices[slice],
                   label + ": gram window word " + std::to_string(word) + " slice " + std::to_string(slice));
    }
  }

  if (expected.rows >= kCapture / 2) {
    const int entries = kGramEntries + kCoefs;
    const double minimum = static_cast<double>(entries) * expected.rows / kLanes;
    bench.note = "accumulation " + std::to_string(elapsed) + " cycles, " +
                 std::to_string(100.0 * (static_cast<double>(elapsed) / minimum - 1.0)).substr(0, 4) +
                 " % over the MAC minimum";
  }
  return elapsed;
}

// ---------------------------------------------------------------------------
// tests

void test_reset_vectors(Bench& bench) {
  bench.reset();
  // an access in the first cycle after reset sees the reset values
  const auto first = bench.window(false, false, bench.coef_addr(0, 0, 0));
  bench.expect(!first.err && first.data == (1u << 24), "c_cur[0].I right after reset");
  const auto early_write = bench.window(false, true, bench.coef_addr(1, 3, 0), 0x1234);
  bench.expect(early_write.err || !bench.top->cfg_vec_init, "c_new write during the vector reset accepted");
  bench.wait_init();
  for (int vector = 0; vector < 3; ++vector) {
    for (int index = 0; index < kCoefs; ++index) {
      for (int part = 0; part < 2; ++part) {
        const auto result = bench.window(false, false, bench.coef_addr(vector, index, part));
        const uint32_t want = (vector < 2 && index == 0 && part == 0) ? (1u << 24) : 0;
        bench.expect(!result.err && result.data == want,
                     "vector " + std::to_string(vector) + " index " + std::to_string(index) + " part " +
                         std::to_string(part) + " after reset is " + std::to_string(result.data));
      }
    }
  }
}

void test_windows(Bench& bench) {
  bench.reset();
  bench.wait_init();
  std::vector<uint32_t> written(2 * kCoefs);
  for (int index = 0; index < kCoefs; ++index) {
    for (int part = 0; part < 2; ++part) {
      written[2 * index + part] = static_cast<uint32_t>(bench.rng());
      const auto result = bench.window(false, true, bench.coef_addr(1, index, part), written[2 * index + part]);
      bench.expect(!result.err, "c_new write refused");
    }
  }
  for (int index = 0; index < kCoefs; ++index) {
    for (int part = 0; part < 2; ++part) {
      const auto result = bench.window(false, false, bench.coef_addr(1, index, part));
      bench.expect(!result.err && result.data == written[2 * index + part], "c_new read back");
    }
    // the other vectors are untouched
    const auto current = bench.window(false, false, bench.coef_addr(0, index, 1));
    bench.expect(current.data == 0, "c_cur changed by a c_new write");
  }
  // the coefficient vector seen through the gram window
  const auto slice0 = bench.window(true, false, bench.gram_addr(0, kVectorBase + 32 + 5));
  const auto slice1 = bench.window(true, false, bench.gram_addr(1, kVectorBase + 32 + 5));
  bench.expect(slice0.data == written[10] && slice1.data == written[11], "c_new through the gram window");

  // refusals
  bench.expect(bench.window(false, true, bench.coef_addr(0, 1, 0), 5).err, "c_cur write not refused");
  bench.expect(bench.window(false, true, bench.coef_addr(2, 1, 0), 5).err, "c_ls write not refused");
  bench.expect(bench.window(false, false, bench.coef_addr(3, 0, 0)).err, "vector 3 not refused");
  if (kCoefs < 32) {
    bench.expect(bench.window(false, false, bench.coef_addr(0, kCoefs, 0)).err, "index past 8 M not refused");
  }
  bench.expect(bench.window(true, false, bench.gram_addr(3, 0)).err, "gram slice 3 not refused");
  bench.expect(bench.window(true, true, bench.gram_addr(0, 0)).err, "gram window write not refused");
  bench.top->cfg_phase = kPhaseSolve;
  bench.expect(bench.window(true, false, bench.gram_addr(0, 0)).err, "gram window outside IDLE not refused");
  bench.top->cfg_phase = kPhaseIdle;

  // solve and lutgen ports write whole words in their phases only
  const uint64_t pattern = 0x0123'4567'89AB'CDEFULL;
  bench.top->cfg_phase = kPhaseBuild;
  bench.top->lutgen_enable = 1;
  bench.top->lutgen_write = 1;
  bench.top->lutgen_addr = 700;
  put_bits(bench.top->lutgen_wdata, 0, 64, pattern);
  put_bits(bench.top->lutgen_wdata, 64, 32, 0x5555AAAA);
  bench.top->solve_enable = 1;
  bench.top->solve_write = 1;
  bench.top->solve_addr = 700;
  put_bits(bench.top->solve_wdata, 0, 64, 0);
  put_bits(bench.top->solve_wdata, 64, 32, 0);
  bench.cycle();
  bench.top->lutgen_enable = 0;
  bench.top->solve_enable = 0;
  bench.top->lutgen_write = 0;
  bench.top->solve_write = 0;
  bench.top->cfg_phase = kPhaseIdle;
  bench.cycle();
  const auto word = bench.read_words({700});
  bench.expect(static_cast<uint64_t>(word[0].re) == (pattern & ((1ULL << 48) - 1)),
               "lutgen port write, or a solve write outside SOLVE taken");
  const auto high = bench.window(true, false, bench.gram_addr(2, 700));
  bench.expect(high.data == 0x5555AAAA, "lutgen write slice 2");
}

// one lane result of the array
Complex mac_product(int op, const Complex& a, const Complex& b, const Complex& c) {
  switch (op) {
    case kOpMul:
      return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
    case kOpMulConj:
      return {a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im};
    default:
      return {a.re * b.re + a.im * b.im, a.re * c.re + a.im * c.im};
  }
}

void test_array(Bench& bench) {
  bench.reset();
  bench.wait_init();
  std::uniform_int_distribution<int64_t> operand(-(1 << 17), (1 << 17) - 1);
  std::array<Complex, kLanes> model{};
  struct Issue {
    uint64_t cycle;
    std::array<Complex, kLanes> acc;
    int client;
  };
  std::deque<Issue> pending;
  std::array<Complex, kLanes> last_visible{};
  bool have_visible = false;
  int checked = 0;

  bench.observer = [&]() {
    const int client = bench.top->mac_client;
    const bool valid = (bench.top->mac_valid >> client) & 1;
    const bool any_valid = bench.top->mac_valid != 0;
    bool expected_valid = false;
    if (!pending.empty() && pending.front().cycle + kMacLatency == bench.cycles) {
      expected_valid = pending.front().client == client;
      last_visible = pending.front().acc;
      have_visible = true;
      pending.pop_front();
    }
    if (valid != expected_valid || (any_valid && !expected_valid)) {
      bench.fail_once(bench.capture_write_reported, "acc_valid wrong at cycle " + std::to_string(bench.cycles));
    }
    if (have_visible) {
      for (int lane = 0; lane < kLanes; ++lane) {
        const Complex got{get_signed(bench.top->mac_acc_re, lane * kAccWidth, kAccWidth),
                          get_signed(bench.top->mac_acc_im, lane * kAccWidth, kAccWidth)};
        if (!(got == last_visible[lane])) {
          bench.fail("lane " + std::to_string(lane) + " accumulator " + text(got) + ", expected " +
                     text(last_visible[lane]) + " at cycle " + std::to_string(bench.cycles));
          have_visible = false;
        }
      }
      ++checked;
    }
  };

  const int phases[4] = {kPhaseAlign, kPhaseSolve, kPhaseBuild, kPhaseSwap};
  const int clients[4] = {0, 1, 2, 2};
  for (int round = 0; round < 8; ++round) {
    const int owner = round % 4;
    bench.top->cfg_phase = phases[owner];
    bench.top->mac_client = clients[owner];
    bench.cycle();
    for (int k = 0; k < 600; ++k) {
      const bool enable = (bench.rng() % 4) != 0;
      const int op = static_cast<int>(bench.rng() % 3);
      const uint32_t clear = static_cast<uint32_t>(bench.rng() % 16 == 0 ? bench.rng() % 16 : 0);
      bench.top->mac_enable = enable;
      bench.top->mac_op = op;
      bench.top->mac_clear = k == 0 ? 0xF : clear;
      bench.top->mac_spoil = (bench.rng() % 2) != 0;
      std::array<Complex, kLanes> a{}, b{}, c{};
      for (int lane = 0; lane < kLanes; ++lane) {
        // extremes often, so the 48-bit wrap and the sign paths are reached
        auto draw = [&]() {
          const int pick = static_cast<int>(bench.rng() % 8);
          if (pick == 0) {
            return int64_t{-(1 << 17)};
          }
          if (pick == 1) {
            return int64_t{(1 << 17) - 1};
          }
          return operand(bench.rng);
        };
        a[lane] = {draw(), draw()};
        b[lane] = {draw(), draw()};
        c[lane] = {draw(), draw()};
        put_bits(bench.top->mac_a_re, lane * kMacWidth, kMacWidth, static_cast<uint64_t>(a[lane].re));
        put_bits(bench.top->mac_a_im, lane * kMacWidth, kMacWidth, static_cast<uint64_t>(a[lane].im));
        put_bits(bench.top->mac_b_re, lane * kMacWidth, kMacWidth, static_cast<uint64_t>(b[lane].re));
        put_bits(bench.top->mac_b_im, lane * kMacWidth, kMacWidth, static_cast<uint64_t>(b[lane].im));
        put_bits(bench.top->mac_c_re, lane * kMacWidth, kMacWidth, static_cast<uint64_t>(c[lane].re));
        put_bits(bench.top->mac_c_im, lane * kMacWidth, kMacWidth, static_cast<uint64_t>(c[lane].im));
      }
      if (enable) {
        for (int lane = 0; lane < kLanes; ++lane) {
          const Complex product = mac_product(op, a[lane], b[lane], c[lane]);
          const bool cleared = ((bench.top->mac_clear >> lane) & 1) != 0;
          model[lane].re = wrap((cleared ? 0 : model[lane].re) + product.re, kAccWidth);
          model[lane].im = wrap((cleared ? 0 : model[lane].im) + product.im, kAccWidth);
        }
        pending.push_back({bench.cycles, model, clients[owner]});
      }
      bench.cycle();
    }
    bench.top->mac_enable = 0;
    bench.top->mac_spoil = 0;
    bench.run(kMacLatency + 2);
  }

  // a client outside its phase, and the array during IDLE and ACCUM, change nothing
  const int idle_phases[2] = {kPhaseIdle, kPhaseAccum};
  for (int phase : idle_phases) {
    bench.top->cfg_phase = phase;
    bench.top->mac_client = 0;
    bench.top->mac_enable = 1;
    bench.top->mac_spoil = 1;
    bench.top->mac_clear = 0xF;
    bench.run(20);
  }
  bench.top->mac_enable = 0;
  bench.top->mac_spoil = 0;
  bench.top->cfg_phase = kPhaseIdle;
  bench.run(8);
  bench.observer = nullptr;
  bench.expect(checked > 1000, "too few array results checked");
}

void run_signal(Bench& bench, Signal kind, int first, int last, const std::string& label) {
  const auto y = make_signal(bench.rng, kind);
  const auto v = make_signal(bench.rng, kind == Signal::silent ? Signal::uniform : kind);
  check_accumulation(bench, y, v, first, last, label);
}

void test_accum_random(Bench& bench) {
  bench.reset();
  bench.wait_init();
  const uint64_t elapsed = check_accumulation(bench, make_signal(bench.rng, Signal::uniform),
                                              make_signal(bench.rng, Signal::uniform), 0, kCapture - 1, "uniform");
  // budget: the MAC minimum plus less than 5 %, and the stated figure in the default build
  const int rows = kCapture - kDepth;
  const double minimum = static_cast<double>(kGramEntries + kCoefs) * rows / kLanes;
  bench.expect(static_cast<double>(elapsed) < 1.05 * minimum,
               "accumulation took " + std::to_string(elapsed) + " cycles, more than 5 % over " +
                   std::to_string(static_cast<uint64_t>(minimum)));
  if (kDepth == 4 && kCapture == 4096) {
    bench.expect(elapsed <= kDefaultBudget, "accumulation took " + std::to_string(elapsed) + " cycles, over " +
                                                std::to_string(kDefaultBudget));
  }
}

void test_accum_full_scale(Bench& bench) {
  bench.reset();
  bench.wait_init();
  run_signal(bench, Signal::full_scale, 0, kCapture - 1, "full scale");
}

// Gram sums near their largest, of both signs in I and Q, from captures held near the peak magnitude: one
// direction held, turned by 90 degrees a sample, and negated a sample. The small offsets give the sums low
// bits, so every product and word is rounded.
struct LargestSums {
  int64_t highest_re = 0;
  int64_t lowest_re = 0;
  int64_t highest_im = 0;
  int64_t lowest_im = 0;
  int64_t largest_basis = 0;
  int words = 0;
};

LargestSums run_largest(Bench& bench, int32_t axis, int spread, int exponent, const std::string& label) {
  const int32_t corner = static_cast<int32_t>(std::floor(axis / std::sqrt(2.0)));
  constexpr int32_t kReference = 32767;
  enum class Turn { none, quarter, half };
  struct Capture {
    const char* label;
    Sample base;
    Turn turn;
    Sample reference;
  };
  const Capture captures[] = {
      {"constant on the I axis", {axis, 0}, Turn::none, {-kReference - 1, -kReference - 1}},
      {"both components, turning", {corner, corner}, Turn::quarter, {kReference, -kReference}},
      {"I axis, alternating", {axis, 0}, Turn::half, {kReference, kReference}},
  };
  auto turned = [](Sample value, Turn turn, int n) {
    const int steps = turn == Turn::quarter ? n % 4 : (turn == Turn::half ? 2 * (n % 2) : 0);
    for (int k = 0; k < steps; ++k) {
      value = {-value.q, value.i};
    }
    return value;
  };

  LargestSums result;
  std::uniform_int_distribution<int32_t> offset(0, spread - 1);
  for (const Capture& capture : captures) {
    std::vector<Sample> y(kCapture);
    std::vector<Sample> v(kCapture);
    for (int n = 0; n < kCapture; ++n) {
      Sample sample = capture.base;
      // one exact sample sets the peak, the others lie a little inside it
      if (n != kCapture / 2) {
        if (capture.base.q == 0) {
          sample = {capture.base.i - offset(bench.rng), offset(bench.rng) - spread / 2};
        } else {
          sample = {capture.base.i - offset(bench.rng), capture.base.q - offset(bench.rng)};
        }
      }
      y[n] = turned(sample, capture.turn, n);
      v[n] = turned(capture.reference, capture.turn, n);
    }
    Reference model;
    check_accumulation(bench, y, v, 0, kCapture - 1, label + ", " + capture.label, &model);
    for (int w = 0; w < kGramEntries; ++w) {
      if (model.exponent[w] != exponent) {
        continue;
      }
      ++result.words;
      const Complex& sum = model.gram_sum[w];
      result.highest_re = std::max(result.highest_re, sum.re);
      result.lowest_re = std::min(result.lowest_re, sum.re);
      result.highest_im = std::max(result.highest_im, sum.im);
      result.lowest_im = std::min(result.lowest_im, sum.im);
    }
    result.largest_basis = std::max(result.largest_basis, model.largest_basis);
  }
  return result;
}

// The largest Gram sums that the specification allows: the full-scale bases, every component just below
// 2^19, sum their products rounded by 4 into words of exponent 0, up to the rows times 2^34. The exact sums
// of exponent 4 are largest at a peak of 2,047, where power 1 is just below 2^19 with no headroom and power
// 3 just below 2^14 with four bits, up to the rows times 2^33.
void test_accum_largest(Bench& bench) {
  bench.reset();
  bench.wait_init();

  // the model's range checks fire at the limits of the specification, every running sum and every word
  // within the signed 48-bit range
  const int64_t limit = int64_t{1} << 47;
  auto flagged = [](std::initializer_list<hmp::BasisTerm> products, int term_shift, int exponent) {
    hmp::BasisWord word;
    for (const hmp::BasisTerm& product : products) {
      word.add(product, term_shift);
    }
    return word.out_of_range(exponent);
  };
  bench.expect(!flagged({{limit - 1, -limit}}, 0, 4) && flagged({{limit, 0}}, 0, 4) &&
                   flagged({{0, -limit - 1}}, 0, 0) && !flagged({{16 * limit - 9, 0}}, 4, 0) &&
                   flagged({{16 * limit - 8, 0}}, 4, 0) && !flagged({{limit / 2, 0}, {limit / 2 - 1, 0}}, 0, 4) &&
                   flagged({{limit / 2, 0}, {limit / 2, 0}}, 0, 0),
               "model range checks: a running sum outside the signed 48-bit range is not flagged, or one inside "
               "it is");

  const double rows = static_cast<double>(kCapture - kDepth);
  struct Level {
    const char* label;
    int32_t axis;
    int spread;
    int exponent;
    double bound;
  };
  // A peak of 32,766 puts every power just below 2^19. At full scale (32,768) the prescale leaves the
  // powers near 2^18, so that peak gives sums of a quarter of the size.
  const Level levels[] = {
      {"largest rounded", 32766, 16, 0, rows * std::ldexp(1.0, 34)},
      {"largest exact", 2047, 2, 4, rows * std::ldexp(1.0, 33)},
  };
  std::string figures;
  for (const Level& level : levels) {
    const LargestSums sums = run_largest(bench, level.axis, level.spread, level.exponent, level.label);
    const double least_extreme =
        std::min({static_cast<double>(sums.highest_re), static_cast<double>(-sums.lowest_re),
                  static_cast<double>(sums.highest_im), static_cast<double>(-sums.lowest_im)});
    const double most_extreme =
        std::max({static_cast<double>(sums.highest_re), static_cast<double>(-sums.lowest_re),
                  static_cast<double>(sums.highest_im), static_cast<double>(-sums.lowest_im)});
    tb::expect_stimulus(bench, sums.words > 0 && least_extreme > 0.99 * level.bound,
                        std::string(level.label) + ": sums of exponent " + std::to_string(level.exponent) +
                            " words within 1 % of " + std::to_string(level.bound) + " in both signs of I and Q");
    char text[160];
    std::snprintf(text, sizeof text, "%s%s sums of exponent %d up to 2^%.4f, basis component up to %lld",
                  figures.empty() ? "" : ", ", level.label, level.exponent, std::log2(most_extreme),
                  static_cast<long long>(sums.largest_basis));
    figures += text;
  }
  bench.note = figures;
}

// Low capture levels clamp the prescales of the high orders, so the words of two such bases take an
// exponent above zero and sum products rounded by less, or exactly. A peak of 3,000 gives the headrooms 0,
// 0, 0, 1 and 4 and the exponents 0, 1, 2 and 4, and a peak of 2,200 the headrooms 0, 0, 0, 3 and 4 and the
// exponents 0, 3 and 4. No peak gives all five, because exponent 3 comes only from the headrooms 0 and 3.
void test_accum_exponents(Bench& bench) {
  bench.reset();
  bench.wait_init();
  std::array<int, kPowers> words{};
  // a word of 16 or more, which a wrong exponent would change
  std::array<bool, kPowers> large{};
  const int32_t peaks[] = {3000, 2200};
  for (int32_t peak : peaks) {
    std::uniform_int_distribution<int32_t> component(-peak, peak);
    std::vector<Sample> y(kCapture);
    for (Sample& sample : y) {
      do {
        sample = {component(bench.rng), component(bench.rng)};
      } while (int64_t{sample.i} * sample.i + int64_t{sample.q} * sample.q > int64_t{peak} * peak);
    }
    y[kCapture / 3] = {peak, 0};
    const auto v = make_signal(bench.rng, Signal::uniform);
    Reference model;
    check_accumulation(bench, y, v, 0, kCapture - 1, "peak " + std::to_string(peak), &model);
    for (int w = 0; w < kGramEntries; ++w) {
      const int exponent = model.exponent[w];
      ++words[exponent];
      large[exponent] = large[exponent] || std::max(std::abs(model.gram[w].re), std::abs(model.gram[w].im)) >= 16;
    }
  }
  std::string counts;
  for (int exponent = 0; exponent < kPowers; ++exponent) {
    tb::expect_stimulus(bench, words[exponent] > 0 && large[exponent],
                        "Gram words of exponent " + std::to_string(exponent) + " of 16 or more");
    counts += (exponent == 0 ? "" : ", ") + std::to_string(words[exponent]);
  }
  bench.note = "Gram words of exponents 0 to 4: " + counts;
}

void test_accum_small(Bench& bench) {
  bench.reset();
  bench.wait_init();
  run_signal(bench, Signal::small, 1, kCapture - 2, "small");
}

void test_accum_gaussian_edges(Bench& bench) {
  bench.reset();
  bench.wait_init();
  // odd and even ends of the aligned range
  run_signal(bench, Signal::gaussian, 77, kCapture - 64, "gaussian odd first");
  run_signal(bench, Signal::gaussian, 64, kCapture - 63, "gaussian odd last");
  run_signal(bench, Signal::gaussian, kCapture / 2, kCapture / 2 + kDepth + 3, "gaussian short range");
}

void test_accum_degenerate(Bench& bench) {
  bench.reset();
  bench.wait_init();
  // a single row, no rows at all, and a silent capture
  run_signal(bench, Signal::uniform, 100, 100 + kDepth, "one row");
  run_signal(bench, Signal::uniform, 101, 100 + kDepth, "no rows");
  run_signal(bench, Signal::silent, 0, kCapture - 1, "silent");
}

void test_abort(Bench& bench) {
  bench.reset();
  bench.wait_init();
  // idle: the acknowledge follows in the next cycle
  bench.top->phase_abort = 1;
  bench.cycle();
  bench.top->clk = 0;
  bench.top->eval();
  bench.expect(bench.top->phase_abort_ack, "no abort_ack in the cycle after abort while idle");
  bench.cycle();
  bench.top->phase_abort = 0;
  bench.run(4);
  bench.expect(bench.abort_ack_count == 1, "abort while idle acknowledged " + std::to_string(bench.abort_ack_count) +
                                               " times");

  const auto y = make_signal(bench.rng, Signal::gaussian);
  const auto v = make_signal(bench.rng, Signal::gaussian);
  bench.load(y, true);
  bench.load(v, false);
  const int first = 3;
  const int last = kCapture - 5;
  const int rows = last - first + 1 - kDepth;
  const uint64_t full = static_cast<uint64_t>((kGramEntries + kCoefs) / kLanes) * rows;
  const uint64_t delays[] = {5, 40, static_cast<uint64_t>(kCapture) + 30, static_cast<uint64_t>(kCapture) + 45,
                             full / 3, full - 200};
  for (uint64_t delay : delays) {
    bench.top->cfg_n_first = first;
    bench.top->cfg_n_last = last;
    bench.top->cfg_phase = kPhaseAccum;
    const int done_before = bench.done_count;
    const int acks_before = bench.abort_ack_count;
    bench.top->phase_start = 1;
    bench.cycle();
    bench.top->phase_start = 0;
    bench.run(static_cast<int>(delay));
    bench.top->phase_abort = 1;
    int waited = 0;
    while (bench.abort_ack_count == acks_before && waited <= kAbortLimit + 2) {
      bench.cycle();
      ++waited;
    }
    bench.expect(waited <= kAbortLimit, "abort after " + std::to_string(delay) + " cycles acknowledged after " +
                                            std::to_string(waited));
    bench.top->phase_abort = 0;
    bool quiet = true;
    for (int k = 0; k < 300; ++k) {
      bench.top->clk = 0;
      bench.top->eval();
      quiet = quiet && !bench.top->obs_enable && !bench.top->ref_enable && !bench.top->mac_valid;
      bench.cycle();
    }
    bench.expect(quiet, "capture ram or array active after abort_ack");
    bench.expect(bench.done_count == done_before, "done after abort_ack");
    bench.expect(bench.abort_ack_count == acks_before + 1, "abort acknowledged more than once");
    bench.top->cfg_phase = kPhaseIdle;
    bench.cycle();
  }
  // a later run is unaffected
  check_accumulation(bench, y, v, first, last, "after aborts");
}

void test_random_init(Bench& bench) {
  bench.reset();
  bench.wait_init();
  run_signal(bench, Signal::uniform, 9, kCapture - 10, "random initial state");
}

// One cycle of reset is a complete reset: as the first reset from random initial state, once the
// vectors are set and again while they are being set.
void test_short_reset(Bench& bench) {
  bench.short_reset();
  bench.wait_init();
  for (int round = 0; round < 2; ++round) {
    const auto written = bench.window(false, true, bench.coef_addr(1, 0, 0), 0x1234);
    bench.expect(!written.err, "c_new write refused before the reset");
    bench.run(150);
    bench.short_reset();
    if (round == 1) {
      bench.run(20);
      bench.short_reset();
    }
    bench.run(2);
    bench.expect(bench.top->cfg_vec_init, "one cycle of reset did not start the vector reset");
    bench.wait_init();
    const auto value = bench.window(false, false, bench.coef_addr(1, 0, 0));
    bench.expect(!value.err && value.data == (1u << 24), "c_new[0].I after one cycle of reset is " +
                                                            std::to_string(value.data));
  }
  run_signal(bench, Signal::uniform, 9, kCapture - 10, "after one cycle of reset");
}

const tb::Test<Bench> kTests[] = {
    {"reset_vectors", test_reset_vectors, 1, false},
    {"windows", test_windows, 2, false},
    {"array", test_array, 3, false},
    {"accum_random", test_accum_random, 4, false},
    {"accum_full_scale", test_accum_full_scale, 5, false},
    {"accum_largest", test_accum_largest, 12, false},
    {"accum_exponents", test_accum_exponents, 13, false},
    {"accum_small", test_accum_small, 6, false},
    {"accum_gaussian_edges", test_accum_gaussian_edges, 7, false},
    {"accum_degenerate", test_accum_degenerate, 8, false},
    {"abort", test_abort, 9, false},
    {"random_init", test_random_init, 10, true},
    {"short_reset", test_short_reset, 11, true},
};

}  // namespace

int main(int argc, char** argv) {
  const std::string build = "MEM_DEPTH " + std::to_string(kDepth) + ", CAPTURE_LEN " + std::to_string(kCapture);
  return tb::run_tests(argc, argv, kTests, cases_path, build);
}
