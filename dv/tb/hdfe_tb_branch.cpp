#include <sys/prctl.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include <csignal>
#include <cstdio>
#include <string>

#include "verilated.h"

static int branch_failures = 0;

static void enter_branch(int branch, bool copy) {
  const std::string folder = "branch" + std::to_string(branch);
  mkdir(folder.c_str(), 0777);
  if (chdir(folder.c_str()) != 0) {
    std::printf("ERROR: cannot enter %s\n", folder.c_str());
    branch_failures++;
  }
  // each copy writes its own coverage file next to the original's
  if (copy) {
    VerilatedContext* context = Verilated::threadContextp();
    std::string name = context->coverageFilename();
    const std::string suffix = ".dat";
    if (name.size() > suffix.size() && name.compare(name.size() - suffix.size(), suffix.size(), suffix) == 0)
      name.resize(name.size() - suffix.size());
    context->coverageFilename(name + "_branch" + std::to_string(branch) + suffix);
  }
}

// every branch but the last runs on in a forked copy of the simulation, one
// copy after the other so that their lines in the shared log files do not
// interleave, and the original takes the last branch
extern "C" int hdfe_tb_branch(int count) {
  const pid_t original = getpid();
  for (int branch = 0; branch + 1 < count; branch++) {
    std::fflush(nullptr);
    const pid_t child = fork();
    if (child == 0) {
      // a copy must not outlive a run that is stopped
      prctl(PR_SET_PDEATHSIG, SIGKILL);
      if (getppid() != original) _exit(1);
      branch_failures = 0;
      enter_branch(branch, true);
      return branch;
    }
    int status = 0;
    if (child < 0 || waitpid(child, &status, 0) != child || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
      std::printf("ERROR: branch %d ended with status 0x%x\n", branch, status);
      branch_failures++;
    }
  }
  enter_branch(count - 1, false);
  return count - 1;
}

extern "C" int hdfe_tb_branch_failures() { return branch_failures; }
