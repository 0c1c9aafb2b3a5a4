#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// The counters live in the model, so they are written from its final blocks,
// before the harness deletes it. Without LDM_COV_FILE nothing is written.
// The points are dropped after each write because a bench that builds one
// model after another on the default context would otherwise write the
// counters of a deleted model again.
extern "C" void ldm_cov_write() {
  static int written = 0;
  const char* path = std::getenv("LDM_COV_FILE");
  if (!path || !*path) return;

  std::string name = path;
  if (written) name += "." + std::to_string(written);
  written++;
  Verilated::threadContextp()->coveragep()->write(name);
  Verilated::threadContextp()->coveragep()->clear();
}
