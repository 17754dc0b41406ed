// Expected behaviour of the control unit, from the engine's specification

#pragma once

#include <cstdint>
#include <vector>

#include "ctrl_bench.h"

namespace bp_ctrl_tb {

// What one job should show
struct ExpectedJob {
  unsigned status = 0;
  uint32_t rounds = 0;
  uint64_t count = 0;
  std::vector<ReadCommand> builds;
  std::vector<RoundSettings> build_rounds;
  std::vector<ReadCommand> probes;
  unsigned sweeps = 0;  // table sweeps the job needs before its rounds
  std::vector<unsigned> phases;  // phases entered from the take to the return to idle
};

// The first failing validation check, or OK
unsigned expected_validation(const Descriptor& descriptor);

// Rounds, reads and completion of a job that runs to its end. table_number is
// the number the last round used, and is advanced as the job would.
ExpectedJob expected_job(const Descriptor& descriptor, const Script& script, unsigned& table_number);

}  // namespace bp_ctrl_tb
