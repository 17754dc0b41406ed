// AXI protocol checker

#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "hbm_model.h"
#include "ports.h"
#include "tb_common.h"

namespace tb {

// Write bursts that a top may issue. The defaults are the partitioner's.
struct WriteRules {
  unsigned max_len = 1;
  // Align a burst to its own length (32 or 64 bytes) rather than to a beat
  bool align_to_length = true;
  // Bytes that no burst may cross, or zero
  unsigned boundary = 0;
  unsigned max_outstanding = kWriteIds;
  unsigned ids = kWriteIds;
};

class ProtocolChecker {
 public:
  // The block leaves reset at the second rising edge after rst_ni rises, and
  // its registered outputs first change at the third, so the cycle of the rise
  // and the two after it are quiet. Every output may be active from the next
  // cycle, and RREADY and BREADY must be high there.
  static constexpr unsigned kResetTail = 3;

  void reset();
  void observe(const PortSample& s, uint64_t cycle);

  WriteRules write_rules;

  // Input ranges that reads may touch, checked unless a testbench checks reads itself
  std::vector<AddressRange> read_windows;
  bool check_read_windows = true;

  // Abort watch: no new ARVALID or AWVALID after an error response
  bool watch_abort = false;
  uint64_t first_error_cycle = 0;
  bool error_seen = false;
  bool read_error_first = false;
  // What set first_error_cycle, for the message of a violation
  std::string cut_name = "the error response";

  // Valid assertions counted while a rejected job is pending
  uint64_t request_valid_cycles = 0;

  unsigned reads_in_flight() const { return unsigned(read_ids_.size()); }
  unsigned writes_in_flight() const { return unsigned(write_ids_.size()); }
  size_t aw_without_data() const { return aw_lengths_.size(); }
  size_t w_without_address() const { return w_lasts_.size(); }

 private:
  [[noreturn]] void fail(uint64_t cycle, const std::string& what) const;
  void check_read_request(const PortSample& s, uint64_t cycle) const;
  void match_write_data(uint64_t cycle);

  bool started_ = false;
  unsigned since_release_ = 0;
  PortSample previous_{};
  bool have_previous_ = false;

  std::vector<unsigned> read_ids_;
  std::vector<unsigned> write_ids_;
  std::deque<unsigned> aw_lengths_;
  std::deque<bool> w_lasts_;
  unsigned w_beat_ = 0;
};

}  // namespace tb
