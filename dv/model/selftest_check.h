// Check counting shared by the model's self-tests.
#pragma once

#include <cstdarg>
#include <cstdio>

namespace selftest {

inline int checks = 0;
inline int failures = 0;

inline void check(bool ok, const char* pattern, ...) {
  checks++;
  if (ok) return;
  failures++;
  va_list args;
  va_start(args, pattern);
  std::printf("FAIL: ");
  std::vprintf(pattern, args);
  std::printf("\n");
  va_end(args);
}

}  // namespace selftest
