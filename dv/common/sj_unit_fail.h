// Failure report and print helper of the unit tests
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>

namespace sj_unit {

// Printed after FAIL, set by each test's main
inline const char* unit_name = "unit";

[[noreturn]] inline void fail(const char* format, ...) {
  std::va_list args;
  va_start(args, format);
  std::printf("FAIL %s: ", unit_name);
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::exit(1);
}

inline unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

}  // namespace sj_unit
