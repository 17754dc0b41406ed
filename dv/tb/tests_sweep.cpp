// Zipf bank sweep

#include <algorithm>
#include <array>
#include <vector>

#include "job_runner.h"
#include "lhj_regs.h"
#include "tests.h"
#include "zipf_sweep.h"

namespace tb {

bool steady_read_rate(const std::vector<ReadRecord>& reads, uint64_t pass_begin, uint64_t pass_beats,
                      unsigned tuple_bytes, ZipfRate& rate) {
  const uint64_t open_beat = pass_begin + pass_beats / 8;
  const uint64_t close_beat = pass_begin + pass_beats * 7 / 8;
  uint64_t requested = 0, beats = 0, open_cycle = 0;
  bool open = false;
  for (const ReadRecord& r : reads) {
    if (!open && requested >= open_beat) {
      open = true;
      open_cycle = r.cycle;
    }
    if (open && requested >= close_beat) {
      if (r.cycle <= open_cycle) return false;
      rate.steady_open = open_cycle;
      rate.steady_tuples = beats * kBeatBytes / tuple_bytes;
      rate.steady_cycles = r.cycle - open_cycle;
      rate.steady = double(rate.steady_tuples) / double(rate.steady_cycles);
      return true;
    }
    if (open) beats += r.len + 1;
    requested += r.len + 1;
  }
  return false;
}

double heaviest_class_share(const std::vector<uint32_t>& counts) {
  std::array<uint64_t, 8> classes{};
  uint64_t all = 0;
  for (size_t p = 0; p < counts.size(); ++p) {
    classes[p % 8] += counts[p];
    all += counts[p];
  }
  if (all == 0) return 0.0;
  return double(*std::max_element(classes.begin(), classes.end())) / double(all);
}

namespace {

constexpr uint64_t kInputBase = 0x1000'0000'0000ull;
constexpr uint64_t kOutputBase = 0x2000'0000'0000ull;
constexpr uint64_t kMetaBase = 0x3000'0000'0000ull;
constexpr uint64_t kSlotStride = 0x1000'0000ull;

constexpr double kRateTarget = 2.0;
constexpr unsigned kPartitionBits = 10;
constexpr unsigned kConstants = 16;
constexpr uint32_t kSweepTuples = 8192;
constexpr uint32_t kPagedSweepTuples = 16384;
constexpr unsigned kAllShifts = 64;

// Shift 28 takes hash bits 28 to 37, across bit 32 of the product
const std::vector<unsigned> kShifts = {0, 20, 28, 52};

struct SweepJob {
  unsigned shift;
  uint64_t constant;
  ZipfRate rate;
};

// Draw the constants from the seed alone, so that every shift entry of a list sees the same ones
std::vector<uint64_t> sweep_constants(const Harness& h) {
  const uint64_t only = h.plusarg("constant", 0);
  if (only) {
    if (!(only & 1)) throw TestFailure(format("test setup: +constant+%s is even", hex(only).c_str()));
    return {only};
  }
  const uint64_t count = h.plusarg("constants", kConstants);
  if (count == 0) throw TestFailure("test setup: +constants+0 leaves nothing to sweep");
  lhj::Rng draw(h.seed);
  std::vector<uint64_t> constants;
  while (constants.size() < count) {
    const uint64_t constant = draw.next() | 1;
    if (std::find(constants.begin(), constants.end(), constant) == constants.end()) constants.push_back(constant);
  }
  return constants;
}

std::vector<unsigned> sweep_shifts(const Harness& h) {
  const uint64_t only = h.plusarg("shift", kAllShifts);
  if (only == kAllShifts) return kShifts;
  if (only > 64 - kPartitionBits) throw TestFailure(format("test setup: +shift+%llu leaves fewer than %u hash bits",
                                                           (unsigned long long)only, kPartitionBits));
  return {unsigned(only)};
}

lhj::StimSpec zipf_keys() {
  lhj::StimSpec spec;
  spec.dist = lhj::KeyDist::Zipf;
  spec.zipf_s = 1.0;
  spec.zipf_n = 1024;
  return spec;
}

std::string job_label(unsigned shift, uint64_t constant) {
  return format("zipf 1.0 shift %u constant 0x%016llx", shift, (unsigned long long)constant);
}

// One contiguous job on the fixed 120-cycle memory, checked byte for byte
ZipfRate contiguous_zipf_job(Harness& h, unsigned slot, uint32_t length, unsigned shift, uint64_t constant) {
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.hbm.config.fixed_cycles = 120;

  lhj::Job j;
  j.in_addr = kInputBase + slot * kSlotStride;
  j.out_addr = kOutputBase + slot * kSlotStride + 64 * h.rng.below(64);
  j.meta_addr = kMetaBase + slot * kSlotStride + 64 * h.rng.below(64);
  j.length = length;
  j.tuple_code = LHJ_TUPLE_8;
  j.key64 = true;
  j.hash_mode = true;
  j.bits = kPartitionBits;
  j.shift = shift;
  j.hash_const = constant;
  j.tag = uint16_t(slot + 1);
  lhj::fill_input(h.memory, j, h.rng.next(), zipf_keys());
  JobCase c = prepare(h, j, job_label(shift, constant));

  RunOptions options;
  options.poll_interval = 256;
  run_one(h, c, options);

  ZipfRate rate;
  rate.whole = scatter_rate(h, c, &rate.whole_cycles);
  rate.heaviest_class = heaviest_class_share(c.expected.counts);
  const uint64_t beats = input_beats(j);
  if (!steady_read_rate(h.hbm.reads(), beats, beats, j.tuple_bytes(), rate))
    h.fail("steady window of the scatter pass not found in the transaction log");
  return rate;
}

// Print every job, the lowest figure and the jobs below the target, then fail on any of them
void report(Harness& h, const std::vector<SweepJob>& jobs, const char* pass) {
  if (jobs.empty()) throw TestFailure("test setup: no job in the sweep");
  progress(format("%s rate by job, steady window (whole window):", pass));
  const SweepJob* lowest = &jobs.front();
  unsigned below = 0;
  for (const SweepJob& job : jobs) {
    const bool missed = job.rate.steady < kRateTarget;
    progress(format("  shift %2u constant 0x%016llx: %.3f (%.3f) tuples per cycle, heaviest p %% 8 class %.1f%%%s",
                    job.shift, (unsigned long long)job.constant, job.rate.steady, job.rate.whole,
                    100.0 * job.rate.heaviest_class, missed ? ", below target" : ""));
    below += missed;
    if (job.rate.steady < lowest->rate.steady) lowest = &job;
  }
  progress(format("lowest %s rate: %.3f tuples per cycle at shift %u constant 0x%016llx, target %.1f", pass,
                  lowest->rate.steady, lowest->shift, (unsigned long long)lowest->constant, kRateTarget));
  if (below)
    h.fail(format("%u of %zu jobs below %.1f tuples per cycle, lowest %.3f", below, jobs.size(), kRateTarget,
                  lowest->rate.steady));
}

void test_zipf_bank_sweep(Harness& h) {
  const uint32_t length = uint32_t(h.plusarg("tuples", kSweepTuples));
  const std::vector<uint64_t> constants = sweep_constants(h);
  std::vector<SweepJob> jobs;
  unsigned slot = 0;
  for (unsigned shift : sweep_shifts(h))
    for (uint64_t constant : constants) {
      const ZipfRate rate = contiguous_zipf_job(h, slot++, length, shift, constant);
      progress(format("scatter rate %.3f tuples per cycle over %llu tuples in %llu cycles, whole window %.3f in "
                      "%llu cycles", rate.steady, (unsigned long long)rate.steady_tuples,
                      (unsigned long long)rate.steady_cycles, rate.whole, (unsigned long long)rate.whole_cycles));
      jobs.push_back({shift, constant, rate});
    }
  report(h, jobs, "scatter");
}

void test_paged_zipf_bank_sweep(Harness& h) {
  const uint32_t length = uint32_t(h.plusarg("tuples", kPagedSweepTuples));
  const std::vector<uint64_t> constants = sweep_constants(h);
  std::vector<SweepJob> jobs;
  for (unsigned shift : sweep_shifts(h))
    for (uint64_t constant : constants) {
      const ZipfRate rate = paged_zipf_job(h, job_label(shift, constant), length, shift, constant);
      if (rate.empty_ring_polls)
        throw TestFailure(format("test setup: the free-page ring was found empty %llu times in the steady window, so "
                                 "the rate was not taken with the ring filled",
                                 (unsigned long long)rate.empty_ring_polls));
      progress(format("single-pass rate %.3f tuples per cycle over %llu tuples in %llu cycles", rate.steady,
                      (unsigned long long)rate.steady_tuples, (unsigned long long)rate.steady_cycles));
      jobs.push_back({shift, constant, rate});
    }
  report(h, jobs, "paged");
}

const RegisterTests registration{
    {"zipf_bank_sweep", "Zipf 1.0 at 1024 partitions over 16 hash constants and 4 shifts, scatter rate 2.0",
     test_zipf_bank_sweep},
    {"paged_zipf_bank_sweep", "paged build: Zipf 1.0 at 1024 partitions over 16 hash constants and 4 shifts",
     test_paged_zipf_bank_sweep},
};

}  // namespace

}  // namespace tb
