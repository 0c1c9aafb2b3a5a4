#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// The counters live in the model, so they are written from its final blocks,
// before the harness deletes it. LDM_COV_FILE names the file. Without it,
// LDM_COV_DIR gets one file per test, named after the +test plusarg, which is
// how a bench's own test run leaves its counts. Without either nothing is
// written. The points are dropped after each write because a bench that
// builds one model after another on the default context would otherwise
// write the counters of a deleted model again.
extern "C" void ldm_cov_write() {
  static int written = 0;
  VerilatedContext* context = Verilated::threadContextp();
  const char* path = std::getenv("LDM_COV_FILE");
  const char* dir = std::getenv("LDM_COV_DIR");

  std::string name;
  if (path && *path) {
    name = path;
  } else if (dir && *dir) {
    std::string test = context->commandArgsPlusMatch("test=");
    if (test.size() <= 6) return;
    name = std::string(dir) + "/" + test.substr(6) + ".dat";
  } else {
    return;
  }

  if (written) name += "." + std::to_string(written);
  written++;
  context->coveragep()->write(name);
  context->coveragep()->clear();
}
