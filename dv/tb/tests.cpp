// Top-level tests

#include "tests.h"

#include <algorithm>
#include <cmath>

#include "job_builder.h"
#include "job_runner.h"
#include "lhj_regs.h"

namespace tb {

namespace {

constexpr uint64_t kAddressLimit = 1ull << 48;

// Count pairs of one partition in one lane group whose first tuple fills the last slot of a line
unsigned count_crossings(const lhj::Job& j, const std::vector<unsigned>& parts) {
  const unsigned size = j.tuple_bytes();
  const unsigned group = std::max(1u, kBeatBytes / size);
  std::vector<uint32_t> next(1u << j.bits, 0);
  for (unsigned p : parts) ++next[p];
  uint32_t total = 0;
  for (auto& value : next) {
    const uint32_t count = value;
    value = total;
    total += count;
  }
  unsigned crossings = 0;
  for (size_t i = 0; i < parts.size(); ++i) {
    const uint32_t position = next[parts[i]]++;
    const bool last_slot = (j.out_addr + uint64_t(position) * size) % 64 == 64 - size;
    const bool same_group = (i + 1) % group != 0 && i + 1 < parts.size();
    if (last_slot && same_group && parts[i + 1] == parts[i]) ++crossings;
  }
  return crossings;
}

// Partitions with frequent repeats inside a lane group
std::vector<unsigned> crossing_partitions(Harness& h, uint32_t length, unsigned bits, unsigned group) {
  std::vector<unsigned> pool(24);
  for (auto& p : pool) p = unsigned(h.rng.below(1u << bits));
  std::vector<unsigned> parts(length);
  for (uint32_t i = 0; i < length; i += group) {
    const unsigned pattern = unsigned(h.rng.below(4));
    const unsigned shared = pool[h.rng.below(pool.size())];
    for (unsigned lane = 0; lane < group && i + lane < length; ++lane) {
      bool use_shared = pattern == 1 || (pattern == 2 && lane < 2) || (pattern == 3 && lane >= group / 2);
      parts[i + lane] = use_shared ? shared : unsigned(h.rng.below(1u << bits));
    }
  }
  return parts;
}

// Identification and a few small jobs
void test_smoke(Harness& h) {
  expect_reg(h, LHJ_REG_ID, ~0u, LHJ_ID_VALUE, "ID");
  expect_reg(h, LHJ_REG_VERSION, ~0u, LHJ_VERSION_VALUE, "VERSION");
  const uint32_t version = h.read_reg(LHJ_REG_VERSION);
  if (LHJ_VERSION_MAJOR(version) != 1 || LHJ_VERSION_MINOR(version) != 0 || LHJ_VERSION_PATCH(version) != 5)
    h.fail(format("VERSION reads %s, not release 1.0.5", hex(version).c_str()));
  const uint32_t info = h.read_reg(LHJ_REG_BUILD_INFO);
  if ((info & LHJ_BUILD_INFO_PAGED) || LHJ_BUILD_INFO_BITS_MAX(info) != kPartitionBitsMax ||
      LHJ_BUILD_INFO_RING_DEPTH(info) != kRingDepth || LHJ_BUILD_INFO_CPL_DEPTH(info) != kCompletionDepth)
    h.fail(format("BUILD_INFO reads %s", hex(info).c_str()));
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS");
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT");
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT");

  lhj::Job a = make_job(h, 100, LHJ_TUPLE_8, true, false, 4, 0);
  lhj::Job b = make_job(h, 57, LHJ_TUPLE_16, false, true, 6, 20);
  lhj::Job c = make_job(h, 33, LHJ_TUPLE_64, false, false, 3, 5);
  for (const auto* j : {&a, &b, &c}) fill(h, *j);
  run_checked(h, a, "8-byte radix");
  run_checked(h, b, "16-byte hash");
  run_checked(h, c, "64-byte radix");

  std::vector<JobCase> batch;
  for (int i = 0; i < 3; ++i) {
    lhj::Job j = make_job(h, 40 + 30 * i, unsigned(i), i != 1, i == 2, 2 + i, 3 * i);
    fill(h, j);
    batch.push_back(prepare(h, j, format("batch %d", i)));
  }
  run_batch(h, batch);
}

// Register access rules
void test_regs(Harness& h) {
  expect_reg(h, LHJ_REG_DESC(0), ~0u, 0, "DESC0 after reset");
  expect_reg(h, LHJ_REG_DESC(15), ~0u, 0, "DESC15 after reset");
  expect_reg(h, LHJ_REG_IRQ_ENABLE, 0x7, 0, "IRQ_ENABLE after reset");
  expect_reg(h, LHJ_REG_CONTROL, ~0u, 0, "CONTROL after reset");

  // Set ENABLE with ABORT, which reads zero, then check the strobes
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT);
  const uint32_t control = LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT;
  expect_reg(h, LHJ_REG_CONTROL, control, LHJ_CONTROL_ENABLE, "CONTROL after ENABLE and ABORT");
  h.write_reg(LHJ_REG_CONTROL, 0, 0x0);
  expect_reg(h, LHJ_REG_CONTROL, control, LHJ_CONTROL_ENABLE, "CONTROL after a write without strobes");
  h.write_reg(LHJ_REG_CONTROL, 0);
  expect_reg(h, LHJ_REG_CONTROL, control, 0, "CONTROL after clearing ENABLE");
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  expect_reg(h, LHJ_REG_CONTROL, control, LHJ_CONTROL_ENABLE, "CONTROL with ENABLE set");
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS after ABORT on the idle block");
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after ABORT on the idle block");
  expect_reg(h, LHJ_REG_EVENTS, 0x7, 0, "EVENTS after ABORT on the idle block");

  // Check byte strobes
  h.write_reg(LHJ_REG_DESC(3), 0x12345678);
  h.write_reg(LHJ_REG_DESC(3), 0xAABBCCDD, 0x5);
  expect_reg(h, LHJ_REG_DESC(3), ~0u, 0x12BB56DD, "DESC3 after a strobed write");
  h.write_reg(LHJ_REG_DESC(3), 0xFFFFFFFF, 0x0);
  expect_reg(h, LHJ_REG_DESC(3), ~0u, 0x12BB56DD, "DESC3 after a write without strobes");
  for (unsigned word = 0; word < 16; ++word) h.write_reg(LHJ_REG_DESC(word), 0x01010101u * (word + 1));
  for (unsigned word = 0; word < 16; ++word)
    expect_reg(h, LHJ_REG_DESC(word), ~0u, 0x01010101u * (word + 1), "DESC word");
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0x5);
  expect_reg(h, LHJ_REG_IRQ_ENABLE, 0x7, 0x5, "IRQ_ENABLE");
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0x0);

  // Check read-only and unassigned offsets
  h.write_reg(LHJ_REG_ID, 0);
  h.write_reg(LHJ_REG_CPL_COUNT, 0x55);
  expect_reg(h, LHJ_REG_ID, ~0u, LHJ_ID_VALUE, "ID after a write");
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after a write");
  for (uint32_t addr : {0x01Cu, 0x028u, 0x030u, 0x084u, 0x09Cu, 0x0A0u, 0x400u, 0xFFCu}) {
    h.write_reg(addr, 0xFFFFFFFF);
    expect_reg(h, addr, ~0u, 0, "unassigned offset");
  }

  // Pop on an empty queue
  h.write_reg(LHJ_REG_CPL_POP, 1);
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after an empty pop");
  expect_reg(h, LHJ_REG_CPL_HEAD_LO, ~0u, 0, "CPL_HEAD_LO with the queue empty");
  expect_reg(h, LHJ_REG_CPL_HEAD_HI, ~0u, 0, "CPL_HEAD_HI with the queue empty");

  // Check the staging words after a submit
  lhj::Job j = make_job(h, 0, LHJ_TUPLE_8, true, false, 1, 0);
  JobCase c = prepare(h, j, "zero length");
  run_one(h, c);
  const auto words = j.descriptor();
  for (unsigned word = 0; word < 16; ++word)
    expect_reg(h, LHJ_REG_DESC(word), ~0u, words[word], "staging word after submit");

  // Set the ignored descriptor bits
  lhj::Job noisy = make_job(h, 300, LHJ_TUPLE_16, true, true, 7, 9);
  fill(h, noisy);
  JobCase n = prepare(h, noisy, "ignored bits set");
  n.noise = true;
  run_one(h, n);
}

// Events and interrupt
void test_irq(Harness& h) {
  auto settle = [&]() { h.step(3); };
  lhj::Job j = make_job(h, 0, LHJ_TUPLE_8, true, false, 2, 0);
  j.irq = true;
  JobCase c = prepare(h, j, "zero length with interrupt");
  run_one(h, c);
  settle();
  expect_reg(h, LHJ_REG_EVENTS, 0x7, LHJ_EVENT_COMPLETION, "EVENTS after an interrupting job");
  if (h.sample().irq) h.fail("irq_o high with IRQ_ENABLE zero");

  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);
  settle();
  if (!h.sample().irq) h.fail("irq_o low with a pending enabled event");
  h.write_reg(LHJ_REG_EVENTS, 0);
  settle();
  if (!h.sample().irq) h.fail("irq_o dropped after writing zero to EVENTS");
  h.write_reg(LHJ_REG_EVENTS, LHJ_EVENT_COMPLETION);
  settle();
  if (h.sample().irq) h.fail("irq_o high after clearing EVENTS");
  expect_reg(h, LHJ_REG_EVENTS, 0x7, 0, "EVENTS after clearing");

  // Run a job without the interrupt bit
  lhj::Job quiet = make_job(h, 10, LHJ_TUPLE_8, true, false, 2, 0);
  fill(h, quiet);
  run_checked(h, quiet, "no interrupt");
  settle();
  expect_reg(h, LHJ_REG_EVENTS, 0x7, 0, "EVENTS after a job without interrupt");

  // Post an error completion
  lhj::Job bad = make_job(h, 10, LHJ_TUPLE_8, true, false, 0, 0);
  run_checked(h, bad, "bad bits");
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_JOB_ERROR);
  settle();
  expect_reg(h, LHJ_REG_EVENTS, 0x7, LHJ_EVENT_JOB_ERROR, "EVENTS after an error completion");
  if (!h.sample().irq) h.fail("irq_o low after an enabled error event");
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  settle();
  if (h.sample().irq) h.fail("irq_o high after IRQ_ENABLE cleared");
  h.write_reg(LHJ_REG_EVENTS, 0x7);
}

// Use case 1 with the rate printed
double run_rate(Harness& h, const lhj::Job& j, const lhj::StimSpec& spec, const char* label) {
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  fill(h, j, spec);
  JobCase c = prepare(h, j, label);
  RunOptions options;
  options.poll_interval = 256;
  run_one(h, c, options);
  uint64_t window = 0;
  const double rate = scatter_rate(h, c, &window);
  progress(format("scatter rate: %.3f tuples per cycle (%u tuples in %llu cycles)", rate, j.length,
                  (unsigned long long)window));
  return rate;
}

void test_uc1(Harness& h) {
  lhj::Job j = make_job(h, 256 * 1024, LHJ_TUPLE_8, true, false, 12, 0);
  j.in_addr &= ~uint64_t(63);
  const double rate = run_rate(h, j, lhj::StimSpec{}, "uc1 uniform 256K");
  if (rate < 3.4) h.fail(format("scatter rate %.3f tuples per cycle is below the target of 3.4", rate));
}

void test_zipf(Harness& h) {
  lhj::Job j = make_job(h, 64 * 1024, LHJ_TUPLE_8, true, true, 10, 20);
  j.in_addr &= ~uint64_t(63);
  lhj::StimSpec spec;
  spec.dist = lhj::KeyDist::Zipf;
  spec.zipf_s = 1.0;
  spec.zipf_n = 1024;
  run_rate(h, j, spec, "zipf 1.0 into 1024");

  lhj::Job single = make_job(h, 20000, LHJ_TUPLE_8, true, false, 12, 0);
  lhj::StimSpec one;
  one.dist = lhj::KeyDist::Single;
  one.single_key = h.rng.next();
  fill(h, single, one);
  run_checked(h, single, "single key");
}

// Tuple size, key width and mode
void test_sweep_format(Harness& h) {
  for (unsigned code = 0; code < 4; ++code)
    for (bool key64 : {false, true})
      for (bool hash : {false, true}) {
        const unsigned bits = 1 + unsigned(h.rng.below(kPartitionBitsMax));
        const unsigned key_bits = key64 ? 64 : 32;
        const unsigned shift = hash ? unsigned(h.rng.below(64)) : unsigned(h.rng.below(key_bits - bits + 1));
        lhj::Job j = make_job(h, 1 + uint32_t(h.rng.below(1500)), code, key64, hash, bits, shift);
        fill(h, j);
        run_checked(h, j, format("%uB key%u %s", j.tuple_bytes(), key_bits, hash ? "hash" : "radix"));
      }
}

void test_sweep_bits(Harness& h) {
  for (unsigned bits = 1; bits <= kPartitionBitsMax; ++bits)
    for (bool hash : {false, true}) {
      lhj::Job j = make_job(h, 3000, unsigned(h.rng.below(2)), true, hash, bits, hash ? 64 - bits : 0);
      fill(h, j);
      run_checked(h, j, format("%u bits %s", bits, hash ? "hash" : "radix"));
    }
}

void test_sweep_shift(Harness& h) {
  std::vector<unsigned> shifts{0, 63};
  for (int i = 0; i < 10; ++i) shifts.push_back(unsigned(h.rng.below(64)));
  for (unsigned shift : shifts)
    for (bool hash : {false, true}) {
      const bool key64 = hash || shift < 32 ? h.rng.below(2) != 0 : true;
      lhj::Job j = make_job(h, 800, LHJ_TUPLE_8, key64, hash, 1 + unsigned(h.rng.below(8)), shift);
      fill(h, j);
      run_checked(h, j, format("shift %u %s", shift, hash ? "hash" : "radix"));
    }

  // Shift a 32-bit key out, which leaves partition 0
  lhj::Job j = make_job(h, 500, LHJ_TUPLE_8, false, false, 6, 40);
  fill(h, j);
  run_checked(h, j, "32-bit key shifted out");
}

void test_sweep_addr(Harness& h) {
  std::vector<JobCase> batch;
  auto flush = [&]() {
    if (!batch.empty()) run_batch(h, batch);
    batch.clear();
  };
  for (unsigned offset = 0; offset < 64; ++offset) {
    lhj::Job j = make_job(h, 1 + uint32_t(h.rng.below(48)), unsigned(h.rng.below(4)), true, false, 3, 0);
    j.in_addr = (j.in_addr & ~uint64_t(63)) + offset;
    fill(h, j);
    batch.push_back(prepare(h, j, format("input offset %u", offset)));
    if (batch.size() == 8) flush();
  }
  flush();

  // Start at odd offsets over many bursts
  for (unsigned i = 0; i < 6; ++i) {
    lhj::Job j = make_job(h, 700 + uint32_t(h.rng.below(300)), unsigned(h.rng.below(4)), true, true, 5, 30);
    j.in_addr = (j.in_addr & ~uint64_t(511)) + 512 * h.rng.below(4) + (2 * h.rng.below(256) + 1);
    fill(h, j);
    run_checked(h, j, format("odd input %s", hex(j.in_addr).c_str()));
  }
}

// Corner cases
void test_short_job(Harness& h) {
  for (unsigned length = 1; length <= 3; ++length)
    for (unsigned offset : {4u, 13u, 24u, 31u, 37u, 60u}) {
      lhj::Job j = make_job(h, length, LHJ_TUPLE_8, length != 2, false, 4, 0);
      j.in_addr = (j.in_addr & ~uint64_t(63)) + offset;
      fill(h, j);
      run_checked(h, j, format("%u tuples of 8 bytes at offset %u", length, offset));
    }
  for (unsigned offset : {8u, 17u, 40u, 63u}) {
    lhj::Job j = make_job(h, 1, LHJ_TUPLE_16, true, true, 5, 7);
    j.in_addr = (j.in_addr & ~uint64_t(63)) + offset;
    fill(h, j);
    run_checked(h, j, format("one 16-byte tuple at offset %u", offset));
  }
}

void test_empty_parts(Harness& h) {
  const std::vector<std::pair<unsigned, std::vector<unsigned>>> cases{
      {8, {0, 1, 77, 255}}, {12, {0, 4095}}, {12, {2048, 2049, 3000}}, {5, {31}}, {12, {7}}};
  for (const auto& [bits, used] : cases) {
    lhj::Job j = make_job(h, 2000, LHJ_TUPLE_8, true, false, bits, unsigned(h.rng.below(64 - bits)));
    std::vector<unsigned> parts(j.length);
    for (auto& p : parts) p = used[h.rng.below(used.size())];
    write_partitions(h, j, parts);
    run_checked(h, j, format("%u bits with %zu partitions used", bits, used.size()));
  }
}

void test_one_bit(Harness& h) {
  for (unsigned code = 0; code < 4; ++code)
    for (bool hash : {false, true}) {
      lhj::Job j = make_job(h, 1000, code, true, hash, 1, unsigned(h.rng.below(64)));
      fill(h, j);
      run_checked(h, j, format("one bit %uB %s", j.tuple_bytes(), hash ? "hash" : "radix"));
    }
}

void test_straddle32(Harness& h) {
  for (unsigned shift = 28; shift <= 35; ++shift)
    for (bool hash : {false, true}) {
      lhj::Job j = make_job(h, 2000, LHJ_TUPLE_8, true, hash, 8, shift);
      fill(h, j);
      run_checked(h, j, format("8 bits at shift %u %s", shift, hash ? "hash" : "radix"));
    }
}

void test_zero_length(Harness& h) {
  for (unsigned bits : {1u, 4u, 5u, 12u})
    for (bool hash : {false, true}) {
      lhj::Job j = make_job(h, 0, unsigned(h.rng.below(4)), true, hash, bits, 0);
      run_checked(h, j, format("zero length, %u bits", bits));
    }
}

void run_crossings(Harness& h, unsigned code, unsigned bits, uint32_t length, const char* label) {
  lhj::Job j = make_job(h, length, code, true, false, bits, 0);
  j.in_addr &= ~uint64_t(31);
  const unsigned group = std::max(1u, kBeatBytes / j.tuple_bytes());
  const auto parts = crossing_partitions(h, length, bits, group);
  const unsigned crossings = count_crossings(j, parts);
  if (crossings < 10) throw TestFailure(format("test setup: only %u line crossings in the stimulus", crossings));
  write_partitions(h, j, parts);
  progress(format("%s: %u pairs cross a line end inside one lane group", label, crossings));
  run_checked(h, j, label);
}

void test_slot7(Harness& h) {
  // Two lanes of one partition at slot 7 of a line, reached through the start offset or earlier tuples
  const std::vector<std::vector<unsigned>> directed{
      {100, 100, 200, 300, 1, 1, 1, 1, 1, 1, 1, 400},
      {500, 100, 100, 300, 1, 1, 1, 1, 1, 1, 1, 400},
      {500, 600, 100, 100, 1, 1, 1, 1, 1, 1, 1, 400},
      {100, 100, 100, 100, 1, 1, 1, 1, 1, 1, 1, 400},
      {100, 9, 100, 9, 100, 100, 100, 100, 9, 100, 100, 100, 100, 100, 100, 100}};
  for (size_t i = 0; i < directed.size(); ++i) {
    lhj::Job j = make_job(h, uint32_t(directed[i].size()), LHJ_TUPLE_8, true, false, 12, 0);
    j.in_addr &= ~uint64_t(31);
    if (count_crossings(j, directed[i]) == 0) throw TestFailure("test setup: directed case has no crossing");
    write_partitions(h, j, directed[i]);
    run_checked(h, j, format("slot 7 directed %zu", i));
  }
  run_crossings(h, LHJ_TUPLE_8, 12, 6000, "slot 7 random");
  run_crossings(h, LHJ_TUPLE_8, 12, 6000, "slot 7 random again");
}

void test_slot6_16b(Harness& h) {
  run_crossings(h, LHJ_TUPLE_16, 6, 4000, "16-byte crossing at 64 partitions");
  run_crossings(h, LHJ_TUPLE_16, 6, 4000, "16-byte crossing again");
}

void test_wrap(Harness& h) {
  for (unsigned bits : {1u, 2u}) {
    lhj::Job j = make_job(h, 20000, LHJ_TUPLE_8, true, false, bits, unsigned(h.rng.below(62)));
    fill(h, j);
    run_checked(h, j, format("%u bits, 20000 tuples", bits));
  }
  lhj::Job j = make_job(h, 20000, LHJ_TUPLE_16, true, true, 1, 63);
  fill(h, j);
  run_checked(h, j, "1 bit hash, 20000 16-byte tuples");
}

void test_meta_guard(Harness& h) {
  for (unsigned bits : {1u, 2u, 3u, 4u}) {
    lhj::Job j = make_job(h, 1000, LHJ_TUPLE_8, true, bits % 2 == 0, bits, 0);
    fill(h, j);
    JobCase c = prepare(h, j, format("%u bits with a guard after the metadata", bits));
    const uint64_t end = j.meta_addr + meta_bytes(j);
    c.guards.push_back({end, end + 512});
    c.guards.push_back({j.meta_addr - 256, j.meta_addr});
    run_one(h, c);
    for (uint64_t addr = end; addr < end + 512; ++addr)
      if (h.memory.written(addr)) h.fail(format("guard byte %s changed", hex(addr).c_str()));
  }
}

void test_region_end(Harness& h) {
  struct Shape {
    unsigned code;
    unsigned offset;
  };
  for (const Shape& shape : {Shape{LHJ_TUPLE_8, 0x13}, Shape{LHJ_TUPLE_8, 0x28}, Shape{LHJ_TUPLE_8, 0x01},
                             Shape{LHJ_TUPLE_16, 0x10}, Shape{LHJ_TUPLE_32, 0x07}, Shape{LHJ_TUPLE_64, 0x3F}}) {
    lhj::Job j = make_job(h, 3, shape.code, true, false, 4, 0);
    j.in_addr = (j.in_addr & ~uint64_t(0xFFF)) + 0x1000 + shape.offset;
    fill(h, j);
    const uint64_t in_end = j.in_addr + 3ull * j.tuple_bytes();
    h.hbm.config.mapped = {{j.in_addr & ~uint64_t(31), (in_end + 31) & ~uint64_t(31)},
                           {j.out_addr, j.out_addr + 3ull * j.tuple_bytes()},
                           {j.meta_addr, j.meta_addr + meta_bytes(j)}};
    run_checked(h, j, format("3 tuples at %s before an unmapped region", hex(j.in_addr).c_str()));
  }
  h.hbm.config.mapped.clear();
}

void test_backpressure(Harness& h) {
  const RunOptions options = busy_fabric(h);
  for (unsigned code = 0; code < 4; ++code) {
    lhj::Job j = make_job(h, 2500, code, code % 2 == 0, code >= 2, 2 + 3 * code, 5 * code);
    fill(h, j);
    run_checked(h, j, format("busy fabric %uB", j.tuple_bytes()), options);
  }
  lhj::Job j = make_job(h, 20000, LHJ_TUPLE_8, true, false, 12, 0);
  fill(h, j);
  run_checked(h, j, "busy fabric 12 bits", options);
}

void test_back_to_back(Harness& h) {
  h.hbm.config = HbmConfig{};
  std::vector<JobCase> batch;
  for (unsigned i = 0; i < 12; ++i) {
    const unsigned bits = 1 + unsigned(h.rng.below(kPartitionBitsMax));
    lhj::Job j = make_job(h, uint32_t(h.rng.below(3000)), unsigned(h.rng.below(4)), h.rng.below(2) != 0,
                          h.rng.below(2) != 0, bits, unsigned(h.rng.below(64 - bits)));
    j.irq = h.rng.below(2) != 0;
    fill(h, j);
    batch.push_back(prepare(h, j, format("back to back %u", i)));
  }
  run_batch(h, batch);
}

// Random jobs, meant for runs from a random initial state
void test_mixed(Harness& h) {
  h.hbm.config = HbmConfig{};
  for (unsigned i = 0; i < 6; ++i) {
    const unsigned bits = 1 + unsigned(h.rng.below(kPartitionBitsMax));
    lhj::Job j = make_job(h, uint32_t(h.rng.below(4000)), unsigned(h.rng.below(4)), h.rng.below(2) != 0,
                          h.rng.below(2) != 0, bits, unsigned(h.rng.below(64)));
    fill(h, j);
    run_checked(h, j, format("mixed %u", i));
  }
}

// Invalid descriptors
void test_invalid_desc(Harness& h) {
  auto base = [&]() {
    lhj::Job j = make_job(h, 64, LHJ_TUPLE_8, true, false, 4, 0);
    fill(h, j);
    return j;
  };
  struct Case {
    const char* name;
    lhj::Job job;
    uint8_t status;
  };
  std::vector<Case> cases;
  lhj::Job j = base();
  j.bits = 0;
  cases.push_back({"bits 0", j, LHJ_STATUS_BAD_BITS});
  j = base();
  j.bits = kPartitionBitsMax + 1;
  cases.push_back({"bits above the maximum", j, LHJ_STATUS_BAD_BITS});
  j = base();
  j.bits = 15;
  cases.push_back({"bits 15", j, LHJ_STATUS_BAD_BITS});
  for (unsigned code : {4u, 5u, 7u}) {
    j = base();
    j.tuple_code = code;
    cases.push_back({"tuple code above 3", j, LHJ_STATUS_BAD_TUPLE});
  }
  j = base();
  j.bits = 0;
  j.tuple_code = 6;
  j.out_addr += 8;
  cases.push_back({"bits checked before tuple size", j, LHJ_STATUS_BAD_BITS});
  for (unsigned offset : {8u, 32u, 1u}) {
    j = base();
    j.out_addr += offset;
    cases.push_back({"output misaligned", j, LHJ_STATUS_BAD_OUT_ADDR});
  }
  j = base();
  j.meta_addr += 4;
  cases.push_back({"metadata misaligned", j, LHJ_STATUS_BAD_META_ADDR});
  j = base();
  j.meta_addr += 32;
  j.out_addr += 16;
  cases.push_back({"output checked before metadata", j, LHJ_STATUS_BAD_OUT_ADDR});
  j = base();
  j.hash_mode = true;
  j.hash_const &= ~1ull;
  cases.push_back({"even hash constant", j, LHJ_STATUS_BAD_HASH});
  j = base();
  j.hash_mode = true;
  j.hash_const = 0;
  j.meta_addr += 8;
  cases.push_back({"metadata checked before hash", j, LHJ_STATUS_BAD_META_ADDR});
  j = base();
  j.in_addr = kAddressLimit - 8;
  j.length = 2;
  cases.push_back({"input past 2^48", j, LHJ_STATUS_BAD_RANGE});
  j = base();
  j.in_addr = kAddressLimit - 0x10000;
  j.length = 0xFFFFFFFFu;
  j.tuple_code = LHJ_TUPLE_64;
  cases.push_back({"input length past 2^48", j, LHJ_STATUS_BAD_RANGE});
  j = base();
  j.out_addr = kAddressLimit - 64;
  j.length = 9;
  cases.push_back({"output past 2^48", j, LHJ_STATUS_BAD_RANGE});
  j = base();
  j.meta_addr = kAddressLimit - 64;
  j.bits = 1;
  cases.push_back({"metadata past 2^48", j, LHJ_STATUS_BAD_RANGE});
  j = base();
  j.hash_mode = true;
  j.hash_const = 2;
  j.meta_addr = kAddressLimit - 64;
  cases.push_back({"hash checked before range", j, LHJ_STATUS_BAD_HASH});

  for (const Case& c : cases) {
    JobCase job = prepare(h, c.job, c.name);
    if (job.expect_status != c.status)
      throw TestFailure(format("model gives status 0x%02x for '%s', the specification 0x%02x", job.expect_status,
                               c.name, c.status));
    run_one(h, job);
  }

  // Run ranges that end exactly at 2^48
  j = base();
  j.in_addr = kAddressLimit - 3 * 8;
  j.length = 3;
  fill(h, j);
  run_checked(h, j, "input ends at 2^48");
  j = base();
  j.out_addr = kAddressLimit - 64 * 8;
  run_checked(h, j, "output ends at 2^48");
  j = base();
  j.bits = 1;
  j.meta_addr = kAddressLimit - 128;
  run_checked(h, j, "metadata ends at 2^48");
  j = base();
  j.hash_const &= ~1ull;
  run_checked(h, j, "radix job with an even constant");
}

// Descriptor ring wrap with completions unread
void test_ring_wrap(Harness& h) {
  std::vector<JobCase> jobs;
  auto make = [&](unsigned index) {
    lhj::Job j = make_job(h, 0, LHJ_TUPLE_8, true, false, index % 3 == 0 ? 0 : 1, 0);
    j.tag = uint16_t(0x100 + index);
    return prepare(h, j, format("ring job %u", index));
  };
  h.hbm.clear_logs();
  h.checker.read_windows.clear();
  h.set_deadline(h.cycle() + 200000, "ring wrap");

  // Fill the completion queue
  for (unsigned i = 0; i < kCompletionDepth; ++i) {
    jobs.push_back(make(i));
    h.submit(jobs.back().job);
  }
  progress(format("[%llu] submitted %u jobs", (unsigned long long)h.cycle(), kCompletionDepth));
  while (h.completions_waiting() < kCompletionDepth) h.step(64);
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT with the completion queue full");

  // Fill the ring behind it
  for (unsigned i = kCompletionDepth; i < kCompletionDepth + kRingDepth; ++i) {
    jobs.push_back(make(i));
    h.submit(jobs.back().job);
  }
  h.step(500);
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, kRingDepth, "RING_COUNT with the ring full");
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, kCompletionDepth, "CPL_COUNT with the ring full");
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_SUBMIT_OVERFLOW, 0, "EVENTS before an overflow");
  lhj::Job dropped = make_job(h, 0, LHJ_TUPLE_8, true, false, 1, 0);
  dropped.tag = 0xDEAD;
  h.submit(dropped);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_SUBMIT_OVERFLOW, LHJ_EVENT_SUBMIT_OVERFLOW, "EVENTS after an overflow");
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, kRingDepth, "RING_COUNT after an overflow");
  progress(format("[%llu] ring full and one submit dropped", (unsigned long long)h.cycle()));

  // Drain in order
  for (size_t next = 0; next < jobs.size();) {
    unsigned waiting = h.completions_waiting();
    if (waiting == 0) {
      h.step(32);
      continue;
    }
    const Completion record = h.pop_completion();
    const JobCase& c = jobs[next++];
    if (record.tag != c.job.tag || record.status != c.expect_status || record.count != c.expect_count)
      h.fail(format("completion tag %s status 0x%02x count %u, expected tag %s status 0x%02x count %u",
                    hex(record.tag).c_str(), record.status, record.count, hex(c.job.tag).c_str(), c.expect_status,
                    c.expect_count));
  }
  h.step(1000);
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after the drain");
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT after the drain");
  h.write_reg(LHJ_REG_EVENTS, 0x7);
  h.clear_deadline();
  progress(format("[%llu] %zu completions in order, the dropped submit never ran", (unsigned long long)h.cycle(),
                  jobs.size()));
  check_jobs(h, jobs);
}

// Error responses
void run_error_job(Harness& h, lhj::Job j, const ErrorRule& rule, uint8_t status, const RunOptions& options,
                   const char* label) {
  fill(h, j);
  JobCase c = prepare(h, j, label);
  c.expect_status = status;
  c.expect_count = 0;
  c.error_injected = true;
  h.hbm.config.errors = {rule};
  h.checker.watch_abort = true;
  run_one(h, c, options);
  h.checker.watch_abort = false;
  h.hbm.config.errors.clear();
  if (!h.checker.error_seen) throw TestFailure("test setup: the error response was never sent");
  if (h.checker.read_error_first != (status == LHJ_STATUS_READ_ERROR))
    throw TestFailure("test setup: the first error response came from the other channel");

  // Run a clean job that leaves some partitions empty
  lhj::Job next = make_job(h, 3000, j.tuple_code, true, false, j.bits, 0);
  std::vector<unsigned> parts(next.length);
  for (auto& p : parts) p = unsigned(h.rng.below(1u << j.bits)) & ~1u;
  write_partitions(h, next, parts);
  run_checked(h, next, "clean job after the error", options);
}

void test_write_error(Harness& h) {
  const RunOptions options = busy_fabric(h);
  for (unsigned i = 0; i < 3; ++i) {
    lhj::Job j = make_job(h, 12000, LHJ_TUPLE_8, true, false, 8, 0);
    ErrorRule rule;
    rule.write = true;
    rule.resp = i == 1 ? kRespDecerr : kRespSlverr;
    rule.nth = long(5 + h.rng.below(150));
    run_error_job(h, j, rule, LHJ_STATUS_WRITE_ERROR, options, "write error in the scatter");
  }

  // An error on a metadata write
  lhj::Job j = make_job(h, 2000, LHJ_TUPLE_16, true, true, 6, 11);
  ErrorRule rule;
  rule.write = true;
  rule.range = {j.meta_addr, j.meta_addr + meta_bytes(j)};
  run_error_job(h, j, rule, LHJ_STATUS_WRITE_ERROR, options, "write error on metadata");
}

void test_read_error(Harness& h) {
  const RunOptions options = busy_fabric(h);
  for (unsigned i = 0; i < 4; ++i) {
    lhj::Job j = make_job(h, 8000, unsigned(h.rng.below(2)), true, false, 7, 0);
    const uint64_t bursts = (input_beats(j) + 15) / 16;
    ErrorRule rule;
    rule.resp = i % 2 ? kRespDecerr : kRespSlverr;
    rule.nth = long(i < 2 ? h.rng.below(bursts) : bursts + h.rng.below(bursts));
    run_error_job(h, j, rule, LHJ_STATUS_READ_ERROR, options, i < 2 ? "read error in the count pass"
                                                                      : "read error in the scatter pass");
  }
  lhj::Job j = make_job(h, 4000, LHJ_TUPLE_8, false, true, 9, 3);
  ErrorRule rule;
  rule.resp = kRespDecerr;
  rule.range = {j.in_addr + 16000, j.in_addr + 16001};
  run_error_job(h, j, rule, LHJ_STATUS_READ_ERROR, options, "read error by address");
}

// Reset in the middle of a job
void test_reset_mid_job(Harness& h) {
  const RunOptions options = busy_fabric(h);
  for (unsigned i = 0; i < 3; ++i) {
    lhj::Job j = make_job(h, 20000, LHJ_TUPLE_8, true, false, 10, 0);
    fill(h, j);
    lhj::Job second = make_job(h, 100, LHJ_TUPLE_8, true, false, 3, 0);
    fill(h, second);
    h.hbm.clear_logs();
    h.checker.read_windows = {{j.in_addr, j.in_addr + 8ull * j.length}, {second.in_addr, second.in_addr + 800}};
    h.submit(j);
    h.submit(second);
    const uint64_t wait = 500 + h.rng.below(20000);
    h.step(unsigned(wait));
    progress(format("[%llu] reset after %llu cycles, %zu reads and %zu writes issued", (unsigned long long)h.cycle(),
                    (unsigned long long)wait, h.hbm.reads().size(), h.hbm.writes().size()));
    h.reset(3 + unsigned(h.rng.below(5)));

    // Write in the first cycle after release
    h.write_reg(LHJ_REG_IRQ_ENABLE, 0x3, 0xF, true);
    expect_reg(h, LHJ_REG_IRQ_ENABLE, 0x7, 0x3, "IRQ_ENABLE written right after reset");
    h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
    expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS after reset");
    expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT after reset");
    expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after reset");
    expect_reg(h, LHJ_REG_EVENTS, 0x7, 0, "EVENTS after reset");
    expect_reg(h, LHJ_REG_DESC(6), ~0u, 0, "DESC6 after reset");
    const size_t reads = h.hbm.reads().size(), writes = h.hbm.writes().size();
    h.step(300);
    if (h.hbm.reads().size() != reads || h.hbm.writes().size() != writes || h.checker.reads_in_flight() ||
        h.checker.writes_in_flight())
      h.fail("memory requests issued after reset with no job submitted");

    lhj::Job next = make_job(h, 3000, unsigned(h.rng.below(4)), true, true, 10, 40);
    fill(h, next);
    run_checked(h, next, "job after reset", options);
  }
}

const RegisterTests registration{
    {"smoke", "identification and a few small jobs", test_smoke},
    {"regs", "register access, strobes, staging words and ignored bits", test_regs},
    {"irq", "event bits and the interrupt", test_irq},
    {"uc1", "256K uniform 8-byte tuples into 4096 partitions, scatter rate", test_uc1},
    {"zipf", "Zipf 1.0 keys into 1024 partitions and a single-key job", test_zipf},
    {"sweep_format", "tuple size by key width by mode", test_sweep_format},
    {"sweep_bits", "partition bits 1 to 12", test_sweep_bits},
    {"sweep_shift", "shift 0 to 63", test_sweep_shift},
    {"sweep_addr", "input offsets 0 to 63, odd offsets, output and metadata lines", test_sweep_addr},
    {"short_job", "jobs shorter than one lane group off a 32-byte boundary", test_short_job},
    {"empty_parts", "empty partitions beside full ones", test_empty_parts},
    {"one_bit", "a single partition bit", test_one_bit},
    {"straddle32", "8 partition bits across bit 32 of a 64-bit key", test_straddle32},
    {"zero_length", "jobs of zero tuples", test_zero_length},
    {"slot7", "two lanes of one partition at the last slot of a line", test_slot7},
    {"slot6_16b", "16-byte tuples crossing a line at 64 partitions", test_slot6_16b},
    {"wrap", "1 and 2 bits over 20000 tuples", test_wrap},
    {"meta_guard", "guard regions around small metadata arrays", test_meta_guard},
    {"region_end", "3-tuple jobs at the end of a mapped region", test_region_end},
    {"backpressure", "random latency and backpressure on every channel", test_backpressure},
    {"back_to_back", "twelve jobs in one submission", test_back_to_back},
    {"mixed", "random jobs", test_mixed},
    {"invalid_desc", "every invalid descriptor field", test_invalid_desc},
    {"ring_wrap", "descriptor ring wrap with completions unread", test_ring_wrap},
    {"write_error", "write error responses", test_write_error},
    {"read_error", "read error responses", test_read_error},
    {"reset_mid_job", "reset in the middle of a job", test_reset_mid_job},
};

}  // namespace

}  // namespace tb
