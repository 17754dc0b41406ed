// Engine control test kit

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "job_runner.h"
#include "paged_ring.h"

namespace tb {

// Completion bound of an aborted job, and the two registers behind irq_o
constexpr unsigned kAbortBound = 16;
constexpr unsigned kIrqLag = 2;
constexpr uint32_t kEventsAll = 0x3F;
constexpr uint32_t kControlBits = 0x3;

// Register writes presented on cycles the test picks, with AW and W together
// and BREADY high. The writes run from the monitor, so the test may read
// registers while they are in flight but must not call write_reg.
struct PlannedWrite {
  uint32_t addr = 0;
  uint32_t data = 0;
  uint64_t present = 0;
  uint64_t handshake = 0;
  bool accepted = false;
  bool done = false;
};

// Ports of one job (job A) seen cycle by cycle, and the planned writes
struct Counts {
  uint64_t beats = 0;
  uint64_t read_beats = 0;
  uint64_t last_read = 0;
  uint64_t ars = 0;
  uint64_t first_ar = 0;
  uint64_t data_aws = 0;
  uint64_t meta_aws = 0;
  uint64_t last_data_aw = 0;
  uint64_t first_meta_aw = 0;
  uint64_t data_aws_after_reads = 0;
  uint64_t last_response = 0;
  uint64_t irq_rise = 0;
  bool error = false;
  bool read_error = false;
  uint64_t error_cycle = 0;
  uint64_t abort_handshake = 0;
  uint64_t new_requests = 0;
  std::string first_new_request;
  uint64_t open_at_irq = 0;
};

struct Flow : Counts {
  // Counts at the abort write handshake
  Counts at_abort;
};

class Probe {
 public:
  Probe(Harness& h, const lhj::Job& job, bool paged);
  ~Probe();

  // Plan a write, presented at cycle present or as soon as the port is free
  size_t plan(uint32_t addr, uint32_t data, uint64_t present);
  const PlannedWrite& write(size_t index) const { return writes_[index]; }
  size_t writes_planned() const { return writes_.size(); }
  bool writes_done() const;

  // Plan the abort write for the cycle after the trigger returns true
  void arm(std::function<bool(const Flow&, uint64_t)> trigger, uint32_t control_data);
  // Plan the abort write for a cycle the test picks
  void plan_abort(uint64_t present, uint32_t control_data);
  size_t abort_index() const { return abort_index_; }
  bool aborted() const { return abort_index_ != kNone && writes_[abort_index_].done; }

  // Another range that belongs to a job other than A
  void exclude(const AddressRange& range) { excluded_.push_back(range); }

  // Called with every cycle after the monitor has run
  std::function<void(const Flow&, uint64_t)> extra;

  Flow flow;

 private:
  static constexpr size_t kNone = ~size_t(0);

  void observe(const PortSample& s, uint64_t cycle);
  void drive_writes(const PortSample& s, uint64_t cycle);
  bool excluded(uint64_t addr) const;
  bool owned(uint64_t addr, bool write) const;

  Harness& h_;
  lhj::Job job_;
  bool paged_;
  std::vector<PlannedWrite> writes_;
  size_t presenting_ = kNone;
  std::deque<size_t> waiting_b_;
  bool driving_ = false;
  std::function<bool(const Flow&, uint64_t)> trigger_;
  uint32_t abort_data_ = 0;
  size_t abort_index_ = kNone;
  std::vector<AddressRange> excluded_;
  std::set<unsigned> reads_open_;
  std::set<unsigned> writes_open_;
  PortSample previous_{};
  bool have_previous_ = false;
};

// Free-page ring of the paged build as the testbench sees it
class PageRing {
 public:
  explicit PageRing(Harness& h) : h_(h) { mirror_.push_high = ~0u; }

  lhj::RingPage push_new(unsigned code);
  // A fresh page address, for a push that the test writes itself
  lhj::RingPage reserve(unsigned code);
  // Enter a page in the mirror that the test pushes, or remove one it discards, by planned writes
  void record(const lhj::RingPage& page);
  void forget(const lhj::RingPage& page);
  void push(const lhj::RingPage& page);
  void discard_head();
  unsigned count();
  lhj::RingPage head();

  // Pages the ring offered since the last take, oldest first
  const std::vector<lhj::RingPage>& offered() const { return mirror_.offered; }
  size_t queued() const { return mirror_.queued.size(); }

  // Drop the pages a job took from the front of the mirror
  void take(uint64_t count);

 private:
  Harness& h_;
  RingMirror mirror_;
  uint64_t next_page_ = 0x5800'0000'0000ull;
};

// Jobs of either build with their model, submission and checks
class Kit {
 public:
  explicit Kit(Harness& h);

  Harness& h;
  const bool paged;
  PageRing ring;

  // Radix job with 64-bit keys; paged jobs use page_code
  lhj::Job job(uint32_t length, unsigned code, unsigned bits, unsigned page_code = 0);
  JobCase prepare(const lhj::Job& job, const std::string& label);

  // Take the expected record and bytes of a job from the abort model
  void expect_abort(JobCase& c, lhj::AbortPoint point, uint8_t error_status);

  // Push the pages a job needs beyond those waiting in the ring (paged build)
  void feed(const JobCase& c);

  // Clear the logs and read windows before a group of jobs
  void begin(const std::vector<const JobCase*>& jobs);

  // Pop the head record and compare it with the case
  void pop_expect(const JobCase& c);

  // Wait for count records in the queue
  void wait_records(unsigned count, uint64_t bound, const std::string& what);

  // Bytes that a set of completed jobs wrote, against the model. Each job
  // owns its output and metadata (contiguous), or the pages it took and its
  // directory (paged); taken gives the pages of each paged job.
  void check(std::vector<JobCase>& jobs, const std::vector<uint64_t>& taken);

  // Run one clean job from submit to check
  void run_clean(const std::string& label);

  uint64_t bound(const lhj::Job& job) const;

 private:
  // Pages pushed for jobs that have not been checked yet
  uint64_t reserved_ = 0;
};

const char* status_name(uint8_t status);

}  // namespace tb
