// Requests that meet in one cycle

#include <algorithm>
#include <climits>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "job_runner.h"
#include "lhj_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kInputBase = 0x1000'0000'0000ull;
constexpr uint64_t kOutputBase = 0x2000'0000'0000ull;
constexpr uint64_t kMetaBase = 0x3000'0000'0000ull;
constexpr uint64_t kSlotStride = 0x10'0000ull;

constexpr unsigned kFabricCycles = 40;
constexpr unsigned kQuietCycles = 100;
constexpr unsigned kReleaseLead = 48;
constexpr long kFirstOffset = -4;
constexpr long kLastOffset = 32;
constexpr unsigned kMeetings = 4;

unsigned next_slot = 0;
uint16_t next_tag = 1;

// Zero-length job in a fresh slot, which writes its metadata alone
lhj::Job empty_job(bool irq = false) {
  const unsigned slot = next_slot++;
  lhj::Job j;
  j.in_addr = kInputBase + slot * kSlotStride;
  j.out_addr = kOutputBase + slot * kSlotStride;
  j.meta_addr = kMetaBase + slot * kSlotStride;
  j.length = 0;
  j.bits = 1;
  j.tag = next_tag++;
  j.irq = irq;
  return j;
}

// Job that validation rejects, so it completes without touching memory
lhj::Job rejected_job() {
  lhj::Job j = empty_job();
  j.bits = 0;
  return j;
}

// Completion records expected in the queue, oldest first
class Queue {
 public:
  explicit Queue(Harness& h) : h_(h) {}

  void post(const JobCase& c) { records_.push_back(c); }
  void drop_head() { records_.pop_front(); }
  size_t size() const { return records_.size(); }

  // Pop the head record through the registers and check it
  void pop() {
    if (records_.empty()) throw TestFailure("test setup: pop with no record expected");
    const JobCase c = records_.front();
    records_.pop_front();
    const Completion record = h_.pop_completion();
    if (record.tag != c.job.tag || record.status != c.expect_status || record.count != c.expect_count)
      h_.fail(format("completion tag %u status 0x%02x count %u, expected '%s' with tag %u status 0x%02x count %u",
                     record.tag, record.status, record.count, c.label.c_str(), c.job.tag, c.expect_status,
                     c.expect_count));
  }

  // Check the count and the head record without popping
  void expect(const std::string& when) {
    const unsigned count = h_.completions_waiting();
    if (count != records_.size())
      h_.fail(format("CPL_COUNT %u %s, expected %zu", count, when.c_str(), records_.size()));
    const uint32_t head = h_.read_reg(LHJ_REG_CPL_HEAD_LO);
    const uint16_t want = records_.empty() ? 0 : records_.front().job.tag;
    if (LHJ_CPL_TAG(head) != want)
      h_.fail(format("CPL_HEAD_LO tag %u %s, expected %u", LHJ_CPL_TAG(head), when.c_str(), want));
  }

 private:
  Harness& h_;
  std::deque<JobCase> records_;
};

// Fabric timing

void quiet_fabric(Harness& h) {
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.hbm.config.fixed_cycles = kFabricCycles;
  h.hbm.clear_logs();
  h.checker.read_windows.clear();
}

// Wait until the running job has issued every write and waits for the responses
unsigned wait_held(Harness& h, const std::string& what) {
  h.set_deadline(h.cycle() + 20000, what);
  unsigned quiet = 0;
  while (quiet < kQuietCycles) {
    h.step();
    const PortSample& s = h.sample();
    const bool moving = s.ar_valid || s.aw_valid || s.w_valid;
    const bool settled = h.hbm.writes_outstanding() > 0 && !h.checker.aw_without_data() && !h.hbm.unmatched_w_beats();
    quiet = moving || !settled ? 0 : quiet + 1;
  }
  h.clear_deadline();
  return unsigned(h.hbm.writes_outstanding());
}

struct Meeting {
  uint64_t last_response = 0;
  uint64_t handshake = 0;
  uint64_t next_aw = 0;
  long offset() const { return long(handshake) - long(last_response); }
};

// Release the held write responses one per cycle, and hand a register write
// over `offset` cycles after the last of them. The responses of the next job
// are held again at once.
Meeting meet(Harness& h, unsigned lag, uint32_t addr, uint32_t data, long offset, const std::string& what) {
  const unsigned held = wait_held(h, what);
  const uint64_t release = h.cycle() + kReleaseLead;
  const uint64_t last = release + held - 1;
  const uint64_t present = uint64_t(long(last) + offset - long(lag));
  if (present < h.cycle()) throw TestFailure("test setup: the write would be presented in the past");

  Meeting m;
  LiteDrive& lite = h.lite;
  unsigned responses = 0;
  bool pending = true;
  h.set_deadline(h.cycle() + 4000, what);
  while (pending || responses < held || !m.next_aw) {
    if (h.cycle() == release) h.hbm.hold_b = false;
    if (h.cycle() == present) {
      lite.aw_valid = lite.w_valid = lite.b_ready = true;
      lite.aw_addr = uint16_t(addr);
      lite.w_data = data;
      lite.w_strb = 0xF;
    }
    h.step();
    const PortSample& s = h.sample();
    const uint64_t cycle = h.cycle() - 1;
    if (s.b_valid && s.b_ready && ++responses == held) {
      m.last_response = cycle;
      h.hbm.hold_b = true;
    }
    if (m.last_response && !m.next_aw && s.aw_valid && s.aw_ready) m.next_aw = cycle;
    if (lite.aw_valid && s.lite_aw_ready) lite.aw_valid = false, m.handshake = std::max(m.handshake, cycle);
    if (lite.w_valid && s.lite_w_ready) lite.w_valid = false, m.handshake = std::max(m.handshake, cycle);
    if (lite.b_ready && s.lite_b_valid) {
      if (s.lite_b_resp != kRespOkay) h.fail(format("register write %s response %u", hex(addr).c_str(), s.lite_b_resp));
      lite.b_ready = false;
      pending = false;
    }
    // Stop following when no job comes next
    if (m.last_response && !m.next_aw && cycle > m.last_response + 400 && h.hbm.writes_outstanding() == 0) break;
  }
  h.clear_deadline();
  if (m.last_response != last || m.offset() != offset)
    throw TestFailure(format("test setup: write handshake at %llu and last response at %llu, planned %llu and %llu",
                             (unsigned long long)m.handshake, (unsigned long long)m.last_response,
                             (unsigned long long)(last + offset), (unsigned long long)last));
  return m;
}

// Largest offset with the outcome set, where every smaller offset has it set
// and every larger one clear
long boundary(Harness& h, const std::map<long, bool>& outcomes, const char* what) {
  std::string line;
  for (const auto& [offset, set] : outcomes) line += format(" %ld:%c", offset, set ? '1' : '0');
  progress(format("%s by offset:%s", what, line.c_str()));
  long last_set = LONG_MIN;
  bool cleared = false;
  for (const auto& [offset, set] : outcomes) {
    if (set && cleared) h.fail(format("%s is not monotonic in the offset (set again at %ld)", what, offset));
    if (set) last_set = offset;
    cleared = cleared || !set;
  }
  if (last_set == LONG_MIN || !cleared)
    throw TestFailure(format("test setup: %s does not change between offsets %ld and %ld", what, kFirstOffset,
                             kLastOffset));
  return last_set;
}

// Completion queue

void test_meet_pop_post(Harness& h) {
  quiet_fabric(h);
  const unsigned lag = write_lag(h);
  Queue queue(h);
  std::vector<JobCase> jobs;
  h.hbm.hold_b = true;

  // Find the pop that meets the post, where a pop on the empty queue leaves the record
  std::map<long, bool> kept;
  for (long offset = kFirstOffset; offset <= kLastOffset; ++offset) {
    jobs.push_back(prepare(h, empty_job(), format("empty queue, pop at %+ld", offset)));
    h.submit(jobs.back().job);
    meet(h, lag, LHJ_REG_CPL_POP, 1, offset, "pop on the empty queue");
    const unsigned count = h.completions_waiting();
    if (count > 1) h.fail(format("CPL_COUNT %u after one completion and a pop", count));
    kept[offset] = count == 1;
    if (count == 1) {
      queue.post(jobs.back());
      queue.pop();
    }
  }
  const long meeting = boundary(h, kept, "record left by a pop on the empty queue");
  progress(format("[%llu] the pop handed over %ld cycles after the last write response meets the post",
                  (unsigned long long)h.cycle(), meeting));

  // Meet the post with one to three records waiting
  unsigned meetings = 0;
  for (unsigned waiting = 1; waiting <= 3; ++waiting) {
    while (queue.size() < waiting) {
      jobs.push_back(prepare(h, rejected_job(), "rejected job to fill the queue"));
      h.submit(jobs.back().job);
      queue.post(jobs.back());
      h.set_deadline(h.cycle() + 2000, "the rejected job");
      while (h.completions_waiting() < queue.size()) h.step(8);
      h.clear_deadline();
    }
    for (unsigned round = 0; round < kMeetings; ++round) {
      queue.expect("before the meeting");
      jobs.push_back(prepare(h, empty_job(), format("%u waiting, pop meets the post", waiting)));
      h.submit(jobs.back().job);
      meet(h, lag, LHJ_REG_CPL_POP, 1, meeting, "pop meeting the post");
      queue.drop_head();
      queue.post(jobs.back());
      queue.expect(format("after a pop met the post with %u records waiting", waiting));
      ++meetings;
    }
  }
  progress(format("[%llu] pop met the post %u times with 1 to 3 records waiting", (unsigned long long)h.cycle(),
                  meetings));

  while (queue.size()) queue.pop();
  queue.expect("after the drain");
  h.hbm.hold_b = false;
  check_jobs(h, jobs);
}

void test_meet_set_clear(Harness& h) {
  quiet_fabric(h);
  const unsigned lag = write_lag(h);
  Queue queue(h);
  std::vector<JobCase> jobs;
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);
  h.hbm.hold_b = true;

  // Clear EVENTS bit 0 around the completion that sets it
  auto trial = [&](long offset, const char* label) {
    h.write_reg(LHJ_REG_EVENTS, 0x7);
    expect_reg(h, LHJ_REG_EVENTS, 0x7, 0, "EVENTS before the completion");
    jobs.push_back(prepare(h, empty_job(true), format("%s at %+ld", label, offset)));
    h.submit(jobs.back().job);
    queue.post(jobs.back());
    meet(h, lag, LHJ_REG_EVENTS, LHJ_EVENT_COMPLETION, offset, label);
    const bool set = (h.read_reg(LHJ_REG_EVENTS) & LHJ_EVENT_COMPLETION) != 0;
    h.step(2);
    if (h.sample().irq != set) h.fail(format("irq_o %s with EVENTS bit 0 %s", h.sample().irq ? "high" : "low",
                                             set ? "set" : "clear"));
    queue.pop();
    return set;
  };

  std::map<long, bool> kept;
  for (long offset = kFirstOffset; offset <= kLastOffset; ++offset) kept[offset] = trial(offset, "clear of bit 0");
  const long meeting = boundary(h, kept, "EVENTS bit 0 after the clear");
  progress(format("[%llu] the clear handed over %ld cycles after the last write response meets the set",
                  (unsigned long long)h.cycle(), meeting));

  // Repeat the meeting, where the bit must stay set
  for (unsigned round = 0; round < kMeetings; ++round)
    if (!trial(meeting, "clear meeting the set")) h.fail("EVENTS bit 0 cleared by a clear in the cycle that set it");
  progress(format("[%llu] clear met the set %u times and the bit stayed set", (unsigned long long)h.cycle(),
                  kMeetings + 1));

  h.write_reg(LHJ_REG_EVENTS, 0x7);
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  h.hbm.hold_b = false;
  queue.expect("at the end");
  check_jobs(h, jobs);
}

// Descriptor ring

void stage(Harness& h, const lhj::Job& j) {
  const auto words = j.descriptor();
  for (unsigned word = 0; word < LHJ_DESC_WORDS; ++word) h.write_reg(LHJ_REG_DESC(word), words[word]);
}

void test_meet_submit_take(Harness& h) {
  quiet_fabric(h);
  const unsigned lag = write_lag(h);
  std::deque<JobCase> order;
  std::vector<JobCase> jobs;
  std::vector<lhj::Job> dropped;
  auto queue_job = [&](const std::string& label) {
    jobs.push_back(prepare(h, empty_job(), label));
    order.push_back(jobs.back());
    return jobs.back().job;
  };
  auto pop_next = [&]() {
    const JobCase c = order.front();
    order.pop_front();
    h.set_deadline(h.cycle() + 4000, "the completion of " + c.label);
    while (!h.completions_waiting()) h.step(8);
    h.clear_deadline();
    const Completion record = h.pop_completion();
    if (record.tag != c.job.tag || record.status != 0 || record.count != 0)
      h.fail(format("completion tag %u status 0x%02x count %u, expected '%s' with tag %u", record.tag, record.status,
                    record.count, c.label.c_str(), c.job.tag));
  };

  // Fill the ring behind a held job
  h.hbm.hold_b = true;
  h.submit(queue_job("first held job"));
  for (unsigned i = 0; i < kRingDepth; ++i) h.submit(queue_job(format("ring job %u", i)));
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, kRingDepth, "RING_COUNT with the ring full");
  progress(format("[%llu] ring full behind a held job", (unsigned long long)h.cycle()));

  // Submit a staged job into the full ring and refill the ring after a drop
  auto submit_full = [&](long offset) {
    const lhj::Job job = empty_job();
    stage(h, job);
    h.write_reg(LHJ_REG_EVENTS, 0x7);
    meet(h, lag, LHJ_REG_SUBMIT, 1, offset, "submit into the full ring");
    const bool drop = (h.read_reg(LHJ_REG_EVENTS) & LHJ_EVENT_SUBMIT_OVERFLOW) != 0;
    expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, drop ? kRingDepth - 1 : kRingDepth,
               format("RING_COUNT after a %s submit at %+ld", drop ? "dropped" : "accepted", offset));
    pop_next();
    if (drop) {
      dropped.push_back(job);
      h.submit(queue_job(format("refill after the drop at %+ld", offset)));
    } else {
      jobs.push_back(prepare(h, job, format("submit into the full ring at %+ld", offset)));
      order.push_back(jobs.back());
    }
    return drop;
  };

  // Find the submit that meets the take, the last one the full ring drops
  std::map<long, bool> drops;
  for (long offset = kFirstOffset; offset <= kLastOffset; ++offset) drops[offset] = submit_full(offset);
  const long take = boundary(h, drops, "submit dropped by the full ring");
  progress(format("[%llu] the submit handed over %ld cycles after the last write response meets the take",
                  (unsigned long long)h.cycle(), take));
  for (unsigned round = 0; round < kMeetings; ++round)
    if (!submit_full(take)) h.fail("submit in the cycle of the take accepted by the full ring");
  progress(format("[%llu] submit met the take of a full ring %u times and was dropped", (unsigned long long)h.cycle(),
                  kMeetings + 1));

  // Let the ring run down to a few descriptors
  h.hbm.hold_b = false;
  do pop_next();
  while ((h.read_reg(LHJ_REG_RING_COUNT) & 0x7F) > 3);
  h.hbm.hold_b = true;
  wait_held(h, "the job after the run-down");
  const unsigned waiting = h.read_reg(LHJ_REG_RING_COUNT) & 0x7F;
  if (waiting == 0) throw TestFailure("test setup: the ring ran empty");
  progress(format("[%llu] ring down to %u descriptors", (unsigned long long)h.cycle(), waiting));

  // Submit into the ring with room, where both the submit and the take count
  auto submit_room = [&](long offset) {
    const lhj::Job job = empty_job();
    stage(h, job);
    h.write_reg(LHJ_REG_EVENTS, 0x7);
    const Meeting m = meet(h, lag, LHJ_REG_SUBMIT, 1, offset, "submit while jobs wait");
    expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_SUBMIT_OVERFLOW, 0, "EVENTS bit 2 after a submit into a ring with room");
    expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, waiting, format("RING_COUNT after a submit at %+ld", offset));
    jobs.push_back(prepare(h, job, format("submit while jobs wait at %+ld", offset)));
    order.push_back(jobs.back());
    pop_next();
    return m.next_aw - m.last_response;
  };

  // Sweep the offsets before the take, then meet it again
  std::map<long, uint64_t> starts;
  for (long offset = take - 24; offset <= take + 4; ++offset) starts[offset] = submit_room(offset);
  for (unsigned round = 0; round < kMeetings; ++round) submit_room(take);
  std::string line;
  for (const auto& [offset, delay] : starts) line += format(" %ld:%llu", offset, (unsigned long long)delay);
  progress(format("cycles from the last response to the next job's first AW, by submit offset:%s", line.c_str()));
  progress(format("[%llu] submit met the take of a ring with room %u times", (unsigned long long)h.cycle(),
                  kMeetings + 1));

  // Drain and check that no dropped descriptor ran
  h.hbm.hold_b = false;
  while (!order.empty()) pop_next();
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT after the drain");
  h.step(500);
  for (const lhj::Job& j : dropped)
    for (const WriteRecord& w : h.hbm.writes())
      if (w.addr >= j.meta_addr && w.addr < j.meta_addr + j.meta_bytes())
        h.fail(format("dropped descriptor with tag %u wrote its metadata", j.tag));
  progress(format("%zu submits dropped, %zu jobs completed in order", dropped.size(), jobs.size()));
  check_jobs(h, jobs);
}

// Drain merges

struct BurstShare {
  unsigned full_shared = 0;
  unsigned chained = 0;
};

// Count output bursts with tuples of several partitions
BurstShare shared_bursts(const Harness& h, const JobCase& c) {
  const lhj::Job& j = c.job;
  const uint64_t out_end = j.out_addr + j.in_bytes();
  std::vector<uint32_t> starts(j.partitions(), 0);
  for (unsigned p = 1; p < j.partitions(); ++p) starts[p] = starts[p - 1] + c.expected.counts[p - 1];

  std::map<uint32_t, std::set<unsigned>> parts;
  std::map<uint32_t, unsigned> strobes;
  for (const ByteWrite& w : h.hbm.byte_writes()) {
    if (w.addr < j.out_addr || w.addr >= out_end) continue;
    const uint32_t tuple = uint32_t((w.addr - j.out_addr) / j.tuple_bytes());
    parts[w.burst].insert(unsigned(std::upper_bound(starts.begin(), starts.end(), tuple) - starts.begin()) - 1);
    ++strobes[w.burst];
  }
  BurstShare share;
  for (const auto& [burst, set] : parts) {
    if (set.size() >= 2 && strobes[burst] == 64) ++share.full_shared;
    if (set.size() >= 3) ++share.chained;
  }
  return share;
}

void test_meet_merge(Harness& h) {
  h.hbm.config = HbmConfig{};
  constexpr unsigned kAttempts = 8;
  BurstShare total;
  for (unsigned attempt = 0; attempt < kAttempts && !(total.full_shared && total.chained); ++attempt) {
    const unsigned code = attempt % 2 ? LHJ_TUPLE_16 : LHJ_TUPLE_8;
    const unsigned bits = 8 + unsigned(h.rng.below(3));

    // Give every partition zero to three tuples in a random input order
    std::vector<unsigned> keys;
    for (unsigned p = 0; p < (1u << bits); ++p) {
      const unsigned count = h.rng.below(8) ? 1 + unsigned(h.rng.below(3)) : 0;
      keys.insert(keys.end(), count, p);
    }
    for (size_t i = keys.size(); i > 1; --i) std::swap(keys[i - 1], keys[h.rng.below(i)]);

    lhj::Job j = empty_job();
    j.in_addr += 8 * h.rng.below(8);
    j.out_addr += 64 * h.rng.below(16);
    j.length = uint32_t(keys.size());
    j.tuple_code = code;
    j.bits = bits;
    j.shift = unsigned(h.rng.below(64 - bits + 1));
    const uint64_t mask = ((1ull << bits) - 1) << j.shift;
    for (uint32_t i = 0; i < j.length; ++i) {
      const uint64_t key = (h.rng.next() & ~mask) | (uint64_t(keys[i]) << j.shift);
      const uint64_t addr = j.in_addr + uint64_t(i) * j.tuple_bytes();
      for (unsigned b = 0; b < j.tuple_bytes(); ++b)
        h.memory.write(addr + b, b < 8 ? uint8_t(key >> (8 * b)) : uint8_t(h.rng.next()));
    }

    JobCase c = prepare(h, j, format("%u partitions of 0 to 3 tuples", 1u << bits));
    run_one(h, c);
    const BurstShare share = shared_bursts(h, c);
    progress(format("[%llu] %u full lines shared by partitions, %u lines with three or more partitions",
                    (unsigned long long)h.cycle(), share.full_shared, share.chained));
    total.full_shared += share.full_shared;
    total.chained += share.chained;
  }
  if (!total.full_shared || !total.chained)
    throw TestFailure(format("test setup: %u jobs gave %u full shared lines and %u lines of three partitions",
                             kAttempts, total.full_shared, total.chained));
}

const RegisterTests registration{
    {"meet_pop_post", "CPL_POP in the cycle a completion is posted", test_meet_pop_post},
    {"meet_set_clear", "clear of EVENTS bit 0 in the cycle a completion sets it", test_meet_set_clear},
    {"meet_submit_take", "submit in the cycle a descriptor is taken, full ring and ring with room",
     test_meet_submit_take},
    {"meet_merge", "small partitions sharing output lines in the drain", test_meet_merge},
};

}  // namespace

}  // namespace tb
