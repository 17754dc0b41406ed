// Engine job checker

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "bp_stim.h"
#include "harness.h"
#include "lhj_bp_model.h"

namespace bp {

struct Completion {
  uint16_t tag = 0;
  uint8_t status = 0;
  uint32_t rounds = 0;
  uint64_t count = 0;
};

std::string describe(const Completion& completion);

struct GuardBand {
  uint64_t addr = 0;
  Bytes pattern;
};

class JobChecker {
 public:
  JobChecker(tb::Harness& h, const lhj_bp::Job& job, const Side& build, const Side& probe,
             const lhj_bp::Outcome& expected);
  ~JobChecker();

  // The job is expected to end on an error, so contents and read coverage are not checked
  bool ends_in_error = false;
  std::vector<GuardBand> guards;

  // Cut requests from the second cycle after an ABORT handshake
  void abort_at(uint64_t handshake_cycle);
  void finish(const Completion& completion);

  // Phase windows at the ports
  bool saw_build_read = false, saw_probe_read = false, saw_b = false;
  uint64_t first_build_read = 0, first_probe_read = 0, last_b = 0, last_r = 0;
  uint64_t irq_cycle = 0;
  uint64_t reads = 0, writes = 0;

 private:
  enum class Source { Build, Probe, Region0, Region1, Outside };
  struct Phase {
    bool build = true;
    std::map<uint64_t, unsigned> beats;
    std::map<uint64_t, unsigned> headers;
    std::map<uint64_t, uint64_t> last_read;
  };
  struct Burst {
    uint64_t addr;
    unsigned len;
    unsigned beat;
  };
  struct WriteBeat {
    tb::Beat data;
    uint32_t strb;
  };
  struct Capture {
    unsigned region = 0;
    std::vector<uint8_t> data, written;
  };

  void observe(const tb::PortSample& s, uint64_t cycle);
  void on_read(const tb::PortSample& s, uint64_t cycle);
  void on_write_byte(uint64_t addr, uint8_t value, uint64_t cycle);
  void drain_writes(uint64_t cycle);
  void on_write_request(const tb::PortSample& s, uint64_t cycle);
  void check_reads();
  void check_output(const Completion& completion);
  void check_deferred();
  Source classify(uint64_t addr, bool header, uint64_t& page) const;
  void expect_side(Phase& phase, const Side& side, unsigned size, uint64_t from, uint64_t to) const;
  void cut_at(uint64_t cycle, const std::string& reason);
  [[noreturn]] void fail(uint64_t cycle, const std::string& what) const;

  tb::Harness& h_;
  const lhj_bp::Job job_;
  const Side& build_;
  const Side& probe_;
  const lhj_bp::Outcome expected_;
  const unsigned build_size_, probe_size_, record_size_;
  uint64_t record_limit_ = 0;

  std::vector<Phase> phases_;
  bool cut_ = false;
  uint64_t cut_cycle_ = 0;
  std::string cut_reason_;
  bool header_outstanding_ = false;
  unsigned header_beats_ = 0;
  uint64_t header_addr_ = 0;
  tb::PortSample previous_{};
  bool have_previous_ = false;
  bool irq_previous_ = false;
  bool trace_ = false;

  std::deque<Burst> bursts_;
  std::deque<WriteBeat> beats_;
  std::vector<uint8_t> output_, output_written_;
  uint64_t output_tracked_ = 0;
  std::vector<Capture> captures_;
  // Last AW address of the output stream and of each region's stream
  uint64_t last_aw_[3] = {0, 0, 0};
  bool have_aw_[3] = {false, false, false};
  // Deferred-list writes without their response, by AWID
  uint32_t deferred_ids_ = 0;
  unsigned deferred_writes_ = 0;
};

}  // namespace bp
