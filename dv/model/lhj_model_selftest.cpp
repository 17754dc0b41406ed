// Reference model self-test

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <functional>
#include <stdexcept>
#include <string>
#include <vector>

#include "lhj_model.h"
#include "lhj_selftest.h"
#include "lhj_stim.h"

namespace {

using lhj::Expected;
using lhj::Job;
using lhj::SparseMemory;

constexpr uint64_t kTop = lhj::kAddressLimit;

using lhj_selftest::Context;

Job base_job() {
  Job job;
  job.in_addr = 0x10000000;
  job.out_addr = 0x20000000;
  job.meta_addr = 0x30000000;
  job.length = 5;
  job.tuple_code = 0;
  job.key64 = true;
  job.bits = 1;
  return job;
}

std::vector<uint8_t> le32(const std::vector<uint32_t>& words) {
  std::vector<uint8_t> bytes;
  for (uint32_t word : words)
    for (unsigned i = 0; i < 4; ++i) bytes.push_back(uint8_t(word >> (8 * i)));
  return bytes;
}

void put_run(std::map<uint64_t, uint8_t>& bytes, uint64_t addr, const std::vector<uint8_t>& data) {
  for (size_t i = 0; i < data.size(); ++i) bytes[addr + i] = data[i];
}

// Tiny jobs

void five_tuples_two_partitions(Context& t) {
  Job job = base_job();
  SparseMemory mem;
  const uint64_t keys[5] = {4, 7, 2, 9, 6};
  for (unsigned i = 0; i < 5; ++i)
    for (unsigned b = 0; b < 8; ++b) mem.write(job.in_addr + 8 * i + b, uint8_t(keys[i] >> (8 * b)));

  Expected expected = lhj::run_model(job, mem, 12);

  // Build the bytes by hand
  std::map<uint64_t, uint8_t> bytes;
  const std::vector<uint8_t> output = {4, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0, 0, 0, 0, 6, 0, 0, 0,
                                       0, 0, 0, 0, 7, 0, 0, 0, 0, 0, 0, 0, 9, 0, 0, 0, 0, 0, 0, 0};
  put_run(bytes, job.out_addr, output);
  put_run(bytes, job.meta_addr, {3, 0, 0, 0, 2, 0, 0, 0});
  put_run(bytes, job.meta_addr + 64, {3, 0, 0, 0, 5, 0, 0, 0});

  t.check(expected.status == lhj::kStatusOk, "status OK");
  t.check(expected.count == 5, "count 5");
  t.check(expected.counts == std::vector<uint32_t>({3, 2}), "counts 3 2");
  t.check(expected.ends == std::vector<uint32_t>({3, 5}), "ends 3 5");
  t.check(expected.partition_of_tuple == std::vector<uint32_t>({0, 1, 0, 1, 0}), "partitions 0 1 0 1 0");
  t.check(expected.bytes == bytes, "byte map equals the hand-built map");
  t.check(expected.output == output, "output array");
}

void key_width_and_shift(Context& t) {
  // Put bytes 4..7 under the 32-bit keys, so a 64-bit read would move them
  const uint32_t low[5] = {0x80000000u, 0x00000001u, 0x80000001u, 0x7FFFFFFFu, 0xFFFFFFFFu};
  const uint32_t high[5] = {0x01, 0x01, 0x00, 0x00, 0xFFFFFFFFu};
  std::vector<std::vector<uint8_t>> tuples(5);
  for (unsigned i = 0; i < 5; ++i) {
    tuples[i] = le32({low[i], high[i]});
    for (unsigned b = 8; b < 16; ++b) tuples[i].push_back(uint8_t(0x10 * i + b));
  }

  Job job = base_job();
  job.tuple_code = 1;
  job.bits = 2;
  job.shift = 31;
  SparseMemory mem;
  for (unsigned i = 0; i < 5; ++i) mem.write_block(job.in_addr + 16 * i, tuples[i].data(), 16);

  // Read 32-bit keys
  job.key64 = false;
  Expected narrow = lhj::run_model(job, mem, 12);
  t.check(narrow.partition_of_tuple == std::vector<uint32_t>({1, 0, 1, 0, 1}), "32-bit partitions 1 0 1 0 1");
  t.check(narrow.counts == std::vector<uint32_t>({2, 3, 0, 0}), "32-bit counts 2 3 0 0");
  t.check(narrow.ends == std::vector<uint32_t>({2, 5, 5, 5}), "32-bit ends 2 5 5 5");
  std::vector<uint8_t> order;
  for (unsigned i : {1u, 3u, 0u, 2u, 4u}) order.insert(order.end(), tuples[i].begin(), tuples[i].end());
  t.check(narrow.output == order, "32-bit output order 1 3 0 2 4");

  // Read 64-bit keys
  job.key64 = true;
  Expected wide = lhj::run_model(job, mem, 12);
  t.check(wide.partition_of_tuple == std::vector<uint32_t>({3, 2, 1, 0, 3}), "64-bit partitions 3 2 1 0 3");
  t.check(wide.ends == std::vector<uint32_t>({1, 2, 3, 5}), "64-bit ends 1 2 3 5");
  order.clear();
  for (unsigned i : {3u, 2u, 1u, 0u, 4u}) order.insert(order.end(), tuples[i].begin(), tuples[i].end());
  t.check(wide.output == order, "64-bit output order 3 2 1 0 4");
  t.check(wide.bytes.size() == 80 + 16 + 16, "64-bit byte map size");
}

void partition_formula(Context& t) {
  Job job = base_job();
  job.bits = 12;
  job.shift = 28;
  t.check(lhj::partition_of(job, 0xABCDEF0000ull) == 0xABC, "radix shift 28 straddles bit 32");

  job.shift = 63;
  job.bits = 3;
  t.check(lhj::partition_of(job, 1ull << 63) == 1, "shift 63 keeps bit 63");
  t.check(lhj::partition_of(job, ~(1ull << 63)) == 0, "shift 63 drops the rest");

  job.hash_mode = true;
  job.hash_const = 0x9E3779B97F4A7C15ull;
  job.bits = 4;
  job.shift = 60;
  t.check(lhj::partition_of(job, 3) == 0xD, "hash keeps the low 64 product bits");
  job.bits = 8;
  job.shift = 56;
  t.check(lhj::partition_of(job, 3) == 0xDA, "hash shift 56");

  // Check that 32-bit keys shifted past bit 31 give partition 0
  job = base_job();
  job.key64 = false;
  job.bits = 7;
  job.shift = 40;
  SparseMemory mem;
  const uint8_t tuple[8] = {0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF};
  mem.write_block(job.in_addr, tuple, 8);
  t.check(lhj::key_of(job, mem, 0) == 0xFFFFFFFFull, "32-bit key zero-extended");
  t.check(lhj::partition_of(job, lhj::key_of(job, mem, 0)) == 0, "32-bit key shift 40 gives 0");
  job.key64 = true;
  t.check(lhj::partition_of(job, lhj::key_of(job, mem, 0)) == 0x7F, "64-bit key shift 40");
}

// Validation

void validation_codes(Context& t) {
  Job good = base_job();
  good.hash_mode = true;
  good.hash_const = 3;
  t.check(lhj::validate(good, 12) == lhj::kStatusOk, "good job");

  Job job = good;
  job.bits = 0;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadBits, "bits 0");
  job.bits = 13;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadBits, "bits 13 over 12");
  job.bits = 12;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "bits 12 at 12");
  job.bits = 5;
  t.check(lhj::validate(job, 4) == lhj::kStatusBadBits, "bits 5 over 4");
  job.bits = 4;
  t.check(lhj::validate(job, 4) == lhj::kStatusOk, "bits 4 at 4");

  for (unsigned code = 0; code < 8; ++code) {
    job = good;
    job.tuple_code = code;
    uint8_t want = code <= 3 ? lhj::kStatusOk : lhj::kStatusBadTuple;
    t.check(lhj::validate(job, 12) == want, "tuple code " + std::to_string(code));
  }

  job = good;
  job.out_addr += 32;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadOutAddr, "output address +32");
  job.out_addr = good.out_addr + 1;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadOutAddr, "output address +1");

  job = good;
  job.meta_addr += 8;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadMetaAddr, "metadata address +8");

  job = good;
  job.in_addr += 3;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "any input address");

  job = good;
  job.hash_const = 0x10;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadHash, "even constant");
  job.hash_const = 0;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadHash, "zero constant");
  job.hash_mode = false;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "even constant in radix mode");

  job = good;
  job.page_code = 7;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "page size ignored");
}

void validation_order(Context& t) {
  // Break every field, then mend them one at a time
  Job job = base_job();
  job.bits = 0;
  job.tuple_code = 6;
  job.out_addr = 0x20000004;
  job.meta_addr = 0x30000010;
  job.hash_mode = true;
  job.hash_const = 2;
  job.in_addr = kTop - 8;
  job.length = 2;

  t.check(lhj::validate(job, 12) == lhj::kStatusBadBits, "order BAD_BITS first");
  job.bits = 3;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadTuple, "order BAD_TUPLE second");
  job.tuple_code = 0;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadOutAddr, "order BAD_OUT_ADDR third");
  job.out_addr = 0x20000000;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadMetaAddr, "order BAD_META_ADDR fourth");
  job.meta_addr = 0x30000000;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadHash, "order BAD_HASH fifth");
  job.hash_const = 1;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadRange, "order BAD_RANGE last");
  job.length = 1;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "order all mended");
}

void range_edges(Context& t) {
  Job job = base_job();
  job.length = 9;

  // Input range
  job.in_addr = kTop - 72;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "input ends at 2^48");
  job.in_addr = kTop - 71;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadRange, "input ends one byte over");
  job.length = 0;
  job.in_addr = kTop - 1;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "zero length at the last byte");
  job = base_job();

  // Output range
  job.length = 8;
  job.out_addr = kTop - 64;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "output ends at 2^48");
  job.length = 9;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadRange, "output one tuple over");
  job = base_job();

  // Metadata range
  job.bits = 4;
  job.meta_addr = kTop - 128;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "metadata 128 bytes end at 2^48");
  job.meta_addr = kTop - 64;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadRange, "metadata 128 bytes 64 over");
  job.bits = 1;
  job.meta_addr = kTop - 128;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "metadata floor of 128 bytes");
  job.meta_addr = kTop - 64;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadRange, "metadata floor counts the unwritten bytes");
  job.bits = 12;
  job.meta_addr = kTop - 32768;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "metadata 32 KB end at 2^48");
  job.meta_addr = kTop - 32768 + 64;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadRange, "metadata 32 KB 64 over");
  job = base_job();

  // Check the product is formed without 32-bit overflow
  job.tuple_code = 3;
  job.length = 0xFFFFFFFFu;
  job.in_addr = kTop - (uint64_t(0xFFFFFFFFu) * 64);
  job.out_addr = 0x40000000;
  t.check(lhj::validate(job, 12) == lhj::kStatusOk, "largest input ends at 2^48");
  job.in_addr += 1;
  t.check(lhj::validate(job, 12) == lhj::kStatusBadRange, "largest input one byte over");
}

void rejected_job(Context& t) {
  Job job = base_job();
  job.bits = 13;
  SparseMemory mem;
  Expected expected = lhj::run_model(job, mem, 12);
  t.check(expected.status == lhj::kStatusBadBits, "rejected status");
  t.check(expected.count == 0, "rejected count 0");
  t.check(expected.bytes.empty(), "rejected writes nothing");
  t.check(expected.counts.empty() && expected.ends.empty(), "rejected has no metadata");

  job = base_job();
  job.in_addr = kTop - 39;
  expected = lhj::run_model(job, mem, 12);
  t.check(expected.status == lhj::kStatusBadRange && expected.bytes.empty(), "rejected range writes nothing");
}

// Abort and engine control

void abort_outcomes(Context& t) {
  using lhj::AbortPoint;
  Job job = base_job();
  job.length = 40;
  job.bits = 3;
  SparseMemory mem;
  lhj::fill_input(mem, job, 7, lhj::StimSpec{});
  const Expected clean = lhj::run_model(job, mem, 12);

  const Expected idle = lhj::abort_model(job, mem, 12, AbortPoint::Idle);
  t.check(idle.status == lhj::kStatusOk && idle.count == 40, "abort while idle leaves the job OK");
  t.check(idle.bytes == clean.bytes, "abort while idle keeps the byte map");
  const Expected post = lhj::abort_model(job, mem, 12, AbortPoint::AtPost);
  t.check(post.status == lhj::kStatusOk && post.count == 40, "abort at the post keeps OK");

  const Expected fetch = lhj::abort_model(job, mem, 12, AbortPoint::Fetch);
  t.check(fetch.status == lhj::kStatusAborted && fetch.count == 0, "abort in fetch gives ABORTED");
  t.check(fetch.bytes.empty(), "abort in fetch writes nothing");
  const Expected running = lhj::abort_model(job, mem, 12, AbortPoint::Running);
  t.check(running.status == 0x12 && running.count == 0, "abort while running gives ABORTED 0x12");
  t.check(running.bytes == clean.bytes, "abort while running may write only the job's bytes");

  const Expected with_error = lhj::abort_model(job, mem, 12, AbortPoint::WithError, lhj::kStatusReadError);
  t.check(with_error.status == lhj::kStatusReadError && with_error.count == 0, "abort with a read error");
  const Expected after_error = lhj::abort_model(job, mem, 12, AbortPoint::AfterError, lhj::kStatusWriteError);
  t.check(after_error.status == lhj::kStatusWriteError && after_error.count == 0, "abort after a write error");
  bool threw = false;
  try {
    lhj::abort_model(job, mem, 12, AbortPoint::AfterError, lhj::kStatusAborted);
  } catch (const std::invalid_argument&) {
    threw = true;
  }
  t.check(threw, "an error point without an error code is refused");

  // Keep the validation code ahead of the abort
  job.bits = 0;
  for (AbortPoint point : {AbortPoint::Idle, AbortPoint::Fetch, AbortPoint::Running}) {
    const Expected rejected = lhj::abort_model(job, mem, 12, point);
    t.check(rejected.status == lhj::kStatusBadBits && rejected.count == 0 && rejected.bytes.empty(),
            "rejected job keeps BAD_BITS under abort");
  }
  job = base_job();
  job.tuple_code = 1;
  job.page_code = 6;
  lhj::ModelOptions paged;
  paged.build = lhj::Build::Paged;
  t.check(lhj::abort_model(job, mem, 12, AbortPoint::Fetch, 0, paged).status == lhj::kStatusBadPage,
          "paged job keeps BAD_PAGE under abort");
  job.page_code = 0;
  t.check(lhj::abort_model(job, mem, 12, AbortPoint::Fetch, 0, paged).status == lhj::kStatusAborted,
          "paged job aborted in fetch");
}

void engine_control(Context& t) {
  lhj::Engine engine;
  Job job = base_job();
  for (uint16_t tag = 1; tag <= 3; ++tag) {
    job.tag = tag;
    t.check(engine.submit(job), "submit accepted");
  }
  t.check(!engine.enabled() && engine.ring_count() == 3, "three waiting with ENABLE clear");
  t.check(!engine.take(), "nothing taken with ENABLE clear");
  engine.set_enable(true);
  auto first = engine.take();
  t.check(first && first->tag == 1 && engine.ring_count() == 2, "first taken once enabled");
  t.check(!engine.take(), "nothing taken while a job runs");
  engine.set_enable(false);
  engine.complete();
  t.check(!engine.running() && engine.completions() == 1, "running job completes after ENABLE clears");
  t.check(!engine.take(), "next job waits for ENABLE");
  engine.set_enable(true);
  auto second = engine.take();
  t.check(second && second->tag == 2, "jobs taken in submission order");
  engine.complete();

  // Fill the ring and the completion queue
  lhj::Engine full;
  full.set_enable(true);
  for (size_t i = 0; i < lhj::Engine::kCompletionDepth; ++i) {
    full.submit(job);
    full.take();
    full.complete();
  }
  full.submit(job);
  t.check(!full.take(), "no take with the completion queue full");
  full.pop();
  t.check(bool(full.take()), "take after a pop");
  for (size_t i = 0; i < lhj::Engine::kRingDepth; ++i) full.submit(job);
  t.check(!full.submit(job) && full.dropped() == 1 && full.ring_count() == lhj::Engine::kRingDepth,
          "submit into a full ring dropped");
}

// Metadata and empty jobs

void metadata_strobes(Context& t) {
  for (unsigned bits = 1; bits <= 5; ++bits) {
    Job job = base_job();
    job.bits = bits;
    job.length = 40;
    SparseMemory mem;
    lhj::fill_input(mem, job, bits, lhj::StimSpec{});
    Expected expected = lhj::run_model(job, mem, 12);

    const uint64_t entries = 4ull << bits;
    const uint64_t stride = entries < 64 ? 64 : entries;
    bool exact = true;
    for (uint64_t offset = 0; offset < 2 * stride + 64; ++offset) {
      bool want = offset < entries || (offset >= stride && offset < stride + entries);
      exact &= (expected.bytes.count(job.meta_addr + offset) != 0) == want;
    }
    t.check(exact, "metadata bytes for bits " + std::to_string(bits));
    t.check(expected.bytes.size() == job.length * 8 + 2 * entries,
            "byte map size for bits " + std::to_string(bits));

    uint32_t total = 0;
    for (uint32_t value : expected.counts) total += value;
    t.check(total == job.length && expected.ends.back() == job.length, "counts sum for bits " + std::to_string(bits));
  }
}

void zero_length(Context& t) {
  Job job = base_job();
  job.length = 0;
  job.bits = 3;
  SparseMemory mem;
  Expected expected = lhj::run_model(job, mem, 12);
  t.check(expected.status == lhj::kStatusOk && expected.count == 0, "zero length completes OK");
  t.check(expected.output.empty(), "zero length writes no output");
  t.check(expected.counts == std::vector<uint32_t>(8, 0) && expected.ends == std::vector<uint32_t>(8, 0),
          "zero length metadata is zero");
  bool zeros = expected.bytes.size() == 64;
  for (const auto& entry : expected.bytes) zeros &= entry.second == 0;
  t.check(zeros, "zero length writes 64 zero metadata bytes");
}

void expected_lookup(Context& t) {
  Job job = base_job();
  job.tuple_code = 2;
  job.bits = 6;
  job.length = 300;
  SparseMemory mem;
  lhj::fill_input(mem, job, 99, lhj::StimSpec{});
  Expected expected = lhj::run_model(job, mem, 12);

  size_t found = 0;
  bool agree = true;
  for (uint64_t addr : {job.out_addr, job.meta_addr}) {
    for (uint64_t offset = 0; offset < 300 * 32 + 64; ++offset) {
      uint8_t value = 0;
      bool hit = lhj::expected_byte(job, expected, addr + offset, &value);
      auto entry = expected.bytes.find(addr + offset);
      agree &= hit == (entry != expected.bytes.end()) && (!hit || value == entry->second);
      found += hit;
    }
  }
  t.check(agree && found == expected.bytes.size(), "expected_byte agrees with the byte map");

  lhj::ModelOptions options;
  options.fill_byte_map = false;
  Expected bare = lhj::run_model(job, mem, 12, options);
  t.check(bare.bytes.empty() && bare.output == expected.output && bare.meta == expected.meta,
          "run without the byte map");
}

void overlap_detection(Context& t) {
  Job job = base_job();
  job.length = 16;
  t.check(!lhj::ranges_overlap(job), "separate ranges");
  job.out_addr = job.in_addr + 64;
  t.check(lhj::ranges_overlap(job), "output inside input");
  job = base_job();
  job.length = 8;
  job.out_addr = job.in_addr + 64;
  t.check(!lhj::ranges_overlap(job), "output right after input");
  job.meta_addr = job.in_addr - 64;
  t.check(lhj::ranges_overlap(job), "metadata floor reaches the input");
}

// Descriptor and memory

void descriptor_words(Context& t) {
  Job job;
  job.in_addr = 0xFFFF123456789ABCull;
  job.out_addr = 0x0000ABCD12345640ull;
  job.meta_addr = 0x0000000180000000ull;
  job.length = 0xCAFEF00D;
  job.tuple_code = 3;
  job.key64 = true;
  job.hash_mode = true;
  job.bits = 12;
  job.shift = 45;
  job.hash_const = 0x9E3779B97F4A7C15ull;
  job.page_code = 5;
  job.tag = 0xBEEF;
  job.irq = true;

  const std::array<uint32_t, 16> want = {0x56789ABC, 0x1234, 0x12345640, 0xABCD, 0x80000000, 0x0001,
                                         0xCAFEF00D, 0x852D0C33, 0x7F4A7C15, 0x9E3779B9, 0xBEEF};
  t.check(job.descriptor() == want, "descriptor words");

  Job back = Job::from_descriptor(want);
  t.check(back.in_addr == 0x123456789ABCull && back.tag == 0xBEEF && back.shift == 45 && back.bits == 12 &&
              back.page_code == 5 && back.irq && back.hash_mode && back.key64 && back.tuple_code == 3,
          "descriptor decode");
  t.check(back.descriptor() == want, "descriptor round trip");
  t.check(job.tuple_bytes() == 64 && base_job().tuple_bytes() == 8, "tuple bytes");
}

void sparse_memory(Context& t) {
  SparseMemory mem;
  const uint64_t addr = 0x7FFFFFF000ull;
  t.check(!mem.written(addr) && mem.read(addr) == SparseMemory::background(addr), "unwritten reads background");

  unsigned distinct = 0;
  for (uint64_t i = 1; i < 256; ++i) distinct += SparseMemory::background(addr + i) != SparseMemory::background(addr);
  t.check(distinct > 200, "background varies with the address");

  std::vector<uint8_t> block(6000);
  for (size_t i = 0; i < block.size(); ++i) block[i] = uint8_t(i * 7);
  mem.write_block(addr + 4000, block.data(), block.size());
  std::vector<uint8_t> back(block.size());
  mem.read_block(addr + 4000, back.data(), back.size());
  t.check(back == block, "block crosses pages");
  t.check(mem.written(addr + 4000) && mem.written(addr + 9999) && !mem.written(addr + 10000) && !mem.written(addr + 3999),
          "written marks exactly the block");
  t.check(mem.read(addr + 3999) == SparseMemory::background(addr + 3999), "neighbour keeps background");

  mem.write(addr + 3999, 0x5A);
  t.check(mem.read(addr + 3999) == 0x5A && mem.written(addr + 3999), "single byte write");
}

// Stimulus

void random_numbers(Context& t) {
  lhj::Rng rng(0);
  t.check(rng.next() == 0xE220A8397B1DCDAFull, "splitmix64 first draw");
  t.check(rng.next() == 0x6E789E6AA1B965F4ull, "splitmix64 second draw");
  t.check(rng.next() == 0x06C45D188009454Full, "splitmix64 third draw");

  lhj::Rng other(1234);
  bool in_range = true;
  for (unsigned i = 0; i < 1000; ++i) {
    double unit = other.unit();
    in_range &= unit >= 0.0 && unit < 1.0 && other.below(10) < 10;
  }
  t.check(in_range, "unit and below stay in range");
}

void zipf_ranks(Context& t) {
  std::vector<double> cdf = lhj::zipf_cdf(3, 1.0);
  t.check(cdf.size() == 3 && cdf[0] == 1.0 && cdf[1] == 1.5 && cdf[2] == 1.5 + 1.0 / 3.0, "cdf for n 3");
  t.check(lhj::zipf_rank(cdf, 0.0) == 0, "unit 0 gives rank 1");
  t.check(lhj::zipf_rank(cdf, 0.6) == 1, "unit 0.6 gives rank 2");
  t.check(lhj::zipf_rank(cdf, 0.999999) == 2, "unit near 1 gives rank 3");
  std::vector<double> flat = lhj::zipf_cdf(4, 0.0);
  t.check(lhj::zipf_rank(flat, 0.25) == 0, "lower bound keeps the boundary in rank 1");

  Job job = base_job();
  job.bits = 10;
  job.shift = 6;
  job.length = 20000;
  lhj::StimSpec spec;
  spec.dist = lhj::KeyDist::Zipf;
  spec.zipf_n = 1024;
  spec.shift_ranks = true;
  SparseMemory mem;
  lhj::fill_input(mem, job, 5, spec);
  Expected expected = lhj::run_model(job, mem, 12);
  t.check(expected.counts[0] > expected.counts[1] && expected.counts[1] > expected.counts[3] &&
              expected.counts[0] > 2000 && expected.counts[0] < 3500,
          "Zipf ranks land in their partitions");
}

void input_layout(Context& t) {
  Job job = base_job();
  job.tuple_code = 1;
  job.key64 = false;
  job.length = 3;
  lhj::StimSpec spec;
  spec.dist = lhj::KeyDist::Sequential;
  SparseMemory mem;
  lhj::fill_input(mem, job, 42, spec);

  lhj::Rng rng(42);
  bool ok = true;
  for (uint32_t i = 0; i < 3; ++i) {
    uint64_t draw = rng.next();
    for (unsigned b = 0; b < 4; ++b) {
      ok &= mem.read(job.in_addr + 16 * i + b) == uint8_t(i >> (8 * b));
      ok &= mem.read(job.in_addr + 16 * i + 4 + b) == uint8_t(i >> (8 * b));
    }
    for (unsigned b = 0; b < 8; ++b) ok &= mem.read(job.in_addr + 16 * i + 8 + b) == uint8_t(draw >> (8 * b));
  }
  t.check(ok, "sequential 32-bit key, index, one draw");

  job = base_job();
  job.length = 4;
  spec.dist = lhj::KeyDist::Single;
  spec.single_key = 0x0123456789ABCDEFull;
  SparseMemory single;
  lhj::fill_input(single, job, 7, spec);
  ok = true;
  for (uint32_t i = 0; i < 4; ++i) ok &= lhj::key_of(job, single, i) == spec.single_key;
  t.check(ok, "single 64-bit key fills 8-byte tuples");

  job = base_job();
  job.tuple_code = 3;
  job.length = 2;
  SparseMemory uniform;
  lhj::fill_input(uniform, job, 9, lhj::StimSpec{});
  rng = lhj::Rng(9);
  ok = lhj::key_of(job, uniform, 0) == rng.next();
  for (unsigned d = 0; d < 7; ++d) rng.next();
  ok &= lhj::key_of(job, uniform, 1) == rng.next();
  t.check(ok, "uniform 64-byte tuples take eight draws each");
}

// Paged build

const lhj::ModelOptions kPagedOptions = [] {
  lhj::ModelOptions options;
  options.build = lhj::Build::Paged;
  return options;
}();

void put_le(SparseMemory& mem, std::vector<uint64_t>& written, uint64_t addr, uint64_t value, unsigned size) {
  for (unsigned i = 0; i < size; ++i) {
    mem.write(addr + i, uint8_t(value >> (8 * i)));
    written.push_back(addr + i);
  }
}

// Lay a paged job out by hand, taking ring pages in input order of need
void lay_out_pages(const Job& job, const Expected& expected, const std::vector<lhj::RingPage>& ring,
                   SparseMemory& mem, std::vector<uint64_t>& written) {
  const unsigned size = job.tuple_bytes();
  const uint32_t capacity = job.page_tuples();
  std::vector<lhj::RingPage> free_pages;
  for (const auto& page : ring)
    if (page.size_code == job.page_code) free_pages.push_back(page);
  size_t next_page = 0;

  std::vector<std::vector<uint64_t>> chains(job.partitions());
  std::vector<uint32_t> filled(job.partitions(), 0), starts(job.partitions(), 0);
  for (unsigned p = 1; p < job.partitions(); ++p) starts[p] = starts[p - 1] + expected.counts[p - 1];
  std::vector<uint32_t> cursor = starts;
  for (uint32_t i = 0; i < job.length; ++i) {
    const unsigned p = expected.partition_of_tuple[i];
    if (chains[p].empty() || filled[p] == capacity) {
      chains[p].push_back(free_pages.at(next_page++).addr);
      filled[p] = 0;
    }
    const uint64_t addr = chains[p].back() + 64 + uint64_t(filled[p]++) * size;
    const uint32_t slot = cursor[p]++;
    for (unsigned b = 0; b < size; ++b) {
      mem.write(addr + b, expected.output[size_t(slot) * size + b]);
      written.push_back(addr + b);
    }
  }

  // Write headers and the directory
  for (unsigned p = 0; p < job.partitions(); ++p) {
    const auto& chain = chains[p];
    for (size_t k = 0; k < chain.size(); ++k) {
      const bool last = k + 1 == chain.size();
      put_le(mem, written, chain[k], last ? 0 : chain[k + 1], 8);
      put_le(mem, written, chain[k] + 8, last ? expected.counts[p] - capacity * (chain.size() - 1) : capacity, 4);
      put_le(mem, written, chain[k] + 12, p, 2);
      put_le(mem, written, chain[k] + 14, last ? 1 : 0, 1);
      put_le(mem, written, chain[k] + 15, job.page_code, 1);
      put_le(mem, written, chain[k] + 16, 0, 8);
      for (unsigned b = 24; b < 64; b += 8) put_le(mem, written, chain[k] + b, 0, 8);
    }
    const uint64_t entry = job.meta_addr + 16ull * p;
    put_le(mem, written, entry, chain.empty() ? 0 : chain[0], 8);
    put_le(mem, written, entry + 8, expected.counts[p], 4);
    put_le(mem, written, entry + 12, chain.size(), 4);
  }
}

Job paged_job(unsigned page_code, unsigned tuple_code, unsigned bits, uint32_t length) {
  Job job = base_job();
  job.page_code = page_code;
  job.tuple_code = tuple_code;
  job.bits = bits;
  job.length = length;
  job.out_addr = 0x20000008;
  return job;
}

std::vector<lhj::RingPage> page_run(uint64_t base, unsigned count, unsigned code, unsigned stride_pages) {
  std::vector<lhj::RingPage> pages;
  for (unsigned i = 0; i < count; ++i) pages.push_back({base + uint64_t(i) * stride_pages * 4096, code});
  return pages;
}

void paged_validation(Context& t) {
  const lhj::Build paged = lhj::Build::Paged;
  Job job = paged_job(0, 0, 4, 10);
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusOk, "misaligned output address ignored");
  t.check(lhj::validate(job, 12) == lhj::kStatusBadOutAddr, "contiguous still checks the output address");
  for (unsigned code = 0; code < 8; ++code) {
    job.page_code = code;
    uint8_t want = code <= 4 ? lhj::kStatusOk : lhj::kStatusBadPage;
    t.check(lhj::validate(job, 12, paged) == want, "page code " + std::to_string(code));
  }

  // Break every field, then mend them one at a time
  job = paged_job(6, 5, 0, 2);
  job.meta_addr = 0x30000020;
  job.hash_mode = true;
  job.hash_const = 4;
  job.in_addr = kTop - 8;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusBadBits, "paged order BAD_BITS");
  job.bits = 2;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusBadTuple, "paged order BAD_TUPLE");
  job.tuple_code = 0;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusBadPage, "paged order BAD_PAGE");
  job.page_code = 4;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusBadMetaAddr, "paged order BAD_META_ADDR");
  job.meta_addr = 0x30000000;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusBadHash, "paged order BAD_HASH");
  job.hash_const = 5;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusBadRange, "paged order BAD_RANGE");
  job.length = 1;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusOk, "paged order all mended");

  // Directory range is 16 bytes an entry, without the contiguous floor
  job = paged_job(0, 0, 1, 3);
  job.meta_addr = kTop - 64;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusOk, "directory of 2 entries in the last line");
  job.bits = 2;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusOk, "directory of 4 entries ends at 2^48");
  job.bits = 3;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusBadRange, "directory of 8 entries past 2^48");
  job.bits = 12;
  job.meta_addr = kTop - 65536;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusOk, "directory of 4096 entries ends at 2^48");
  job.meta_addr += 64;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusBadRange, "directory of 4096 entries 64 over");

  // No output range
  job = paged_job(0, 3, 3, 1000);
  job.out_addr = kTop - 64;
  t.check(lhj::validate(job, 12, paged) == lhj::kStatusOk, "output range ignored");
  job.in_addr = job.meta_addr + 8 * 16 - 1;
  t.check(lhj::ranges_overlap(job, paged), "input reaches the directory");
  job.in_addr += 1;
  t.check(!lhj::ranges_overlap(job, paged), "input right after the directory");
}

void paged_counts(Context& t) {
  const uint32_t capacity[4][5] = {{504, 1016, 2040, 4088, 8184},
                                   {252, 508, 1020, 2044, 4092},
                                   {126, 254, 510, 1022, 2046},
                                   {63, 127, 255, 511, 1023}};
  bool sizes = true;
  for (unsigned tuple = 0; tuple < 4; ++tuple)
    for (unsigned page = 0; page <= 4; ++page) sizes &= paged_job(page, tuple, 1, 0).page_tuples() == capacity[tuple][page];
  t.check(sizes, "page capacity for every tuple and page size");

  Job job = paged_job(0, 3, 2, 200);
  SparseMemory mem;
  std::vector<uint32_t> parts;
  for (uint32_t i = 0; i < 200; ++i) parts.push_back(i < 130 ? 1 : (i < 193 ? 3 : 1));
  for (uint32_t i = 0; i < 200; ++i) {
    const uint64_t key = parts[i];
    for (unsigned b = 0; b < 64; ++b) mem.write(job.in_addr + 64 * i + b, b < 8 ? uint8_t(key >> (8 * b)) : uint8_t(i + b));
  }
  Expected expected = lhj::run_model(job, mem, 12, kPagedOptions);
  t.check(expected.status == lhj::kStatusOk && expected.count == 200, "paged status and count");
  t.check(expected.counts == std::vector<uint32_t>({0, 137, 0, 63}), "paged counts");
  t.check(expected.page_counts == std::vector<uint32_t>({0, 3, 0, 1}), "pages per partition");
  t.check(expected.pages_needed == 4 && expected.page_tuples == 63, "pages needed");
  t.check(expected.bytes.empty() && expected.meta.empty(), "paged job has no byte map");
  uint8_t value = 0;
  t.check(!lhj::expected_byte(job, expected, job.out_addr, &value), "no expected byte in the paged build");
  Job aligned = job;
  aligned.out_addr = 0x20000000;
  t.check(expected.output == lhj::run_model(aligned, mem, 12).output, "paged tuple order equals the contiguous array");

  job.length = 0;
  expected = lhj::run_model(job, mem, 12, kPagedOptions);
  t.check(expected.pages_needed == 0 && expected.page_counts == std::vector<uint32_t>(4, 0), "zero length takes no page");
}

struct PagedSetup {
  Job job;
  Expected expected;
  std::vector<lhj::RingPage> ring;
  SparseMemory mem;
  std::vector<uint64_t> written;
};

void build_setup(PagedSetup& s, uint64_t seed) {
  lhj::fill_input(s.mem, s.job, seed, lhj::StimSpec{});
  s.expected = lhj::run_model(s.job, s.mem, 12, kPagedOptions);
  lay_out_pages(s.job, s.expected, s.ring, s.mem, s.written);
}

std::string first_finding(const lhj::PagedCheck& check) {
  return check.findings.empty() ? std::string("none") : check.findings.front().text;
}

void paged_checker_clean(Context& t) {
  for (unsigned page = 0; page <= 4; ++page)
    for (unsigned tuple = 0; tuple < 4; ++tuple) {
      PagedSetup s;
      s.job = paged_job(page, tuple, 1 + (page + tuple) % 6, 3000 + 500 * tuple);
      s.job.hash_mode = true;
      s.job.hash_const = 0x9E3779B97F4A7C15ull;
      s.job.shift = 50;
      // Interleave pages of another size, which the job skips
      for (unsigned i = 0; i < 120; ++i) {
        s.ring.push_back({0x40000000ull + 0x100000ull * i + 0x3000, page});
        if (i % 7 == 3) s.ring.push_back({0x50000000ull + 0x100000ull * i, (page + 1) % 5});
      }
      build_setup(s, 11 + page * 4 + tuple);
      lhj::PagedCheck check = lhj::check_paged(s.job, s.expected, s.mem, s.ring, s.written);
      t.check(check.ok(), "clean layout page " + std::to_string(page) + " tuple " + std::to_string(tuple) + ": " +
                              first_finding(check));
      t.check(check.used.size() == s.expected.pages_needed, "used pages listed");
    }

  // Put the page at address zero inside a chain
  PagedSetup s;
  s.job = paged_job(0, 0, 1, 3000);
  s.job.shift = 60;
  s.ring = page_run(0x40000000ull, 2, 0, 1);
  s.ring.push_back({0, 0});
  for (const auto& page : page_run(0x40010000ull, 10, 0, 1)) s.ring.push_back(page);
  build_setup(s, 5);
  lhj::PagedCheck check = lhj::check_paged(s.job, s.expected, s.mem, s.ring, s.written);
  t.check(check.ok(), "page at address zero inside a chain: " + first_finding(check));

  // Leave the directory empty for a zero-length job
  PagedSetup empty;
  empty.job = paged_job(2, 0, 2, 0);
  build_setup(empty, 1);
  check = lhj::check_paged(empty.job, empty.expected, empty.mem, {}, empty.written);
  t.check(check.ok() && empty.written.size() == 64, "zero length writes a zero directory only: " + first_finding(check));
}

void paged_checker_faults(Context& t) {
  auto fresh = [](unsigned bits) {
    PagedSetup s;
    s.job = paged_job(0, 1, bits, 2000);
    s.ring = page_run(0x40000000ull, 40, 0, 2);
    build_setup(s, 77);
    return s;
  };
  auto must_find = [&](PagedSetup& s, const std::string& what) {
    lhj::PagedCheck check = lhj::check_paged(s.job, s.expected, s.mem, s.ring, s.written);
    t.check(!check.ok(), "checker misses " + what);
  };
  PagedSetup base = fresh(3);
  const uint64_t head = base.ring[0].addr;
  t.check(lhj::check_paged(base.job, base.expected, base.mem, base.ring, base.written).ok(), "fault base is clean");

  PagedSetup s = fresh(3);
  s.mem.write(head + 64 + 5, uint8_t(s.mem.read(head + 64 + 5) ^ 1));
  must_find(s, "a wrong tuple byte");
  s = fresh(3);
  s.mem.write(head + 14, 1);
  must_find(s, "an early last-page flag");
  s = fresh(3);
  s.mem.write(head + 12, uint8_t(s.mem.read(head + 12) + 1));
  must_find(s, "a wrong header partition");
  s = fresh(3);
  s.mem.write(head + 15, 1);
  must_find(s, "a wrong size code");
  s = fresh(3);
  s.mem.write(head + 40, 1);
  must_find(s, "a nonzero header byte");
  s = fresh(3);
  s.mem.write(head + 8, uint8_t(s.mem.read(head + 8) - 1));
  must_find(s, "a wrong header tuple count");
  s = fresh(3);
  s.mem.write(s.job.meta_addr + 8, uint8_t(s.mem.read(s.job.meta_addr + 8) + 1));
  must_find(s, "a wrong directory count");
  s = fresh(3);
  s.mem.write(s.job.meta_addr + 12, uint8_t(s.mem.read(s.job.meta_addr + 12) + 1));
  must_find(s, "a wrong directory page count");
  s = fresh(3);
  s.written.push_back(s.job.meta_addr + 16 * 8);
  must_find(s, "a write past the directory");
  s = fresh(1);
  s.written.push_back(s.job.meta_addr + 40);
  must_find(s, "a write in the directory line beyond two entries");
  s = fresh(3);
  s.written.push_back(s.ring.back().addr + 100);
  must_find(s, "a write into a page the job did not take");
  s = fresh(3);
  s.written.push_back(head + 200);
  must_find(s, "a byte written twice");
  s = fresh(3);
  s.written.erase(std::find(s.written.begin(), s.written.end(), head + 70));
  must_find(s, "a tuple byte never written");
  s = fresh(3);
  s.written.erase(std::find(s.written.begin(), s.written.end(), head + 30));
  must_find(s, "a header byte never written");

  // Swap the first two pages in the ring, so the chains use the wrong order
  s = fresh(3);
  std::swap(s.ring[0], s.ring[s.expected.pages_needed]);
  must_find(s, "a page beyond the first K");

  // Point a chain at a page of another partition
  s = fresh(3);
  unsigned first = 0, second = 0;
  while (s.expected.counts[first] == 0) ++first;
  second = first + 1;
  while (s.expected.counts[second] == 0) ++second;
  for (unsigned b = 0; b < 8; ++b) s.mem.write(s.job.meta_addr + 16 * second + b, s.mem.read(s.job.meta_addr + 16 * first + b));
  must_find(s, "two partitions sharing a page");

  // Clear the last-page flag, leaving a zero next address at the end of a chain
  s = fresh(1);
  auto read64 = [&](uint64_t addr) {
    uint64_t value = 0;
    for (unsigned b = 0; b < 8; ++b) value |= uint64_t(s.mem.read(addr + b)) << (8 * b);
    return value;
  };
  uint64_t tail = read64(s.job.meta_addr);
  for (uint32_t k = 1; k < s.expected.page_counts[0]; ++k) tail = read64(tail);
  t.check(s.mem.read(tail + 14) == 1 && read64(tail) == 0, "last page of partition 0 found");
  s.mem.write(tail + 14, 0);
  must_find(s, "a chain without its last-page flag");

  // Reject any write of a rejected job
  s = fresh(3);
  s.job.page_code = 6;
  s.expected = lhj::run_model(s.job, s.mem, 12, kPagedOptions);
  t.check(s.expected.status == lhj::kStatusBadPage, "page code 6 rejected");
  must_find(s, "writes of a rejected job");
  s.written.clear();
  t.check(lhj::check_paged(s.job, s.expected, s.mem, s.ring, s.written).ok(), "rejected job without writes");

  // Bound an aborted job by the pages it took
  s = fresh(3);
  t.check(lhj::check_paged_bounds(s.job, s.ring, s.expected.pages_needed, s.written).ok(), "abort bounds hold");
  t.check(!lhj::check_paged_bounds(s.job, s.ring, s.expected.pages_needed - 1, s.written).ok(),
          "abort bounds catch a page beyond those taken");
}

// Speed

void large_job_speed(Context& t) {
  Job job = base_job();
  job.length = 256 * 1024;
  job.bits = 12;
  SparseMemory mem;
  lhj::fill_input(mem, job, 3, lhj::StimSpec{});

  auto begin = std::chrono::steady_clock::now();
  Expected expected = lhj::run_model(job, mem, 12);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("  256K tuples into 4096 partitions in %.3f s\n", seconds);
  t.check(expected.bytes.size() == 256 * 1024 * 8 + 2 * 4 * 4096, "large job byte map size");
  t.check(seconds < 1.0, "large job under one second");
}

}  // namespace

int main() {
  const std::vector<lhj_selftest::Case> tests = {
      {"five tuples, two partitions", five_tuples_two_partitions},
      {"key width and shift", key_width_and_shift},
      {"partition formula", partition_formula},
      {"validation codes", validation_codes},
      {"validation order", validation_order},
      {"range edges", range_edges},
      {"rejected job", rejected_job},
      {"abort outcomes", abort_outcomes},
      {"engine control", engine_control},
      {"metadata strobes", metadata_strobes},
      {"zero length", zero_length},
      {"expected byte lookup", expected_lookup},
      {"overlap detection", overlap_detection},
      {"descriptor words", descriptor_words},
      {"sparse memory", sparse_memory},
      {"random numbers", random_numbers},
      {"Zipf ranks", zipf_ranks},
      {"input layout", input_layout},
      {"paged validation", paged_validation},
      {"paged counts", paged_counts},
      {"paged checker on clean layouts", paged_checker_clean},
      {"paged checker faults", paged_checker_faults},
      {"large job speed", large_job_speed},
  };

  return lhj_selftest::run(tests);
}
