#include "gout_companion.h"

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
#include <vector>

#include "check.h"
#include "signals.h"

namespace sim {
namespace {

constexpr double kTargetImprovementDb = 15.0;
constexpr double kPairMarginDb = 2.0;

std::string own_binary() {
  char path[4096];
  ssize_t length = readlink("/proc/self/exe", path, sizeof(path) - 1);
  if (length <= 0) return "";
  path[length] = '\0';
  return path;
}

double gain_value(int32_t gain) { return gain / static_cast<double>(hmp::kUnityGain); }

bool last_line_is_pass(const std::string& path) {
  std::ifstream file(path);
  std::string line;
  std::string last;
  while (std::getline(file, line)) {
    if (!line.empty()) last = line;
  }
  return last == "PASS";
}

// adapted and unpredistorted ACLR of one run's sample files
bool run_aclr(const std::string& directory, const std::string& analysis, double& adapted, double& without) {
  double figures[2] = {NAN, NAN};
  const char* files[2] = {"pa.iq16", "pa_bypass.iq16"};
  for (int index = 0; index < 2; index++) {
    std::map<std::string, double> values;
    std::string output;
    std::string path = directory + "/" + files[index];
    int status = run_script("dv/scripts/analyze.py", "--in " + path + " --no-papr" + analysis, values, output);
    if (!checks().expect(status == 0 && values.count("aclr_db"), "gout_pair",
                         format("analyze.py on %s exited with %d: %s", path.c_str(), status, output.c_str()))) {
      return false;
    }
    figures[index] = values["aclr_db"];
  }
  adapted = figures[0];
  without = figures[1];
  return true;
}

}  // namespace

std::string adaptation_directory(const Options& options) {
  if (!options.dump.empty()) return options.dump;
  return repository_root() + format("/build/sim/run/%s-%llu", options.scenario.c_str(),
                                    static_cast<unsigned long long>(options.seed));
}

GoutCompanion::GoutCompanion(const Options& options) : options_(options) {
  if (!requested()) return;
  directory_ = adaptation_directory(options);
  companion_directory_ = directory_ + "/gout_companion";
  mkdir(directory_.c_str(), 0755);
  mkdir(companion_directory_.c_str(), 0755);

  std::string binary = own_binary();
  if (!checks().expect(!binary.empty(), "gout_pair", "cannot find the simulator binary for the companion run")) return;

  // the command of this run with its G_out and sample folder replaced
  std::vector<std::string> arguments = {binary};
  for (size_t index = 0; index < options.arguments.size(); index++) {
    const std::string& word = options.arguments[index];
    if (word == "--compare-gout" || word == "--gout" || word == "--dump") {
      index++;
      continue;
    }
    arguments.push_back(word);
  }
  arguments.insert(arguments.end(), {"--gout", format("%.6f", gain_value(options.companion_gain_out)), "--dump",
                                     companion_directory_});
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
      environment.push_back("HMP_COVERAGE_FILE=" + companion_directory_ + "/coverage.dat");
    } else {
      environment.push_back(*entry);
    }
  }
  std::vector<char*> envp;
  for (std::string& entry : environment) envp.push_back(entry.data());
  envp.push_back(nullptr);
  std::string log = companion_directory_ + "/log.txt";

  std::fflush(nullptr);
  child_ = fork();
  if (child_ == 0) {
    // the companion dies with this run, so a runner that kills this run on a timeout leaves nothing behind
    prctl(PR_SET_PDEATHSIG, SIGKILL);
    int descriptor = open(log.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (descriptor < 0) _exit(127);
    dup2(descriptor, STDOUT_FILENO);
    dup2(descriptor, STDERR_FILENO);
    close(descriptor);
    execve(argv[0], argv.data(), envp.data());
    _exit(127);
  }
  checks().expect(child_ > 0, "gout_pair", "cannot start the companion run: " + command);
}

GoutCompanion::~GoutCompanion() {
  if (child_ > 0) wait();
  if (requested() && !compared_) {
    checks().miss("gout_pair", format("the companion run at G_out %.4f was not compared",
                                      gain_value(options_.companion_gain_out)));
  }
}

int GoutCompanion::wait() {
  int status = 0;
  pid_t done = waitpid(child_, &status, 0);
  child_ = -1;
  return done > 0 && WIFEXITED(status) ? WEXITSTATUS(status) : -1;
}

void GoutCompanion::compare(const std::string& analysis) {
  if (child_ <= 0) return;
  compared_ = true;
  double gains[2] = {gain_value(options_.gain_out), gain_value(options_.companion_gain_out)};
  int status = wait();
  std::string log = companion_directory_ + "/log.txt";
  checks().expect(status == 0 && last_line_is_pass(log), "gout_pair",
                  format("the companion run at G_out %.4f failed with exit %d, log %s", gains[1], status, log.c_str()));

  double adapted[2] = {NAN, NAN};
  double without[2] = {NAN, NAN};
  const std::string directories[2] = {directory_, companion_directory_};
  bool measured = true;
  for (int run = 0; run < 2; run++) measured &= run_aclr(directories[run], analysis, adapted[run], without[run]);
  if (!measured) return;

  for (int run = 0; run < 2; run++) {
    checks().note(format("G_out %.4f: ACLR %.2f dBc adapted, %.2f dBc without predistortion, improvement %.2f dB",
                         gains[run], adapted[run], without[run], without[run] - adapted[run]));
    checks().expect(without[run] - adapted[run] >= kTargetImprovementDb, "gout_pair",
                    format("ACLR improvement %.2f dB at G_out %.4f, target %.1f dB", without[run] - adapted[run],
                           gains[run], kTargetImprovementDb));
  }
  checks().expect(std::fabs(adapted[0] - adapted[1]) <= kPairMarginDb, "gout_pair",
                  format("adapted ACLR %.2f dBc at G_out %.4f and %.2f dBc at G_out %.4f differ by more than %.1f dB",
                         adapted[0], gains[0], adapted[1], gains[1], kPairMarginDb));
}

}  // namespace sim
