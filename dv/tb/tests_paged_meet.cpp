// Paged build meetings and header pile-ups

#include <algorithm>
#include <climits>
#include <deque>
#include <map>

#include "job_runner.h"
#include "lhj_regs.h"
#include "paged_ring.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kInputBase = 0x1000'0000'0000ull;
constexpr uint64_t kMetaBase = 0x3000'0000'0000ull;
constexpr uint64_t kSlotStride = 0x1000'0000ull;
constexpr uint64_t kPageBase = 0x5000'0000'0000ull;
constexpr long kLastOffset = 48;
constexpr unsigned kMeetings = 4;

// Ring mirror and page supply

struct Ring {
  RingMirror pages;
  uint64_t next_page = kPageBase;
  unsigned next_slot = 0;
  uint16_t next_tag = 1;
};

Ring ring;

lhj::RingPage new_page(unsigned code) {
  const lhj::RingPage page{ring.next_page, code};
  ring.next_page += 4096ull << code;
  return page;
}

lhj::Job make_job(Harness& h, uint32_t length, unsigned code, unsigned bits, unsigned page_code) {
  const unsigned slot = ring.next_slot++;
  lhj::Job j;
  j.in_addr = kInputBase + slot * kSlotStride;
  j.out_addr = 0;
  j.meta_addr = kMetaBase + slot * kSlotStride;
  j.length = length;
  j.tuple_code = code;
  j.key64 = true;
  j.bits = bits;
  j.shift = 0;
  j.page_code = page_code;
  j.tag = ring.next_tag++;
  return j;
}

// Radix keys that send tuple i to partition i modulo spread
void write_round_robin(Harness& h, const lhj::Job& j, unsigned spread) {
  const unsigned size = j.tuple_bytes();
  std::vector<uint8_t> tuple(size);
  for (uint32_t i = 0; i < j.length; ++i) {
    const uint64_t key = (h.rng.next() & ~uint64_t(j.partitions() - 1)) | (i % spread);
    for (unsigned b = 0; b < size; ++b) tuple[b] = b < 8 ? uint8_t(key >> (8 * b)) : uint8_t(h.rng.next());
    h.memory.write_block(j.in_addr + uint64_t(i) * size, tuple.data(), size);
  }
}

// Job run

struct Run {
  lhj::Job job;
  std::string label;
  lhj::Expected expected;
  std::vector<lhj::RingPage> offered;
  size_t bytes_begin = 0;
};

Run start_job(Harness& h, const lhj::Job& j, const std::string& label) {
  Run run{j, label, lhj::run_model(j, h.memory, kPartitionBitsMax, paged_options())};
  if (run.expected.status != 0) throw TestFailure(format("test setup: model rejects '%s'", label.c_str()));
  arm_jobs(h, {j});
  run.bytes_begin = h.hbm.byte_writes().size();
  start_paged(h, j, label);
  progress(format("  %u partitions, %llu pages in the model", j.partitions(),
                  (unsigned long long)run.expected.pages_needed));
  return run;
}

// Feed pages from supply, wait for the completion and check the chains
void finish_job(Harness& h, Run& run, std::deque<lhj::RingPage>& supply, uint64_t bound) {
  const lhj::Job& j = run.job;
  h.set_deadline(h.cycle() + bound, format("job '%s'", run.label.c_str()));
  uint64_t polls = 0;
  while (true) {
    if (!supply.empty()) {
      for (unsigned count = page_count(h); count < lhj::kPageRingDepth && !supply.empty(); ++count) {
        run.offered.push_back(supply.front());
        push_page(h, ring.pages, supply.front());
        supply.pop_front();
      }
    }
    h.step(16);
    if (h.completions_waiting()) break;
    if (++polls % 4096 == 0)
      progress(format("[%llu] '%s' running, %zu pages left to push", (unsigned long long)h.cycle(), run.label.c_str(),
                      supply.size()));
  }
  h.clear_deadline();

  if (h.hbm.writes_outstanding() || h.hbm.reads_outstanding())
    h.fail(format("'%s' completed with %zu writes and %zu reads outstanding", run.label.c_str(),
                  h.hbm.writes_outstanding(), h.hbm.reads_outstanding()));
  const Completion record = h.pop_completion();
  if (record.tag != j.tag || record.status != 0 || record.count != run.expected.count)
    h.fail(format("'%s' completed with tag %u status 0x%02x count %u, expected tag %u status 0 count %u",
                  run.label.c_str(), record.tag, record.status, record.count, j.tag, run.expected.count));
  progress(format("[%llu] done '%s'", (unsigned long long)h.cycle(), run.label.c_str()));

  // Check the pages taken against the ring mirror
  const unsigned count = page_count(h);
  const uint64_t taken = ring.pages.queued.size() - std::min<uint64_t>(count, ring.pages.queued.size());
  if (count > ring.pages.queued.size() || taken != run.expected.pages_needed)
    h.fail(format("'%s' took %llu pages with PAGE_COUNT %u, model %llu", run.label.c_str(), (unsigned long long)taken,
                  count, (unsigned long long)run.expected.pages_needed));
  ring.pages.queued.erase(ring.pages.queued.begin(), ring.pages.queued.begin() + taken);
  const lhj::RingPage head = read_head(h);
  const lhj::RingPage want = ring.pages.queued.empty() ? lhj::RingPage{} : ring.pages.queued.front();
  if (!(head == want))
    h.fail(format("PAGE_HEAD reads %s after '%s', expected %s", page_text(head).c_str(), run.label.c_str(),
                  page_text(want).c_str()));

  // Check chains, headers and directory with the model
  std::vector<uint64_t> written;
  const auto& bytes = h.hbm.byte_writes();
  written.reserve(bytes.size() - run.bytes_begin);
  for (size_t i = run.bytes_begin; i < bytes.size(); ++i) written.push_back(bytes[i].addr);
  const lhj::PagedCheck check = lhj::check_paged(j, run.expected, h.memory, run.offered, written);
  if (!check.ok()) {
    for (size_t i = 0; i < check.findings.size() && i < 8; ++i) progress("  page error: " + check.findings[i].text);
    h.fail(format("'%s': %zu page errors, first: %s", run.label.c_str(), check.findings.size(),
                  check.findings[0].text.c_str()));
  }
  progress(format("  checked '%s': %zu pages, %zu bytes written", run.label.c_str(), check.used.size(),
                  written.size()));
  h.hbm.clear_logs();
}

// Discard meeting the take

// Present a register write in cycle present and return the cycle of its later handshake
uint64_t write_at(Harness& h, uint32_t addr, uint32_t data, uint64_t present) {
  if (present < h.cycle()) throw TestFailure("test setup: the write would be presented in the past");
  LiteDrive& lite = h.lite;
  uint64_t handshake = 0;
  bool responded = false;
  h.set_deadline(present + 2000, format("write of register %s", hex(addr).c_str()));
  while (!responded) {
    if (h.cycle() == present) {
      lite.aw_valid = lite.w_valid = lite.b_ready = true;
      lite.aw_addr = uint16_t(addr);
      lite.w_data = data;
      lite.w_strb = 0xF;
    }
    h.step();
    const PortSample& s = h.sample();
    const uint64_t cycle = h.cycle() - 1;
    if (lite.aw_valid && s.lite_aw_ready) lite.aw_valid = false, handshake = std::max(handshake, cycle);
    if (lite.w_valid && s.lite_w_ready) lite.w_valid = false, handshake = std::max(handshake, cycle);
    if (lite.b_ready && s.lite_b_valid) {
      if (s.lite_b_resp != kRespOkay) h.fail(format("register %s write response %u", hex(addr).c_str(), s.lite_b_resp));
      lite.b_ready = false;
      responded = true;
    }
  }
  h.clear_deadline();
  return handshake;
}

uint64_t discard_at(Harness& h, uint64_t present) { return write_at(h, LHJ_REG_PAGE_DISCARD, 1, present); }

struct MeetTrial {
  long offset;
  bool took_first;
  uint64_t first_write;
};

// A job of one partition starts with 4K pages A and B in the ring and takes A
// for its first line. A discard before the take removes A, so the job uses B,
// and a discard that meets or follows the take removes B.
MeetTrial discard_trial(Harness& h, long offset, const std::string& label) {
  lhj::Job j = make_job(h, 2000, LHJ_TUPLE_8, 1, LHJ_PAGE_4K);
  write_round_robin(h, j, 1);
  if (page_count(h) != 0 || !ring.pages.queued.empty()) throw TestFailure("test setup: the ring must start empty");
  const lhj::RingPage first = new_page(LHJ_PAGE_4K);
  const lhj::RingPage second = new_page(LHJ_PAGE_4K);
  for (const auto& page : {first, second}) push_page(h, ring.pages, page);
  Run run = start_job(h, j, label);
  const uint64_t base = h.cycle();
  if (run.expected.pages_needed < 3) throw TestFailure("test setup: the job needs too few pages");

  // Discard the head around the take, then find the page of the first line
  const bool discard = offset != LONG_MIN;
  const long handshake = discard ? long(discard_at(h, uint64_t(long(base) + offset))) - long(base) : offset;
  h.set_deadline(h.cycle() + 20000, "the first write of " + label);
  uint64_t first_write = 0;
  bool into_first = false;
  while (!first_write) {
    h.step();
    for (const WriteRecord& w : h.hbm.writes()) {
      if (w.addr >= first.addr && w.addr < first.addr + 4096) first_write = w.aw_cycle, into_first = true;
      if (w.addr >= second.addr && w.addr < second.addr + 4096) first_write = w.aw_cycle;
      if (first_write) break;
    }
  }
  h.clear_deadline();

  // Hand over the rest and check the chains against the kept page
  if (discard) ring.pages.queued.assign(1, into_first ? first : second);
  run.offered.assign(ring.pages.queued.begin(), ring.pages.queued.end());
  std::deque<lhj::RingPage> supply;
  for (uint64_t i = run.offered.size(); i < run.expected.pages_needed; ++i) supply.push_back(new_page(LHJ_PAGE_4K));
  finish_job(h, run, supply, 60000);
  if (discard)
    progress(format("  discard %ld cycles after the submit: job used %s, %s removed", handshake,
                    into_first ? "A" : "B", into_first ? "B" : "A"));
  return {handshake, into_first, first_write - base};
}

void test_paged_meet_discard(Harness& h) {
  require_paged_build(h);
  ring = Ring{};
  h.lite_random = false;
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.hbm.config.fixed_cycles = 40;

  // Find the first write of a job without a discard
  const MeetTrial reference = discard_trial(h, LONG_MIN, "no discard");
  if (!reference.took_first) h.fail("job without a discard wrote its first line into B");
  const long first_write = long(reference.first_write);
  progress(format("[%llu] first line written %ld cycles after the submit", (unsigned long long)h.cycle(), first_write));

  // Sweep the discard up to the first write
  std::map<long, bool> took_first;
  for (long offset = first_write - kLastOffset; offset <= first_write + 2; ++offset) {
    const MeetTrial trial = discard_trial(h, offset, format("discard at %+ld", offset));
    auto [it, added] = took_first.emplace(trial.offset, trial.took_first);
    if (!added && it->second != trial.took_first)
      h.fail(format("discards %ld cycles after the submit removed A once and B once", trial.offset));
  }

  // Find the first offset where the take goes first
  std::string line;
  for (const auto& [offset, first] : took_first) line += format(" %ld:%c", offset, first ? 'A' : 'B');
  progress(format("page used by discard offset:%s", line.c_str()));
  long meeting = LONG_MIN;
  bool seen_first = false;
  for (const auto& [offset, first] : took_first) {
    if (!first && seen_first) h.fail(format("discard %ld cycles after the submit removed A after a later take", offset));
    if (first && !seen_first) meeting = offset;
    seen_first |= first;
  }
  if (meeting == LONG_MIN || took_first.begin()->second)
    throw TestFailure(format("test setup: the used page does not change between offsets %ld and %ld",
                             took_first.begin()->first, took_first.rbegin()->first));
  progress(format("[%llu] the discard %ld cycles after the submit meets the take", (unsigned long long)h.cycle(),
                  meeting));

  // Repeat the meeting, where the job must use A and the discard remove B
  for (unsigned round = 0; round < kMeetings; ++round) {
    const MeetTrial trial = discard_trial(h, meeting, format("discard meeting the take, round %u", round));
    if (trial.offset != meeting) throw TestFailure("test setup: the discard handshake moved between rounds");
    if (!trial.took_first) h.fail("discard in the cycle of the take removed the page the job took");
  }
  progress(format("[%llu] discard met the take %u more times, the job kept A and B was removed",
                  (unsigned long long)h.cycle(), kMeetings));
}

// Header pile-up

// Every partition fills its first page within one pass over the partitions,
// so that every first page closes in the same short window. The ring is
// filled before the submit, so the first closes are not held up by pushes.
void close_burst(Harness& h, unsigned bits, unsigned extra_rounds) {
  for (unsigned i = ring.pages.queued.size(); i < lhj::kPageRingDepth; ++i)
    push_page(h, ring.pages, new_page(LHJ_PAGE_4K));
  lhj::Job j = make_job(h, 0, LHJ_TUPLE_64, bits, LHJ_PAGE_4K);
  j.length = (j.page_tuples() + extra_rounds) * j.partitions();
  write_round_robin(h, j, j.partitions());
  Run run = start_job(h, j, format("%u partitions closing together", j.partitions()));
  run.offered.assign(ring.pages.queued.begin(), ring.pages.queued.end());
  std::deque<lhj::RingPage> supply;
  for (uint64_t i = run.offered.size(); i < run.expected.pages_needed; ++i) supply.push_back(new_page(LHJ_PAGE_4K));
  finish_job(h, run, supply, 40ull * j.length + 100000);
}

void test_paged_close_burst(Harness& h) {
  require_paged_build(h);
  ring = Ring{};
  h.hbm.config = HbmConfig{};
  h.hbm.config.backpressure = true;
  h.hbm.config.gaps = true;
  h.hbm.config.ready_probability = 0.4;
  close_burst(h, 10, 4);
}

// Write-only backpressure: AWREADY and WREADY are throttled and write
// responses withheld, while reads run at full rate, so the data of a whole
// round of closing pages reaches the write channel while it is busy.
void write_throttle(Harness& h, double ready, double withhold) {
  h.hbm.config = HbmConfig{};
  h.hbm.config.backpressure = true;
  h.hbm.config.gaps = true;
  h.hbm.config.channels = kChannelsWrite | kChannelB;
  h.hbm.config.ready_probability = ready;
  h.hbm.config.gap_probability = withhold;
}

void test_paged_lines_held(Harness& h) {
  require_paged_build(h);
  ring = Ring{};
  write_throttle(h, 0.3, 0.5);
  close_burst(h, 10, 4);
}

void test_paged_close_queue(Harness& h) {
  require_paged_build(h);
  ring = Ring{};
  write_throttle(h, 0.15, 0.75);
  close_burst(h, 12, 2);
}

// Take backlog

// Every partition fills its first 4K page round robin and opens its second
// page with its last tuple. An 8K page between the first and the second pages
// holds that last round back, so its lines wait in flush and take their pages
// one a cycle once the 8K page is discarded. Takes of second pages read and
// write the page count two cycles apart, so they queue behind each other.
struct Backlog {
  Run run;
  lhj::RingPage odd;
};

Backlog hold_last_round(Harness& h, unsigned code, unsigned bits, const std::string& label) {
  if (page_count(h) != 0 || !ring.pages.queued.empty()) throw TestFailure("test setup: the ring must start empty");
  lhj::Job j = make_job(h, 0, code, bits, LHJ_PAGE_4K);
  j.length = (j.page_tuples() + 1) * j.partitions();
  write_round_robin(h, j, j.partitions());

  // Fill the ring with the first pages, the 8K page and the second pages
  std::vector<lhj::RingPage> first, second;
  for (unsigned p = 0; p < j.partitions(); ++p) first.push_back(new_page(LHJ_PAGE_4K));
  const lhj::RingPage odd = new_page(LHJ_PAGE_8K);
  for (unsigned p = 0; p < j.partitions(); ++p) second.push_back(new_page(LHJ_PAGE_4K));
  for (const auto& page : first) push_page(h, ring.pages, page);
  push_page(h, ring.pages, odd);
  for (const auto& page : second) push_page(h, ring.pages, page);

  Run run = start_job(h, j, label);
  if (run.expected.pages_needed != 2ull * j.partitions()) throw TestFailure("test setup: the job must take two pages a partition");
  run.offered = first;
  run.offered.insert(run.offered.end(), second.begin(), second.end());

  // Wait until the job waits on the 8K page and its writes have stopped
  h.set_deadline(h.cycle() + 40ull * j.length + 20000, format("the wait of '%s' on the 8K page", label.c_str()));
  while (!(h.read_reg(LHJ_REG_STATUS) & LHJ_STATUS_PAGE_WAIT)) h.step(16);
  while (true) {
    h.step(32);
    const uint64_t last_aw = h.hbm.writes().empty() ? 0 : h.hbm.writes().back().aw_cycle;
    if (h.cycle() > last_aw + 300 && h.hbm.writes_outstanding() == 0) break;
  }
  h.clear_deadline();
  if (h.completions_waiting()) h.fail(format("'%s' completed while it waited on the 8K page", label.c_str()));
  const lhj::RingPage head = read_head(h);
  if (!(head == odd))
    h.fail(format("PAGE_HEAD reads %s while '%s' waits, expected the 8K page %s", page_text(head).c_str(),
                  label.c_str(), page_text(odd).c_str()));
  progress(format("[%llu] '%s' waits on the 8K page with %llu of %llu pages taken", (unsigned long long)h.cycle(),
                  label.c_str(), (unsigned long long)(ring.pages.queued.size() - page_count(h)),
                  (unsigned long long)run.expected.pages_needed));
  return {run, odd};
}

// Release the held round by discarding the 8K page, and return the handshake
uint64_t release_round(Harness& h, Backlog& backlog) {
  const uint64_t handshake = discard_at(h, h.cycle());
  forget_page(ring.pages, backlog.odd);
  h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH);
  return handshake;
}

void run_backlogs(Harness& h, unsigned code, double w_ready) {
  require_paged_build(h);
  ring = Ring{};
  h.lite_random = false;
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.hbm.config.fixed_cycles = 40;
  if (w_ready < 1.0) {
    h.hbm.config.backpressure = true;
    h.hbm.config.channels = kChannelW;
    h.hbm.config.ready_probability = w_ready;
  }

  for (unsigned bits : {2u, 3u, 4u, 5u}) {
    Backlog backlog = hold_last_round(h, code, bits, format("last round of %u partitions held", 1u << bits));
    const uint64_t handshake = release_round(h, backlog);
    progress(format("[%llu] 8K page discarded at cycle %llu", (unsigned long long)h.cycle(),
                    (unsigned long long)handshake));
    std::deque<lhj::RingPage> none;
    finish_job(h, backlog.run, none, 40000);
  }
}

// 16-byte tuples, so each held line is one beat and a partial line of the drain
void test_paged_take_queue_full(Harness& h) { run_backlogs(h, LHJ_TUPLE_16, 1.0); }

// 64-byte tuples with WREADY throttled. The held lines keep flush full, so the
// headers of their closed pages wait in meta, the phase moves on once the
// lines have their AWs, and the directory walk starts while the last page
// counts are still read and written.
void test_paged_take_walk(Harness& h) { run_backlogs(h, LHJ_TUPLE_64, 0.25); }

// Abort while the released round takes its pages
// The job waits on the 8K page, the discard releases it and ABORT is
// presented offset cycles after the EVENTS write that follows the discard.
// Each aborted job is checked for its status and the bounds of its writes,
// and the same job then runs clean.
void test_paged_abort_takes(Harness& h) {
  require_paged_build(h);
  ring = Ring{};
  h.lite_random = false;
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.hbm.config.fixed_cycles = 40;
  const unsigned bits = 3;
  const unsigned last_offset = unsigned(h.plusarg("offsets", 24));

  for (unsigned offset = 0; offset <= last_offset; ++offset) {
    Backlog backlog = hold_last_round(h, LHJ_TUPLE_16, bits, format("abort %u cycles after the release", offset));
    Run& run = backlog.run;
    const uint64_t discard = release_round(h, backlog);
    const uint64_t abort = write_at(h, LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT, h.cycle() + offset);

    // Take the ABORTED completion
    h.set_deadline(h.cycle() + 5000, format("completion of '%s'", run.label.c_str()));
    while (!h.completions_waiting()) h.step(8);
    h.clear_deadline();
    const Completion record = h.pop_completion();
    if (record.tag != run.job.tag || record.status != LHJ_STATUS_ABORTED || record.count != 0)
      h.fail(format("'%s' completed with tag %u status 0x%02x count %u, expected tag %u status 0x%02x count 0",
                    run.label.c_str(), record.tag, record.status, record.count, run.job.tag, LHJ_STATUS_ABORTED));
    h.step(200);
    if (h.hbm.writes_outstanding() || h.hbm.reads_outstanding())
      h.fail(format("'%s' left %zu writes and %zu reads outstanding after its completion", run.label.c_str(),
                    h.hbm.writes_outstanding(), h.hbm.reads_outstanding()));

    // Check the pages taken and the bounds of the writes
    const unsigned count = page_count(h);
    const uint64_t taken = ring.pages.queued.size() - std::min<uint64_t>(count, ring.pages.queued.size());
    if (count > ring.pages.queued.size() || taken < run.job.partitions() || taken > run.expected.pages_needed)
      h.fail(format("'%s' took %llu pages with PAGE_COUNT %u, expected %u to %llu", run.label.c_str(),
                    (unsigned long long)taken, count, run.job.partitions(),
                    (unsigned long long)run.expected.pages_needed));
    ring.pages.queued.erase(ring.pages.queued.begin(), ring.pages.queued.begin() + taken);
    std::vector<uint64_t> written;
    const auto& bytes = h.hbm.byte_writes();
    for (size_t i = run.bytes_begin; i < bytes.size(); ++i) written.push_back(bytes[i].addr);
    const lhj::PagedCheck check = lhj::check_paged_bounds(run.job, run.offered, taken, written);
    if (!check.ok())
      h.fail(format("'%s': %zu writes out of bounds, first: %s", run.label.c_str(), check.findings.size(),
                    check.findings[0].text.c_str()));
    progress(format("[%llu] '%s': discard at %llu, ABORT at %llu, %llu pages taken, %zu bytes written",
                    (unsigned long long)h.cycle(), run.label.c_str(), (unsigned long long)discard,
                    (unsigned long long)abort, (unsigned long long)taken, written.size()));

    // Empty the ring and run the same job clean
    while (!ring.pages.queued.empty()) discard_head(h, ring.pages, ring.pages.queued.front());
    h.hbm.clear_logs();
    Backlog clean = hold_last_round(h, LHJ_TUPLE_16, bits, format("clean job after the abort at offset %u", offset));
    release_round(h, clean);
    std::deque<lhj::RingPage> none;
    finish_job(h, clean.run, none, 20000);
  }
}

const RegisterTests registration{
    {"paged_meet_discard", "paged build: PAGE_DISCARD in the cycle the job takes the head page",
     test_paged_meet_discard},
    {"paged_close_burst", "paged build: many pages closing together under write backpressure",
     test_paged_close_burst},
    {"paged_lines_held", "paged build: 1024 pages closing together with only the write channel throttled",
     test_paged_lines_held},
    {"paged_close_queue", "paged build: 4096 pages closing together with the write channel throttled hard",
     test_paged_close_queue},
    {"paged_take_queue_full", "paged build: a held round of second pages taken back to back from 16-byte lines",
     test_paged_take_queue_full},
    {"paged_take_walk", "paged build: a held round of second pages still taken when the directory walk starts",
     test_paged_take_walk},
    {"paged_abort_takes", "paged build: ABORT swept over a round of second pages being taken",
     test_paged_abort_takes},
};

}  // namespace

}  // namespace tb
