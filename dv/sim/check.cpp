#include "check.h"

#include <cstdarg>
#include <cstdio>
#include <vector>

namespace sim {

Checks& checks() {
  static Checks instance;
  return instance;
}

std::string format(const char* pattern, ...) {
  va_list args;
  va_start(args, pattern);
  va_list copy;
  va_copy(copy, args);
  int length = std::vsnprintf(nullptr, 0, pattern, copy);
  va_end(copy);
  std::vector<char> text(static_cast<size_t>(length) + 1);
  std::vsnprintf(text.data(), text.size(), pattern, args);
  va_end(args);
  return std::string(text.data());
}

void Checks::pass(const std::string& board, uint64_t count) { boards_[board].passed += count; }

void Checks::miss(const std::string& board, const std::string& text) {
  Board& entry = boards_[board];
  entry.missed++;
  if (entry.missed <= kPrintLimit) {
    std::printf("MISS %s: %s\n", board.c_str(), text.c_str());
  } else if (entry.missed == kPrintLimit + 1) {
    std::printf("MISS %s: further misses counted, not printed\n", board.c_str());
  }
  std::fflush(stdout);
}

bool Checks::expect(bool ok, const std::string& board, const std::string& text) {
  if (ok) {
    pass(board);
  } else {
    miss(board, text);
  }
  return ok;
}

void Checks::note(const std::string& text) {
  std::printf("%s\n", text.c_str());
  std::fflush(stdout);
}

uint64_t Checks::misses() const {
  uint64_t total = 0;
  for (const auto& [name, board] : boards_) total += board.missed;
  return total;
}

uint64_t Checks::misses(const std::string& board) const {
  auto found = boards_.find(board);
  return found == boards_.end() ? 0 : found->second.missed;
}

void Checks::summary() const {
  std::printf("scoreboard summary:\n");
  for (const auto& [name, board] : boards_) {
    std::printf("  %-24s %10llu checked %8llu missed\n", name.c_str(),
                static_cast<unsigned long long>(board.passed + board.missed),
                static_cast<unsigned long long>(board.missed));
  }
  std::fflush(stdout);
}

}  // namespace sim
