// Performance targets and second passes

#include <algorithm>
#include <cstdint>
#include <vector>

#include "job_runner.h"
#include "lhj_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kInputBase = 0x1000'0000'0000ull;
constexpr uint64_t kOutputBase = 0x2000'0000'0000ull;
constexpr uint64_t kMetaBase = 0x3000'0000'0000ull;
constexpr uint64_t kSlotStride = 0x1000'0000ull;

constexpr double kUc2Rate = 2.0;
constexpr double kUc3FullShare = 0.97;
constexpr double kUc5ReadShare = 0.90;
constexpr double kCreditOverhead = 6.0;

unsigned next_slot = 0;
uint16_t next_tag = 1;

// Place a job in a fresh slot with its input on a 64-byte line
lhj::Job place_job(Harness& h, uint32_t length, unsigned code, unsigned bits, unsigned shift) {
  const unsigned slot = next_slot++;
  lhj::Job j;
  j.in_addr = kInputBase + slot * kSlotStride;
  j.out_addr = kOutputBase + slot * kSlotStride + 64 * h.rng.below(64);
  j.meta_addr = kMetaBase + slot * kSlotStride + 64 * h.rng.below(64);
  j.length = length;
  j.tuple_code = code;
  j.key64 = true;
  j.bits = bits;
  j.shift = shift;
  j.hash_const = h.rng.next() | 1;
  j.tag = next_tag++;
  return j;
}

void fixed_fabric(Harness& h, unsigned cycles = 120) {
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.hbm.config.fixed_cycles = cycles;
}

RunOptions long_job() {
  RunOptions options;
  options.poll_interval = 256;
  return options;
}

// Write 64-bit radix keys with the partition field set by choose(i)
template <typename Choose>
void write_keys(Harness& h, const lhj::Job& j, Choose choose) {
  const unsigned size = j.tuple_bytes();
  const uint64_t mask = ((1ull << j.bits) - 1) << j.shift;
  std::vector<uint8_t> table(uint64_t(j.length) * size);
  for (uint32_t i = 0; i < j.length; ++i) {
    const uint64_t key = (h.rng.next() & ~mask) | (uint64_t(choose(i)) << j.shift);
    uint8_t* tuple = &table[uint64_t(i) * size];
    for (unsigned b = 0; b < size; ++b) tuple[b] = b < 8 ? uint8_t(key >> (8 * b)) : uint8_t(h.rng.next());
  }
  h.memory.write_block(j.in_addr, table.data(), table.size());
}

// Use case 2, skewed keys
void test_uc2_zipf(Harness& h) {
  fixed_fabric(h);
  lhj::Job j = place_job(h, 256 * 1024, LHJ_TUPLE_8, 10, 16);
  lhj::StimSpec spec;
  spec.dist = lhj::KeyDist::Zipf;
  spec.zipf_s = 1.0;
  spec.zipf_n = 1024;
  spec.shift_ranks = true;
  lhj::fill_input(h.memory, j, h.rng.next(), spec);
  JobCase c = prepare(h, j, "zipf 1.0 ranks into 1024 partitions");
  const uint32_t largest = *std::max_element(c.expected.counts.begin(), c.expected.counts.end());
  progress(format("largest partition holds %u of %u tuples", largest, j.length));
  run_one(h, c, long_job());

  uint64_t window = 0;
  const double rate = scatter_rate(h, c, &window);
  progress(format("uc2 scatter rate: %.3f tuples per cycle (%u tuples in %llu cycles), target %.1f", rate, j.length,
                  (unsigned long long)window, kUc2Rate));
  if (rate < kUc2Rate) h.fail(format("scatter rate %.3f tuples per cycle is below %.1f", rate, kUc2Rate));
}

// Hash-mode Zipf 1.0 with constants whose hot partitions share their three low bits
// The counting pass has no rate target of its own, so its rate is only reported.
void test_uc2_zipf_bank(Harness& h) {
  fixed_fabric(h);
  for (const uint64_t hash_const : {0x715584689c7fb499ull, 0xfdd649f24780a6b1ull}) {
    lhj::Job j = place_job(h, 64 * 1024, LHJ_TUPLE_8, 10, 20);
    j.hash_mode = true;
    j.hash_const = hash_const;
    lhj::StimSpec spec;
    spec.dist = lhj::KeyDist::Zipf;
    spec.zipf_s = 1.0;
    spec.zipf_n = 1024;
    lhj::fill_input(h.memory, j, h.rng.next(), spec);
    JobCase c = prepare(h, j, format("zipf 1.0 into 1024, constant 0x%016llx", (unsigned long long)hash_const));
    std::vector<uint64_t> low_bits(8, 0);
    for (size_t part = 0; part < c.expected.counts.size(); ++part) low_bits[part % 8] += c.expected.counts[part];
    progress(format("largest share of one low-bits group: %.1f%%",
                    100.0 * double(*std::max_element(low_bits.begin(), low_bits.end())) / double(j.length)));
    run_one(h, c, long_job());

    // Time the counting pass from its first AR to its last R beat
    const uint64_t beats = input_beats(c.job);
    uint64_t requested = 0, count_end = 0;
    for (const ReadRecord& r : h.hbm.reads()) {
      if (requested >= beats) break;
      requested += r.len + 1;
      count_end = std::max(count_end, r.done_cycle);
    }
    const uint64_t count_start = h.hbm.reads().front().cycle;
    if (count_end <= count_start) throw TestFailure("counting window not found in the transaction log");
    progress(format("counting pass rate: %.3f tuples per cycle (%u tuples in %llu cycles)",
                    double(j.length) / double(count_end - count_start), j.length,
                    (unsigned long long)(count_end - count_start)));

    uint64_t window = 0;
    const double rate = scatter_rate(h, c, &window);
    progress(format("uc2 bank scatter rate: %.3f tuples per cycle (%u tuples in %llu cycles), target %.1f", rate,
                    j.length, (unsigned long long)window, kUc2Rate));
    if (rate < kUc2Rate) h.fail(format("scatter rate %.3f tuples per cycle is below %.1f", rate, kUc2Rate));
  }
}

void test_uc2_single(Harness& h) {
  h.hbm.config = HbmConfig{};
  for (unsigned bits : {1u, 10u, 12u}) {
    const unsigned last = (1u << bits) - 1;
    for (unsigned part : {last, unsigned(h.rng.below(last + 1))}) {
      lhj::Job j = place_job(h, 30000, LHJ_TUPLE_8, bits, unsigned(h.rng.below(64 - bits + 1)));
      j.in_addr += h.rng.below(64) & ~uint64_t(7);
      write_keys(h, j, [&](uint32_t) { return part; });
      JobCase c = prepare(h, j, format("%u partitions, every key in %u", 1u << bits, part));
      if (c.expected.counts.at(part) != j.length) throw TestFailure("test setup: keys left their partition");
      run_one(h, c);
    }
  }
}

// Use case 3, full aligned bursts
void test_uc3(Harness& h) {
  fixed_fabric(h);
  lhj::Job j = place_job(h, 256 * 1024, LHJ_TUPLE_8, 10, 0);
  lhj::fill_input(h.memory, j, h.rng.next(), lhj::StimSpec{});
  JobCase c = prepare(h, j, "uc3 uniform 256K into 1024");
  run_one(h, c, long_job());

  // Count strobed bytes per burst
  const auto& bursts = h.hbm.writes();
  std::vector<uint32_t> strobed(bursts.size(), 0);
  for (const ByteWrite& w : h.hbm.byte_writes()) ++strobed[w.burst];
  uint64_t all = 0, full = 0, full_bursts = 0;
  for (size_t i = 0; i < bursts.size(); ++i) {
    all += strobed[i];
    if (bursts[i].len == 1 && bursts[i].addr % 64 == 0 && strobed[i] == 64) {
      full += 64;
      ++full_bursts;
    }
  }
  if (all != c.expected.bytes.size()) throw TestFailure("test setup: strobed bytes differ from the job's bytes");

  const double share = double(full) / double(all);
  progress(format("uc3 full aligned bursts: %.2f%% of %llu written bytes (%llu of %zu bursts), target %.0f%%",
                  100.0 * share, (unsigned long long)all, (unsigned long long)full_bursts, bursts.size(),
                  100.0 * kUc3FullShare));
  if (share < kUc3FullShare)
    h.fail(format("%.2f%% of written bytes in full aligned bursts is below %.0f%%", 100.0 * share,
                  100.0 * kUc3FullShare));
}

// Use case 5, second pass and wide tuples
void test_uc5_repartition(Harness& h) {
  h.hbm.config = HbmConfig{};
  lhj::Job first = place_job(h, 60000, LHJ_TUPLE_8, 12, 0);
  const unsigned heavy = 1 + unsigned(h.rng.below(4095));
  write_keys(h, first, [&](uint32_t) { return h.rng.below(2) ? heavy : unsigned(h.rng.below(4096)); });
  JobCase c = prepare(h, first, "first pass, 4096 partitions");
  run_one(h, c);

  // Take the partition range from the written end offsets
  const uint64_t ends = first.meta_addr + first.meta_array_stride();
  const uint32_t start = read_word(h, ends + 4ull * (heavy - 1));
  const uint32_t end = read_word(h, ends + 4ull * heavy);
  const uint32_t count = read_word(h, first.meta_addr + 4ull * heavy);
  if (end - start != count || end != c.expected.ends.at(heavy))
    h.fail(format("partition %u range %u to %u with count %u disagrees with the model", heavy, start, end, count));
  if (count < 20000) throw TestFailure(format("test setup: partition %u holds only %u tuples", heavy, count));
  progress(format("partition %u holds tuples %u to %u", heavy, start, end));

  lhj::Job second = place_job(h, count, LHJ_TUPLE_8, 6, 12);
  second.in_addr = first.out_addr + uint64_t(start) * first.tuple_bytes();
  JobCase again = prepare(h, second, format("partition %u at shift 12 with 6 bits", heavy));
  const uint32_t used = uint32_t(std::count_if(again.expected.counts.begin(), again.expected.counts.end(),
                                               [](uint32_t n) { return n != 0; }));
  if (used < 64) throw TestFailure(format("test setup: the second pass fills only %u partitions", used));
  run_one(h, again);
}

// Read share of the scatter pass, from its first to its last R beat
struct ReadWindow {
  uint64_t pass_beats = 0;
  uint64_t beats = 0;
  uint64_t first = 0;
  uint64_t last = 0;
};

double read_share(Harness& h, const lhj::Job& j, const char* label) {
  ReadWindow window;
  window.pass_beats = input_beats(j);
  h.monitor = [&window](const PortSample& s, uint64_t cycle) {
    if (!(s.r_valid && s.r_ready)) return;
    if (window.beats++ < window.pass_beats) return;
    if (window.beats == window.pass_beats + 1) window.first = cycle;
    window.last = cycle;
  };
  JobCase c = prepare(h, j, label);
  run_one(h, c, long_job());
  h.monitor = nullptr;

  if (window.beats != 2 * window.pass_beats || window.last <= window.first)
    throw TestFailure(format("test setup: %llu read beats, expected two passes of %llu",
                             (unsigned long long)window.beats, (unsigned long long)window.pass_beats));
  const uint64_t cycles = window.last - window.first + 1;
  progress(format("scatter pass: %llu read beats in %llu cycles", (unsigned long long)window.pass_beats,
                  (unsigned long long)cycles));
  return double(window.pass_beats) / double(cycles);
}

void test_uc5_wide(Harness& h) {
  fixed_fabric(h);
  lhj::Job j = place_job(h, 32 * 1024, LHJ_TUPLE_64, 12, 0);
  lhj::fill_input(h.memory, j, h.rng.next(), lhj::StimSpec{});
  const double fixed = read_share(h, j, "64-byte tuples, fixed latency");
  progress(format("uc5 read bandwidth, fixed 120-cycle memory: %.1f%%, target %.0f%%", 100.0 * fixed,
                  100.0 * kUc5ReadShare));

  h.hbm.config = HbmConfig{};
  lhj::Job other = place_job(h, 32 * 1024, LHJ_TUPLE_64, 12, 0);
  lhj::fill_input(h.memory, other, h.rng.next(), lhj::StimSpec{});
  const double random = read_share(h, other, "64-byte tuples, random latency");
  progress(format("uc5 read bandwidth, random 40 to 200 cycle memory: %.1f%% (not enforced)", 100.0 * random));

  if (fixed < kUc5ReadShare)
    h.fail(format("read bandwidth %.1f%% with the fixed memory is below %.0f%%", 100.0 * fixed,
                  100.0 * kUc5ReadShare));
}

// Cycles the block adds to each write credit loop
struct CreditLog {
  unsigned outstanding = 0;
  bool waiting = false;
  uint64_t freed = 0;
  std::vector<std::pair<uint64_t, uint64_t>> gaps;
};

void test_credit_overhead(Harness& h) {
  // Use a 400-cycle memory to keep all 64 writes outstanding. The credits
  // then allow one write in about 6.3 cycles, fewer than the input supplies.
  fixed_fabric(h, 400);
  lhj::Job j = place_job(h, 6000, LHJ_TUPLE_64, 12, 0);
  lhj::fill_input(h.memory, j, h.rng.next(), lhj::StimSpec{});

  CreditLog log;
  h.monitor = [&log](const PortSample& s, uint64_t cycle) {
    if (s.b_valid && s.b_ready) {
      if (log.outstanding == kWriteIds) {
        log.waiting = true;
        log.freed = cycle;
      }
      --log.outstanding;
    }
    if (s.aw_valid && s.aw_ready) {
      if (log.waiting) log.gaps.push_back({log.freed, cycle - log.freed});
      log.waiting = false;
      ++log.outstanding;
    }
  };
  JobCase c = prepare(h, j, "64-byte tuples, 400-cycle memory");
  run_one(h, c, long_job());
  h.monitor = nullptr;

  // Keep the middle three quarters of the output writes
  const uint64_t out_end = j.out_addr + j.in_bytes();
  std::vector<const WriteRecord*> output;
  for (const WriteRecord& w : h.hbm.writes())
    if (w.addr >= j.out_addr && w.addr < out_end) output.push_back(&w);
  if (output.size() < 64) throw TestFailure("test setup: too few output writes");
  const uint64_t open = output[output.size() / 8]->aw_cycle;
  const uint64_t close = output[output.size() * 7 / 8]->aw_cycle;

  uint64_t gap_sum = 0, gap_max = 0, gap_count = 0;
  for (const auto& [freed, gap] : log.gaps) {
    if (freed < open || freed > close) continue;
    gap_sum += gap;
    gap_max = std::max(gap_max, gap);
    ++gap_count;
  }
  uint64_t lag_sum = 0, lag_max = 0, lag_count = 0;
  for (const WriteRecord* w : output) {
    if (w->aw_cycle < open || w->aw_cycle > close) continue;
    const uint64_t lag = std::max(w->aw_cycle, w->last_w_cycle) - w->aw_cycle;
    lag_sum += lag;
    lag_max = std::max(lag_max, lag);
    ++lag_count;
  }
  if (gap_count < 50)
    h.fail(format("writes were credit-bound only %llu times in the window, so the overhead cannot be measured",
                  (unsigned long long)gap_count));

  const double gap = double(gap_sum) / double(gap_count);
  const double lag = double(lag_sum) / double(lag_count);
  const double overhead = gap + lag;
  progress(format("credit return to AW: mean %.2f, max %llu cycles over %llu credits", gap,
                  (unsigned long long)gap_max, (unsigned long long)gap_count));
  progress(format("AW to last W beat: mean %.2f, max %llu cycles over %llu writes", lag, (unsigned long long)lag_max,
                  (unsigned long long)lag_count));
  progress(format("credit overhead: %.2f cycles, target at most %.0f", overhead, kCreditOverhead));
  if (overhead > kCreditOverhead)
    h.fail(format("credit overhead %.2f cycles is above %.0f", overhead, kCreditOverhead));
}

// Metadata phase at 4,096 partitions, from the ports
struct MetaWindow {
  uint64_t last_meta_b = 0;
  uint64_t irq_rise = 0;
  bool irq_before = false;
  std::vector<bool> meta_id = std::vector<bool>(256, false);
};

void test_meta_4096(Harness& h) {
  fixed_fabric(h);
  lhj::Job j = place_job(h, 32 * 1024, LHJ_TUPLE_8, 12, 0);
  j.irq = true;
  lhj::fill_input(h.memory, j, h.rng.next(), lhj::StimSpec{});
  JobCase c = prepare(h, j, "32768 tuples into 4096 partitions");
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);

  // Follow the write responses of the metadata and irq_o
  const uint64_t meta_begin = j.meta_addr;
  const uint64_t meta_end = j.meta_addr + 2ull * 4 * j.partitions();
  MetaWindow window;
  h.monitor = [&](const PortSample& s, uint64_t cycle) {
    if (s.aw_valid && s.aw_ready) window.meta_id[s.aw_id] = s.aw_addr >= meta_begin && s.aw_addr < meta_end;
    if (s.b_valid && s.b_ready && window.meta_id[s.b_id]) window.last_meta_b = cycle;
    if (s.irq && !window.irq_before && !window.irq_rise) window.irq_rise = cycle;
    window.irq_before = s.irq;
  };
  run_one(h, c, long_job());
  h.monitor = nullptr;

  // Find the last output W and the first metadata AW in the write log
  uint64_t last_output_w = 0, first_meta_aw = UINT64_MAX;
  unsigned meta_bursts = 0;
  for (const WriteRecord& w : h.hbm.writes()) {
    if (w.addr >= meta_begin && w.addr < meta_end) {
      first_meta_aw = std::min(first_meta_aw, w.aw_cycle);
      ++meta_bursts;
    } else {
      last_output_w = std::max(last_output_w, w.last_w_cycle);
    }
  }
  if (!last_output_w || !meta_bursts || !window.last_meta_b || !window.irq_rise || first_meta_aw < last_output_w ||
      window.irq_rise < window.last_meta_b)
    throw TestFailure(format("metadata window not found: last output W %llu, first metadata AW %llu, last "
                             "metadata B %llu, irq_o rise %llu",
                             (unsigned long long)last_output_w, (unsigned long long)first_meta_aw,
                             (unsigned long long)window.last_meta_b, (unsigned long long)window.irq_rise));
  const uint64_t phase = window.irq_rise - last_output_w;
  progress(format("metadata phase: %llu cycles from the last output W to the rise of irq_o", (unsigned long long)phase));
  progress(format("metadata writes: %u bursts, first AW %llu cycles after the last output W, last B %llu cycles "
                  "after the first AW, irq_o %llu cycles after the last B",
                  meta_bursts, (unsigned long long)(first_meta_aw - last_output_w),
                  (unsigned long long)(window.last_meta_b - first_meta_aw),
                  (unsigned long long)(window.irq_rise - window.last_meta_b)));
}

const RegisterTests registration{
    {"meta_4096", "metadata phase of a 4096-partition job, measured at the ports", test_meta_4096},
    {"uc2_zipf", "Zipf 1.0 ranks into 1024 partitions, scatter rate of 2.0 or better", test_uc2_zipf},
    {"uc2_zipf_bank", "hash-mode Zipf 1.0 into 1024 partitions with constants that load one low-bits group",
     test_uc2_zipf_bank},
    {"uc2_single", "every key in one partition at 2, 1024 and 4096 partitions", test_uc2_single},
    {"uc3", "97% of written bytes in full aligned bursts at 1024 partitions", test_uc3},
    {"uc5_repartition", "one output partition partitioned again at shift 12 with 6 bits", test_uc5_repartition},
    {"uc5_wide", "64-byte tuples at 4096 partitions hold 90% of read bandwidth", test_uc5_wide},
    {"credit_overhead", "cycles the block adds to each write credit loop", test_credit_overhead},
};

}  // namespace

}  // namespace tb
