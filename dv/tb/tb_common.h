// Testbench common definitions

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <stdexcept>
#include <string>

namespace tb {

// Largest partition bits of the default build
constexpr unsigned kPartitionBitsMax = 12;
constexpr unsigned kRingDepth = 64;
constexpr unsigned kCompletionDepth = 64;
constexpr unsigned kBeatBytes = 32;
constexpr unsigned kReadIds = 16;
constexpr unsigned kWriteIds = 64;

constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespSlverr = 2;
constexpr uint8_t kRespDecerr = 3;
constexpr uint8_t kBurstIncr = 1;
constexpr uint8_t kSizeBeat = 5;

class TestFailure : public std::runtime_error {
 public:
  explicit TestFailure(const std::string& message) : std::runtime_error(message) {}
};

inline std::string format(const char* pattern, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, pattern);
  vsnprintf(buffer, sizeof buffer, pattern, args);
  va_end(args);
  return buffer;
}

inline std::string hex(uint64_t value) { return format("0x%llx", (unsigned long long)value); }

inline void progress(const std::string& line) {
  std::printf("%s\n", line.c_str());
  std::fflush(stdout);
}

}  // namespace tb
