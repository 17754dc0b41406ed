// Job submission and checking

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "harness.h"

namespace tb {

struct JobCase {
  lhj::Job job;
  std::string label;
  lhj::Expected expected;
  std::vector<uint8_t> input;
  uint8_t expect_status = 0;
  uint32_t expect_count = 0;
  bool error_injected = false;
  bool noise = false;
  std::vector<AddressRange> guards;
  uint64_t submit_cycle = 0;
  uint64_t done_cycle = 0;
};

struct RunOptions {
  unsigned poll_interval = 16;
  unsigned slowdown = 1;
};

std::string describe(const lhj::Job& job);

// Model the job on the current memory and keep a copy of its input
JobCase prepare(Harness& harness, const lhj::Job& job, const std::string& label);

// Submit every job, take the completions in order and check them
void run_batch(Harness& harness, std::vector<JobCase>& batch, const RunOptions& options = RunOptions{});
void run_one(Harness& harness, JobCase& job, const RunOptions& options = RunOptions{});

// Written bytes and invariants of jobs that have completed
void check_jobs(Harness& harness, std::vector<JobCase>& batch);

// Read bursts of a clean job against the two passes over its input
void check_read_sequence(Harness& harness, const JobCase& job);

// Descriptor words with random values in the ignored bits
std::array<uint32_t, 16> noisy_descriptor(Harness& harness, const lhj::Job& job);

// Beats of 32 bytes that overlap the input range
uint64_t input_beats(const lhj::Job& job);
uint64_t meta_bytes(const lhj::Job& job);

// Scatter-pass rate of the last batch (one job)
double scatter_rate(const Harness& harness, const JobCase& job, uint64_t* window = nullptr);

// Partition of a key, written apart from the model
unsigned partition_of(const lhj::Job& job, const uint8_t* tuple);

}  // namespace tb
