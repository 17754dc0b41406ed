// Overlapping-range test kit

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "job_runner.h"

namespace tb {

// Room below the input for an output placed a few lines under it
constexpr uint64_t kInputLead = 4096;

// Memory timing of a test
enum class Fabric { Fixed, WritePressure, Busy };

// Set the memory timing and return the run options that go with it
RunOptions set_fabric(Harness& h, Fabric fabric);
const char* fabric_name(Fabric fabric);

// Strobed bytes outside the ranges that a job may write
struct StrayWrites {
  std::vector<AddressRange> allowed;
  uint64_t origin = 0;
  const char* origin_name = "output address";
  size_t scanned = 0;
  uint64_t bytes = 0;
  uint64_t lowest = UINT64_MAX;
  uint64_t highest = 0;
  bool found = false;
  uint32_t first_burst = 0;
  uint64_t first_addr = 0;
  unsigned first_burst_bytes = 0;
};

std::string stray_text(const Harness& h, const StrayWrites& stray);

// Check the strobed bytes logged since the last scan
void scan(Harness& h, StrayWrites& stray);

// Checks of every cycle of a test. An RTL assertion would otherwise stop the
// simulator at once, so it is turned into a failure that names the job.
class Watch {
 public:
  explicit Watch(Harness& h);
  ~Watch();

  // Job named in a failure, and the stray writes followed while it runs
  std::string job = "the setup";
  StrayWrites* stray = nullptr;

  void check(uint64_t cycle);

 private:
  Harness& h_;
};

// Follow the stray writes of one job until it is checked
class Follow {
 public:
  Follow(Watch& watch, StrayWrites& stray, const std::string& job) : watch_(watch) {
    watch_.job = job;
    watch_.stray = &stray;
  }
  ~Follow() { watch_.stray = nullptr; }

 private:
  Watch& watch_;
};

// Clear the logs and the checker's job state before one job
void begin_job(Harness& h, const lhj::Job& j);

// Submit a job, take its record and compare it with the job's length. The
// result is the first finding, or empty.
std::string run_to_record(Harness& h, Watch& watch, const lhj::Job& j, const std::string& name, uint64_t limit,
                          StrayWrites& stray);

// First tuple of every partition's range as the count pass finds it, with
// the end of the output last. The pass reads the input before any write.
std::vector<uint32_t> partition_starts(const Harness& h, const lhj::Job& j);

// Check that every tuple written to the output lies in the range of the
// partition of its written key. A tuple whose key bytes are not in the same
// burst cannot be placed and is only counted.
std::string check_partition_ranges(const Harness& h, const lhj::Job& j, const std::vector<uint32_t>& starts);

// A clean job of the same format on fresh ranges, checked against the model
void run_clean_after(Harness& h, Watch& watch, const lhj::Job& previous, uint32_t length, const std::string& label,
                     const RunOptions& options);

// Run a step that may fail, keeping its failure as a finding
bool keep_finding(std::vector<std::string>& findings, const std::string& what, const std::function<void()>& run);

// Print every finding and fail with the first
void report(Harness& h, const std::vector<std::string>& findings);

}  // namespace tb
