// Paged build tests

#include <algorithm>
#include <deque>
#include <functional>
#include <unordered_map>
#include <unordered_set>

#include "job_runner.h"
#include "lhj_regs.h"
#include "paged_ring.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kInputBase = 0x1000'0000'0000ull;
constexpr uint64_t kMetaBase = 0x3000'0000'0000ull;
constexpr uint64_t kSlotStride = 0x1000'0000ull;
constexpr uint64_t kHighPages = 0x5123'0000'0000ull;
constexpr uint64_t kLowPages = 0x8000'0000ull;
constexpr uint64_t kAddressLimit = 1ull << 48;
constexpr unsigned kResumeCycles = 32;
constexpr double kZipfRateTarget = 2.0;
constexpr uint32_t kEventsPaged = LHJ_EVENT_PAGE_LOW | LHJ_EVENT_PAGE_OVERFLOW | LHJ_EVENT_PAGE_MISMATCH;

// Test state

struct AwEvent {
  uint64_t cycle;
  uint64_t addr;
};

struct PagedState {
  unsigned next_slot = 0;
  uint16_t next_tag = 1;
  uint64_t high_cursor = kHighPages;
  uint64_t low_cursor = kLowPages;
  RingMirror ring;
  std::vector<AwEvent> aw_log;
  size_t bytes_mark = 0;
};

PagedState state;

void watch_aw(Harness& h) {
  state.aw_log.clear();
  h.monitor = [](const PortSample& s, uint64_t cycle) {
    if (s.aw_valid && s.aw_ready) state.aw_log.push_back({cycle, s.aw_addr});
  };
}

// Pages from two regions, so that PAGE_PUSH_HI changes between pushes
lhj::RingPage new_page(Harness& h, unsigned code) {
  uint64_t& cursor = h.rng.below(2) ? state.high_cursor : state.low_cursor;
  const uint64_t addr = cursor + 4096 * h.rng.below(4);
  cursor = addr + (4096ull << code);
  return {addr, code};
}

std::vector<lhj::RingPage> new_pages(Harness& h, unsigned code, uint64_t count) {
  std::vector<lhj::RingPage> pages;
  for (uint64_t i = 0; i < count; ++i) pages.push_back(new_page(h, code));
  return pages;
}

lhj::Job make_paged_job(Harness& h, uint32_t length, unsigned code, bool key64, bool hash, unsigned bits,
                        unsigned shift, unsigned page_code) {
  const unsigned slot = state.next_slot++ % 4096;
  lhj::Job j;
  j.in_addr = kInputBase + slot * kSlotStride + h.rng.below(64);
  j.out_addr = 0;
  j.meta_addr = kMetaBase + slot * kSlotStride + 64 * h.rng.below(64);
  j.length = length;
  j.tuple_code = code;
  j.key64 = key64;
  j.hash_mode = hash;
  j.bits = bits;
  j.shift = shift;
  j.hash_const = h.rng.next() | 1;
  j.page_code = page_code;
  j.tag = state.next_tag++;
  return j;
}

void fill(Harness& h, const lhj::Job& j, const lhj::StimSpec& spec = lhj::StimSpec{}) {
  lhj::fill_input(h.memory, j, h.rng.next(), spec);
}

// Write radix keys that land in the given partitions
void write_partitions(Harness& h, const lhj::Job& j, const std::vector<unsigned>& parts) {
  const unsigned size = j.tuple_bytes();
  const uint64_t mask = ((1ull << j.bits) - 1) << j.shift;
  for (uint32_t i = 0; i < parts.size(); ++i) {
    const uint64_t key = (h.rng.next() & ~mask) | (uint64_t(parts[i]) << j.shift);
    const uint64_t addr = j.in_addr + uint64_t(i) * size;
    for (unsigned b = 0; b < size; ++b) h.memory.write(addr + b, b < 8 ? uint8_t(key >> (8 * b)) : uint8_t(h.rng.next()));
  }
}

uint64_t push_page_timed(Harness& h, const lhj::RingPage& page) {
  set_push_high(h, state.ring, page);
  const uint64_t cycle = timed_write(h, LHJ_REG_PAGE_PUSH_LO, LHJ_PAGE_PUSH_LO(page.addr, page.size_code));
  state.ring.queued.push_back(page);
  state.ring.offered.push_back(page);
  return cycle;
}

// Read the head page, check it is the one expected and discard it with a timed write
uint64_t discard_head_timed(Harness& h, const lhj::RingPage& want) {
  const lhj::RingPage head = read_head(h);
  if (!(head == want))
    h.fail(format("PAGE_HEAD reads %s, expected %s", page_text(head).c_str(), page_text(want).c_str()));
  const uint64_t cycle = timed_write(h, LHJ_REG_PAGE_DISCARD, 1);
  forget_page(state.ring, want);
  return cycle;
}

// Step until a condition holds, failing after limit cycles
void wait_until(Harness& h, const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t end = h.cycle() + limit;
  while (!done()) {
    if (h.cycle() > end) h.fail(format("%s did not happen within %llu cycles", what.c_str(), (unsigned long long)limit));
    h.step(8);
  }
}

// Wait until the job has issued no AW for quiet cycles, with its writes answered
void wait_stalled(Harness& h, unsigned quiet, uint64_t limit) {
  const uint64_t start = h.cycle();
  const uint64_t end = start + limit;
  while (true) {
    h.step(32);
    const uint64_t last = std::max(start, state.aw_log.empty() ? 0 : state.aw_log.back().cycle);
    if (h.cycle() > last + quiet && h.hbm.writes_outstanding() == 0 && h.checker.writes_in_flight() == 0) break;
    if (h.completions_waiting() != 0) h.fail("job completed while the test expected it to wait for a page");
    if (h.cycle() > end) h.fail("job never stopped writing");
  }
}

// First AW handshake at or after cycle into the page, past its header line
uint64_t first_aw_into(const lhj::RingPage& page, uint64_t from, uint64_t page_bytes) {
  for (const AwEvent& event : state.aw_log)
    if (event.cycle >= from && event.addr >= page.addr + 64 && event.addr < page.addr + page_bytes) return event.cycle;
  return 0;
}

uint64_t measure_resume(Harness& h, const lhj::RingPage& page, uint64_t page_bytes, uint64_t handshake,
                        const char* what) {
  uint64_t aw = 0;
  wait_until(h, [&] { return (aw = first_aw_into(page, handshake, page_bytes)) != 0; }, 5000,
             format("a write into %s after %s", page_text(page).c_str(), what));
  uint64_t first_any = 0;
  for (const AwEvent& event : state.aw_log)
    if (event.cycle >= handshake) {
      first_any = event.cycle;
      break;
    }
  const uint64_t delay = aw - handshake;
  progress(format("[%llu] %s handshake at %llu, first AW %llu cycles later, first AW into %s %llu cycles later",
                  (unsigned long long)h.cycle(), what, (unsigned long long)handshake,
                  (unsigned long long)(first_any - handshake), page_text(page).c_str(), (unsigned long long)delay));
  if (delay > kResumeCycles)
    h.fail(format("waiting write into %s issued %llu cycles after the %s handshake at cycle %llu, limit %u",
                  page_text(page).c_str(), (unsigned long long)delay, what, (unsigned long long)handshake,
                  kResumeCycles));
  return delay;
}

// Paged jobs

struct PagedCase {
  lhj::Job job;
  std::string label;
  lhj::Expected expected;
  uint8_t expect_status = 0;
  uint32_t expect_count = 0;
  bool error_injected = false;
  std::vector<AddressRange> guards;
  std::vector<lhj::RingPage> used;
  uint64_t pages_taken = 0;
  uint64_t done_cycle = 0;
  size_t bytes_begin = 0, bytes_end = 0;
};

[[noreturn]] void job_fail(const PagedCase& c, const std::string& what, uint64_t cycle) {
  throw TestFailure(format("job '%s' (%s): %s at cycle %llu", c.label.c_str(), describe_paged(c.job).c_str(),
                           what.c_str(), (unsigned long long)cycle));
}

PagedCase prepare_paged(Harness& h, const lhj::Job& j, const std::string& label) {
  PagedCase c;
  c.job = j;
  c.label = label;
  c.expected = lhj::run_model(j, h.memory, kPartitionBitsMax, paged_options());
  c.expect_status = c.expected.status;
  c.expect_count = c.expected.count;

  // Partition every tuple apart from the model
  if (c.expect_status == 0) {
    std::vector<uint8_t> tuple(j.tuple_bytes());
    for (uint32_t i = 0; i < j.length; ++i) {
      h.memory.read_block(j.in_addr + uint64_t(i) * tuple.size(), tuple.data(), tuple.size());
      if (partition_of(j, tuple.data()) != c.expected.partition_of_tuple[i])
        job_fail(c, format("model gives tuple %u partition %u, testbench %u", i, c.expected.partition_of_tuple[i],
                           partition_of(j, tuple.data())), h.cycle());
    }
  }
  return c;
}

// Pages feed while jobs run, keeping the ring at most level pages full
struct Feed {
  std::deque<lhj::RingPage> supply;
  unsigned level = lhj::kPageRingDepth;
  unsigned poll_interval = 16;
  unsigned slowdown = 1;
  bool check_overflow_event = true;
  unsigned lowest = lhj::kPageRingDepth;
  uint64_t empty_polls = 0;
};

void feed_ring(Harness& h, Feed& feed) {
  if (feed.supply.empty()) return;
  unsigned count = page_count(h);
  feed.lowest = std::min(feed.lowest, count);
  feed.empty_polls += count == 0;
  while (count < feed.level && !feed.supply.empty()) {
    push_page(h, state.ring, feed.supply.front());
    feed.supply.pop_front();
    ++count;
  }
}

std::vector<std::pair<uint64_t, unsigned>> single_pass(const lhj::Job& j) {
  std::vector<std::pair<uint64_t, unsigned>> bursts;
  if (j.length == 0) return bursts;
  const uint64_t end = (j.in_addr + uint64_t(j.length) * j.tuple_bytes() + kBeatBytes - 1) & ~uint64_t(kBeatBytes - 1);
  for (uint64_t addr = j.in_addr & ~uint64_t(kBeatBytes - 1); addr < end;) {
    const uint64_t stop = std::min(end, (addr | 511) + 1);
    bursts.push_back({addr, unsigned((stop - addr) / kBeatBytes - 1)});
    addr = stop;
  }
  return bursts;
}

void check_reads(Harness& h, const PagedCase& c) {
  const auto pass = single_pass(c.job);
  const uint64_t begin = c.job.in_addr & ~uint64_t(kBeatBytes - 1);
  const uint64_t end = c.job.in_addr + c.job.in_bytes();
  std::vector<ReadRecord> reads;
  for (const ReadRecord& r : h.hbm.reads())
    if (r.addr >= begin && r.addr < std::max(end, begin + 1)) reads.push_back(r);
  if (reads.size() != pass.size())
    job_fail(c, format("%zu read bursts, expected one pass of %zu", reads.size(), pass.size()),
             reads.empty() ? h.cycle() : reads.back().cycle);
  for (size_t i = 0; i < reads.size(); ++i)
    if (reads[i].addr != pass[i].first || reads[i].len != pass[i].second)
      job_fail(c, format("read burst %zu is ARADDR %s ARLEN %u, expected %s ARLEN %u", i, hex(reads[i].addr).c_str(),
                         reads[i].len, hex(pass[i].first).c_str(), pass[i].second), reads[i].cycle);
}

// Report the findings ordered by the AW cycle of the burst that wrote them
[[noreturn]] void report_findings(Harness& h, const PagedCase& c, const lhj::PagedCheck& check) {
  const auto& bytes = h.hbm.byte_writes();
  const auto& bursts = h.hbm.writes();
  std::unordered_map<uint64_t, uint32_t> first_burst;
  for (size_t i = c.bytes_begin; i < c.bytes_end; ++i) first_burst.emplace(bytes[i].addr, bytes[i].burst);
  struct Located {
    uint64_t cycle;
    std::string text;
  };
  std::vector<Located> located;
  for (const lhj::PagedFinding& finding : check.findings) {
    auto it = first_burst.find(finding.addr);
    if (it == first_burst.end()) {
      located.push_back({h.cycle(), finding.text});
      continue;
    }
    const WriteRecord& r = bursts[it->second];
    located.push_back({r.aw_cycle, format("%s, written by burst AWADDR %s AWID %u AWLEN %u", finding.text.c_str(),
                                          hex(r.addr).c_str(), r.id, r.len)});
  }
  std::stable_sort(located.begin(), located.end(), [](const Located& a, const Located& b) { return a.cycle < b.cycle; });
  for (size_t i = 0; i < located.size() && i < 8; ++i)
    progress(format("  page error: %s (cycle %llu)", located[i].text.c_str(), (unsigned long long)located[i].cycle));
  progress(format("  %zu page errors in all", check.findings.size()));
  job_fail(c, located[0].text, located[0].cycle);
}

// Each header line must be one 2-beat burst with every strobe set
void check_header_bursts(Harness& h, const PagedCase& c) {
  std::unordered_map<uint64_t, std::vector<uint32_t>> lines;
  for (const lhj::RingPage& page : c.used) lines[page.addr];
  for (size_t i = c.bytes_begin; i < c.bytes_end; ++i) {
    const ByteWrite& w = h.hbm.byte_writes()[i];
    auto it = lines.find(w.addr & ~uint64_t(63));
    if (it != lines.end()) it->second.push_back(w.burst);
  }
  for (const auto& [line, writers] : lines) {
    const WriteRecord* first = writers.empty() ? nullptr : &h.hbm.writes()[writers.front()];
    const bool one_burst =
        writers.size() == 64 && std::all_of(writers.begin(), writers.end(), [&](uint32_t b) { return b == writers[0]; });
    if (!one_burst || first->len != 1 || first->addr != line)
      job_fail(c, format("header line %s written by %zu strobed bytes, not one full 64-byte burst", hex(line).c_str(),
                         writers.size()),
               first ? first->aw_cycle : h.cycle());
  }
}

// Take the job's pages out of the ring mirror and compare it with the ring
void check_ring_after(Harness& h, PagedCase& c) {
  auto& queued = state.ring.queued;
  const unsigned count = page_count(h);
  if (count > queued.size())
    job_fail(c, format("PAGE_COUNT %u with %zu pages pushed and not taken", count, queued.size()), h.cycle());
  c.pages_taken = queued.size() - count;
  if (!c.error_injected && c.pages_taken != c.expected.pages_needed)
    job_fail(c, format("job took %llu pages, model %llu", (unsigned long long)c.pages_taken,
                       (unsigned long long)c.expected.pages_needed), h.cycle());
  for (uint64_t i = 0; i < c.pages_taken; ++i) {
    if (queued.front().size_code != c.job.page_code)
      job_fail(c, format("job took pages past %s, a page of another size that was never discarded",
                         page_text(queued.front()).c_str()), h.cycle());
    queued.pop_front();
  }
  const lhj::RingPage head = read_head(h);
  const lhj::RingPage want = queued.empty() ? lhj::RingPage{} : queued.front();
  if (!(head == want))
    job_fail(c, format("PAGE_HEAD reads %s after the job, expected %s", page_text(head).c_str(),
                       queued.empty() ? "zero" : page_text(want).c_str()), h.cycle());
}

void check_paged_job(Harness& h, PagedCase& c) {
  std::vector<uint64_t> written;
  written.reserve(c.bytes_end - c.bytes_begin);
  for (size_t i = c.bytes_begin; i < c.bytes_end; ++i) written.push_back(h.hbm.byte_writes()[i].addr);

  // Check guards first, then the chains or the bounds of an abort
  for (const AddressRange& guard : c.guards)
    for (uint64_t addr : written)
      if (guard.contains(addr)) job_fail(c, format("guard byte %s written", hex(addr).c_str()), h.cycle());
  const std::vector<lhj::RingPage>& offered = state.ring.offered;
  lhj::PagedCheck check = c.error_injected ? lhj::check_paged_bounds(c.job, offered, c.pages_taken, written)
                                           : lhj::check_paged(c.job, c.expected, h.memory, offered, written);
  if (!check.ok()) report_findings(h, c, check);
  c.used = check.used;
  if (c.expect_status == 0 && !c.error_injected) {
    check_header_bursts(h, c);
    check_reads(h, c);
  }
  progress(format("  checked '%s': %zu pages, %zu bytes written", c.label.c_str(), c.used.size(), written.size()));
}

// Fail a job that has stopped with no page to wait for
void check_progress(Harness& h, const PagedCase& c) {
  const uint64_t last_aw = state.aw_log.empty() ? 0 : state.aw_log.back().cycle;
  const uint64_t last_ar = h.hbm.reads().empty() ? 0 : h.hbm.reads().back().cycle;
  if (h.cycle() < std::max(last_aw, last_ar) + 5000 || h.hbm.reads_outstanding() || h.hbm.writes_outstanding()) return;
  const unsigned count = page_count(h);
  const uint32_t status = h.read_reg(LHJ_REG_STATUS);
  const lhj::RingPage head = read_head(h);
  job_fail(c, format("no request for 5000 cycles with nothing outstanding: STATUS %s, PAGE_COUNT %u, head %s, "
                     "%llu pages taken of %llu in the model, last AW %llu, last AR %llu",
                     hex(status).c_str(), count, page_text(head).c_str(),
                     (unsigned long long)(state.ring.queued.size() - count),
                     (unsigned long long)c.expected.pages_needed, (unsigned long long)last_aw,
                     (unsigned long long)last_ar), h.cycle());
}

uint64_t job_bound(const PagedCase& c) {
  const lhj::Job& j = c.job;
  if (c.expect_status != 0 && !c.error_injected) return 2000;
  return 6000 + 2ull * j.length + 8 * input_beats(j) + uint64_t(j.length) * j.tuple_bytes() / 8 + (64ull << j.bits) +
         200 * c.expected.pages_needed;
}

void start_batch(Harness& h, std::vector<PagedCase>& batch) {
  std::vector<lhj::Job> jobs;
  for (const PagedCase& c : batch) jobs.push_back(c.job);
  arm_jobs(h, jobs);
  state.bytes_mark = 0;
  for (const PagedCase& c : batch) start_paged(h, c.job, c.label);
}

// Take completions in order, feeding pages, and check each job as it completes.
// after(i) runs once job i is checked, before the next completion is awaited.
// The logs are kept over the batch, because the next job may read before the
// check ends. Its writes cannot start, because each needs a page and a job
// that is not the last leaves the ring empty.
void finish_batch(Harness& h, std::vector<PagedCase>& batch, Feed& feed,
                  const std::function<void(size_t)>& after = nullptr) {
  bool all_rejected = true;
  for (size_t next = 0; next < batch.size(); ++next) {
    PagedCase& c = batch[next];
    all_rejected &= c.expect_status != 0 && !c.error_injected;
    h.set_deadline(h.cycle() + job_bound(c) * feed.slowdown + 4 * feed.supply.size() + 2000,
                   format("job '%s'", c.label.c_str()));
    while (true) {
      feed_ring(h, feed);
      h.step(feed.poll_interval);
      const unsigned waiting = h.completions_waiting();
      if (waiting > batch.size() - next)
        h.fail(format("CPL_COUNT %u with %zu jobs outstanding", waiting, batch.size() - next));
      if (waiting > 0) break;
      if (feed.supply.empty()) check_progress(h, c);
    }
    if (next + 1 == batch.size() && (h.hbm.reads_outstanding() || h.hbm.writes_outstanding() ||
                                     h.checker.aw_without_data() || h.checker.w_without_address()))
      job_fail(c, format("completion posted with %zu reads and %zu writes outstanding", h.hbm.reads_outstanding(),
                         h.hbm.writes_outstanding()), h.cycle());
    const Completion record = h.pop_completion();
    c.done_cycle = h.cycle();
    h.clear_deadline();
    if (record.tag != c.job.tag || record.status != c.expect_status || record.count != c.expect_count)
      job_fail(c, format("completion tag %u status 0x%02x count %u, expected tag %u status 0x%02x count %u", record.tag,
                         record.status, record.count, c.job.tag, c.expect_status, c.expect_count), h.cycle());
    progress(format("[%llu] done '%s': status 0x%02x count %u", (unsigned long long)c.done_cycle, c.label.c_str(),
                    record.status, record.count));

    c.bytes_begin = state.bytes_mark;
    c.bytes_end = state.bytes_mark = h.hbm.byte_writes().size();
    check_ring_after(h, c);
    if (next + 1 < batch.size() && !state.ring.queued.empty())
      throw TestFailure("test setup: a job that is not the last of its batch must leave the ring empty");
    check_paged_job(h, c);
    state.ring.offered.assign(state.ring.queued.begin(), state.ring.queued.end());
    if (after) after(next);
  }

  if (all_rejected && (h.checker.request_valid_cycles || !h.hbm.reads().empty() || !h.hbm.writes().empty()))
    h.fail("rejected descriptor made memory requests");
  if (feed.check_overflow_event && (h.read_reg(LHJ_REG_EVENTS) & LHJ_EVENT_PAGE_OVERFLOW))
    h.fail("EVENTS bit 4 set although the testbench never pushed into a full ring");
}

// Discard pages left by earlier jobs when the next job has another page size
void drop_leftovers(Harness& h, unsigned page_code) {
  auto& queued = state.ring.queued;
  if (queued.empty() || queued.front().size_code == page_code) return;
  progress(format("[%llu] discarding %zu leftover pages of %uK", (unsigned long long)h.cycle(), queued.size(),
                  4u << queued.front().size_code));
  while (!queued.empty()) discard_head(h, state.ring, queued.front());
  state.ring.offered.clear();
}

// Run one job with its pages pushed as the ring has room
PagedCase run_case(Harness& h, PagedCase c, Feed feed = Feed{}, unsigned extra_pages = 0) {
  drop_leftovers(h, c.job.page_code);
  std::vector<PagedCase> batch{c};
  const uint64_t pages = c.expect_status == 0 ? c.expected.pages_needed + extra_pages : extra_pages;
  for (const auto& page : new_pages(h, c.job.page_code, pages)) feed.supply.push_back(page);
  start_batch(h, batch);
  finish_batch(h, batch, feed);
  return batch[0];
}

PagedCase run_paged(Harness& h, const lhj::Job& j, const std::string& label, Feed feed = Feed{},
                    unsigned extra_pages = 0) {
  return run_case(h, prepare_paged(h, j, label), feed, extra_pages);
}

void reset_state(Harness& h) {
  require_paged_build(h);
  state.ring = RingMirror{};
  watch_aw(h);
}

HbmConfig busy_config() {
  HbmConfig config;
  config.backpressure = true;
  config.gaps = true;
  config.interleave_reads = true;
  return config;
}

// Key spread that gives multi-page, single-page and empty partitions
lhj::StimSpec skewed(const lhj::Job& j) {
  lhj::StimSpec spec;
  spec.dist = lhj::KeyDist::Zipf;
  spec.zipf_s = 2.0;
  spec.zipf_n = j.hash_mode ? 1024 : 1u << j.bits;
  spec.shift_ranks = !j.hash_mode;
  return spec;
}

unsigned radix_shift(Harness& h, bool key64, unsigned bits) {
  return unsigned(h.rng.below((key64 ? 64 : 32) - bits + 1));
}

// Tests

void test_paged_regs(Harness& h) {
  reset_state(h);
  expect_reg(h, LHJ_REG_PAGE_COUNT, ~0u, 0, "PAGE_COUNT after reset");
  expect_reg(h, LHJ_REG_PAGE_THRESHOLD, ~0u, 0, "PAGE_THRESHOLD after reset");
  expect_reg(h, LHJ_REG_PAGE_PUSH_HI, ~0u, 0, "PAGE_PUSH_HI after reset");
  expect_reg(h, LHJ_REG_PAGE_HEAD_LO, ~0u, 0, "PAGE_HEAD_LO with the ring empty");
  expect_reg(h, LHJ_REG_PAGE_HEAD_HI, ~0u, 0, "PAGE_HEAD_HI with the ring empty");
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_PAGE_WAIT, 0, "STATUS bit 1 after reset");
  expect_reg(h, LHJ_REG_EVENTS, kEventsPaged, 0, "EVENTS bits 3 to 5 after reset");

  // Check field widths
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 0xFFFFFFFF);
  expect_reg(h, LHJ_REG_PAGE_THRESHOLD, LHJ_PAGE_THRESHOLD_MASK, 0x1FF, "PAGE_THRESHOLD [8:0]");
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 0x0000A5A5, 0x1);
  expect_reg(h, LHJ_REG_PAGE_THRESHOLD, LHJ_PAGE_THRESHOLD_MASK, 0x1A5, "PAGE_THRESHOLD after a byte write");
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 0);
  h.write_reg(LHJ_REG_EVENTS, kEventsPaged);
  h.write_reg(LHJ_REG_PAGE_PUSH_HI, 0xFFFFBEEF);
  expect_reg(h, LHJ_REG_PAGE_PUSH_HI, 0xFFFF, 0xBEEF, "PAGE_PUSH_HI [15:0]");
  state.ring.push_high = 0xBEEF;

  // Push pages with the unused low bits set
  std::vector<lhj::RingPage> pushed;
  for (unsigned i = 0; i < 6; ++i) {
    const lhj::RingPage page = new_page(h, i % 5);
    set_push_high(h, state.ring, page);
    h.write_reg(LHJ_REG_PAGE_PUSH_LO, LHJ_PAGE_PUSH_LO(page.addr, page.size_code) | (uint32_t(h.rng.next()) & 0xFF8u));
    state.ring.queued.push_back(page);
    pushed.push_back(page);
    expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, i + 1, "PAGE_COUNT after a push");
    const lhj::RingPage head = read_head(h);
    if (!(head == pushed[0])) h.fail(format("PAGE_HEAD reads %s, first push %s", page_text(head).c_str(),
                                            page_text(pushed[0]).c_str()));
  }
  expect_reg(h, LHJ_REG_PAGE_PUSH_HI, 0xFFFF, state.ring.push_high, "PAGE_PUSH_HI kept over pushes");

  // Read-only registers ignore writes
  h.write_reg(LHJ_REG_PAGE_COUNT, 0x55);
  h.write_reg(LHJ_REG_PAGE_HEAD_LO, 0x12345001);
  h.write_reg(LHJ_REG_PAGE_HEAD_HI, 0x1234);
  expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, 6, "PAGE_COUNT after a write");

  // Discard in order, then once more on the empty ring
  for (const auto& page : pushed) discard_head(h, state.ring, page);
  expect_reg(h, LHJ_REG_PAGE_COUNT, ~0u, 0, "PAGE_COUNT after discarding every page");
  expect_reg(h, LHJ_REG_PAGE_HEAD_LO, ~0u, 0, "PAGE_HEAD_LO after discarding every page");
  h.write_reg(LHJ_REG_PAGE_DISCARD, 1);
  expect_reg(h, LHJ_REG_PAGE_COUNT, ~0u, 0, "PAGE_COUNT after a discard on the empty ring");
  const lhj::RingPage late = new_page(h, 3);
  push_page(h, state.ring, late);
  discard_head(h, state.ring, late);
  expect_reg(h, LHJ_REG_EVENTS, kEventsPaged, 0, "EVENTS bits 3 to 5 after pushes and discards");
  progress(format("[%llu] page registers checked", (unsigned long long)h.cycle()));

  // Run a small job to show the ring in use
  lhj::Job j = make_paged_job(h, 700, LHJ_TUPLE_16, true, false, 3, 0, LHJ_PAGE_4K);
  fill(h, j);
  run_paged(h, j, "small job after register checks", Feed{}, 2);
}

// Use case 4: page chains for every page size and tuple size
void test_paged_chains(Harness& h) {
  reset_state(h);
  for (unsigned page = LHJ_PAGE_4K; page <= LHJ_PAGE_64K; ++page)
    for (unsigned code = LHJ_TUPLE_8; code <= LHJ_TUPLE_64; ++code) {
      const bool key64 = h.rng.below(2) != 0;
      const bool hash = h.rng.below(2) != 0;
      const unsigned bits = 1 + unsigned(h.rng.below(kPartitionBitsMax));
      const unsigned shift = hash ? unsigned(h.rng.below(64 - bits + 1)) : radix_shift(h, key64, bits);
      lhj::Job j = make_paged_job(h, 0, code, key64, hash, bits, shift, page);
      j.length = 3 * j.page_tuples() + uint32_t(h.rng.below(j.page_tuples()));
      fill(h, j, skewed(j));
      run_paged(h, j, format("%uK pages, %uB key%u %s %u bits", 4u << page, j.tuple_bytes(),
                                 key64 ? 64u : 32u, hash ? "hash" : "radix", bits),
                Feed{}, unsigned(h.rng.below(3)));
    }
}

// Ring empties mid-job and is refilled a page at a time
void test_paged_refill(Harness& h) {
  reset_state(h);
  h.hbm.config = HbmConfig{};
  for (unsigned page : {LHJ_PAGE_4K, LHJ_PAGE_16K}) {
    const unsigned bits = page == LHJ_PAGE_4K ? 4 : 2;
    lhj::Job j = make_paged_job(h, 0, LHJ_TUPLE_8, true, false, bits, 8, page);
    j.length = (j.partitions() * j.page_tuples() * 7) / 2;
    fill(h, j);
    std::vector<PagedCase> batch{prepare_paged(h, j, format("refill with %uK pages", 4u << page))};
    const uint64_t needed = batch[0].expected.pages_needed;
    std::vector<lhj::RingPage> pages = new_pages(h, page, needed);
    const unsigned first = 5, refills = 6;
    if (needed < first + refills + 2) throw TestFailure("test setup: the job needs too few pages");

    start_batch(h, batch);
    for (unsigned i = 0; i < first; ++i) push_page(h, state.ring, pages[i]);
    uint64_t worst = 0;
    for (unsigned r = 0; r < refills; ++r) {
      wait_stalled(h, 400, job_bound(batch[0]));
      expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, 0, "PAGE_COUNT while the job waits");
      expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, LHJ_STATUS_BUSY,
                 "STATUS while the job waits on an empty ring");
      const lhj::RingPage next = pages[first + r];
      const uint64_t handshake = push_page_timed(h, next);
      worst = std::max(worst, measure_resume(h, next, j.page_bytes(), handshake, "PAGE_PUSH_LO"));
    }
    progress(format("longest resume %llu cycles over %u refills", (unsigned long long)worst, refills));
    Feed feed;
    feed.supply.assign(pages.begin() + first + refills, pages.end());
    finish_batch(h, batch, feed);
  }
}

// Review R3: pages of one job's chains pushed again for the next
void test_paged_recycle(Harness& h) {
  reset_state(h);
  std::vector<PagedCase> batch;
  const unsigned bits[3] = {6, 6, 3};
  for (unsigned i = 0; i < 3; ++i) {
    lhj::Job j = make_paged_job(h, 3000 + uint32_t(h.rng.below(4000)), LHJ_TUPLE_8, true, i == 2, bits[i],
                                i == 2 ? 40 : 0, LHJ_PAGE_4K);
    lhj::StimSpec spec = skewed(j);
    spec.zipf_s = 1.0;
    fill(h, j, spec);
    batch.push_back(prepare_paged(h, j, format("recycle job %u", i)));
  }

  // Give each job exactly its pages, so the ring is empty when it completes
  Feed feed;
  for (const auto& page : new_pages(h, LHJ_PAGE_4K, batch[0].expected.pages_needed)) feed.supply.push_back(page);
  start_batch(h, batch);
  finish_batch(h, batch, feed, [&](size_t done) {
    if (done + 1 >= batch.size()) return;
    std::vector<lhj::RingPage> pages = batch[done].used;
    for (size_t k = pages.size(); k > 1; --k) std::swap(pages[k - 1], pages[h.rng.below(k)]);
    const uint64_t needed = batch[done + 1].expected.pages_needed;
    if (pages.size() > needed) pages.resize(needed);
    const size_t recycled = pages.size();
    while (pages.size() < needed) pages.push_back(new_page(h, LHJ_PAGE_4K));
    feed.supply.assign(pages.begin(), pages.end());
    progress(format("[%llu] pushing %zu pages of the last job's chains and %zu new pages for the next",
                    (unsigned long long)h.cycle(), recycled, pages.size() - recycled));
  });
}

// Random jobs, meant for runs from a random initial state
void test_paged_mixed(Harness& h) {
  reset_state(h);
  for (unsigned i = 0; i < 5; ++i) {
    const unsigned bits = 1 + unsigned(h.rng.below(kPartitionBitsMax));
    lhj::Job j = make_paged_job(h, uint32_t(h.rng.below(6000)), unsigned(h.rng.below(4)), h.rng.below(2) != 0,
                                h.rng.below(2) != 0, bits, unsigned(h.rng.below(64)), unsigned(h.rng.below(5)));
    j.out_addr = h.rng.next() & (kAddressLimit - 1);
    fill(h, j, h.rng.below(2) ? skewed(j) : lhj::StimSpec{});
    run_paged(h, j, format("mixed %u", i), Feed{}, unsigned(h.rng.below(4)));
  }
}

// Zipf 1.0 into 1024 partitions on the single pass, with the drawn hash constant unless one is given
void run_paged_zipf(Harness& h, const std::string& label, const uint64_t* hash_const) {
  reset_state(h);
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.lite_random = false;
  lhj::Job j = make_paged_job(h, 64 * 1024, LHJ_TUPLE_8, true, true, 10, 20, LHJ_PAGE_16K);
  j.in_addr &= ~uint64_t(63);
  if (hash_const) j.hash_const = *hash_const;
  lhj::StimSpec spec;
  spec.dist = lhj::KeyDist::Zipf;
  spec.zipf_s = 1.0;
  spec.zipf_n = 1024;
  fill(h, j, spec);

  // Fill the ring before the job and keep it filled
  std::vector<PagedCase> batch{prepare_paged(h, j, label)};
  Feed feed;
  feed.poll_interval = 4;
  for (const auto& page : new_pages(h, j.page_code, batch[0].expected.pages_needed)) feed.supply.push_back(page);
  feed_ring(h, feed);
  feed.lowest = lhj::kPageRingDepth;
  feed.empty_polls = 0;
  start_batch(h, batch);
  finish_batch(h, batch, feed);

  // Open the window at the first AR and close it at the last data W
  const PagedCase& c = batch[0];
  std::unordered_set<uint64_t> headers;
  for (const auto& page : c.used) headers.insert(page.addr);
  const uint64_t start = h.hbm.reads().front().cycle;
  uint64_t end = 0, data_bursts = 0;
  for (const WriteRecord& w : h.hbm.writes()) {
    const bool directory = w.addr >= j.meta_addr && w.addr < j.meta_addr + j.directory_bytes();
    if (directory || headers.count(w.addr & ~uint64_t(63))) continue;
    end = std::max(end, w.last_w_cycle);
    ++data_bursts;
  }
  if (end <= start) throw TestFailure("rate window not found in the transaction log");
  const double rate = double(j.length) / double(end - start);
  progress(format("paged rate: %.3f tuples per cycle (%u tuples in %llu cycles, %llu data bursts, %zu pages)", rate,
                  j.length, (unsigned long long)(end - start), (unsigned long long)data_bursts, c.used.size()));
  progress(format("ring level: lowest %u pages while feeding, found empty at %llu polls", feed.lowest,
                  (unsigned long long)feed.empty_polls));
  if (rate < kZipfRateTarget)
    h.fail(format("paged rate %.3f tuples per cycle is below the target of %.1f", rate, kZipfRateTarget));
}

void test_paged_zipf(Harness& h) { run_paged_zipf(h, "zipf 1.0 into 1024 paged", nullptr); }

// Constants whose hot keys all fall in one fill bank when the bank is the partition's low three bits
void test_paged_zipf_bank(Harness& h) {
  for (const uint64_t hash_const : {0x715584689c7fb499ull, 0xfdd649f24780a6b1ull}) {
    progress(format("hash constant 0x%016llx", (unsigned long long)hash_const));
    run_paged_zipf(h, format("zipf 1.0 into 1024 paged, constant 0x%016llx", (unsigned long long)hash_const),
                   &hash_const);
  }
}

// Corner cases

void test_paged_short_job(Harness& h) {
  reset_state(h);
  for (unsigned length = 1; length <= 3; ++length)
    for (unsigned offset : {4u, 13u, 24u, 31u, 37u, 60u}) {
      lhj::Job j = make_paged_job(h, length, LHJ_TUPLE_8, length != 2, false, 4, 0, unsigned(h.rng.below(5)));
      j.in_addr = (j.in_addr & ~uint64_t(63)) + offset;
      fill(h, j);
      run_paged(h, j, format("%u tuples of 8 bytes at offset %u", length, offset), Feed{}, unsigned(h.rng.below(2)));
    }
  for (unsigned offset : {8u, 17u, 40u, 63u}) {
    lhj::Job j = make_paged_job(h, 1, LHJ_TUPLE_16, true, true, 5, 7, unsigned(h.rng.below(5)));
    j.in_addr = (j.in_addr & ~uint64_t(63)) + offset;
    fill(h, j);
    run_paged(h, j, format("one 16-byte tuple at offset %u", offset));
  }
}

void test_paged_empty_parts(Harness& h) {
  reset_state(h);
  const std::vector<std::pair<unsigned, std::vector<unsigned>>> cases{
      {8, {0, 1, 77, 255}}, {12, {0, 4095}}, {12, {2048, 2049, 3000}}, {5, {31}}, {12, {7}}};
  for (const auto& [bits, used] : cases) {
    lhj::Job j = make_paged_job(h, 2500, LHJ_TUPLE_8, true, false, bits, unsigned(h.rng.below(64 - bits)),
                                LHJ_PAGE_4K);
    std::vector<unsigned> parts(j.length);
    for (auto& p : parts) p = used[h.rng.below(used.size())];
    write_partitions(h, j, parts);
    run_paged(h, j, format("%u bits with %zu partitions used", bits, used.size()));
  }
}

// Chains that end on a full page, and one tuple either side of it
void test_paged_full_pages(Harness& h) {
  reset_state(h);
  for (unsigned page = LHJ_PAGE_4K; page <= LHJ_PAGE_64K; ++page)
    for (unsigned code = LHJ_TUPLE_8; code <= LHJ_TUPLE_64; ++code) {
      lhj::Job j = make_paged_job(h, 0, code, true, false, 3, unsigned(h.rng.below(61)), page);
      const uint32_t full = 2 * j.page_tuples();
      const std::vector<std::pair<unsigned, uint32_t>> counts{{1, full}, {2, full - 1}, {4, full + 1}, {6, 1}};
      std::vector<unsigned> parts;
      for (const auto& [part, count] : counts) parts.insert(parts.end(), count, part);
      for (size_t i = parts.size(); i > 1; --i) std::swap(parts[i - 1], parts[h.rng.below(i)]);
      j.length = uint32_t(parts.size());
      write_partitions(h, j, parts);
      run_paged(h, j, format("%uK pages, %uB, chains of %u tuples and one either side", 4u << page,
                             j.tuple_bytes(), full),
                Feed{}, unsigned(h.rng.below(3)));
    }
}

void test_paged_one_bit(Harness& h) {
  reset_state(h);
  for (unsigned code = LHJ_TUPLE_8; code <= LHJ_TUPLE_64; ++code)
    for (bool hash : {false, true}) {
      lhj::Job j = make_paged_job(h, 0, code, true, hash, 1, unsigned(h.rng.below(64)), unsigned(h.rng.below(3)));
      j.length = 5 * j.page_tuples() + uint32_t(h.rng.below(j.page_tuples()));
      fill(h, j);
      run_paged(h, j, format("one bit %uB %s", j.tuple_bytes(), hash ? "hash" : "radix"));
    }
}

void test_paged_straddle32(Harness& h) {
  reset_state(h);
  for (unsigned shift = 28; shift <= 35; ++shift)
    for (bool hash : {false, true}) {
      lhj::Job j = make_paged_job(h, 2000, LHJ_TUPLE_8, true, hash, 8, shift, LHJ_PAGE_4K);
      fill(h, j);
      run_paged(h, j, format("8 bits at shift %u %s", shift, hash ? "hash" : "radix"));
    }
}

void test_paged_zero_length(Harness& h) {
  reset_state(h);
  for (unsigned bits : {1u, 2u, 5u, 12u})
    for (bool hash : {false, true}) {
      lhj::Job j = make_paged_job(h, 0, unsigned(h.rng.below(4)), true, hash, bits, 0, unsigned(h.rng.below(5)));
      run_paged(h, j, format("zero length, %u bits", bits), Feed{}, 2);
    }
}

// Review R10: the directory line beyond the entries stays untouched
void test_paged_dir_guard(Harness& h) {
  reset_state(h);
  for (unsigned bits : {1u, 2u, 1u, 2u, 3u}) {
    lhj::Job j = make_paged_job(h, 1500, LHJ_TUPLE_8, true, bits % 2 == 0, bits, 0, LHJ_PAGE_4K);
    fill(h, j);
    PagedCase c = prepare_paged(h, j, format("%u bits with a guard after the directory", bits));
    const uint64_t end = j.meta_addr + j.directory_bytes();
    c.guards.push_back({end, end + 512});
    c.guards.push_back({j.meta_addr - 256, j.meta_addr});
    run_case(h, c);
    for (uint64_t addr = end; addr < end + 512; ++addr)
      if (h.memory.written(addr)) h.fail(format("guard byte %s changed", hex(addr).c_str()));
  }
}

// A page at address zero is a page like any other
void test_paged_page_zero(Harness& h) {
  reset_state(h);

  // Put page zero third in the one chain of a job
  lhj::Job j = make_paged_job(h, 0, LHJ_TUPLE_8, true, false, 1, 0, LHJ_PAGE_4K);
  j.length = 4 * j.page_tuples() + 37;
  write_partitions(h, j, std::vector<unsigned>(j.length, 0));
  const lhj::RingPage zero{0, LHJ_PAGE_4K};
  Feed feed;
  for (const auto& page : new_pages(h, LHJ_PAGE_4K, 2)) feed.supply.push_back(page);
  feed.supply.push_back(zero);
  PagedCase c = run_case(h, prepare_paged(h, j, "page zero inside a chain"), feed);
  if (c.used.size() != 5 || !(c.used[2] == zero)) h.fail("page zero is not the third page of the chain");
  uint8_t header[16];
  h.memory.read_block(c.used[1].addr, header, sizeof header);
  uint64_t next = 0;
  for (unsigned b = 0; b < 8; ++b) next |= uint64_t(header[b]) << (8 * b);
  if (next != 0 || header[14] != 0) h.fail("the page before page zero does not point at it without the last flag");
  progress("chain passes through page zero");

  // Give page zero to the first partition that takes a page
  lhj::Job k = make_paged_job(h, 6000, LHJ_TUPLE_16, true, true, 3, 61, LHJ_PAGE_16K);
  fill(h, k);
  feed = Feed{};
  feed.supply.push_back({0, LHJ_PAGE_16K});
  run_case(h, prepare_paged(h, k, "page zero as a head page"), feed);
  bool head_zero = false;
  for (unsigned p = 0; p < k.partitions(); ++p) {
    uint8_t entry[16];
    h.memory.read_block(k.meta_addr + 16ull * p, entry, sizeof entry);
    uint64_t head = 0;
    uint32_t count = 0;
    for (unsigned b = 0; b < 8; ++b) head |= uint64_t(entry[b]) << (8 * b);
    for (unsigned b = 0; b < 4; ++b) count |= uint32_t(entry[8 + b]) << (8 * b);
    head_zero |= head == 0 && count != 0;
  }
  if (!head_zero) h.fail("no directory entry has page zero as its head");
  progress("directory entry with head page zero and tuples");
}

// Pages of another size at the ring head
void test_paged_odd_head(Harness& h) {
  reset_state(h);
  h.hbm.config = HbmConfig{};
  lhj::Job j = make_paged_job(h, 0, LHJ_TUPLE_8, true, false, 3, 0, LHJ_PAGE_4K);
  j.length = 8 * j.page_tuples() * 5 / 2;
  fill(h, j);
  std::vector<PagedCase> batch{prepare_paged(h, j, "odd pages at the head")};
  const uint64_t needed = batch[0].expected.pages_needed;
  const std::vector<lhj::RingPage> good = new_pages(h, LHJ_PAGE_4K, needed);
  const lhj::RingPage first = new_page(h, LHJ_PAGE_16K), second = new_page(h, LHJ_PAGE_64K),
                      middle = new_page(h, LHJ_PAGE_8K);
  const size_t split = 10;
  push_page(h, state.ring, first);
  push_page(h, state.ring, second);
  for (size_t i = 0; i < needed; ++i) {
    if (i == split) push_page(h, state.ring, middle);
    push_page(h, state.ring, good[i]);
  }
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_PAGE_WAIT, 0, "STATUS bit 1 with no job");
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH, 0, "EVENTS bit 5 with no job");

  // Wait on the first odd page
  start_batch(h, batch);
  const uint64_t submitted = h.cycle();
  wait_until(h, [&] { return (h.read_reg(LHJ_REG_STATUS) & LHJ_STATUS_PAGE_WAIT) != 0; }, 20000, "STATUS bit 1");
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH, LHJ_EVENT_PAGE_MISMATCH, "EVENTS bit 5 while waiting");
  h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH, LHJ_EVENT_PAGE_MISMATCH, "EVENTS bit 5 right after a clear");
  h.step(300);
  if (first_aw_into({0, 0}, submitted, kAddressLimit) != 0) h.fail("write issued while the head page has another size");
  discard_head_timed(h, first);

  // Wait on the second, then let the job go
  h.step(200);
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_PAGE_WAIT, LHJ_STATUS_PAGE_WAIT, "STATUS bit 1 with the second odd page");
  if (first_aw_into({0, 0}, submitted, kAddressLimit) != 0) h.fail("write issued while the head page has another size");
  measure_resume(h, good[0], j.page_bytes(), discard_head_timed(h, second), "PAGE_DISCARD");

  // Wait on the page in the middle of the ring
  wait_until(h, [&] { return (h.read_reg(LHJ_REG_STATUS) & LHJ_STATUS_PAGE_WAIT) != 0; }, job_bound(batch[0]),
             "STATUS bit 1 at the page in the middle");
  expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, unsigned(needed - split + 1), "PAGE_COUNT at the middle page");
  measure_resume(h, good[split], j.page_bytes(), discard_head_timed(h, middle), "PAGE_DISCARD");
  Feed feed;
  finish_batch(h, batch, feed);
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_PAGE_WAIT, 0, "STATUS bit 1 after the job");
  h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH, 0, "EVENTS bit 5 after the job and a clear");
}

// A 4 KB page left by one job blocks a 64 KB job until it is discarded
void test_paged_leftover(Harness& h) {
  reset_state(h);
  h.hbm.config = HbmConfig{};
  lhj::Job small = make_paged_job(h, 1500, LHJ_TUPLE_8, true, false, 2, 0, LHJ_PAGE_4K);
  fill(h, small);
  run_paged(h, small, "4K job with one page left", Feed{}, 1);
  if (state.ring.queued.size() != 1) throw TestFailure("test setup: one leftover page expected");
  const lhj::RingPage leftover = state.ring.queued.front();
  progress(format("[%llu] leftover page %s in the ring", (unsigned long long)h.cycle(), page_text(leftover).c_str()));

  lhj::Job large = make_paged_job(h, 0, LHJ_TUPLE_64, true, true, 2, 60, LHJ_PAGE_64K);
  large.length = 6 * large.page_tuples();
  fill(h, large);
  std::vector<PagedCase> batch{prepare_paged(h, large, "64K job behind a 4K page")};
  const std::vector<lhj::RingPage> pages = new_pages(h, LHJ_PAGE_64K, batch[0].expected.pages_needed);
  for (const auto& page : pages) push_page(h, state.ring, page);
  start_batch(h, batch);
  const uint64_t submitted = h.cycle();
  wait_until(h, [&] { return (h.read_reg(LHJ_REG_STATUS) & LHJ_STATUS_PAGE_WAIT) != 0; }, 20000, "STATUS bit 1");
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH, LHJ_EVENT_PAGE_MISMATCH, "EVENTS bit 5 behind the 4K page");
  h.step(300);
  if (first_aw_into({0, 0}, submitted, kAddressLimit) != 0) h.fail("64K job wrote while a 4K page was at the head");
  measure_resume(h, pages[0], large.page_bytes(), discard_head_timed(h, leftover), "PAGE_DISCARD");
  Feed feed;
  finish_batch(h, batch, feed);
  h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH);
}

// EVENTS bit 3 follows the ring level against PAGE_THRESHOLD
void test_paged_threshold(Harness& h) {
  reset_state(h);
  uint64_t irq_low = 0;
  bool watch_irq = false;
  h.monitor = [&](const PortSample& s, uint64_t cycle) {
    if (s.aw_valid && s.aw_ready) state.aw_log.push_back({cycle, s.aw_addr});
    if (watch_irq && !s.irq) ++irq_low;
  };
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW, 0, "EVENTS bit 3 with threshold 0");
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 4);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW, LHJ_EVENT_PAGE_LOW, "EVENTS bit 3 with 0 pages below 4");
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_PAGE_LOW);
  h.step(3);
  if (!h.sample().irq) h.fail("irq_o low with EVENTS bit 3 enabled");

  // Clear while the level stays low, and irq_o never drops
  watch_irq = true;
  for (unsigned pages = 0; pages < 4; ++pages) {
    h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW);
    expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW, LHJ_EVENT_PAGE_LOW,
               format("EVENTS bit 3 right after a clear with %u pages", pages).c_str());
    push_page(h, state.ring, new_page(h, LHJ_PAGE_4K));
  }
  watch_irq = false;
  if (irq_low) h.fail(format("irq_o low for %llu cycles while EVENTS bit 3 stayed set", (unsigned long long)irq_low));
  progress(format("[%llu] EVENTS bit 3 set again after every clear below the threshold", (unsigned long long)h.cycle()));

  // Reach the threshold
  h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW, 0, "EVENTS bit 3 with 4 pages at threshold 4");
  h.step(3);
  if (h.sample().irq) h.fail("irq_o high after EVENTS bit 3 cleared");
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 5);
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 0);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW, LHJ_EVENT_PAGE_LOW, "EVENTS bit 3 kept after the level passed");
  h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW, 0, "EVENTS bit 3 cleared with threshold 0");

  // Let a job take the ring below the threshold
  lhj::Job j = make_paged_job(h, 3000, LHJ_TUPLE_8, true, false, 3, 0, LHJ_PAGE_4K);
  fill(h, j);
  PagedCase c = prepare_paged(h, j, "job taking the ring below the threshold");
  if (c.expected.pages_needed < 5)
    throw TestFailure("test setup: the job must leave 3 of at least 8 pages");
  for (const auto& page : new_pages(h, LHJ_PAGE_4K, c.expected.pages_needed + 3 - state.ring.queued.size()))
    push_page(h, state.ring, page);
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 8);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW, 0, "EVENTS bit 3 before the job");
  std::vector<PagedCase> batch{c};
  start_batch(h, batch);
  Feed feed;
  finish_batch(h, batch, feed);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW, LHJ_EVENT_PAGE_LOW, "EVENTS bit 3 after the job");
  h.step(3);
  if (!h.sample().irq) h.fail("irq_o low after the job took the ring below the threshold");
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  h.write_reg(LHJ_REG_PAGE_THRESHOLD, 0);
  h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_PAGE_LOW);
  watch_aw(h);
}

// A push into a full ring is dropped
void test_paged_overflow(Harness& h) {
  reset_state(h);
  std::vector<lhj::RingPage> pages = new_pages(h, LHJ_PAGE_4K, lhj::kPageRingDepth);
  for (const auto& page : pages) push_page(h, state.ring, page);
  expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, lhj::kPageRingDepth, "PAGE_COUNT with the ring full");
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_OVERFLOW, 0, "EVENTS bit 4 before an overflow");
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_PAGE_OVERFLOW);

  // Push one page too many
  const lhj::RingPage dropped = new_page(h, LHJ_PAGE_4K);
  set_push_high(h, state.ring, dropped);
  h.write_reg(LHJ_REG_PAGE_PUSH_LO, LHJ_PAGE_PUSH_LO(dropped.addr, dropped.size_code));
  expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, lhj::kPageRingDepth, "PAGE_COUNT after the dropped push");
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_OVERFLOW, LHJ_EVENT_PAGE_OVERFLOW, "EVENTS bit 4 after the push");
  h.step(3);
  if (!h.sample().irq) h.fail("irq_o low with EVENTS bit 4 enabled");
  h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_PAGE_OVERFLOW);
  h.step(5);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_OVERFLOW, 0, "EVENTS bit 4 after a clear");
  if (h.sample().irq) h.fail("irq_o high after EVENTS bit 4 cleared");
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  progress(format("[%llu] push into the full ring dropped", (unsigned long long)h.cycle()));

  // Make room for one page, then walk the ring in order
  discard_head(h, state.ring, pages[0]);
  const lhj::RingPage last = new_page(h, LHJ_PAGE_4K);
  push_page(h, state.ring, last);
  expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, lhj::kPageRingDepth, "PAGE_COUNT after refilling");
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_OVERFLOW, 0, "EVENTS bit 4 after a push into the refilled slot");
  pages.erase(pages.begin());
  pages.push_back(last);
  for (const auto& page : pages) discard_head(h, state.ring, page);
  expect_reg(h, LHJ_REG_PAGE_COUNT, ~0u, 0, "PAGE_COUNT after the walk");
  expect_reg(h, LHJ_REG_PAGE_HEAD_LO, ~0u, 0, "PAGE_HEAD_LO after the walk");
  progress(format("[%llu] walked %zu pages in push order without the dropped one", (unsigned long long)h.cycle(),
                  pages.size()));

  lhj::Job j = make_paged_job(h, 2000, LHJ_TUPLE_16, true, false, 4, 0, LHJ_PAGE_8K);
  fill(h, j);
  run_paged(h, j, "job after the overflow");
}

// Validation in the paged build
void test_paged_invalid(Harness& h) {
  reset_state(h);
  auto base = [&]() {
    lhj::Job j = make_paged_job(h, 64, LHJ_TUPLE_8, true, false, 4, 0, unsigned(h.rng.below(5)));
    fill(h, j);
    return j;
  };
  struct Case {
    const char* name;
    lhj::Job job;
    uint8_t status;
  };
  std::vector<Case> cases;
  for (unsigned code : {5u, 6u, 7u}) {
    lhj::Job j = base();
    j.page_code = code;
    cases.push_back({"page code above 4", j, LHJ_STATUS_BAD_PAGE});
  }
  lhj::Job j = base();
  j.bits = 0;
  j.page_code = 7;
  cases.push_back({"bits checked before page size", j, LHJ_STATUS_BAD_BITS});
  j = base();
  j.tuple_code = 4;
  j.page_code = 5;
  cases.push_back({"tuple size checked before page size", j, LHJ_STATUS_BAD_TUPLE});
  j = base();
  j.page_code = 6;
  j.meta_addr += 8;
  cases.push_back({"page size checked before metadata", j, LHJ_STATUS_BAD_PAGE});
  j = base();
  j.meta_addr += 32;
  j.out_addr = 0x123;
  cases.push_back({"metadata misaligned", j, LHJ_STATUS_BAD_META_ADDR});
  j = base();
  j.hash_mode = true;
  j.hash_const = 0x100;
  cases.push_back({"even hash constant", j, LHJ_STATUS_BAD_HASH});
  j = base();
  j.bits = 3;
  j.meta_addr = kAddressLimit - 64;
  cases.push_back({"directory of 8 entries past 2^48", j, LHJ_STATUS_BAD_RANGE});
  j = base();
  j.in_addr = kAddressLimit - 8;
  j.length = 2;
  cases.push_back({"input past 2^48", j, LHJ_STATUS_BAD_RANGE});
  j = base();
  j.out_addr = 0x40 + 3;
  cases.push_back({"misaligned output address", j, LHJ_STATUS_OK});
  j = base();
  j.out_addr = kAddressLimit - 64;
  j.length = 1000;
  fill(h, j);
  cases.push_back({"output address near 2^48", j, LHJ_STATUS_OK});
  j = base();
  j.bits = 1;
  j.meta_addr = kAddressLimit - 64;
  cases.push_back({"directory of 2 entries in the last line", j, LHJ_STATUS_OK});
  j = base();
  j.bits = 2;
  j.meta_addr = kAddressLimit - 64;
  cases.push_back({"directory of 4 entries ends at 2^48", j, LHJ_STATUS_OK});
  j = base();
  j.bits = 12;
  j.meta_addr = kAddressLimit - 65536;
  cases.push_back({"directory of 4096 entries ends at 2^48", j, LHJ_STATUS_OK});

  for (const Case& c : cases) {
    PagedCase job = prepare_paged(h, c.job, c.name);
    if (job.expect_status != c.status)
      throw TestFailure(format("model gives status 0x%02x for '%s', the specification 0x%02x", job.expect_status,
                               c.name, c.status));
    run_case(h, job, Feed{}, 2);
  }
}

// Write errors on a page header and on the directory
void test_paged_write_error(Harness& h) {
  reset_state(h);
  h.hbm.config = busy_config();
  for (unsigned i = 0; i < 4; ++i) {
    const bool header = i < 2;
    lhj::Job j = make_paged_job(h, 8000, LHJ_TUPLE_8, true, false, 5, 0, LHJ_PAGE_4K);
    fill(h, j, skewed(j));
    drop_leftovers(h, j.page_code);
    PagedCase c = prepare_paged(h, j, header ? "write error on a page header" : "write error on the directory");
    c.expect_status = LHJ_STATUS_WRITE_ERROR;
    c.expect_count = 0;
    c.error_injected = true;
    Feed feed;
    feed.slowdown = 4;
    for (const auto& page : new_pages(h, j.page_code, c.expected.pages_needed)) feed.supply.push_back(page);
    ErrorRule rule;
    rule.write = true;
    rule.resp = i % 2 ? kRespDecerr : kRespSlverr;
    const uint64_t target = state.ring.queued.empty() ? feed.supply.front().addr : state.ring.queued.front().addr;
    rule.range = header ? AddressRange{target, target + 64} : AddressRange{j.meta_addr, j.meta_addr + j.directory_bytes()};
    h.hbm.config.errors = {rule};
    h.checker.watch_abort = true;
    std::vector<PagedCase> batch{c};
    start_batch(h, batch);
    finish_batch(h, batch, feed);
    h.checker.watch_abort = false;
    h.hbm.config.errors.clear();
    if (!h.checker.error_seen || h.checker.read_error_first)
      throw TestFailure("test setup: the write error response was never sent");
    progress(format("  aborted job took %llu pages", (unsigned long long)batch[0].pages_taken));

    lhj::Job next = make_paged_job(h, 3000, LHJ_TUPLE_8, true, false, 5, 0, LHJ_PAGE_4K);
    fill(h, next);
    Feed clean;
    clean.slowdown = 4;
    run_paged(h, next, "clean job after the error", clean);
  }
}

void test_paged_backpressure(Harness& h) {
  reset_state(h);
  h.hbm.config = busy_config();
  Feed feed;
  feed.slowdown = 4;
  for (unsigned code = LHJ_TUPLE_8; code <= LHJ_TUPLE_64; ++code) {
    lhj::Job j = make_paged_job(h, 2500, code, code % 2 == 0, code >= 2, 2 + 3 * code, 5 * code,
                                unsigned(h.rng.below(5)));
    fill(h, j, skewed(j));
    run_paged(h, j, format("busy fabric %uB", j.tuple_bytes()), feed, unsigned(h.rng.below(3)));
  }
  lhj::Job j = make_paged_job(h, 20000, LHJ_TUPLE_8, true, false, 10, 0, LHJ_PAGE_4K);
  fill(h, j);
  run_paged(h, j, "busy fabric 10 bits", feed);
}

}  // namespace

static RegisterTests paged_registration{
    {"paged_regs", "paged build: page ring registers, reset values and field widths", test_paged_regs},
    {"paged_chains", "paged build: chains for every page size and tuple size", test_paged_chains},
    {"paged_refill", "paged build: ring empties mid-job, resume within 32 cycles of a push", test_paged_refill},
    {"paged_recycle", "paged build: back-to-back jobs on recycled pages", test_paged_recycle},
    {"paged_mixed", "paged build: random jobs", test_paged_mixed},
    {"paged_zipf", "paged build: Zipf 1.0 into 1024 partitions at 2.0 tuples per cycle", test_paged_zipf},
    {"paged_zipf_bank", "paged build: Zipf 1.0 at 2.0 tuples per cycle with constants that load one fill bank",
     test_paged_zipf_bank},
    {"paged_short_job", "paged build: jobs shorter than one lane group off a 32-byte boundary", test_paged_short_job},
    {"paged_empty_parts", "paged build: empty partitions beside full ones", test_paged_empty_parts},
    {"paged_full_pages", "paged build: chains that end on a full page", test_paged_full_pages},
    {"paged_one_bit", "paged build: a single partition bit", test_paged_one_bit},
    {"paged_straddle32", "paged build: 8 partition bits across bit 32", test_paged_straddle32},
    {"paged_zero_length", "paged build: jobs of zero tuples", test_paged_zero_length},
    {"paged_dir_guard", "paged build: guard regions around small directories", test_paged_dir_guard},
    {"paged_page_zero", "paged build: a page at address zero inside a chain and as a head", test_paged_page_zero},
    {"paged_odd_head", "paged build: pages of another size at the head, STATUS bit 1, EVENTS bit 5", test_paged_odd_head},
    {"paged_leftover", "paged build: a 4K page left in the ring ahead of a 64K job", test_paged_leftover},
    {"paged_threshold", "paged build: EVENTS bit 3 against PAGE_THRESHOLD and irq_o", test_paged_threshold},
    {"paged_overflow", "paged build: a push into a full ring and EVENTS bit 4", test_paged_overflow},
    {"paged_invalid", "paged build: BAD_PAGE, ignored output address, directory range", test_paged_invalid},
    {"paged_write_error", "paged build: write errors on a page header and on the directory", test_paged_write_error},
    {"paged_backpressure", "paged build: random latency and backpressure on every channel", test_paged_backpressure},
};

}  // namespace tb
