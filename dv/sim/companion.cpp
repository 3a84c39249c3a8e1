#include "companion.h"

#include <cmath>
#include <csignal>
#include <cstdlib>
#include <fcntl.h>
#include <fstream>
#include <map>
#include <sys/prctl.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include "check.h"
#include "signals.h"

namespace sim {
namespace {

std::string own_binary() {
  char path[4096];
  ssize_t length = readlink("/proc/self/exe", path, sizeof(path) - 1);
  if (length <= 0) return "";
  path[length] = '\0';
  return path;
}

bool last_line_is_pass(const std::string& path) {
  std::ifstream file(path);
  std::string line;
  std::string last;
  while (std::getline(file, line)) {
    if (!line.empty()) last = line;
  }
  return last == "PASS";
}

}  // namespace

std::string adaptation_directory(const Options& options) {
  if (!options.dump.empty()) return options.dump;
  return repository_root() + format("/build/sim/run/%s-%llu", options.scenario.c_str(),
                                    static_cast<unsigned long long>(options.seed));
}

Companion::Companion(const Options& options, const std::string& board, const std::string& folder,
                     const std::vector<std::string>& replaced, const std::vector<std::string>& added)
    : board_(board) {
  std::string parent = adaptation_directory(options);
  directory_ = parent + "/" + folder;
  log_ = directory_ + "/log.txt";
  mkdir(parent.c_str(), 0755);
  mkdir(directory_.c_str(), 0755);

  std::string binary = own_binary();
  if (!checks().expect(!binary.empty(), board_, "cannot find the simulator binary for a companion run")) return;

  std::vector<std::string> arguments = {binary};
  for (size_t index = 0; index < options.arguments.size(); index++) {
    const std::string& word = options.arguments[index];
    bool drop = word == "--dump";
    for (const std::string& name : replaced) drop = drop || word == name;
    if (drop) {
      index++;
      continue;
    }
    arguments.push_back(word);
  }
  arguments.insert(arguments.end(), added.begin(), added.end());
  arguments.insert(arguments.end(), {"--dump", directory_});
  std::string command;
  for (const std::string& word : arguments) command += (command.empty() ? "" : " ") + word;
  checks().note("companion run: " + command);

  // argument and environment arrays are built before the fork, so the child only opens, duplicates and executes
  std::vector<char*> argv;
  for (std::string& word : arguments) argv.push_back(word.data());
  argv.push_back(nullptr);
  std::vector<std::string> environment;
  for (char** entry = environ; *entry != nullptr; entry++) {
    if (std::string(*entry).rfind("HMP_COVERAGE_FILE=", 0) == 0) {
      environment.push_back("HMP_COVERAGE_FILE=" + directory_ + "/coverage.dat");
    } else {
      environment.push_back(*entry);
    }
  }
  std::vector<char*> envp;
  for (std::string& entry : environment) envp.push_back(entry.data());
  envp.push_back(nullptr);

  std::fflush(nullptr);
  child_ = fork();
  if (child_ == 0) {
    // the companion dies with this run, so a runner that kills this run on a timeout leaves nothing behind
    prctl(PR_SET_PDEATHSIG, SIGKILL);
    int descriptor = open(log_.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (descriptor < 0) _exit(127);
    dup2(descriptor, STDOUT_FILENO);
    dup2(descriptor, STDERR_FILENO);
    close(descriptor);
    execve(argv[0], argv.data(), envp.data());
    _exit(127);
  }
  checks().expect(child_ > 0, board_, "cannot start the companion run: " + command);
}

Companion::~Companion() {
  if (child_ > 0) finish();
}

bool Companion::finish() {
  if (child_ > 0) {
    int status = 0;
    pid_t done = waitpid(child_, &status, 0);
    child_ = -1;
    status_ = done > 0 && WIFEXITED(status) ? WEXITSTATUS(status) : -1;
  }
  return status_ == 0 && last_line_is_pass(log_);
}

bool run_aclr(const std::string& directory, const std::string& analysis, const std::string& board, double& adapted,
              double& without) {
  double figures[2] = {NAN, NAN};
  const char* files[2] = {"pa.iq16", "pa_bypass.iq16"};
  for (int index = 0; index < 2; index++) {
    std::map<std::string, double> values;
    std::string output;
    std::string path = directory + "/" + files[index];
    int status = run_script("dv/scripts/analyze.py", "--in " + path + " --no-papr" + analysis, values, output);
    if (!checks().expect(status == 0 && values.count("aclr_db"), board,
                         format("analyze.py on %s exited with %d: %s", path.c_str(), status, output.c_str()))) {
      return false;
    }
    figures[index] = values["aclr_db"];
  }
  adapted = figures[0];
  without = figures[1];
  return true;
}

}  // namespace sim
