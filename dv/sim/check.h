#ifndef HMP_SIM_CHECK_H
#define HMP_SIM_CHECK_H

#include <cstdint>
#include <map>
#include <string>

namespace sim {

// pass and miss bookkeeping for every scoreboard of one run
class Checks {
 public:
  static constexpr int kPrintLimit = 20;

  void pass(const std::string& board, uint64_t count = 1);
  void miss(const std::string& board, const std::string& text);
  bool expect(bool ok, const std::string& board, const std::string& text);
  void note(const std::string& text);

  uint64_t misses() const;
  uint64_t misses(const std::string& board) const;
  void summary() const;

 private:
  struct Board {
    uint64_t passed = 0;
    uint64_t missed = 0;
  };
  std::map<std::string, Board> boards_;
};

Checks& checks();

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

}  // namespace sim

#endif
