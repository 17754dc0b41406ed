// Job submission and checking

#include "job_runner.h"

#include <algorithm>
#include <string_view>

#include "lhj_regs.h"

namespace tb {

std::string describe(const lhj::Job& j) {
  return format("in %s out %s meta %s length %u tuple %uB key%u %s bits %u shift %u const %s tag %u",
                hex(j.in_addr).c_str(), hex(j.out_addr).c_str(), hex(j.meta_addr).c_str(), j.length,
                j.tuple_code <= 3 ? j.tuple_bytes() : 0u, j.key64 ? 64u : 32u, j.hash_mode ? "hash" : "radix", j.bits,
                j.shift, hex(j.hash_const).c_str(), j.tag);
}

uint64_t input_beats(const lhj::Job& j) {
  if (j.length == 0) return 0;
  const uint64_t first = j.in_addr / kBeatBytes;
  const uint64_t last = (j.in_addr + uint64_t(j.length) * j.tuple_bytes() - 1) / kBeatBytes;
  return last - first + 1;
}

uint64_t meta_bytes(const lhj::Job& j) { return 2 * std::max<uint64_t>(64, 4ull << j.bits); }

unsigned partition_of(const lhj::Job& j, const uint8_t* tuple) {
  uint64_t key = 0;
  for (unsigned i = 0; i < (j.key64 ? 8u : 4u); ++i) key |= uint64_t(tuple[i]) << (8 * i);
  const uint64_t value = j.hash_mode ? key * j.hash_const : key;
  return unsigned((value >> j.shift) & ((1ull << j.bits) - 1));
}

static uint64_t job_bound(const JobCase& c) {
  const lhj::Job& j = c.job;
  if (c.expect_status != 0 && !c.error_injected) return 2000;
  const uint64_t out_beats = uint64_t(j.length) * j.tuple_bytes() / kBeatBytes + 2;
  return 4000 + 2ull * j.length + 8 * input_beats(j) + 4 * out_beats + (16ull << j.bits);
}

JobCase prepare(Harness& h, const lhj::Job& job, const std::string& label) {
  JobCase c;
  c.job = job;
  c.label = label;
  c.expected = lhj::run_model(job, h.memory, kPartitionBitsMax);
  c.expect_status = c.expected.status;
  c.expect_count = c.expected.count;
  if (c.expect_status == 0) {
    const uint64_t size = uint64_t(job.length) * job.tuple_bytes();
    c.input.resize(size);
    for (uint64_t i = 0; i < size; ++i) c.input[i] = h.memory.read(job.in_addr + i);
  }
  return c;
}

[[noreturn]] static void job_fail(const JobCase& c, const std::string& what, uint64_t cycle) {
  throw TestFailure(format("job '%s' (%s): %s at cycle %llu", c.label.c_str(), describe(c.job).c_str(),
                           what.c_str(), (unsigned long long)cycle));
}

// Written bytes against the model
struct Violation {
  uint64_t cycle;
  size_t job;
  std::string text;
};

static void check_writes(Harness& h, std::vector<JobCase>& batch) {
  struct Owner {
    uint64_t addr;
    uint8_t value;
    uint32_t job;
  };
  std::vector<Owner> expected;
  for (size_t i = 0; i < batch.size(); ++i)
    for (const auto& [addr, value] : batch[i].expected.bytes) expected.push_back({addr, value, uint32_t(i)});
  std::stable_sort(expected.begin(), expected.end(), [](const Owner& a, const Owner& b) { return a.addr < b.addr; });
  for (size_t i = 1; i < expected.size(); ++i)
    if (expected[i].addr == expected[i - 1].addr)
      throw TestFailure(format("test setup: jobs %u and %u both own byte %s", expected[i - 1].job, expected[i].job,
                               hex(expected[i].addr).c_str()));

  const auto& bytes = h.hbm.byte_writes();
  const auto& bursts = h.hbm.writes();
  std::vector<uint32_t> order(bytes.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = uint32_t(i);
  std::stable_sort(order.begin(), order.end(), [&](uint32_t a, uint32_t b) { return bytes[a].addr < bytes[b].addr; });

  std::vector<Violation> violations;
  std::vector<bool> written(expected.size(), false);
  auto burst_text = [&](uint32_t index) {
    const WriteRecord& r = bursts[index];
    return format("burst AWADDR %s AWID %u AWLEN %u (AW cycle %llu)", hex(r.addr).c_str(), r.id, r.len,
                  (unsigned long long)r.aw_cycle);
  };
  auto nearest_job = [&](uint64_t addr) {
    size_t best = 0;
    uint64_t best_distance = UINT64_MAX;
    for (size_t i = 0; i < batch.size(); ++i) {
      for (uint64_t base : {batch[i].job.out_addr, batch[i].job.meta_addr}) {
        const uint64_t distance = addr > base ? addr - base : base - addr;
        if (distance < best_distance) best_distance = distance, best = i;
      }
    }
    return best;
  };

  for (size_t k = 0; k < order.size(); ++k) {
    const ByteWrite& w = bytes[order[k]];
    const uint64_t cycle = bursts[w.burst].aw_cycle;
    auto it = std::lower_bound(expected.begin(), expected.end(), w.addr,
                               [](const Owner& o, uint64_t addr) { return o.addr < addr; });
    if (it == expected.end() || it->addr != w.addr) {
      violations.push_back({cycle, nearest_job(w.addr),
                            format("byte %s written outside the job's bytes by %s", hex(w.addr).c_str(),
                                   burst_text(w.burst).c_str())});
      continue;
    }
    const size_t slot = size_t(it - expected.begin());
    if (written[slot]) {
      violations.push_back({cycle, it->job,
                            format("byte %s written twice, again by %s", hex(w.addr).c_str(),
                                   burst_text(w.burst).c_str())});
      continue;
    }
    written[slot] = true;
    if (!batch[it->job].error_injected && w.value != it->value)
      violations.push_back({cycle, it->job,
                            format("byte %s is 0x%02x, model 0x%02x, in %s", hex(w.addr).c_str(), w.value, it->value,
                                   burst_text(w.burst).c_str())});
  }

  // Check guard regions
  for (size_t i = 0; i < batch.size(); ++i)
    for (const auto& guard : batch[i].guards)
      for (const ByteWrite& w : bytes)
        if (guard.contains(w.addr)) {
          violations.push_back({bursts[w.burst].aw_cycle, i,
                                format("guard byte %s written by %s", hex(w.addr).c_str(),
                                       burst_text(w.burst).c_str())});
          break;
        }

  if (!violations.empty()) {
    std::stable_sort(violations.begin(), violations.end(),
                     [](const Violation& a, const Violation& b) { return a.cycle < b.cycle; });
    for (size_t i = 0; i < violations.size() && i < 8; ++i)
      progress(format("  write error: %s (cycle %llu)", violations[i].text.c_str(),
                      (unsigned long long)violations[i].cycle));
    progress(format("  %zu write errors in all", violations.size()));
    job_fail(batch[violations[0].job], violations[0].text, violations[0].cycle);
  }

  // Find bytes never written
  for (size_t i = 0; i < expected.size(); ++i) {
    const JobCase& c = batch[expected[i].job];
    if (written[i] || c.error_injected) continue;
    size_t missing = 0;
    for (size_t k = i; k < expected.size(); ++k)
      if (!written[k] && expected[k].job == expected[i].job) ++missing;
    job_fail(c, format("byte %s never written (%zu bytes missing)", hex(expected[i].addr).c_str(), missing),
             h.cycle());
  }
}

// Invariants from the written output alone
static void check_invariants(Harness& h, const JobCase& c) {
  const lhj::Job& j = c.job;
  const unsigned size = j.tuple_bytes();
  const uint32_t n = j.length;
  const unsigned partitions = 1u << j.bits;
  const uint64_t array_offset = std::max<uint64_t>(64, 4ull * partitions);

  std::vector<uint8_t> out(uint64_t(n) * size);
  for (uint64_t i = 0; i < out.size(); ++i) out[i] = h.memory.read(j.out_addr + i);
  auto in_tuple = [&](uint32_t i) { return std::string_view(reinterpret_cast<const char*>(&c.input[uint64_t(i) * size]), size); };
  auto out_tuple = [&](uint32_t i) { return std::string_view(reinterpret_cast<const char*>(&out[uint64_t(i) * size]), size); };

  // Partition every input tuple
  std::vector<unsigned> part(n);
  std::vector<uint32_t> counts(partitions, 0);
  for (uint32_t i = 0; i < n; ++i) {
    part[i] = partition_of(j, &c.input[uint64_t(i) * size]);
    ++counts[part[i]];
  }
  if (c.expected.partition_of_tuple.size() == n)
    for (uint32_t i = 0; i < n; ++i)
      if (c.expected.partition_of_tuple[i] != part[i])
        job_fail(c, format("model gives input tuple %u partition %u, testbench %u", i,
                              c.expected.partition_of_tuple[i], part[i]), h.cycle());
  std::vector<uint32_t> starts(partitions, 0);
  for (unsigned p = 1; p < partitions; ++p) starts[p] = starts[p - 1] + counts[p - 1];

  // Compare multisets
  std::vector<std::string_view> sorted_in(n), sorted_out(n);
  for (uint32_t i = 0; i < n; ++i) sorted_in[i] = in_tuple(i), sorted_out[i] = out_tuple(i);
  std::sort(sorted_in.begin(), sorted_in.end());
  std::sort(sorted_out.begin(), sorted_out.end());
  for (uint32_t i = 0; i < n; ++i)
    if (sorted_in[i] != sorted_out[i])
      job_fail(c, format("output multiset differs from the input (sorted tuple %u)", i), h.cycle());

  // Check metadata and partition ranges
  uint32_t end = 0;
  for (unsigned p = 0; p < partitions; ++p) {
    const uint32_t count = read_word(h, j.meta_addr + 4ull * p);
    const uint32_t end_offset = read_word(h, j.meta_addr + array_offset + 4ull * p);
    end += counts[p];
    if (count != counts[p] || end_offset != end)
      job_fail(c, format("partition %u metadata count %u end %u, input gives %u and %u", p, count, end_offset,
                            counts[p], end), h.cycle());
  }
  for (uint32_t i = 0; i < n; ++i) {
    const unsigned range = unsigned(std::upper_bound(starts.begin(), starts.end(), i) - starts.begin()) - 1;
    const unsigned p = partition_of(j, &out[uint64_t(i) * size]);
    if (counts[range] == 0 || p != range)
      job_fail(c, format("output tuple %u at %s belongs to partition %u but lies in the range of %u", i,
                            hex(j.out_addr + uint64_t(i) * size).c_str(), p, range), h.cycle());
  }

  // Check input order within each partition
  std::vector<uint32_t> next = starts;
  for (uint32_t i = 0; i < n; ++i) {
    const uint32_t position = next[part[i]]++;
    if (out_tuple(position) != in_tuple(i))
      job_fail(c, format("partition %u out of input order: output tuple %u at %s is not input tuple %u", part[i],
                            position, hex(j.out_addr + uint64_t(position) * size).c_str(), i), h.cycle());
  }

  // Keep every strobed byte in its own partition's range or in the metadata entries
  // A drain write may carry the last tuples of one partition and the first of
  // the next when they share a line, so partitions are checked per byte.
  const uint64_t out_end = j.out_addr + uint64_t(n) * size;
  const auto& bytes = h.hbm.byte_writes();
  const auto& bursts = h.hbm.writes();
  size_t k = 0;
  unsigned shared_bursts = 0;
  while (k < bytes.size()) {
    const uint32_t burst = bytes[k].burst;
    const WriteRecord& r = bursts[burst];
    int first_partition = -1;
    int last_partition = -1;
    for (; k < bytes.size() && bytes[k].burst == burst; ++k) {
      const uint64_t addr = bytes[k].addr;
      if (addr >= j.out_addr && addr < out_end) {
        const uint32_t tuple = uint32_t((addr - j.out_addr) / size);
        const int p = int(std::upper_bound(starts.begin(), starts.end(), tuple) - starts.begin()) - 1;
        if (p < 0 || counts[p] == 0 || tuple < starts[p] || tuple >= starts[p] + counts[p])
          job_fail(c, format("burst AWADDR %s writes byte %s outside every partition's range", hex(r.addr).c_str(),
                                hex(addr).c_str()), r.aw_cycle);
        if (first_partition < 0) first_partition = p;
        if (p < last_partition)
          job_fail(c, format("burst AWADDR %s writes partition %d after partition %d", hex(r.addr).c_str(), p,
                                last_partition), r.aw_cycle);
        last_partition = p;
        continue;
      }
      const bool in_counts = addr >= j.meta_addr && addr < j.meta_addr + 4ull * partitions;
      const bool in_ends = addr >= j.meta_addr + array_offset && addr < j.meta_addr + array_offset + 4ull * partitions;
      const bool in_meta_area = addr >= j.meta_addr && addr < j.meta_addr + 2 * array_offset;
      if (in_meta_area && !in_counts && !in_ends)
        job_fail(c, format("burst AWADDR %s writes byte %s of the metadata line beyond the arrays",
                              hex(r.addr).c_str(), hex(addr).c_str()), r.aw_cycle);
    }
    if (first_partition >= 0 && last_partition != first_partition) ++shared_bursts;
  }
  if (shared_bursts > 0) progress(format("  %u bursts carry tuples of more than one partition", shared_bursts));
}

// Read bursts of one pass, from the input range alone
static std::vector<std::pair<uint64_t, unsigned>> pass_bursts(const lhj::Job& j) {
  std::vector<std::pair<uint64_t, unsigned>> bursts;
  if (j.length == 0) return bursts;
  const uint64_t end = (j.in_addr + uint64_t(j.length) * j.tuple_bytes() + kBeatBytes - 1) & ~uint64_t(kBeatBytes - 1);
  uint64_t addr = j.in_addr & ~uint64_t(kBeatBytes - 1);
  while (addr < end) {
    const uint64_t stop = std::min(end, (addr | 511) + 1);
    bursts.push_back({addr, unsigned((stop - addr) / kBeatBytes - 1)});
    addr = stop;
  }
  return bursts;
}

void check_read_sequence(Harness& h, const JobCase& c) {
  const auto pass = pass_bursts(c.job);
  const auto& reads = h.hbm.reads();
  if (reads.size() != 2 * pass.size())
    job_fail(c, format("%zu read bursts, expected two passes of %zu", reads.size(), pass.size()),
             reads.empty() ? h.cycle() : reads.back().cycle);
  uint64_t first_pass_done = 0;
  for (size_t i = 0; i < reads.size(); ++i) {
    const auto& want = pass[i % pass.size()];
    if (reads[i].addr != want.first || reads[i].len != want.second)
      job_fail(c, format("read burst %zu is ARADDR %s ARLEN %u, expected %s ARLEN %u", i,
                            hex(reads[i].addr).c_str(), reads[i].len, hex(want.first).c_str(), want.second),
               reads[i].cycle);
    if (i < pass.size()) first_pass_done = std::max(first_pass_done, reads[i].done_cycle);
  }
  if (!reads.empty() && reads[pass.size()].cycle <= first_pass_done)
    job_fail(c, format("second pass requested before the first pass data was received (cycle %llu)",
                          (unsigned long long)first_pass_done), reads[pass.size()].cycle);
}

std::array<uint32_t, 16> noisy_descriptor(Harness& h, const lhj::Job& j) {
  auto words = j.descriptor();
  const uint32_t format_ignored = (1u << 3) | (3u << 6) | (0xFu << 12) | (3u << 22) | (0xFu << 27);
  for (unsigned word : {1u, 3u, 5u, 10u}) words[word] |= uint32_t(h.rng.next()) & 0xFFFF0000u;
  words[7] |= uint32_t(h.rng.next()) & format_ignored;
  for (unsigned word = 11; word < 16; ++word) words[word] = uint32_t(h.rng.next());
  return words;
}

void run_batch(Harness& h, std::vector<JobCase>& batch, const RunOptions& options) {
  if (batch.empty() || batch.size() > kRingDepth) throw TestFailure("test setup: batch of 1 to 64 jobs expected");

  h.hbm.clear_logs();
  h.checker.read_windows.clear();
  h.checker.request_valid_cycles = 0;
  h.checker.error_seen = false;
  bool all_rejected = true;
  uint64_t bound = 2000;
  for (const JobCase& c : batch) {
    if (c.expect_status == 0 || c.error_injected) {
      all_rejected = false;
      h.checker.read_windows.push_back({c.job.in_addr, c.job.in_addr + uint64_t(c.job.length) * c.job.tuple_bytes()});
    }
    bound += job_bound(c) * options.slowdown + 400;
  }
  h.set_deadline(h.cycle() + bound, format("batch of %zu jobs from '%s'", batch.size(), batch[0].label.c_str()));

  // Submit
  for (JobCase& c : batch) {
    c.submit_cycle = h.cycle();
    if (c.noise)
      h.submit(noisy_descriptor(h, c.job));
    else
      h.submit(c.job);
    progress(format("[%llu] submit '%s': %s", (unsigned long long)c.submit_cycle, c.label.c_str(),
                    describe(c.job).c_str()));
  }

  // Take completions in order
  size_t next = 0;
  while (next < batch.size()) {
    h.step(options.poll_interval);
    unsigned waiting = h.completions_waiting();
    if (waiting > batch.size() - next)
      h.fail(format("CPL_COUNT %u with %zu jobs outstanding", waiting, batch.size() - next));
    for (; waiting > 0; --waiting, ++next) {
      JobCase& c = batch[next];
      if (next + 1 == batch.size()) {
        if (h.hbm.reads_outstanding() || h.hbm.writes_outstanding() || h.checker.aw_without_data() ||
            h.checker.w_without_address())
          job_fail(c, format("completion posted with %zu reads and %zu writes outstanding",
                                h.hbm.reads_outstanding(), h.hbm.writes_outstanding()), h.cycle());
      }
      const Completion record = h.pop_completion();
      c.done_cycle = h.cycle();
      if (record.tag != c.job.tag || record.status != c.expect_status || record.count != c.expect_count)
        job_fail(c, format("completion tag %u status 0x%02x count %u, expected tag %u status 0x%02x count %u",
                              record.tag, record.status, record.count, c.job.tag, c.expect_status, c.expect_count),
                 h.cycle());
      progress(format("[%llu] done '%s': status 0x%02x count %u", (unsigned long long)c.done_cycle, c.label.c_str(),
                      record.status, record.count));
    }
  }
  h.clear_deadline();

  // Read zero from an empty queue
  if (h.read_reg(LHJ_REG_CPL_HEAD_LO) != 0 || h.read_reg(LHJ_REG_CPL_HEAD_HI) != 0)
    h.fail("CPL_HEAD not zero with the completion queue empty");

  // Check that rejected jobs made no request
  if (all_rejected && (h.checker.request_valid_cycles || !h.hbm.reads().empty() || !h.hbm.writes().empty()))
    job_fail(batch[0], format("rejected descriptor made memory requests (%zu reads, %zu writes)",
                                 h.hbm.reads().size(), h.hbm.writes().size()), h.cycle());

  if (batch.size() == 1 && batch[0].expect_status == 0 && !batch[0].error_injected)
    check_read_sequence(h, batch[0]);
  check_jobs(h, batch);
}

void check_jobs(Harness& h, std::vector<JobCase>& batch) {
  check_writes(h, batch);
  uint64_t bytes_checked = 0;
  for (const JobCase& c : batch) {
    bytes_checked += c.expected.bytes.size();
    if (c.expect_status == 0 && !c.error_injected) check_invariants(h, c);
  }
  progress(format("  checked %zu jobs, %llu bytes, %zu write bursts", batch.size(),
                  (unsigned long long)bytes_checked, h.hbm.writes().size()));
}

void run_one(Harness& h, JobCase& job, const RunOptions& options) {
  std::vector<JobCase> batch{job};
  run_batch(h, batch, options);
  job = batch[0];
}

double scatter_rate(const Harness& h, const JobCase& c, uint64_t* window) {
  const uint64_t beats = input_beats(c.job);
  uint64_t requested = 0, start = 0;
  bool found = false;
  for (const ReadRecord& r : h.hbm.reads()) {
    if (requested >= beats) {
      start = r.cycle;
      found = true;
      break;
    }
    requested += r.len + 1;
  }
  const uint64_t out_begin = c.job.out_addr;
  const uint64_t out_end = out_begin + uint64_t(c.job.length) * c.job.tuple_bytes();
  uint64_t end = 0;
  for (const WriteRecord& w : h.hbm.writes())
    if (w.addr >= out_begin && w.addr < out_end) end = std::max(end, w.last_w_cycle);
  if (!found || end <= start) throw TestFailure("scatter window not found in the transaction log");
  if (window) *window = end - start;
  return double(c.job.length) / double(end - start);
}

}  // namespace tb
