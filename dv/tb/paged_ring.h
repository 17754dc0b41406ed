// Paged build test helpers

#pragma once

#include <algorithm>
#include <deque>
#include <string>
#include <vector>

#include "harness.h"
#include "job_runner.h"
#include "lhj_regs.h"

namespace tb {

inline lhj::ModelOptions paged_options() {
  lhj::ModelOptions options;
  options.build = lhj::Build::Paged;
  options.fill_byte_map = false;
  return options;
}

inline std::string page_text(const lhj::RingPage& page) {
  return format("%s/%uK", hex(page.addr).c_str(), 4u << page.size_code);
}

inline std::string describe_paged(const lhj::Job& j) { return describe(j) + format(" page code %u", j.page_code); }

inline void require_paged_build(Harness& h) {
  const uint32_t info = h.read_reg(LHJ_REG_BUILD_INFO);
  if (!(info & LHJ_BUILD_INFO_PAGED)) h.fail(format("BUILD_INFO reads %s, not the paged build", hex(info).c_str()));
}

// Testbench copy of the free-page ring. queued holds the pages pushed and not
// yet known to be taken or discarded, oldest first, and offered the pages
// that the running job may take, in ring order.
struct RingMirror {
  std::deque<lhj::RingPage> queued;
  std::vector<lhj::RingPage> offered;
  uint32_t push_high = 0;
};

// Write PAGE_PUSH_HI unless it already holds the page's upper address bits
inline void set_push_high(Harness& h, RingMirror& ring, const lhj::RingPage& page) {
  const uint32_t high = LHJ_PAGE_PUSH_HI(page.addr);
  if (high == ring.push_high) return;
  h.write_reg(LHJ_REG_PAGE_PUSH_HI, high);
  ring.push_high = high;
}

// Write the push registers without recording the page, as for a push into a full ring
inline void write_push(Harness& h, RingMirror& ring, const lhj::RingPage& page) {
  set_push_high(h, ring, page);
  h.write_reg(LHJ_REG_PAGE_PUSH_LO, LHJ_PAGE_PUSH_LO(page.addr, page.size_code));
}

// Push a page into a ring that has room
inline void push_page(Harness& h, RingMirror& ring, const lhj::RingPage& page) {
  write_push(h, ring, page);
  ring.queued.push_back(page);
  ring.offered.push_back(page);
}

inline unsigned page_count(Harness& h) { return h.read_reg(LHJ_REG_PAGE_COUNT) & LHJ_PAGE_COUNT_MASK; }

inline lhj::RingPage read_head(Harness& h) {
  const uint32_t low = h.read_reg(LHJ_REG_PAGE_HEAD_LO);
  const uint32_t high = h.read_reg(LHJ_REG_PAGE_HEAD_HI);
  return {(uint64_t(LHJ_PAGE_HEAD_ADDR_HI(high)) << 32) | LHJ_PAGE_HEAD_ADDR_LO(low), LHJ_PAGE_HEAD_SIZE(low)};
}

// Take a page that the head registers show out of the mirror after its discard
inline void forget_page(RingMirror& ring, const lhj::RingPage& page) {
  auto it = std::find(ring.queued.begin(), ring.queued.end(), page);
  if (it == ring.queued.end()) throw TestFailure("test setup: discarded page not in the ring mirror");
  ring.queued.erase(it);
}

// Check the head page against want and discard it
inline void discard_head(Harness& h, RingMirror& ring, const lhj::RingPage& want) {
  const lhj::RingPage head = read_head(h);
  if (!(head == want))
    h.fail(format("PAGE_HEAD reads %s, expected %s", page_text(head).c_str(), page_text(want).c_str()));
  h.write_reg(LHJ_REG_PAGE_DISCARD, 1);
  forget_page(ring, want);
}

// Clear the logs and the checker's job state, and let reads touch the inputs of the jobs
inline void arm_jobs(Harness& h, const std::vector<lhj::Job>& jobs) {
  h.hbm.clear_logs();
  h.checker.read_windows.clear();
  h.checker.request_valid_cycles = 0;
  h.checker.error_seen = false;
  for (const lhj::Job& j : jobs) h.checker.read_windows.push_back({j.in_addr, j.in_addr + j.in_bytes()});
}

// Submit a paged job and print it
inline void start_paged(Harness& h, const lhj::Job& j, const std::string& label) {
  h.submit(j);
  progress(format("[%llu] submit '%s': %s", (unsigned long long)h.cycle(), label.c_str(), describe_paged(j).c_str()));
}

}  // namespace tb
