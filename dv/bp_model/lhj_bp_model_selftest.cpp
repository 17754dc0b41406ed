// Build-and-probe model self-test

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "lhj_bp_image.h"
#include "lhj_bp_model.h"
#include "lhj_selftest.h"

namespace {

using lhj_bp::Bytes;
using lhj_bp::Image;
using lhj_bp::Job;
using lhj_bp::Outcome;

constexpr uint64_t kTop = uint64_t(1) << 48;
constexpr uint64_t kBuildAddr = 0x100000;
constexpr uint64_t kProbeAddr = 0x2000000;

using lhj_selftest::Context;

Job base_job() {
  Job job;
  job.build_addr = kBuildAddr;
  job.probe_addr = kProbeAddr;
  job.build_code = 1;
  job.probe_code = 1;
  job.key64 = true;
  job.bits = 4;
  job.out_addr = 0x10000000;
  job.out_capacity = uint64_t(1) << 32;
  job.ovf_addr = 0x20000000;
  job.ovf_length = uint64_t(1) << 32;
  job.tag = 0x55;
  return job;
}

// Key in bytes 0 to 7, then a side mark and the index, then a fixed pattern
Bytes make_tuple(uint64_t key, unsigned size, uint8_t side, uint32_t index) {
  Bytes tuple(size, 0);
  for (unsigned i = 0; i < 8 && i < size; ++i) tuple[i] = uint8_t(key >> (8 * i));
  for (unsigned i = 8; i < size; ++i) tuple[i] = uint8_t(0x40 + i);
  if (size >= 16) {
    tuple[8] = side;
    for (unsigned i = 0; i < 4; ++i) tuple[12 + i] = uint8_t(index >> (8 * i));
  }
  return tuple;
}

std::vector<Bytes> make_side(const std::vector<uint64_t>& keys, unsigned size, uint8_t side) {
  std::vector<Bytes> tuples;
  for (size_t i = 0; i < keys.size(); ++i) tuples.push_back(make_tuple(keys[i], size, side, uint32_t(i)));
  return tuples;
}

void place_dense(Image& image, uint64_t addr, const std::vector<Bytes>& tuples) {
  for (const Bytes& tuple : tuples) {
    image.write(addr, tuple);
    addr += tuple.size();
  }
}

Bytes record_of(const Bytes& build, const Bytes& probe, unsigned record_size) {
  Bytes record(record_size, 0);
  std::copy(build.begin(), build.end(), record.begin());
  std::copy(probe.begin(), probe.end(), record.begin() + build.size());
  return record;
}

std::vector<Bytes> sorted(std::vector<Bytes> list) {
  std::sort(list.begin(), list.end());
  return list;
}

struct Page {
  uint64_t addr;
  uint64_t next;
  uint32_t count;
  uint8_t flags;
  uint8_t code;
};

// Write the headers, then the given tuples into the pages in order
void place_chain(Image& image, const std::vector<Page>& pages, const std::vector<Bytes>& tuples) {
  size_t index = 0;
  for (const Page& page : pages) {
    image.write_le(page.addr, page.next, 8);
    image.write_le(page.addr + 8, page.count, 4);
    image.write_le(page.addr + 12, 0x0123, 2);
    image.write_le(page.addr + 14, page.flags, 1);
    image.write_le(page.addr + 15, page.code, 1);
    for (uint32_t j = 0; j < page.count && index < tuples.size(); ++j, ++index)
      image.write(page.addr + 64 + j * tuples[index].size(), tuples[index]);
  }
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// Descriptor

void descriptor_words(Context& t) {
  Job job;
  job.build_addr = 0xABCD12345678;
  job.probe_addr = 0x000187654321;
  job.build_count = 0x01020304;
  job.probe_count = 0x0A0B0C0D;
  job.build_code = 3;
  job.probe_code = 2;
  job.key64 = false;
  job.hash_mode = true;
  job.build_chain = true;
  job.probe_chain = false;
  job.bits = 15;
  job.shift = 63;
  job.hash_const = 0x9E3779B97F4A7C15;
  job.out_addr = 0x7FFFFFFFFFC0;
  job.tag = 0xBEEF;
  job.out_capacity = 0xFFFFFFFFFFFF;
  job.ovf_addr = 0x123456789AC0;
  job.ovf_length = 0xABCD00000040;
  job.irq = true;

  const std::array<uint32_t, 16> expected = {0x12345678, 0x0000ABCD, 0x87654321, 0x00000001,
                                             0x01020304, 0x0A0B0C0D, 0xBF0F0623, 0x7F4A7C15,
                                             0x9E3779B9, 0xFFFFFFC0, 0xBEEF7FFF, 0xFFFFFFFF,
                                             0x0000FFFF, 0x56789AC0, 0xABCD1234, 0x00000040};
  const std::array<uint32_t, 16> words = job.descriptor();
  for (unsigned i = 0; i < 16; ++i)
    t.check(words[i] == expected[i], "word " + std::to_string(i) + " is " + hex(words[i]));

  // Decode, then decode again with every unlisted bit set
  const Job decoded = Job::from_descriptor(expected);
  t.check(decoded.descriptor() == expected, "decode and encode round trip");
  t.check(decoded.build_addr == job.build_addr && decoded.probe_addr == job.probe_addr, "addresses decoded");
  t.check(decoded.bits == 15 && decoded.shift == 63 && decoded.irq && decoded.tag == 0xBEEF, "fields decoded");
  t.check(decoded.ovf_length == job.ovf_length && decoded.out_capacity == job.out_capacity, "lengths decoded");
  std::array<uint32_t, 16> noisy = expected;
  for (unsigned i : {1u, 3u, 12u}) noisy[i] |= 0xFFFF0000;
  noisy[6] |= 0x40F0F088;
  t.check(Job::from_descriptor(noisy).descriptor() == expected, "unlisted bits ignored");

  // Cut fields that are too wide
  Job wide = base_job();
  wide.bits = 16;
  wide.build_code = 9;
  wide.shift = 64 + 5;
  wide.build_addr = (uint64_t(1) << 48) | 0x40;
  const Job cut = Job::from_descriptor(wide.descriptor());
  t.check(cut.bits == 0 && cut.build_code == 1 && cut.shift == 5 && cut.build_addr == 0x40, "wide fields cut");
  t.check(lhj_bp::validate(wide) == lhj_bp::kStatusBadBits, "16 bucket bits encode as 0");
}

void sizes_and_regions(Context& t) {
  Job job = base_job();
  const unsigned rs[4][4] = {{16, 32, 64, 128}, {32, 32, 64, 128}, {64, 64, 64, 128}, {128, 128, 128, 128}};
  for (unsigned b = 0; b < 4; ++b)
    for (unsigned p = 0; p < 4; ++p) {
      job.build_code = b;
      job.probe_code = p;
      t.check(job.record_bytes() == rs[b][p], "rs for codes " + std::to_string(b) + "," + std::to_string(p));
    }
  const uint32_t capacity[4] = {32768, 16384, 8192, 4096};
  for (unsigned b = 0; b < 4; ++b) {
    job.build_code = b;
    t.check(job.node_capacity() == capacity[b], "C for code " + std::to_string(b));
  }

  // Round M * P up to a line
  job.probe_code = 0;
  job.probe_count = 9;
  t.check(job.region_bytes() == 128, "9 x 8 bytes rounds to 128");
  t.check(job.region_addr(0) == job.ovf_addr && job.region_addr(1) == job.ovf_addr + 128 &&
              job.region_addr(2) == job.ovf_addr && job.region_addr(3) == job.ovf_addr + 128,
          "regions alternate at 128 bytes");
  job.probe_code = 2;
  job.probe_count = 3;
  t.check(job.region_bytes() == 128, "3 x 32 bytes rounds to 128");
  job.probe_code = 0;
  job.probe_count = 8;
  t.check(job.region_bytes() == 64, "8 x 8 bytes is 64");
  job.probe_count = 0;
  t.check(job.region_bytes() == 0, "empty probe side has an empty region");

  job.build_code = 1;
  job.probe_code = 3;
  job.out_capacity = 128 * 5 + 127;
  t.check(job.writable_records() == 5, "5 whole records fit");
}

// Validation

void validation_codes(Context& t) {
  const Job good = base_job();
  t.check(lhj_bp::validate(good) == lhj_bp::kStatusOk, "base job valid");
  std::vector<std::pair<std::string, std::function<void(Job&)>>> faults = {
      {"bits 0", [](Job& j) { j.bits = 0; }},
      {"build code 4", [](Job& j) { j.build_code = 4; }},
      {"probe code 7", [](Job& j) { j.probe_code = 7; }},
      {"build chain off 4 KB", [](Job& j) { j.build_chain = true; j.build_addr = 0x101040; }},
      {"probe chain off 4 KB", [](Job& j) { j.probe_chain = true; j.probe_addr = 0x2000800; }},
      {"output off 64 B", [](Job& j) { j.out_addr += 32; }},
      {"overflow off 64 B", [](Job& j) { j.ovf_addr += 8; }},
      {"even constant", [](Job& j) { j.hash_mode = true; j.hash_const = 2; }},
      {"build range over", [](Job& j) { j.build_addr = kTop - 16 * 4; j.build_count = 5; }},
      {"probe range over", [](Job& j) { j.probe_addr = kTop - 1; j.probe_count = 1; }},
      {"output range over", [](Job& j) { j.out_addr = kTop - 64; j.out_capacity = 65; }},
      {"overflow range over", [](Job& j) { j.ovf_addr = kTop - 64; j.ovf_length = 65; }},
      {"overflow short", [](Job& j) { j.build_count = 16385; j.probe_count = 10; j.ovf_length = 319; }},
  };
  const uint8_t codes[] = {1, 2, 2, 3, 3, 4, 5, 6, 7, 7, 7, 7, 8};
  for (size_t i = 0; i < faults.size(); ++i) {
    Job job = good;
    job.build_count = job.probe_count = 4;
    faults[i].second(job);
    const uint8_t status = lhj_bp::validate(job);
    t.check(status == codes[i], faults[i].first + " gives " + hex(status));
  }
}

void validation_order(Context& t) {
  // Apply the faults of checks k and above, in order, so check k must report
  std::vector<std::function<void(Job&)>> faults = {
      [](Job& j) { j.bits = 0; },
      [](Job& j) { j.build_code = 5; },
      [](Job& j) { j.build_chain = true; j.build_addr = 0x100100; },
      [](Job& j) { j.out_addr |= 4; },
      [](Job& j) { j.ovf_addr |= 0x10; },
      [](Job& j) { j.hash_mode = true; j.hash_const = 0x100; },
      [](Job& j) { j.out_addr = (kTop - 0x1000) | (j.out_addr & 63); j.out_capacity = 0x2000; },
      [](Job& j) { j.build_count = 1000000; j.probe_count = 100; j.ovf_length = 0; },
  };
  for (size_t k = 0; k < faults.size(); ++k) {
    Job job = base_job();
    job.build_count = job.probe_count = 4;
    for (size_t i = k; i < faults.size(); ++i) faults[i](job);
    const uint8_t status = lhj_bp::validate(job);
    t.check(status == k + 1, "faults from check " + std::to_string(k + 1) + " give " + hex(status));

    // A rejected job makes no access and reports nothing
    Image image;
    const Outcome outcome = lhj_bp::run(job, image.reader());
    t.check(outcome.status == k + 1 && outcome.rounds == 0 && outcome.count == 0 && outcome.deferred.empty(),
            "rejected run for check " + std::to_string(k + 1));
  }
}

void validation_edges(Context& t) {
  Job job = base_job();
  job.build_count = 4;
  job.probe_count = 4;

  // End ranges exactly at 2^48
  job.build_addr = kTop - 4 * 16;
  job.probe_addr = kTop - 4 * 16 - 3;
  job.out_addr = kTop - 0x1000;
  job.out_capacity = 0x1000;
  job.ovf_addr = kTop - 0x40;
  job.ovf_length = 0x40;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusOk, "ranges ending at 2^48 are legal");
  job.probe_addr += 4;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusBadRange, "probe range one byte over");

  // Let empty ranges and chains pass
  job = base_job();
  job.build_addr = kTop - 1;
  job.build_count = 0;
  job.out_addr = kTop - 64;
  job.out_capacity = 0;
  job.ovf_addr = kTop - 64;
  job.ovf_length = 0;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusOk, "empty ranges never fail");
  job = base_job();
  job.build_chain = true;
  job.build_addr = kTop - 0x1000;
  job.build_count = 0xFFFFFFFF;
  job.ovf_length = uint64_t(1) << 40;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusOk, "a chain has no range check");
  job.build_count = 0;
  job.build_addr += 0x800;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusBadPage, "an empty chain is still checked for alignment");

  // Check the overflow length only above C
  job = base_job();
  job.build_code = 3;
  job.probe_code = 0;
  job.build_count = 4096;
  job.probe_count = 9;
  job.ovf_length = 0;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusOk, "N = C needs no overflow area");
  job.build_count = 4097;
  job.ovf_length = 255;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusBadOverflow, "N = C + 1 needs 2 x 128 bytes");
  job.ovf_length = 256;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusOk, "256 bytes are enough for 9 x 8 bytes");
  job.probe_count = 0;
  job.ovf_length = 0;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusOk, "empty probe side needs no overflow area");

  // Check a dense source's alignment nowhere
  job = base_job();
  job.build_addr = 0x100003;
  job.probe_addr = 0x2000005;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusOk, "dense sources at any byte address");
  job.hash_mode = true;
  job.hash_const = 0x8000000000000001;
  t.check(lhj_bp::validate(job) == lhj_bp::kStatusOk, "odd constant accepted");
}

// Keys and buckets

void buckets(Context& t) {
  Job job = base_job();
  const uint64_t key = 0xFEDCBA9876543210;
  job.bits = 15;
  job.shift = 0;
  t.check(lhj_bp::bucket(job, key) == 0x3210, "radix shift 0, 15 bits");
  job.shift = 63;
  t.check(lhj_bp::bucket(job, key) == 1, "radix shift 63");
  t.check(lhj_bp::bucket(job, 0x7FFFFFFFFFFFFFFF) == 0, "radix shift 63 of a clear top bit");
  job.shift = 49;
  t.check(lhj_bp::bucket(job, key) == 0x7F6E, "radix shift 49, 15 bits");
  job.shift = 60;
  t.check(lhj_bp::bucket(job, key) == 0xF, "radix shift 60 leaves 4 bits");
  job.bits = 1;
  job.shift = 4;
  t.check(lhj_bp::bucket(job, 0x10) == 1 && lhj_bp::bucket(job, 0x2F) == 0, "one bit");

  // Multiply by the constant, keep the low 64 bits
  job.hash_mode = true;
  job.hash_const = 0x9E3779B97F4A7C15;
  job.bits = 15;
  job.shift = 49;
  t.check(lhj_bp::bucket(job, 3) == 0x6D53, "hash of 3 at shift 49");
  job.shift = 63;
  t.check(lhj_bp::bucket(job, 3) == 1, "hash of 3 at shift 63");
  job.shift = 0;
  t.check(lhj_bp::bucket(job, 3) == 0x743F, "hash of 3 at shift 0");
  job.hash_const = 1;
  t.check(lhj_bp::bucket(job, key) == 0x3210, "constant 1 is radix");

  // Read 32-bit keys from the low 4 bytes only
  const uint8_t tuple[8] = {0x10, 0x32, 0x54, 0x76, 0xFF, 0xEE, 0xDD, 0xCC};
  job.key64 = false;
  t.check(lhj_bp::key_of(job, tuple) == 0x76543210, "32-bit key");
  job.key64 = true;
  t.check(lhj_bp::key_of(job, tuple) == 0xCCDDEEFF76543210, "64-bit key");
  job.key64 = false;
  job.hash_mode = false;
  job.shift = 32;
  t.check(lhj_bp::bucket(job, lhj_bp::key_of(job, tuple)) == 0, "32-bit key shifted out gives bucket 0");
}

// Joins in one round

void duplicate_keys(Context& t) {
  Job job = base_job();
  const std::vector<Bytes> build = make_side({5, 5, 5, 7, 9}, 16, 0xB);
  const std::vector<Bytes> probe = make_side({5, 8, 7, 5, 7, 7}, 16, 0xC);
  job.build_count = 5;
  job.probe_count = 6;
  Image image;
  place_dense(image, job.build_addr, build);
  place_dense(image, job.probe_addr, probe);
  const Outcome outcome = lhj_bp::run(job, image.reader());

  // List the 3 x 2 pairs of key 5 and the 1 x 3 pairs of key 7
  const std::vector<std::pair<int, int>> pairs = {{0, 0}, {0, 3}, {1, 0}, {1, 3}, {2, 0},
                                                  {2, 3}, {3, 2}, {3, 4}, {3, 5}};
  std::vector<Bytes> expected;
  for (const auto& pair : pairs) expected.push_back(record_of(build[pair.first], probe[pair.second], 32));
  t.check(outcome.status == lhj_bp::kStatusOk, "status OK");
  t.check(outcome.count == 9 && outcome.rounds == 1, "9 records in 1 round");
  t.check(outcome.records == sorted(expected), "records are the 9 pairs");
  t.check(outcome.deferred.size() == 1 && outcome.deferred[0].empty(), "nothing deferred");
  t.check(outcome.round_counts == std::vector<uint64_t>({9}), "round count 9");
  t.check(lhj_bp::summary(outcome) == "status 0x00 rounds 1 count 9 deferred 0", "summary line");
}

void record_layout(Context& t) {
  // Put 8-byte build tuples beside 32-byte probe tuples, then the reverse
  for (int wide_build = 0; wide_build < 2; ++wide_build) {
    Job job = base_job();
    job.build_code = wide_build ? 3 : 0;
    job.probe_code = wide_build ? 0 : 2;
    job.build_count = 1;
    job.probe_count = 1;
    const unsigned build_size = job.build_bytes(), probe_size = job.probe_bytes();
    Bytes build(build_size), probe(probe_size);
    for (unsigned i = 0; i < build_size; ++i) build[i] = i < 8 ? uint8_t(0x11 * (i + 1)) : uint8_t(0xA0 + i);
    for (unsigned i = 0; i < probe_size; ++i) probe[i] = i < 8 ? build[i] : uint8_t(0xF0 - i);
    Image image;
    image.write(job.build_addr, build);
    image.write(job.probe_addr, probe);
    const Outcome outcome = lhj_bp::run(job, image.reader());

    Bytes record(wide_build ? 128 : 64, 0);
    std::copy(build.begin(), build.end(), record.begin());
    std::copy(probe.begin(), probe.end(), record.begin() + build_size);
    const std::string label = wide_build ? "64 + 8 in 128 bytes" : "8 + 32 in 64 bytes";
    t.check(outcome.count == 1 && outcome.records.size() == 1, label + ": one record");
    t.check(!outcome.records.empty() && outcome.records[0] == record, label + ": bytes and zero pad");
  }
}

void narrow_keys(Context& t) {
  // Give equal low words and different high words
  Job job = base_job();
  job.build_code = 0;
  job.probe_code = 0;
  job.build_count = 2;
  job.probe_count = 2;
  Image image;
  place_dense(image, job.build_addr, {make_tuple(0x1111111100000005, 8, 0, 0), make_tuple(0x22222222000000FF, 8, 0, 0)});
  place_dense(image, job.probe_addr, {make_tuple(0x3333333300000005, 8, 0, 0), make_tuple(0x2222222200000005, 8, 0, 0)});

  job.key64 = false;
  Outcome outcome = lhj_bp::run(job, image.reader());
  t.check(outcome.count == 2, "32-bit keys: upper bytes ignored, 2 records");
  job.key64 = true;
  outcome = lhj_bp::run(job, image.reader());
  t.check(outcome.count == 0, "64-bit keys: no record");

  // Hash with a shift that keeps only upper bits, which does not change the join
  job.key64 = false;
  job.hash_mode = true;
  job.hash_const = 0x9E3779B97F4A7C15;
  job.shift = 60;
  outcome = lhj_bp::run(job, image.reader());
  t.check(outcome.count == 2 && outcome.status == lhj_bp::kStatusOk, "32-bit keys hashed: 2 records");
}

void output_capacity(Context& t) {
  Job job = base_job();
  job.build_count = 5;
  job.probe_count = 6;
  Image image;
  place_dense(image, job.build_addr, make_side({5, 5, 5, 7, 9}, 16, 0xB));
  place_dense(image, job.probe_addr, make_side({5, 8, 7, 5, 7, 7}, 16, 0xC));

  const std::vector<std::pair<uint64_t, uint8_t>> cases = {
      {0, lhj_bp::kStatusOutputFull},          {3 * 32 + 31, lhj_bp::kStatusOutputFull},
      {9 * 32 - 1, lhj_bp::kStatusOutputFull}, {9 * 32, lhj_bp::kStatusOk},
      {uint64_t(1) << 40, lhj_bp::kStatusOk},
  };
  for (const auto& entry : cases) {
    job.out_capacity = entry.first;
    const Outcome outcome = lhj_bp::run(job, image.reader());
    const std::string label = "capacity " + std::to_string(entry.first);
    t.check(outcome.status == entry.second, label + " status " + hex(outcome.status));
    t.check(outcome.count == 9 && outcome.records.size() == 9, label + " still counts 9 records");
  }

  // Match nothing into no space
  job.out_capacity = 0;
  job.probe_count = 2;
  place_dense(image, job.probe_addr, make_side({1, 2}, 16, 0xC));
  const Outcome none = lhj_bp::run(job, image.reader());
  t.check(none.status == lhj_bp::kStatusOk && none.count == 0, "empty join fits in zero bytes");
}

void empty_sides(Context& t) {
  Job job = base_job();
  Image image;
  place_dense(image, job.build_addr, make_side({1, 2, 3}, 16, 0xB));
  place_dense(image, job.probe_addr, make_side({1, 2, 3}, 16, 0xC));

  for (int side = 0; side < 2; ++side) {
    job.build_count = side ? 3 : 0;
    job.probe_count = side ? 0 : 3;
    const Outcome outcome = lhj_bp::run(job, image.reader());
    const std::string label = side ? "M = 0" : "N = 0";
    t.check(outcome.status == lhj_bp::kStatusOk && outcome.rounds == 0 && outcome.count == 0, label + " outcome");
    t.check(outcome.records.empty() && outcome.deferred.empty(), label + " no records or lists");
  }

  // Leave a malformed chain unread
  job.build_count = 0;
  job.probe_count = 3;
  job.probe_chain = true;
  job.probe_addr = 0x5000000;
  t.check(lhj_bp::run(job, image.reader()).status == lhj_bp::kStatusOk, "unread chain of zeros is no error");

  // Report a validation failure before the empty side
  job.out_addr += 4;
  t.check(lhj_bp::run(job, image.reader()).status == lhj_bp::kStatusBadOutAddr, "validation before empty side");

  // Take a build side above C with an empty probe side
  job = base_job();
  job.build_code = 3;
  job.build_count = 5000;
  job.probe_count = 0;
  job.ovf_length = 0;
  const Outcome large = lhj_bp::run(job, image.reader());
  t.check(large.status == lhj_bp::kStatusOk && large.rounds == 0, "N > C with M = 0 runs no round");
}

// Rounds

std::vector<uint64_t> counting_keys(uint32_t count) {
  std::vector<uint64_t> keys(count);
  for (uint32_t i = 0; i < count; ++i) keys[i] = i;
  return keys;
}

Job rounds_job(const std::vector<uint64_t>& build_keys, const std::vector<uint64_t>& probe_keys, Image& image) {
  Job job = base_job();
  job.build_code = 3;
  job.probe_code = 1;
  job.bits = 15;
  job.build_count = uint32_t(build_keys.size());
  job.probe_count = uint32_t(probe_keys.size());
  place_dense(image, job.build_addr, make_side(build_keys, 64, 0xB));
  place_dense(image, job.probe_addr, make_side(probe_keys, 16, 0xC));
  return job;
}

void rounds_at_capacity(Context& t) {
  const std::vector<uint64_t> probe_keys = {0, 4095, 4096, 5000};
  const std::vector<Bytes> probe = make_side(probe_keys, 16, 0xC);

  // Run N = C in one round
  Image one;
  Job job = rounds_job(counting_keys(4096), probe_keys, one);
  Outcome outcome = lhj_bp::run(job, one.reader());
  t.check(outcome.rounds == 1 && outcome.count == 2, "N = C: 1 round, 2 records");
  t.check(outcome.deferred.size() == 1 && outcome.deferred[0].empty(), "N = C: nothing deferred");

  // Run N = C + 1, with key 4096 left for round 1
  Image two;
  job = rounds_job(counting_keys(4097), probe_keys, two);
  outcome = lhj_bp::run(job, two.reader());
  t.check(outcome.status == lhj_bp::kStatusOk && outcome.rounds == 2 && outcome.count == 3,
          "N = C + 1: 2 rounds, 3 records");
  t.check(outcome.round_counts == std::vector<uint64_t>({2, 1}), "N = C + 1: 2 then 1 records");
  t.check(outcome.deferred.size() == 2 && outcome.deferred[0] == std::vector<Bytes>({probe[2]}) &&
              outcome.deferred[1].empty(),
          "N = C + 1: only key 4096 deferred");
  const Bytes last_build = make_tuple(4096, 64, 0xB, 4096);
  t.check(std::count(outcome.records.begin(), outcome.records.end(), record_of(last_build, probe[2], 128)) == 1,
          "N = C + 1: tuple C meets key 4096 once");

  // Stop after round 0 when nothing is deferred
  Image stop;
  job = rounds_job(counting_keys(4097), {0, 1, 5000}, stop);
  outcome = lhj_bp::run(job, stop.reader());
  t.check(outcome.rounds == 1 && outcome.count == 2 && outcome.deferred.size() == 1 && outcome.deferred[0].empty(),
          "N = C + 1 with nothing deferred: 1 round");
}

void three_rounds(Context& t) {
  const std::vector<uint64_t> probe_keys = {1, 4096, 8192, 10239, 20000, 4097};
  const std::vector<Bytes> probe = make_side(probe_keys, 16, 0xC);
  Image image;
  const Job job = rounds_job(counting_keys(10240), probe_keys, image);
  const Outcome outcome = lhj_bp::run(job, image.reader());

  t.check(outcome.status == lhj_bp::kStatusOk && outcome.rounds == 3 && outcome.count == 5, "3 rounds, 5 records");
  t.check(outcome.round_counts == std::vector<uint64_t>({1, 2, 2}), "records 1, 2, 2 by round");
  t.check(outcome.deferred.size() == 3, "3 deferred lists");
  if (outcome.deferred.size() == 3) {
    t.check(outcome.deferred[0] == sorted({probe[1], probe[2], probe[3], probe[5]}), "round 0 defers 4 tuples");
    t.check(outcome.deferred[1] == sorted({probe[2], probe[3]}), "round 1 defers keys 8192 and 10239");
    t.check(outcome.deferred[2].empty(), "round 2 defers nothing");
  }
}

void deferred_by_bucket(Context& t) {
  // Give build tuple C key 4112, which shares bucket 0 of 4 bits with probe keys 0 and 16
  std::vector<uint64_t> build_keys = counting_keys(4097);
  build_keys[4096] = 4112;
  Image image;
  Job job = rounds_job(build_keys, {0, 3, 4112, 16}, image);
  job.bits = 4;
  const std::vector<Bytes> probe = make_side({0, 3, 4112, 16}, 16, 0xC);
  const Outcome outcome = lhj_bp::run(job, image.reader());
  t.check(outcome.rounds == 2 && outcome.count == 4, "2 rounds, 4 records");
  t.check(outcome.round_counts == std::vector<uint64_t>({3, 1}), "3 then 1 records");
  t.check(outcome.deferred.size() == 2 && outcome.deferred[0] == sorted({probe[0], probe[2], probe[3]}),
          "every probe tuple of bucket 0 deferred, matched or not");
}

void hot_key(Context& t) {
  // Give all C + 1 build tuples key 77, in bucket 13 of 4 bits
  Job job = base_job();
  job.build_code = 3;
  job.probe_code = 0;
  job.bits = 4;
  job.build_count = 4097;
  std::vector<uint64_t> probe_keys;
  for (int i = 0; i < 10; ++i) probe_keys.push_back(77);
  for (uint64_t k = 1; k <= 5; ++k) probe_keys.push_back(77 + 16 * k);
  for (uint64_t k = 1; k <= 5; ++k) probe_keys.push_back(77 + k);
  job.probe_count = uint32_t(probe_keys.size());
  std::vector<Bytes> build(4097);
  for (uint32_t i = 0; i < 4097; ++i) build[i] = make_tuple(77, 64, 0xB, i);
  std::vector<Bytes> probe;
  for (size_t i = 0; i < probe_keys.size(); ++i) {
    Bytes tuple = make_tuple(probe_keys[i], 8, 0, 0);
    tuple[7] = uint8_t(i);
    probe.push_back(tuple);
  }
  Image image;
  place_dense(image, job.build_addr, build);
  place_dense(image, job.probe_addr, probe);
  job.key64 = false;
  const Outcome outcome = lhj_bp::run(job, image.reader());

  t.check(outcome.rounds == 2 && outcome.count == 4097 * 10, "4097 x 10 records in 2 rounds");
  t.check(outcome.round_counts == std::vector<uint64_t>({40960, 10}), "40960 then 10 records");
  const std::vector<Bytes> bucket_13(probe.begin(), probe.begin() + 15);
  t.check(outcome.deferred.size() == 2 && outcome.deferred[0] == sorted(bucket_13),
          "round 0 defers all 15 probe tuples of bucket 13");
  t.check(outcome.records.size() == 40970 && outcome.records.front() == record_of(build[0], probe[0], 128),
          "records held and sorted");
}

// Page chains

// Build side of 16-byte tuples on three 4 KB pages that are out of address order
struct ChainSetup {
  Job job;
  Image image;
  std::vector<Page> pages;
  std::vector<Bytes> build;
};

ChainSetup chain_setup() {
  ChainSetup setup;
  setup.job = base_job();
  setup.job.build_chain = true;
  setup.job.build_addr = 0x400000;
  setup.job.build_count = 9;
  setup.pages = {{0x400000, 0x7F3000, 3, 0, 0}, {0x7F3000, 0x402000, 4, 0, 0}, {0x402000, 0, 2, 1, 0}};
  std::vector<uint64_t> keys;
  for (uint64_t i = 0; i < 9; ++i) keys.push_back(100 + i);
  setup.build = make_side(keys, 16, 0xB);
  setup.job.probe_count = 9;
  place_dense(setup.image, setup.job.probe_addr, make_side(keys, 16, 0xC));
  return setup;
}

Outcome run_chain(ChainSetup& setup) {
  place_chain(setup.image, setup.pages, setup.build);
  return lhj_bp::run(setup.job, setup.image.reader());
}

void chain_clean(Context& t) {
  ChainSetup setup = chain_setup();
  Outcome outcome = run_chain(setup);
  t.check(outcome.status == lhj_bp::kStatusOk && outcome.count == 9, "3-page chain joins 9 tuples");

  // Fill a 4 KB page of 16-byte tuples to its capacity of 252
  setup = chain_setup();
  setup.job.build_count = 3 + 252 + 2;
  setup.pages[1].count = 252;
  for (uint64_t i = 9; i < 257; ++i) setup.build.push_back(make_tuple(1000 + i, 16, 0xB, uint32_t(i)));
  outcome = run_chain(setup);
  t.check(outcome.status == lhj_bp::kStatusOk && outcome.count == 9, "full 4 KB page accepted");

  // Place the last page right below 2^48
  setup = chain_setup();
  setup.pages[1].next = kTop - 0x1000;
  setup.pages[2].addr = kTop - 0x1000;
  outcome = run_chain(setup);
  t.check(outcome.status == lhj_bp::kStatusOk && outcome.count == 9, "page ending at 2^48 accepted");

  // Mix page sizes, and put the probe side on a chain too
  setup = chain_setup();
  setup.pages[1].code = 4;
  setup.pages[1].addr = 0x7F0000;
  setup.pages[0].next = 0x7F0000;
  setup.job.probe_chain = true;
  setup.job.probe_addr = 0x900000;
  std::vector<Bytes> probe = make_side({108, 100, 104}, 16, 0xC);
  setup.job.probe_count = 3;
  place_chain(setup.image, {{0x900000, 0x980000, 1, 0, 2}, {0x980000, 0, 2, 1, 3}}, probe);
  outcome = run_chain(setup);
  t.check(outcome.status == lhj_bp::kStatusOk && outcome.count == 3, "mixed sizes and a probe chain");
  t.check(outcome.records.size() == 3 && outcome.records[2] == record_of(setup.build[8], probe[0], 32),
          "probe chain tuples in place");
}

void chain_stops_mid_page(Context& t) {
  // Take 5 of the 10 tuples on the second page, which is not marked last
  ChainSetup setup = chain_setup();
  setup.job.build_count = 8;
  setup.pages[1].count = 10;
  setup.pages[1].next = 0x123;
  for (uint64_t i = 9; i < 13; ++i) setup.build.push_back(make_tuple(100 + i - 4, 16, 0xB, uint32_t(i)));
  setup.pages.pop_back();
  const Outcome outcome = run_chain(setup);
  t.check(outcome.status == lhj_bp::kStatusOk, "unaligned next address past the count is not followed");
  t.check(outcome.count == 8, "8 tuples read, the rest of the page left");

  // Stop in a page that is marked last and holds more than needed
  ChainSetup last = chain_setup();
  last.job.build_count = 8;
  const Outcome marked = run_chain(last);
  t.check(marked.status == lhj_bp::kStatusOk && marked.count == 8, "stop inside the last page");

  // Never read a malformed header after the count
  ChainSetup beyond = chain_setup();
  beyond.job.build_count = 7;
  beyond.pages[2].count = 0;
  beyond.pages[2].code = 9;
  const Outcome unread = run_chain(beyond);
  t.check(unread.status == lhj_bp::kStatusOk && unread.count == 7, "header past the count not read");
}

void chain_errors(Context& t) {
  const std::vector<std::pair<std::string, std::function<void(ChainSetup&)>>> faults = {
      {"zero count", [](ChainSetup& s) { s.pages[1].count = 0; }},
      {"count above capacity", [](ChainSetup& s) { s.pages[1].count = 253; }},
      {"count above 64-byte capacity", [](ChainSetup& s) { s.job.build_code = 3; s.pages[1].count = 64; }},
      {"size code 5", [](ChainSetup& s) { s.pages[2].code = 5; }},
      {"last flag early", [](ChainSetup& s) { s.pages[1].flags = 1; }},
      {"last flag on the first page", [](ChainSetup& s) { s.pages[0].flags = 0xFF; }},
      {"next address off 4 KB", [](ChainSetup& s) { s.pages[1].next = 0x402040; s.pages[2].addr = 0x402040; }},
      {"next page ends above 2^48",
       [](ChainSetup& s) { s.pages[1].next = kTop - 0x1000; s.pages[2].addr = kTop - 0x1000; s.pages[2].code = 1; }},
      {"next address at 2^48", [](ChainSetup& s) { s.pages[1].next = kTop; s.pages.pop_back(); }},
      {"next address above 2^48", [](ChainSetup& s) { s.pages[1].next = uint64_t(1) << 60; s.pages.pop_back(); }},
      {"chain ends too soon", [](ChainSetup& s) { s.pages[1].next = 0x600000; s.pages.pop_back(); }},
  };
  for (const auto& fault : faults) {
    ChainSetup setup = chain_setup();
    fault.second(setup);
    const Outcome outcome = run_chain(setup);
    t.check(outcome.status == lhj_bp::kStatusChainError, fault.first + " gives " + hex(outcome.status));
    t.check(outcome.rounds == 1 && outcome.count == 0 && outcome.records.empty(),
            fault.first + ": 1 round, no records");
  }

  // Find the same faults on the probe side
  ChainSetup probe = chain_setup();
  probe.job.probe_chain = true;
  probe.job.probe_addr = 0x900000;
  probe.job.probe_count = 2;
  place_chain(probe.image, {{0x900000, 0x901000, 1, 1, 0}}, make_side({100}, 16, 0xC));
  const Outcome outcome = run_chain(probe);
  t.check(outcome.status == lhj_bp::kStatusChainError && outcome.rounds == 1, "probe chain marked last too soon");
}

void chain_resumed(Context& t) {
  // Spread C + 2 = 4098 64-byte tuples over five 64 KB pages, so tuple 4096 sits in page 4
  Job job = base_job();
  job.build_code = 3;
  job.bits = 15;
  job.build_chain = true;
  job.build_addr = 0x3000000;
  job.build_count = 4098;
  const std::vector<uint32_t> counts = {1000, 1023, 500, 1023, 600};
  const std::vector<uint64_t> addrs = {0x3000000, 0x1200000, 0x5550000, 0x0010000, 0x2220000};
  std::vector<Page> pages;
  for (size_t i = 0; i < counts.size(); ++i)
    pages.push_back({addrs[i], i + 1 < addrs.size() ? addrs[i + 1] : 0, counts[i], uint8_t(i + 1 == counts.size()), 4});
  std::vector<uint64_t> keys(4098);
  for (uint64_t i = 0; i < 4098; ++i) keys[i] = i;
  const std::vector<Bytes> build = make_side(keys, 64, 0xB);
  Image image;
  place_chain(image, pages, build);
  const std::vector<Bytes> probe = make_side({4097, 10, 4096, 3546}, 16, 0xC);
  job.probe_count = 4;
  place_dense(image, job.probe_addr, probe);

  // Count the reads of each header's size code
  std::map<uint64_t, unsigned> header_reads;
  const lhj_bp::ReadByte base = image.reader();
  const lhj_bp::ReadByte counting = [&](uint64_t addr) {
    if (addr % 0x10000 == 15) ++header_reads[addr - 15];
    return base(addr);
  };
  const Outcome outcome = lhj_bp::run(job, counting);

  t.check(outcome.status == lhj_bp::kStatusOk && outcome.rounds == 2 && outcome.count == 4, "2 rounds, 4 records");
  t.check(outcome.round_counts == std::vector<uint64_t>({2, 2}), "2 records in each round");
  t.check(outcome.deferred.size() == 2 && outcome.deferred[0] == sorted({probe[0], probe[2]}),
          "keys 4096 and 4097 deferred");
  const std::vector<Bytes> expected = sorted({record_of(build[4097], probe[0], 128), record_of(build[10], probe[1], 128),
                                              record_of(build[4096], probe[2], 128), record_of(build[3546], probe[3], 128)});
  t.check(outcome.records == expected, "round 1 takes tuples 4096 and 4097 from page 4");
  for (size_t i = 0; i < addrs.size(); ++i)
    t.check(header_reads[addrs[i]] == (i == 4 ? 2u : 1u), "header of page " + std::to_string(i) + " read " +
                                                              std::to_string(header_reads[addrs[i]]) + " times");
}

// Size and speed

void large_job(Context& t) {
  // Run 3C 8-byte build tuples against 256K probe tuples from 2^17 keys
  Job job = base_job();
  job.build_code = 0;
  job.probe_code = 0;
  job.bits = 15;
  job.hash_mode = true;
  job.hash_const = 0x9E3779B97F4A7C15;
  job.shift = 40;
  job.build_count = 3 * 32768;
  job.probe_count = 262144;
  Image image;
  uint64_t state = 7;
  auto next = [&state]() {
    state = state * 6364136223846793005ULL + 1442695040888963407ULL;
    return state >> 47;
  };
  for (uint32_t i = 0; i < job.build_count; ++i) image.write_le(job.build_addr + 8 * i, next(), 8);
  for (uint32_t i = 0; i < job.probe_count; ++i) image.write_le(job.probe_addr + 8 * i, next(), 8);

  // Print the run time, which varies with the load of the machine, without judging it
  const auto begin = std::chrono::steady_clock::now();
  const Outcome outcome = lhj_bp::run(job, image.reader());
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("  %s in %.3f s\n", lhj_bp::summary(outcome).c_str(), seconds);

  uint64_t sum = 0;
  for (uint64_t count : outcome.round_counts) sum += count;
  t.check(outcome.status == lhj_bp::kStatusOk && outcome.rounds == 3, "3 rounds");
  t.check(sum == outcome.count && outcome.records.size() == outcome.count, "round counts add up");

  lhj_bp::RunOptions options;
  options.keep_records = false;
  const Outcome counted = lhj_bp::run(job, image.reader(), options);
  t.check(counted.count == outcome.count && counted.records.empty(), "count without records");
}

}  // namespace

int main() {
  const std::vector<lhj_selftest::Case> tests = {
      {"descriptor words", descriptor_words},
      {"sizes and regions", sizes_and_regions},
      {"validation codes", validation_codes},
      {"validation order", validation_order},
      {"validation edges", validation_edges},
      {"buckets", buckets},
      {"duplicate keys", duplicate_keys},
      {"record layout", record_layout},
      {"32-bit keys", narrow_keys},
      {"output capacity", output_capacity},
      {"empty sides", empty_sides},
      {"rounds at capacity", rounds_at_capacity},
      {"three rounds", three_rounds},
      {"deferred by bucket", deferred_by_bucket},
      {"hot key", hot_key},
      {"clean chains", chain_clean},
      {"chain stops mid-page", chain_stops_mid_page},
      {"chain errors", chain_errors},
      {"chain resumed in round 1", chain_resumed},
      {"large job", large_job},
  };

  return lhj_selftest::run(tests);
}
