#ifndef HMP_TB_COMMON_H
#define HMP_TB_COMMON_H

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <fstream>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "hmp_model.h"
#include "tb_coverage.h"
#include "verilated.h"

namespace tb {

// a test that cannot go on, reported as its failure
struct Abort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

inline uint32_t pack_iq(const hmp::Iq& x) {
  return static_cast<uint32_t>(static_cast<uint16_t>(x.i)) |
         (static_cast<uint32_t>(static_cast<uint16_t>(x.q)) << 16);
}

inline hmp::Iq unpack_iq(uint32_t word) {
  return hmp::Iq{static_cast<int16_t>(word & 0xFFFF), static_cast<int16_t>(word >> 16)};
}

inline uint64_t pack_pair(const hmp::Iq& lane0, const hmp::Iq& lane1) {
  return static_cast<uint64_t>(pack_iq(lane0)) | (static_cast<uint64_t>(pack_iq(lane1)) << 32);
}

inline std::string text(const hmp::Iq& x) {
  char buffer[48];
  std::snprintf(buffer, sizeof buffer, "(%d, %d)", x.i, x.q);
  return buffer;
}

inline int32_t clamp_sample(double value) {
  return static_cast<int32_t>(std::clamp<long>(std::lround(value), -32767, 32767));
}

inline hmp::Iq polar(double magnitude, double angle) {
  return hmp::Iq{clamp_sample(magnitude * std::cos(angle)), clamp_sample(magnitude * std::sin(angle))};
}

// two's complement value of the low bits
inline int64_t wrap(int64_t value, int bits) {
  const uint64_t mask = (bits == 64) ? ~0ULL : ((1ULL << bits) - 1);
  uint64_t raw = static_cast<uint64_t>(value) & mask;
  if (bits < 64 && (raw >> (bits - 1)) & 1) {
    raw |= ~mask;
  }
  return static_cast<int64_t>(raw);
}

// Drives one pair of a stream input, or an idle input, and the commit marker on pair `mark` (none if
// negative); true when this pair carries the marker.
template <class Top>
bool drive_stream(Top& top, bool valid, const std::vector<hmp::Iq>& stream, uint64_t pair, int64_t mark) {
  if (!valid) {
    top.in_valid = 0;
    top.in_data = 0;
    top.in_mark = 0;
    return false;
  }
  top.in_valid = 1;
  top.in_data = pack_pair(stream[2 * pair], stream[2 * pair + 1]);
  const bool marked = mark >= 0 && static_cast<uint64_t>(mark) == pair;
  top.in_mark = marked;
  return marked;
}

// the pairs of a list that have come out of the unit by now
inline std::vector<uint64_t> pairs_out(const std::vector<uint64_t>& pairs, uint64_t emerged) {
  std::vector<uint64_t> out;
  for (uint64_t pair : pairs) {
    if (pair < emerged) {
      out.push_back(pair);
    }
  }
  return out;
}

// where a failure happened: in reset, or at a cycle counted from the end of the last reset
inline std::string epoch_place(bool in_reset, uint64_t epoch_cycle) {
  return in_reset ? std::string("in reset") : "at epoch cycle " + std::to_string(epoch_cycle);
}

// fields of wide ports
template <class Wide>
void put_bits(Wide& port, int offset, int width, uint64_t value) {
  for (int k = 0; k < width; ++k) {
    const int bit = offset + k;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> k) & 1) {
      port[bit / 32] |= mask;
    } else {
      port[bit / 32] &= ~mask;
    }
  }
}

template <class Wide>
uint64_t get_bits(const Wide& port, int offset, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; ++k) {
    const int bit = offset + k;
    value |= static_cast<uint64_t>((port[bit / 32] >> (bit % 32)) & 1u) << k;
  }
  return value;
}

template <class Wide>
int64_t get_signed(const Wide& port, int offset, int width) {
  return wrap(static_cast<int64_t>(get_bits(port, offset, width)), width);
}

// Verilated testbench top with its own context, failures and note; random_init starts every
// register from a random value of the seed.
template <class Top>
class BenchBase {
 public:
  BenchBase(uint64_t seed, bool random_init, const char* name = "tb") : rng(seed) {
    context = std::make_unique<VerilatedContext>();
    context->fatalOnError(false);
    if (random_init) {
      context->randReset(2);
      context->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
    }
    top = std::make_unique<Top>(context.get(), name);
  }

  ~BenchBase() {
    top->final();
    write_coverage(context.get());
  }

  void fail(const std::string& message) {
    if (errors.size() < 40) {
      errors.push_back(message);
    }
  }

  void fail_once(bool& flag, const std::string& message) {
    if (!flag) {
      fail(message);
      flag = true;
    }
  }

  // inputs settle before the falling edge is evaluated, outputs are sampled between the edges
  void falling_edge() {
    top->clk = 0;
    top->eval();
    context->timeInc(1);
  }

  void rising_edge() {
    top->clk = 1;
    top->eval();
    context->timeInc(1);
  }

  // a failed assertion of the last edge becomes a failure of the test
  void check_assertions(const std::string& where) {
    if (context->gotError()) {
      fail("assertion failed " + where);
      context->gotError(false);
      context->gotFinish(false);
    }
  }

  std::mt19937_64 rng;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Top> top;
  std::vector<std::string> errors;
  std::string note;
};

// a test whose stimulus does not produce its intended case fails
template <class Bench>
void expect_stimulus(Bench& bench, bool condition, const std::string& what) {
  if (!condition) {
    bench.fail("stimulus did not produce " + what);
  }
}

template <class Bench>
struct Test {
  const char* name;
  void (*body)(Bench&);
  uint64_t seed;
  bool random_init;
};

// Runs the selected tests (all without --test), prints one line per test and the closing count, and
// appends every failure of a test to the cases file. A bench has errors, note and fail().
template <class Bench, size_t N>
int run_tests(int argc, char** argv, const Test<Bench> (&tests)[N], std::string& cases_path,
              const std::string& build) {
  std::vector<std::string> selected;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg == "--test" && k + 1 < argc) {
      selected.push_back(argv[++k]);
    } else if (arg == "--cases" && k + 1 < argc) {
      cases_path = argv[++k];
    } else if (arg == "--list") {
      for (const auto& test : tests) {
        std::printf("%s\n", test.name);
      }
      return 0;
    } else {
      std::fprintf(stderr, "unknown argument %s\n", arg.c_str());
      return 2;
    }
  }

  int passed = 0;
  int failed = 0;
  for (const auto& test : tests) {
    if (!selected.empty() && std::find(selected.begin(), selected.end(), test.name) == selected.end()) {
      continue;
    }
    std::vector<std::string> errors;
    std::string note;
    try {
      Bench bench(test.name, test.seed, test.random_init);
      try {
        test.body(bench);
      } catch (const Abort& abort) {
        bench.fail(std::string("aborted: ") + abort.what());
      }
      errors = bench.errors;
      note = bench.note.empty() ? "" : ", " + bench.note;
    } catch (const std::exception& error) {
      errors.push_back(std::string("exception: ") + error.what());
    }
    if (errors.empty()) {
      ++passed;
      std::printf("PASS %s (%s%s)\n", test.name, build.c_str(), note.c_str());
    } else {
      ++failed;
      std::printf("FAIL %s (%s): %s%s\n", test.name, build.c_str(), errors.front().c_str(),
                  errors.size() > 1 ? (" (and " + std::to_string(errors.size() - 1) + " more in the cases file)").c_str()
                                    : "");
      std::ofstream file(cases_path, std::ios::app);
      file << "failures of " << test.name << " (" << build << "):\n";
      for (const auto& error : errors) {
        file << "  " << error << "\n";
      }
      file << "\n";
    }
    std::fflush(stdout);
  }
  if (!selected.empty() && passed + failed != static_cast<int>(selected.size())) {
    std::printf("unknown test name\n");
    ++failed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

}  // namespace tb

#endif
