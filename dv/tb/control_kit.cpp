// Engine control test kit

#include "control_kit.h"

#include <algorithm>

#include "job_builder.h"
#include "lhj_regs.h"

namespace tb {

// Probe

Probe::Probe(Harness& h, const lhj::Job& job, bool paged) : h_(h), job_(job), paged_(paged) {
  flow.beats = input_beats(job);
  h.monitor = [this](const PortSample& s, uint64_t cycle) { observe(s, cycle); };
}

Probe::~Probe() {
  h_.monitor = nullptr;
  h_.lite.aw_valid = false;
  h_.lite.w_valid = false;
  h_.lite.b_ready = false;
}

size_t Probe::plan(uint32_t addr, uint32_t data, uint64_t present) {
  PlannedWrite w;
  w.addr = addr;
  w.data = data;
  w.present = present;
  writes_.push_back(w);
  return writes_.size() - 1;
}

bool Probe::writes_done() const {
  for (const PlannedWrite& w : writes_)
    if (!w.done) return false;
  return true;
}

void Probe::arm(std::function<bool(const Flow&, uint64_t)> trigger, uint32_t control_data) {
  trigger_ = std::move(trigger);
  abort_data_ = control_data;
}

void Probe::plan_abort(uint64_t present, uint32_t control_data) {
  abort_data_ = control_data;
  abort_index_ = plan(LHJ_REG_CONTROL, control_data, present);
}

bool Probe::excluded(uint64_t addr) const {
  for (const AddressRange& range : excluded_)
    if (range.contains(addr)) return true;
  return false;
}

bool Probe::owned(uint64_t addr, bool write) const {
  if (excluded(addr)) return false;
  if (!write) return addr >= (job_.in_addr & ~uint64_t(kBeatBytes - 1)) && addr < job_.in_addr + job_.in_bytes();
  if (paged_) return true;
  const bool output = addr >= job_.out_addr && addr < job_.out_addr + job_.in_bytes();
  const bool meta = addr >= job_.meta_addr && addr < job_.meta_addr + job_.meta_bytes();
  return output || meta;
}

void Probe::drive_writes(const PortSample& s, uint64_t cycle) {
  LiteDrive& lite = h_.lite;

  // Follow the handshakes of the write being presented
  if (presenting_ != kNone) {
    PlannedWrite& w = writes_[presenting_];
    if (s.lite_aw_valid && s.lite_aw_ready) {
      lite.aw_valid = false;
      w.handshake = std::max(w.handshake, cycle);
    }
    if (s.lite_w_valid && s.lite_w_ready) {
      lite.w_valid = false;
      w.handshake = std::max(w.handshake, cycle);
    }
    if (!lite.aw_valid && !lite.w_valid) {
      w.accepted = true;
      waiting_b_.push_back(presenting_);
      if (presenting_ == abort_index_) {
        flow.abort_handshake = w.handshake;
        flow.at_abort = flow;
      }
      presenting_ = kNone;
    }
  }
  if (s.lite_b_valid && s.lite_b_ready && !waiting_b_.empty()) {
    if (s.lite_b_resp != kRespOkay)
      h_.fail(format("register write %s response %u", hex(writes_[waiting_b_.front()].addr).c_str(), s.lite_b_resp));
    writes_[waiting_b_.front()].done = true;
    waiting_b_.pop_front();
  }

  // Present the next write once its cycle comes
  if (presenting_ == kNone) {
    for (size_t i = 0; i < writes_.size(); ++i) {
      if (writes_[i].accepted) continue;
      if (writes_[i].present <= cycle + 1) {
        presenting_ = i;
        lite.aw_valid = true;
        lite.w_valid = true;
        lite.aw_addr = uint16_t(writes_[i].addr);
        lite.w_data = writes_[i].data;
        lite.w_strb = 0xF;
      }
      break;
    }
  }
  // Leave BREADY to write_reg while no planned write is in flight
  const bool busy = presenting_ != kNone || !waiting_b_.empty();
  if (busy)
    lite.b_ready = true;
  else if (driving_)
    lite.b_ready = false;
  driving_ = busy;
}

void Probe::observe(const PortSample& s, uint64_t cycle) {
  drive_writes(s, cycle);
  Flow& f = flow;
  const PortSample& p = previous_;
  const bool read = s.r_valid && s.r_ready;
  const bool response = s.b_valid && s.b_ready;

  // Note the first error response
  const bool read_bad = read && s.r_resp != kRespOkay;
  const bool write_bad = response && s.b_resp != kRespOkay;
  if (!f.error && (read_bad || write_bad)) {
    f.error = true;
    f.read_error = read_bad;
    f.error_cycle = cycle;
  }

  // Find requests newly asserted from the second cycle after the abort handshake
  // A request decided in the handshake cycle may still rise in the cycle after it.
  const bool new_ar = s.ar_valid && !(have_previous_ && p.ar_valid && !p.ar_ready);
  const bool new_aw = s.aw_valid && !(have_previous_ && p.aw_valid && !p.aw_ready);
  if (f.abort_handshake && cycle > f.abort_handshake + 1) {
    for (int channel = 0; channel < 2; ++channel) {
      const bool fresh = channel == 0 ? new_ar : new_aw;
      const uint64_t addr = channel == 0 ? s.ar_addr : s.aw_addr;

      // Before the completion every request counts, after it only those of the job
      const bool counts = !f.irq_rise ? !excluded(addr) : !paged_ && owned(addr, channel == 1);
      if (!fresh || !counts) continue;
      if (!f.new_requests)
        f.first_new_request = format("%sVALID %s newly asserted at cycle %llu", channel == 0 ? "AR" : "AW",
                                     hex(addr).c_str(), (unsigned long long)cycle);
      ++f.new_requests;
    }
  }

  // Follow the reads and writes of the job
  if (s.ar_valid && s.ar_ready && owned(s.ar_addr, false)) {
    if (!f.first_ar) f.first_ar = cycle;
    ++f.ars;
    reads_open_.insert(s.ar_id);
  }
  if (read && reads_open_.count(s.r_id)) {
    ++f.read_beats;
    f.last_read = cycle;
    if (s.r_last) reads_open_.erase(s.r_id);
  }
  if (s.aw_valid && s.aw_ready && !f.irq_rise && owned(s.aw_addr, true)) {
    const uint64_t meta_end = job_.meta_addr + (paged_ ? job_.directory_bytes() : job_.meta_bytes());
    const bool meta = s.aw_addr >= job_.meta_addr && s.aw_addr < meta_end;
    if (meta) {
      if (!f.meta_aws) f.first_meta_aw = cycle;
      ++f.meta_aws;
    } else {
      ++f.data_aws;
      f.last_data_aw = cycle;
      if (f.read_beats >= (paged_ ? 1 : 2) * f.beats) ++f.data_aws_after_reads;
    }
    writes_open_.insert(s.aw_id);
  }
  if (response) writes_open_.erase(s.b_id);
  if ((read || response) && !f.irq_rise) f.last_response = cycle;

  // Take the rise of irq_o as the completion
  if (s.irq && !f.irq_rise) {
    f.irq_rise = cycle;
    f.open_at_irq =
        reads_open_.size() + writes_open_.size() + h_.checker.aw_without_data() + h_.checker.w_without_address();
  }

  if (trigger_ && abort_index_ == kNone && trigger_(f, cycle))
    abort_index_ = plan(LHJ_REG_CONTROL, abort_data_, cycle + 1);
  if (extra) extra(f, cycle);
  previous_ = s;
  have_previous_ = true;
}

// Page ring

lhj::RingPage PageRing::push_new(unsigned code) {
  const lhj::RingPage page = reserve(code);
  push(page);
  return page;
}

lhj::RingPage PageRing::reserve(unsigned code) {
  const lhj::RingPage page{next_page_, code};
  next_page_ += 4096ull << code;
  return page;
}

void PageRing::record(const lhj::RingPage& page) {
  mirror_.queued.push_back(page);
  mirror_.offered.push_back(page);
  mirror_.push_high = LHJ_PAGE_PUSH_HI(page.addr);
}

void PageRing::forget(const lhj::RingPage& page) {
  forget_page(mirror_, page);
  mirror_.offered.assign(mirror_.queued.begin(), mirror_.queued.end());
}

void PageRing::push(const lhj::RingPage& page) {
  if (mirror_.queued.size() >= lhj::kPageRingDepth) throw TestFailure("test setup: push into a full page ring");
  push_page(h_, mirror_, page);
}

lhj::RingPage PageRing::head() { return read_head(h_); }

void PageRing::discard_head() {
  if (mirror_.queued.empty()) throw TestFailure("test setup: discard from an empty ring mirror");
  tb::discard_head(h_, mirror_, mirror_.queued.front());
  mirror_.offered.assign(mirror_.queued.begin(), mirror_.queued.end());
}

unsigned PageRing::count() { return page_count(h_); }

void PageRing::take(uint64_t count) {
  if (count > mirror_.queued.size()) throw TestFailure("test setup: more pages taken than the mirror holds");
  for (uint64_t i = 0; i < count; ++i) mirror_.queued.pop_front();
  mirror_.offered.assign(mirror_.queued.begin(), mirror_.queued.end());
}

// Kit

static bool paged_build(Harness& h) { return (h.read_reg(LHJ_REG_BUILD_INFO) & LHJ_BUILD_INFO_PAGED) != 0; }

Kit::Kit(Harness& harness) : h(harness), paged(paged_build(harness)), ring(harness) {}

lhj::Job Kit::job(uint32_t length, unsigned code, unsigned bits, unsigned page_code) {
  lhj::Job j = make_radix_job(h, length, code, bits, unsigned(h.rng.below(64 - bits + 1)));
  j.page_code = page_code;
  fill(h, j);
  return j;
}

JobCase Kit::prepare(const lhj::Job& j, const std::string& label) {
  if (!paged) return tb::prepare(h, j, label);
  JobCase c;
  c.job = j;
  c.label = label;
  lhj::ModelOptions options;
  options.build = lhj::Build::Paged;
  options.fill_byte_map = false;
  c.expected = lhj::run_model(j, h.memory, kPartitionBitsMax, options);
  c.expect_status = c.expected.status;
  c.expect_count = c.expected.count;
  return c;
}

void Kit::expect_abort(JobCase& c, lhj::AbortPoint point, uint8_t error_status) {
  lhj::ModelOptions options;
  options.build = paged ? lhj::Build::Paged : lhj::Build::Contiguous;
  options.fill_byte_map = !paged;
  c.expected = lhj::abort_model(c.job, h.memory, kPartitionBitsMax, point, error_status, options);
  c.expect_status = c.expected.status;
  c.expect_count = c.expected.count;
  c.error_injected = c.expect_status != LHJ_STATUS_OK;
}

void Kit::feed(const JobCase& c) {
  if (!paged || c.expect_status != LHJ_STATUS_OK) return;
  uint64_t usable = 0;
  for (const lhj::RingPage& page : ring.offered()) usable += page.size_code == c.job.page_code;
  usable = usable > reserved_ ? usable - reserved_ : 0;
  for (uint64_t i = usable; i < c.expected.pages_needed; ++i) ring.push_new(c.job.page_code);
  reserved_ += c.expected.pages_needed;
}

void Kit::begin(const std::vector<const JobCase*>& jobs) {
  h.hbm.clear_logs();
  h.checker.read_windows.clear();
  for (const JobCase* c : jobs) h.checker.read_windows.push_back({c->job.in_addr, c->job.in_addr + c->job.in_bytes()});
  h.checker.error_seen = false;
  h.checker.request_valid_cycles = 0;
}

void Kit::pop_expect(const JobCase& c) {
  const Completion record = h.pop_completion();
  progress(format("[%llu] done '%s': status 0x%02x (%s) count %u", (unsigned long long)h.cycle(), c.label.c_str(),
                  record.status, status_name(record.status), record.count));
  if (record.tag != c.job.tag || record.status != c.expect_status || record.count != c.expect_count)
    h.fail(
        format("job '%s' (%s): completion tag %u status 0x%02x count %u, expected tag %u status 0x%02x (%s) count %u",
               c.label.c_str(), describe(c.job).c_str(), record.tag, record.status, record.count, c.job.tag,
               c.expect_status, status_name(c.expect_status), c.expect_count));
}

void Kit::wait_records(unsigned count, uint64_t limit, const std::string& what) {
  h.set_deadline(h.cycle() + limit, what);
  while (h.completions_waiting() < count) h.step(16);
  h.clear_deadline();
}

void Kit::check(std::vector<JobCase>& jobs, const std::vector<uint64_t>& taken) {
  if (!paged) {
    check_jobs(h, jobs);
    return;
  }

  // Give each byte to the job whose pages or directory hold it
  const std::vector<lhj::RingPage> offered = ring.offered();
  std::vector<std::vector<uint64_t>> written(jobs.size());
  std::vector<std::vector<lhj::RingPage>> rings(jobs.size());
  std::vector<AddressRange> owned;
  std::vector<size_t> owner;
  size_t cursor = 0;
  for (size_t i = 0; i < jobs.size(); ++i) {
    rings[i].assign(offered.begin() + std::min(cursor, offered.size()), offered.end());
    for (uint64_t k = 0; k < taken[i] && cursor < offered.size(); ++k, ++cursor) {
      const lhj::RingPage& page = offered[cursor];
      owned.push_back({page.addr, page.addr + (4096ull << page.size_code)});
      owner.push_back(i);
    }
    owned.push_back({jobs[i].job.meta_addr, jobs[i].job.meta_addr + jobs[i].job.directory_bytes()});
    owner.push_back(i);
  }
  for (const ByteWrite& w : h.hbm.byte_writes()) {
    size_t k = 0;
    while (k < owned.size() && !owned[k].contains(w.addr)) ++k;
    if (k == owned.size()) {
      const WriteRecord& r = h.hbm.writes()[w.burst];
      h.fail(format("byte %s written outside every job's pages and directory by AWADDR %s (AW cycle %llu)",
                    hex(w.addr).c_str(), hex(r.addr).c_str(), (unsigned long long)r.aw_cycle));
    }
    written[owner[k]].push_back(w.addr);
  }

  // Check each job on its own bytes
  uint64_t total = 0;
  for (size_t i = 0; i < jobs.size(); ++i) {
    const JobCase& c = jobs[i];
    const bool clean = c.expect_status == LHJ_STATUS_OK && !c.error_injected;
    const lhj::PagedCheck result = clean ? lhj::check_paged(c.job, c.expected, h.memory, rings[i], written[i])
                                         : lhj::check_paged_bounds(c.job, rings[i], taken[i], written[i]);
    if (!result.ok()) {
      for (size_t k = 0; k < result.findings.size() && k < 8; ++k)
        progress(format("  page error: %s", result.findings[k].text.c_str()));
      h.fail(format("job '%s' (%s): %s", c.label.c_str(), describe(c.job).c_str(), result.findings[0].text.c_str()));
    }
    total += taken[i];
  }
  ring.take(total);
  reserved_ = 0;
  const unsigned count = ring.count();
  if (count != ring.queued())
    h.fail(format("PAGE_COUNT %u after the jobs, the ring mirror holds %zu pages", count, ring.queued()));
  progress(format("  checked %zu paged jobs, %llu pages taken, %zu bytes written", jobs.size(),
                  (unsigned long long)total, h.hbm.byte_writes().size()));
}

uint64_t Kit::bound(const lhj::Job& j) const { return 20000 + 4ull * j.length + (64ull << j.bits); }

void Kit::run_clean(const std::string& label) {
  h.hbm.config = HbmConfig{};
  h.hbm.timed = TimedError{};
  const lhj::Job j = job(3000, LHJ_TUPLE_8, 6);
  if (!paged) {
    run_checked(h, j, label);
    return;
  }
  std::vector<JobCase> jobs{prepare(j, label)};
  feed(jobs[0]);
  begin({&jobs[0]});
  h.submit(j);
  progress(format("[%llu] submit '%s': %s", (unsigned long long)h.cycle(), label.c_str(), describe(j).c_str()));
  wait_records(1, bound(j), label);
  if (h.hbm.reads_outstanding() || h.hbm.writes_outstanding())
    h.fail(format("job '%s' completed with %zu reads and %zu writes outstanding", label.c_str(),
                  h.hbm.reads_outstanding(), h.hbm.writes_outstanding()));
  pop_expect(jobs[0]);
  check(jobs, {jobs[0].expected.pages_needed});
}

const char* status_name(uint8_t status) {
  switch (status) {
    case LHJ_STATUS_OK:
      return "OK";
    case LHJ_STATUS_BAD_BITS:
      return "BAD_BITS";
    case LHJ_STATUS_BAD_TUPLE:
      return "BAD_TUPLE";
    case LHJ_STATUS_BAD_PAGE:
      return "BAD_PAGE";
    case LHJ_STATUS_BAD_OUT_ADDR:
      return "BAD_OUT_ADDR";
    case LHJ_STATUS_BAD_META_ADDR:
      return "BAD_META_ADDR";
    case LHJ_STATUS_BAD_HASH:
      return "BAD_HASH";
    case LHJ_STATUS_BAD_RANGE:
      return "BAD_RANGE";
    case LHJ_STATUS_READ_ERROR:
      return "READ_ERROR";
    case LHJ_STATUS_WRITE_ERROR:
      return "WRITE_ERROR";
    case LHJ_STATUS_ABORTED:
      return "ABORTED";
    default:
      return "unknown";
  }
}

}  // namespace tb
