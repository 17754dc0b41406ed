// Paged build errors and interrupts

#include <algorithm>
#include <deque>
#include <functional>

#include "job_runner.h"
#include "lhj_regs.h"
#include "paged_ring.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kInputBase = 0x1400'0000'0000ull;
constexpr uint64_t kMetaBase = 0x3400'0000'0000ull;
constexpr uint64_t kSlotStride = 0x1000'0000ull;
constexpr uint64_t kPageBase = 0x5400'0000'0000ull;
constexpr unsigned kSlowLatency = 1500;
constexpr unsigned kQuietCycles = 400;
constexpr unsigned kWaitingPages = 4;
constexpr uint32_t kEventsAll = 0x3F;

// Ring mirror and request log

struct State {
  RingMirror ring;
  uint64_t next_page = kPageBase;
  unsigned next_slot = 0;
  uint16_t next_tag = 1;
  std::vector<uint64_t> aw_cycles;
  std::vector<uint64_t> ar_cycles;
  uint64_t irq_high = 0;
  uint64_t irq_low = 0;
  uint64_t irq_rise = 0;
  uint64_t late_response = 0;
};

State state;

void watch_ports(Harness& h) {
  state.aw_cycles.clear();
  state.ar_cycles.clear();
  h.monitor = [](const PortSample& s, uint64_t cycle) {
    if (s.aw_valid && s.aw_ready) state.aw_cycles.push_back(cycle);
    if (s.ar_valid && s.ar_ready) state.ar_cycles.push_back(cycle);
    ++(s.irq ? state.irq_high : state.irq_low);
    if (s.irq && !state.irq_rise) state.irq_rise = cycle;
    const bool response = (s.r_valid && s.r_ready) || (s.b_valid && s.b_ready);
    if (state.irq_rise && response && !state.late_response) state.late_response = cycle;
  };
}

lhj::RingPage new_page(unsigned code) {
  const lhj::RingPage page{state.next_page, code};
  state.next_page += 4096ull << code;
  return page;
}

// Discard the page at the head of the mirror
void discard_head(Harness& h) {
  if (state.ring.queued.empty()) throw TestFailure("test setup: discard from an empty ring mirror");
  discard_head(h, state.ring, state.ring.queued.front());
}

void expect_irq(Harness& h, bool want, const std::string& when) {
  h.step(3);
  if (h.sample().irq != want) h.fail(format("irq_o %s %s", want ? "low" : "high", when.c_str()));
}

lhj::Job make_job(Harness& h, uint32_t length, unsigned bits, unsigned page_code) {
  const unsigned slot = state.next_slot++;
  lhj::Job j;
  j.in_addr = kInputBase + slot * kSlotStride + 8 * h.rng.below(8);
  j.out_addr = 0;
  j.meta_addr = kMetaBase + slot * kSlotStride;
  j.length = length;
  j.tuple_code = LHJ_TUPLE_8;
  j.key64 = true;
  j.hash_mode = true;
  j.bits = bits;
  j.shift = 0;
  j.hash_const = h.rng.next() | 1;
  j.page_code = page_code;
  j.tag = state.next_tag++;
  lhj::fill_input(h.memory, j, h.rng.next(), lhj::StimSpec{});
  return j;
}

// One paged job from submit to check

struct Run {
  lhj::Job job;
  std::string label;
  lhj::Expected expected;
};

Run submit_job(Harness& h, const lhj::Job& j, const std::string& label) {
  Run run{j, label, lhj::run_model(j, h.memory, kPartitionBitsMax, paged_options())};
  if (run.expected.status != LHJ_STATUS_OK) throw TestFailure("test setup: the model rejects '" + label + "'");
  arm_jobs(h, {j});
  start_paged(h, j, label);
  progress(format("  %llu pages in the model", (unsigned long long)run.expected.pages_needed));
  return run;
}

[[noreturn]] void run_fail(Harness& h, const Run& run, const std::string& what) {
  h.fail(format("job '%s' (%s page code %u): %s", run.label.c_str(), describe(run.job).c_str(), run.job.page_code,
                what.c_str()));
}

// Wait for the completion, with nothing left outstanding
Completion await_completion(Harness& h, const Run& run, uint64_t bound) {
  h.set_deadline(h.cycle() + bound, format("job '%s'", run.label.c_str()));
  while (h.completions_waiting() == 0) h.step(16);
  h.clear_deadline();
  if (h.hbm.reads_outstanding() || h.hbm.writes_outstanding() || h.checker.aw_without_data())
    run_fail(h, run, format("completion posted with %zu reads and %zu writes outstanding",
                            h.hbm.reads_outstanding(), h.hbm.writes_outstanding()));
  const Completion record = h.pop_completion();
  progress(format("[%llu] done '%s': status 0x%02x count %u", (unsigned long long)h.cycle(), run.label.c_str(),
                  record.status, record.count));
  return record;
}

std::vector<uint64_t> written_bytes(Harness& h) {
  std::vector<uint64_t> written;
  for (const ByteWrite& w : h.hbm.byte_writes()) written.push_back(w.addr);
  return written;
}

void report(Harness& h, const Run& run, const lhj::PagedCheck& check) {
  if (check.ok()) return;
  for (size_t i = 0; i < check.findings.size() && i < 8; ++i)
    progress(format("  page error: %s", check.findings[i].text.c_str()));
  run_fail(h, run, check.findings[0].text);
}

// Check a completed job against the model and take its pages off the mirror
void check_clean(Harness& h, const Run& run, const Completion& record) {
  if (record.tag != run.job.tag || record.status != LHJ_STATUS_OK || record.count != run.job.length)
    run_fail(h, run, format("completion tag %u status 0x%02x count %u, expected tag %u status 0x00 count %u",
                            record.tag, record.status, record.count, run.job.tag, run.job.length));
  const unsigned count = page_count(h);
  if (state.ring.queued.size() != count + run.expected.pages_needed)
    run_fail(h, run, format("PAGE_COUNT %u with %zu pages in the ring and %llu taken in the model", count,
                            state.ring.queued.size(), (unsigned long long)run.expected.pages_needed));
  const lhj::PagedCheck check = lhj::check_paged(run.job, run.expected, h.memory, state.ring.offered, written_bytes(h));
  report(h, run, check);
  for (uint64_t i = 0; i < run.expected.pages_needed; ++i) state.ring.queued.pop_front();
  state.ring.offered.assign(state.ring.queued.begin(), state.ring.queued.end());
  progress(format("  checked '%s': %zu pages, %zu bytes written", run.label.c_str(), check.used.size(),
                  h.hbm.byte_writes().size()));
}

uint64_t job_bound(const lhj::Job& j) { return 20000 + 4ull * j.length + (64ull << j.bits); }

// Run a job with its pages pushed up front
void run_clean(Harness& h, const std::string& label) {
  h.hbm.config = HbmConfig{};
  h.hbm.timed = TimedError{};
  const lhj::Job j = make_job(h, 3000, 4, LHJ_PAGE_4K);
  const lhj::Expected expected = lhj::run_model(j, h.memory, kPartitionBitsMax, paged_options());
  for (uint64_t i = 0; i < expected.pages_needed; ++i) push_page(h, state.ring, new_page(LHJ_PAGE_4K));
  const Run run = submit_job(h, j, label);
  check_clean(h, run, await_completion(h, run, job_bound(j)));
}

void reset_state(Harness& h) {
  require_paged_build(h);
  state = State{};
  watch_ports(h);
}

// Error while the job waits for a page

void error_while_waiting(Harness& h, bool on_read, uint8_t resp) {
  const char* kind = on_read ? "read" : "write";
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.hbm.config.fixed_cycles = kSlowLatency;

  // Start a long job on a few pages
  lhj::Job j = make_job(h, 40000, 5, LHJ_PAGE_4K);
  j.irq = true;
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);
  state.irq_rise = state.late_response = 0;
  for (unsigned i = 0; i < kWaitingPages; ++i) push_page(h, state.ring, new_page(LHJ_PAGE_4K));
  std::vector<lhj::RingPage> given(state.ring.queued.begin(), state.ring.queued.end());
  const Run run = submit_job(h, j, format("%s error while waiting for a page", kind));
  if (run.expected.pages_needed <= kWaitingPages) throw TestFailure("test setup: the job fits in the pages given");

  // Wait for the stall
  h.set_deadline(h.cycle() + 20 * kSlowLatency, format("job '%s' to wait for a page", run.label.c_str()));
  uint32_t status = 0;
  while (true) {
    h.step(32);
    const uint64_t last_aw = state.aw_cycles.empty() ? h.cycle() : state.aw_cycles.back();
    if (h.cycle() < last_aw + kQuietCycles) continue;
    if (h.completions_waiting() != 0) run_fail(h, run, "job completed with too few pages");
    status = h.read_reg(LHJ_REG_STATUS);
    if (page_count(h) == 0 && (status & LHJ_STATUS_BUSY)) break;
  }
  h.clear_deadline();
  const size_t reads = h.hbm.reads_outstanding(), writes = h.hbm.writes_outstanding();
  progress(format("[%llu] waiting: STATUS %s, PAGE_COUNT 0, last AW at %llu, %zu reads and %zu writes outstanding",
                  (unsigned long long)h.cycle(), hex(status).c_str(), (unsigned long long)state.aw_cycles.back(),
                  reads, writes));
  if ((on_read ? reads : writes) == 0)
    throw TestFailure(format("test setup: no %s outstanding while the job waits", kind));

  // Answer the next response of the channel with an error
  const size_t aw_before = state.aw_cycles.size();
  h.checker.watch_abort = true;
  h.hbm.timed = TimedError{};
  h.hbm.timed.armed = true;
  h.hbm.timed.from_cycle = h.cycle() + 1;
  h.hbm.timed.on_read = on_read;
  h.hbm.timed.on_write = !on_read;
  h.hbm.timed.resp = resp;
  const Completion record = await_completion(h, run, 4 * kSlowLatency + 4000);
  h.checker.watch_abort = false;
  if (!h.hbm.timed.fired || !h.checker.error_seen || h.checker.read_error_first != on_read)
    throw TestFailure(format("test setup: the %s error response was never sent", kind));
  progress(format("  error response at cycle %llu, %zu AW handshakes after it", (unsigned long long)h.hbm.timed.fired_cycle,
                  state.aw_cycles.size() - aw_before));

  // Check the abort took no page and issued no waiting write
  const uint8_t want = on_read ? LHJ_STATUS_READ_ERROR : LHJ_STATUS_WRITE_ERROR;
  if (record.tag != j.tag || record.status != want || record.count != 0)
    run_fail(h, run, format("completion tag %u status 0x%02x count %u, expected tag %u status 0x%02x count 0",
                            record.tag, record.status, record.count, j.tag, want));
  if (state.late_response)
    run_fail(h, run, format("R or B handshake at cycle %llu after irq_o rose at cycle %llu for the completion",
                            (unsigned long long)state.late_response, (unsigned long long)state.irq_rise));
  expect_reg(h, LHJ_REG_EVENTS, kEventsAll, LHJ_EVENT_COMPLETION | LHJ_EVENT_JOB_ERROR, "EVENTS after the abort");
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, 0, "PAGE_COUNT after the abort");
  expect_reg(h, LHJ_REG_PAGE_HEAD_LO, ~0u, 0, "PAGE_HEAD_LO after the abort");
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, 0, "STATUS after the abort");
  report(h, run, lhj::check_paged_bounds(j, given, given.size(), written_bytes(h)));
  state.ring.queued.clear();
  state.ring.offered.clear();
  h.hbm.timed = TimedError{};

  // Run a clean job on new pages
  run_clean(h, format("clean job after the %s error", kind));
}

void test_paged_error_waiting(Harness& h) {
  reset_state(h);
  error_while_waiting(h, true, kRespSlverr);
  error_while_waiting(h, false, kRespDecerr);
}

// Interrupt sources of the page ring

void check_source(Harness& h, uint32_t bit, const char* name) {
  expect_reg(h, LHJ_REG_EVENTS, kEventsAll, bit, format("EVENTS with %s", name));
  h.write_reg(LHJ_REG_IRQ_ENABLE, kEventsAll & ~bit);
  expect_irq(h, false, format("with %s masked", name));
  h.write_reg(LHJ_REG_IRQ_ENABLE, bit);
  expect_irq(h, true, format("with %s enabled", name));
  progress(format("[%llu] %s masked and enabled", (unsigned long long)h.cycle(), name));
}

// Clear a level event while its condition holds, and irq_o stays high
void clear_held(Harness& h, uint32_t bit, const char* name) {
  state.irq_low = 0;
  h.write_reg(LHJ_REG_EVENTS, bit);
  expect_reg(h, LHJ_REG_EVENTS, bit, bit, format("%s right after a clear with its condition held", name));
  h.step(3);
  if (state.irq_low) h.fail(format("irq_o low for %llu cycles while %s was held", (unsigned long long)state.irq_low, name));
}

void clear_gone(Harness& h, uint32_t bit, const char* name) {
  h.write_reg(LHJ_REG_EVENTS, bit);
  expect_reg(h, LHJ_REG_EVENTS, kEventsAll, 0, format("EVENTS after clearing %s", name));
  expect_irq(h, false, format("after %s cleared", name));
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  progress(format("[%llu] %s cleared", (unsigned long long)h.cycle(), name));
}

void test_paged_irq_sources(Harness& h) {
  reset_state(h);
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  expect_reg(h, LHJ_REG_EVENTS, kEventsAll, 0, "EVENTS at the start");
  expect_irq(h, false, "at the start");

  // Bit 3 below the threshold
  const char* low = "EVENTS bit 3";
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 2);
  check_source(h, LHJ_EVENT_PAGE_LOW, low);
  clear_held(h, LHJ_EVENT_PAGE_LOW, low);
  push_page(h, state.ring, new_page(LHJ_PAGE_4K));
  clear_held(h, LHJ_EVENT_PAGE_LOW, low);
  push_page(h, state.ring, new_page(LHJ_PAGE_4K));
  clear_gone(h, LHJ_EVENT_PAGE_LOW, low);

  // Lower the threshold before emptying the ring
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 0);
  while (!state.ring.queued.empty()) discard_head(h);
  expect_reg(h, LHJ_REG_EVENTS, kEventsAll, 0, "EVENTS after emptying the ring at threshold 0");

  // Bit 4 on a push into a full ring
  const char* overflow = "EVENTS bit 4";
  for (unsigned i = 0; i < lhj::kPageRingDepth; ++i) push_page(h, state.ring, new_page(LHJ_PAGE_4K));
  expect_reg(h, LHJ_REG_EVENTS, kEventsAll, 0, "EVENTS with the ring full");
  write_push(h, state.ring, new_page(LHJ_PAGE_4K));
  expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, lhj::kPageRingDepth, "PAGE_COUNT after the dropped push");
  check_source(h, LHJ_EVENT_PAGE_OVERFLOW, overflow);
  clear_gone(h, LHJ_EVENT_PAGE_OVERFLOW, overflow);
  while (!state.ring.queued.empty()) discard_head(h);
  state.ring.offered.clear();

  // Bit 5 with a 4K page ahead of an 8K job
  const char* mismatch = "EVENTS bit 5";
  push_page(h, state.ring, new_page(LHJ_PAGE_4K));
  const lhj::Job j = make_job(h, 2000, 3, LHJ_PAGE_8K);
  const Run run = submit_job(h, j, "job behind a 4K page");
  h.set_deadline(h.cycle() + 5000, "EVENTS bit 5 after the submit");
  while (!(h.read_reg(LHJ_REG_EVENTS) & LHJ_EVENT_PAGE_MISMATCH)) h.step(16);
  h.clear_deadline();
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT,
             "STATUS with the job behind a 4K page");
  check_source(h, LHJ_EVENT_PAGE_MISMATCH, mismatch);
  clear_held(h, LHJ_EVENT_PAGE_MISMATCH, mismatch);
  clear_held(h, LHJ_EVENT_PAGE_MISMATCH, mismatch);

  // Discard the 4K page and clear with an empty ring
  discard_head(h);
  state.ring.offered.clear();
  h.step(8);
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_PAGE_WAIT, 0, "STATUS bit 1 with the ring empty");
  clear_gone(h, LHJ_EVENT_PAGE_MISMATCH, mismatch);

  // Feed the job and check it
  for (uint64_t i = 0; i < run.expected.pages_needed; ++i) push_page(h, state.ring, new_page(LHJ_PAGE_8K));
  check_clean(h, run, await_completion(h, run, job_bound(j)));
  expect_reg(h, LHJ_REG_EVENTS, kEventsAll, 0, "EVENTS after the job");
  run_clean(h, "clean job after the interrupt checks");
}

}  // namespace

static RegisterTests paged_error_registration{
    {"paged_error_waiting", "paged build: read and write errors while a write waits for a page",
     test_paged_error_waiting},
    {"paged_irq_sources", "paged build: EVENTS bits 3 to 5 masked, enabled and cleared, irq_o", test_paged_irq_sources},
};

}  // namespace tb
