#ifndef HMP_TB_COVERAGE_H
#define HMP_TB_COVERAGE_H

#include <atomic>
#include <cstdlib>
#include <filesystem>
#include <string>

#include <unistd.h>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

// Every testbench context writes its own file into HMP_COVERAGE_DIR, because a testbench process
// builds a fresh context for each test.
inline void write_coverage(VerilatedContext* context) {
#if VM_COVERAGE
  static std::atomic<int> count{0};
  const char* folder = std::getenv("HMP_COVERAGE_DIR");
  if (folder == nullptr) return;
  std::filesystem::create_directories(folder);
  std::string path = std::string(folder) + "/tb_" + std::to_string(getpid()) + "_" + std::to_string(count++) + ".dat";
  context->coveragep()->write(path.c_str());
#else
  (void)context;
#endif
}

}  // namespace tb

#endif
