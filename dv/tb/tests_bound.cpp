// Partition bounds under overlapping ranges

#include <algorithm>
#include <iterator>
#include <string>
#include <unordered_map>
#include <vector>

#include "control_kit.h"
#include "job_builder.h"
#include "lhj_regs.h"
#include "overlap_kit.h"
#include "tests.h"

namespace tb {

namespace {

constexpr unsigned kLineBytes = 64;

// Bytes by which a tuple runs ahead of the slot that it replaces. Every write
// must land before the scatter pass reads its slot, and half of this lead was
// enough for every listed job with writes throttled.
constexpr uint64_t kLeadBytes = 16384;

Fabric fabric_of(const Harness& h) {
  const uint64_t value = h.plusarg("fabric", 0);
  if (value > 2) throw TestFailure(format("test setup: +fabric+%llu, expected 0 to 2", (unsigned long long)value));
  return Fabric(value);
}

void check_contiguous_build(Harness& h) {
  if (h.read_reg(LHJ_REG_BUILD_INFO) & LHJ_BUILD_INFO_PAGED)
    h.fail("BUILD_INFO shows the paged build, the test needs the contiguous build");
}

// Random key of key_bits bits in the given partition
uint64_t key_in(Harness& h, const lhj::Job& j, unsigned partition, unsigned key_bits) {
  const uint64_t width = key_bits == 64 ? ~uint64_t(0) : (uint64_t(1) << key_bits) - 1;
  if (!j.hash_mode) {
    const uint64_t field = ((uint64_t(1) << j.bits) - 1) << j.shift;
    return ((h.rng.next() & ~field) | (uint64_t(partition) << j.shift)) & width;
  }
  for (unsigned tries = 0; tries < 100000; ++tries) {
    const uint64_t key = h.rng.next() & width;
    if (lhj::partition_of(j, key) == partition) return key;
  }
  throw TestFailure(format("test setup: no hash key found for partition %u", partition));
}

// Partitions of the tuples and of their half-way key fields
struct Layout {
  std::vector<unsigned> own;
  std::vector<int> half;
};

void write_input(Harness& h, const lhj::Job& j, const Layout& layout) {
  const unsigned size = j.tuple_bytes();
  const unsigned key_bytes = j.key_bytes();
  const unsigned half_offset = size / 2;
  const unsigned half_bytes = std::min(key_bytes, size - half_offset);
  std::vector<uint8_t> tuple(size);
  for (uint32_t i = 0; i < j.length; ++i) {
    for (unsigned b = 0; b < size; b += 8) {
      const uint64_t value = h.rng.next();
      for (unsigned k = 0; k < 8 && b + k < size; ++k) tuple[b + k] = uint8_t(value >> (8 * k));
    }
    const uint64_t key = key_in(h, j, layout.own[i], 8 * key_bytes);
    for (unsigned b = 0; b < key_bytes; ++b) tuple[b] = uint8_t(key >> (8 * b));
    if (layout.half[i] >= 0) {
      const uint64_t field = key_in(h, j, unsigned(layout.half[i]), 8 * half_bytes);
      for (unsigned b = 0; b < half_bytes; ++b) tuple[half_offset + b] = uint8_t(field >> (8 * b));
    }
    h.memory.write_block(j.in_addr + uint64_t(i) * size, tuple.data(), size);
  }
}

// Job and the layout it was built for
struct BoundJob {
  lhj::Job job;
  std::string label;
  Layout layout;
  unsigned hot = 0;
  uint32_t last_kept = 0;
  uint32_t first_dropped = 0;
  std::vector<unsigned> fed_empty;
};

// Input as the scatter pass read it, rebuilt from the logged read beats
struct ScatterView {
  std::vector<uint8_t> input;
  std::string finding;
};

ScatterView scatter_view(const Harness& h, const lhj::Job& j, const std::vector<uint8_t>& submitted) {
  ScatterView view;
  const uint64_t beats = input_beats(j);
  const auto& log = h.hbm.read_beats();
  if (log.size() != 2 * beats) {
    view.finding = format("%zu read beats accepted, expected two passes of %llu", log.size(),
                          (unsigned long long)beats);
    return view;
  }

  // Take the second pass, which starts after every beat of the first
  const uint64_t first = j.in_addr & ~uint64_t(kBeatBytes - 1);
  std::vector<uint8_t> image(beats * kBeatBytes);
  std::vector<bool> seen(beats, false);
  for (size_t k = beats; k < log.size(); ++k) {
    const uint64_t index = (log[k].addr - first) / kBeatBytes;
    if (log[k].addr < first || index >= beats || seen[index]) {
      view.finding = format("scatter pass read beat %s at cycle %llu, outside the input or twice",
                            hex(log[k].addr).c_str(), (unsigned long long)log[k].cycle);
      return view;
    }
    seen[index] = true;
    for (unsigned b = 0; b < kBeatBytes; ++b)
      image[index * kBeatBytes + b] = uint8_t(log[k].data[b / 4] >> (8 * (b % 4)));
  }
  const uint64_t skip = j.in_addr - first;
  view.input.assign(image.begin() + skip, image.begin() + skip + j.in_bytes());

  // Check the count pass against the submitted input
  for (size_t k = 0; k < beats; ++k)
    for (unsigned b = 0; b < kBeatBytes; ++b) {
      const uint64_t addr = log[k].addr + b;
      if (addr < j.in_addr || addr >= j.in_addr + j.in_bytes()) continue;
      if (uint8_t(log[k].data[b / 4] >> (8 * (b % 4))) != submitted[addr - j.in_addr]) {
        view.finding = format("count pass read byte %s as it was not submitted, in the beat at cycle %llu",
                              hex(addr).c_str(), (unsigned long long)log[k].cycle);
        return view;
      }
    }
  return view;
}

// Bounded scatter of what the pass read
struct BoundWrites {
  std::vector<int16_t> output;
  std::vector<uint32_t> starts;
  std::vector<uint32_t> counts;
  std::vector<uint32_t> seen;
  std::vector<std::vector<uint32_t>> tuples;
};

BoundWrites bound_writes(const lhj::Job& j, const lhj::Expected& before, const std::vector<uint8_t>& input) {
  const unsigned size = j.tuple_bytes();
  const unsigned partitions = j.partitions();

  // Partition the tuples that the scatter pass read
  lhj::SparseMemory read_back;
  read_back.write_block(j.in_addr, input.data(), input.size());
  lhj::ModelOptions options;
  options.fill_byte_map = false;
  const lhj::Expected after = lhj::run_model(j, read_back, kPartitionBitsMax, options);

  BoundWrites w;
  w.counts = before.counts;
  w.seen = after.counts;
  w.starts.assign(partitions + 1, 0);
  for (unsigned p = 0; p < partitions; ++p) w.starts[p + 1] = before.ends[p];
  w.tuples.assign(partitions, {});
  for (uint32_t i = 0; i < j.length; ++i) w.tuples[after.partition_of_tuple[i]].push_back(i);

  w.output.assign(j.in_bytes(), -1);
  for (unsigned p = 0; p < partitions; ++p) {
    const uint32_t kept = std::min(w.seen[p], w.counts[p]);
    for (uint32_t k = 0; k < kept; ++k) {
      const uint64_t slot = w.starts[p] + k;
      const uint64_t from = w.tuples[p][k];
      for (unsigned b = 0; b < size; ++b) w.output[slot * size + b] = input[from * size + b];
    }
  }
  return w;
}

std::string burst_text(const Harness& h, uint32_t burst) {
  const WriteRecord& r = h.hbm.writes()[burst];
  return format("burst AWADDR %s AWID %u AWLEN %u (AW at cycle %llu)", hex(r.addr).c_str(), r.id, r.len,
                (unsigned long long)r.aw_cycle);
}

// Find bytes written twice
std::string check_written_once(const Harness& h) {
  std::unordered_map<uint64_t, uint32_t> writer;
  uint64_t again = 0;
  uint64_t first_cycle = UINT64_MAX;
  std::string first;
  for (const ByteWrite& b : h.hbm.byte_writes()) {
    const auto [it, fresh] = writer.emplace(b.addr, b.burst);
    if (fresh) continue;
    ++again;
    const uint64_t cycle = h.hbm.writes()[b.burst].aw_cycle;
    if (cycle >= first_cycle) continue;
    first_cycle = cycle;
    first = format("%s writes byte %s, which %s wrote before", burst_text(h, b.burst).c_str(), hex(b.addr).c_str(),
                   burst_text(h, it->second).c_str());
  }
  if (!again) return "";
  return format("%llu bytes written more than once, the first by %s", (unsigned long long)again, first.c_str());
}

// Check metadata strobes and AW order
std::string check_metadata_writes(const Harness& h, const lhj::Job& j, const lhj::Expected& before) {
  const uint64_t out_end = j.out_addr + j.in_bytes();
  const uint64_t meta_end = j.meta_addr + j.meta_bytes();
  uint64_t last_output_aw = 0;
  for (const WriteRecord& r : h.hbm.writes())
    if (r.addr < out_end && r.addr + uint64_t(r.len + 1) * kBeatBytes > j.out_addr)
      last_output_aw = std::max(last_output_aw, r.aw_cycle);

  for (const ByteWrite& b : h.hbm.byte_writes()) {
    if (b.addr < j.meta_addr || b.addr >= meta_end) continue;
    const uint64_t offset = b.addr - j.meta_addr;
    if (offset >= before.meta_written.size() || !before.meta_written[offset])
      return format("%s writes metadata byte %s, which lies beyond the two arrays", burst_text(h, b.burst).c_str(),
                    hex(b.addr).c_str());
    if (h.hbm.writes()[b.burst].aw_cycle < last_output_aw)
      return format("%s writes metadata byte %s ahead of the last output AW at cycle %llu",
                    burst_text(h, b.burst).c_str(), hex(b.addr).c_str(), (unsigned long long)last_output_aw);
  }
  return "";
}

// Print the output and metadata against the bounded scatter. The
// specification leaves both undefined when ranges overlap, so neither fails.
void print_bounded_comparison(const Harness& h, const lhj::Job& j, const BoundWrites& w) {
  const unsigned size = j.tuple_bytes();
  const uint64_t out_end = j.out_addr + j.in_bytes();
  std::vector<int16_t> written(w.output.size(), -1);
  for (const ByteWrite& b : h.hbm.byte_writes())
    if (b.addr >= j.out_addr && b.addr < out_end) written[b.addr - j.out_addr] = b.value;

  uint64_t same = 0, other = 0, left = 0;
  for (uint64_t slot = 0; slot < j.length; ++slot) {
    bool any = false, equal = true;
    for (unsigned b = 0; b < size; ++b) {
      const uint64_t offset = slot * size + b;
      any = any || written[offset] >= 0 || w.output[offset] >= 0;
      equal = equal && written[offset] == w.output[offset];
    }
    if (!any) continue;
    if (equal)
      ++same;
    else if (written[slot * size] < 0 && w.output[slot * size] >= 0)
      ++left;
    else
      ++other;
  }
  progress(format("  against a bounded scatter: %llu output tuples alike, %llu written otherwise, %llu not written",
                  (unsigned long long)same, (unsigned long long)other, (unsigned long long)left));

  const uint64_t ends = j.meta_addr + j.meta_array_stride();
  unsigned listed = 0;
  for (unsigned p = 0; p < j.partitions() && listed < 4; ++p) {
    if (w.seen[p] == w.counts[p]) continue;
    ++listed;
    uint32_t seen_end = 0;
    for (unsigned q = 0; q <= p; ++q) seen_end += w.seen[q];
    progress(format("  metadata of partition %u: count %u end %u, count pass %u and %u, scatter pass %u and %u", p,
                    read_word(h, j.meta_addr + 4ull * p), read_word(h, ends + 4ull * p), w.counts[p], w.starts[p + 1],
                    w.seen[p], seen_end));
  }
}

// Run length from a tuple
uint32_t run_length(const std::vector<unsigned>& partition, uint32_t from, int step) {
  uint32_t length = 0;
  for (int64_t i = from; i >= 0 && i < int64_t(partition.size()) && partition[i] == partition[from]; i += step)
    ++length;
  return length;
}

// Print the partitions that ran out, and check the layout
std::string check_layout(const BoundJob& b, const BoundWrites& w) {
  const lhj::Job& j = b.job;
  std::vector<unsigned> partition(j.length);
  for (unsigned p = 0; p < j.partitions(); ++p)
    for (uint32_t i : w.tuples[p]) partition[i] = p;

  unsigned listed = 0;
  for (unsigned p = 0; p < j.partitions(); ++p) {
    if (w.seen[p] == w.counts[p] || listed++ >= 8) continue;
    std::string where;
    if (w.seen[p] > w.counts[p] && w.counts[p] > 0) {
      const uint32_t kept = w.tuples[p][w.counts[p] - 1];
      const uint32_t dropped = w.tuples[p][w.counts[p]];
      const uint64_t boundary = j.in_addr + uint64_t(dropped) * j.tuple_bytes();
      const uint64_t end = j.out_addr + uint64_t(w.starts[p + 1]) * j.tuple_bytes();
      where = format(", full between input tuples %u and %u (byte %llu of an input line, range end at byte %llu of a "
                     "line), runs of %u and %u",
                     kept, dropped, (unsigned long long)(boundary % kLineBytes), (unsigned long long)(end % kLineBytes),
                     run_length(partition, kept, -1), run_length(partition, dropped, 1));
    }
    progress(format("  partition %u: count %u, scatter pass %u, dropped %u%s", p, w.counts[p], w.seen[p],
                    w.seen[p] > w.counts[p] ? w.seen[p] - w.counts[p] : 0, where.c_str()));
  }

  const unsigned p = b.hot;
  if (w.seen[p] <= w.counts[p] || w.counts[p] == 0)
    return format("layout not met: partition %u read %u tuples in the scatter pass against a count of %u", p,
                  w.seen[p], w.counts[p]);
  const uint32_t kept = w.tuples[p][w.counts[p] - 1];
  const uint32_t dropped = w.tuples[p][w.counts[p]];
  if (kept != b.last_kept || dropped != b.first_dropped)
    return format("layout not met: partition %u full between input tuples %u and %u, built for %u and %u", p, kept,
                  dropped, b.last_kept, b.first_dropped);
  for (unsigned empty : b.fed_empty)
    if (w.counts[empty] != 0 || w.seen[empty] == 0)
      return format("layout not met: partition %u has count %u and read %u tuples in the scatter pass", empty,
                    w.counts[empty], w.seen[empty]);
  return "";
}

// Run one job and add what its checks find
void run_bound(Harness& h, Watch& watch, const BoundJob& b, const RunOptions& options,
               std::vector<std::string>& findings) {
  const lhj::Job& j = b.job;
  if (!lhj::ranges_overlap(j) || lhj::validate(j, kPartitionBitsMax) != lhj::kStatusOk)
    throw TestFailure(format("test setup: '%s' (%s) is not a valid job with overlapping ranges", b.label.c_str(),
                             describe(j).c_str()));
  const std::string name = format("job '%s' (%s)", b.label.c_str(), describe(j).c_str());

  // Take the ranges from the model
  std::vector<uint8_t> submitted(j.in_bytes());
  h.memory.read_block(j.in_addr, submitted.data(), submitted.size());
  lhj::ModelOptions model_options;
  model_options.fill_byte_map = false;
  const lhj::Expected before = lhj::run_model(j, h.memory, kPartitionBitsMax, model_options);
  const std::vector<uint32_t> starts = partition_starts(h, j);
  for (unsigned p = 0; p < j.partitions(); ++p)
    if (starts[p + 1] != before.ends[p])
      throw TestFailure(format("test setup: partition %u ends at %u, the model gives %u", p, starts[p + 1],
                               before.ends[p]));

  begin_job(h, j);
  StrayWrites stray;
  stray.origin = j.out_addr;
  stray.allowed = {{j.out_addr, j.out_addr + j.in_bytes()}, {j.meta_addr, j.meta_addr + j.meta_bytes()}};
  Follow follow(watch, stray, name);
  const uint64_t out_beats = j.in_bytes() / kBeatBytes + 2;
  const uint64_t limit =
      (4000 + 2ull * j.length + 8 * input_beats(j) + 4 * out_beats + (16ull << j.bits)) * options.slowdown + 400;
  auto add = [&](const std::string& finding) {
    if (!finding.empty()) findings.push_back(name + ": " + finding);
  };
  const std::string record = run_to_record(h, watch, j, name, limit, stray);
  if (!record.empty()) findings.push_back(record);

  // Check reads and strobes
  JobCase c;
  c.job = j;
  c.label = b.label;
  keep_finding(findings, "", [&] { check_read_sequence(h, c); });
  add(check_written_once(h));
  add(check_partition_ranges(h, j, starts));
  add(check_metadata_writes(h, j, before));

  // Check the layout against the scatter pass
  const ScatterView view = scatter_view(h, j, submitted);
  add(view.finding);
  if (view.finding.empty()) {
    const BoundWrites w = bound_writes(j, before, view.input);
    add(check_layout(b, w));
    print_bounded_comparison(h, j, w);
  }
}

// Shift inside the key, or any in hash mode
unsigned draw_shift(Harness& h, bool hash, unsigned bits, unsigned key_bits) {
  return unsigned(h.rng.below((hash ? 64 : key_bits) - bits + 1));
}

// Place a job with its input on a line
lhj::Job place_job(Harness& h, uint32_t length, unsigned code, bool key64, bool hash, unsigned bits,
                   unsigned key_bits) {
  lhj::Job j = make_job(h, length, code, key64, hash, bits, draw_shift(h, hash, bits, key_bits));
  j.in_addr = (j.in_addr & ~uint64_t(kLineBytes - 1)) + kInputLead;
  return j;
}

uint32_t round_up(uint32_t value, uint32_t step) { return (value + step - 1) / step * step; }

// Output over the input. Partition hot - 1 fills the hot range, and the hot
// tuples just ahead of it are copied over that range before the scatter pass
// reads it, so the hot partition reads one run through its range end. The
// first dropped tuple starts at byte boundary of its line and the range ends
// at byte end of its line. Other partitions stay in place or are empty.
struct RunCase {
  unsigned code;
  bool key64;
  bool hash;
  unsigned bits;
  unsigned hot;
  unsigned boundary;
  unsigned end;
};

BoundJob build_run(Harness& h, const RunCase& c, uint64_t lead_bytes) {
  const unsigned size = 8u << c.code;
  const unsigned line = std::max(1u, kLineBytes / size);
  const unsigned partitions = 1u << c.bits;
  const unsigned donor = c.hot - 1;
  const unsigned step = std::min(size, kLineBytes);
  if (c.hot == 0 || c.hot >= partitions || c.boundary % step != 0 || c.end % step != 0)
    throw TestFailure("test setup: run case with a bad partition, boundary or end");

  // Draw the other counts, some empty
  std::vector<uint32_t> counts(partitions, 0);
  for (unsigned p = 0; p < partitions; ++p)
    if (p != c.hot && p != donor && h.rng.below(3) != 0) counts[p] = 1 + uint32_t(h.rng.below(3 * line));
  uint32_t before_donor = 0;
  for (unsigned p = 0; p < donor; ++p) before_donor += counts[p];
  const uint32_t residue = 1 + uint32_t(h.rng.below(2 * line));

  // Place the first dropped tuple. Each tuple added to the lead then moves
  // the range end by one tuple in its line.
  uint32_t lead = uint32_t((lead_bytes + size - 1) / size);
  uint32_t start = 0, own = 0;
  for (;; ++lead) {
    start = before_donor + residue + lead;
    own = round_up(start, line) - start + line;
    while ((uint64_t(start + own) * size) % kLineBytes != c.boundary) ++own;
    if ((uint64_t(start + own + lead) * size) % kLineBytes == c.end) break;
  }
  counts[donor] = residue + lead;
  counts[c.hot] = lead + own;

  // Swap the lead and the donors
  BoundJob b;
  auto put = [&](unsigned p, uint32_t n) { b.layout.own.insert(b.layout.own.end(), n, p); };
  for (unsigned p = 0; p < donor; ++p) put(p, counts[p]);
  put(donor, residue);
  put(c.hot, lead + own);
  put(donor, lead);
  for (unsigned p = c.hot + 1; p < partitions; ++p) put(p, counts[p]);
  b.layout.half.assign(b.layout.own.size(), -1);

  b.job = place_job(h, uint32_t(b.layout.own.size()), c.code, c.key64, c.hash, c.bits, c.key64 ? 64 : 32);
  b.job.out_addr = b.job.in_addr;
  b.hot = c.hot;
  b.last_kept = start + own - 1;
  b.first_dropped = start + own;
  write_input(h, b.job, b.layout);
  return b;
}

const RunCase kRunCases[] = {
    {LHJ_TUPLE_8, false, false, 1, 1, 0, 0},     {LHJ_TUPLE_8, false, false, 1, 1, 32, 16},
    {LHJ_TUPLE_8, false, true, 3, 5, 40, 0},     {LHJ_TUPLE_8, true, false, 2, 2, 0, 56},
    {LHJ_TUPLE_8, true, false, 1, 1, 32, 0},     {LHJ_TUPLE_8, true, true, 4, 9, 8, 24},
    {LHJ_TUPLE_16, false, false, 1, 1, 0, 32},   {LHJ_TUPLE_16, false, false, 3, 2, 32, 0},
    {LHJ_TUPLE_16, false, false, 1, 1, 48, 16},  {LHJ_TUPLE_16, true, true, 2, 1, 0, 0},
    {LHJ_TUPLE_16, true, false, 1, 1, 32, 48},   {LHJ_TUPLE_16, true, false, 3, 6, 16, 0},
    {LHJ_TUPLE_32, false, false, 1, 1, 0, 32},   {LHJ_TUPLE_32, false, true, 2, 3, 32, 0},
    {LHJ_TUPLE_32, true, false, 3, 4, 0, 0},     {LHJ_TUPLE_32, true, false, 1, 1, 32, 32},
    {LHJ_TUPLE_64, false, false, 1, 1, 0, 0},    {LHJ_TUPLE_64, true, true, 2, 2, 0, 0},
};

// Input half a tuple past the output. A written slot gives the input tuple
// under it the key field that the written tuple holds half a tuple in, so
// partition 1's tuples just ahead of its range carry a pattern of partitions
// there. The scatter pass then reads groups of partition 1 between groups of
// partition 0 and of partitions with empty ranges, and partition 1 runs out
// inside the pattern. Other partitions stay in place or are empty.
enum class Cut { AfterGap, BetweenGroups, InsideGroup };

struct AlternateCase {
  unsigned code;
  bool key64;
  bool hash;
  unsigned bits;
  Cut cut;
};

const char* cut_name(Cut cut) {
  switch (cut) {
    case Cut::AfterGap:
      return "a group of another partition follows the last kept group";
    case Cut::BetweenGroups:
      return "the range ends between two groups of partition 1";
    default:
      return "the range ends inside a group";
  }
}

BoundJob build_alternate(Harness& h, const AlternateCase& c, uint64_t lead_bytes) {
  const unsigned size = 8u << c.code;
  const unsigned line = std::max(1u, kLineBytes / size);
  const unsigned group = std::max(1u, kBeatBytes / size);
  const unsigned partitions = 1u << c.bits;
  if (c.bits < 2 || c.bits > 3 || (c.hash && size == 8 && c.key64))
    throw TestFailure("test setup: alternate case needs 2 or 3 bits, and radix keys with 8-byte tuples");

  // Name the partitions: 0 donor, 1 carrier, 2 and 4 empty, 3 and 5 in place
  const unsigned donor = 0, carrier = 1, empty = 2, second_empty = c.bits == 3 ? 4 : 2;
  const int cycle[] = {int(carrier), int(donor), int(carrier), int(empty),
                       int(carrier), int(carrier), int(donor), int(second_empty)};
  const uint32_t lead = round_up(uint32_t((lead_bytes + size - 1) / size), 8 * group);
  auto pattern = [&](uint32_t i) { return cycle[(i / group) % 8]; };

  // Count carrier tuples up to the cut
  const uint32_t per_cycle = 4 * group;
  uint32_t kept_in_pattern = 2 * per_cycle;
  if (c.cut == Cut::AfterGap) kept_in_pattern += 2 * group;
  if (c.cut == Cut::BetweenGroups) kept_in_pattern += 3 * group;
  if (c.cut == Cut::InsideGroup) kept_in_pattern += group > 1 ? group / 2 : group;

  // Find the kept and dropped tuples
  std::vector<uint32_t> carrier_at;
  for (uint32_t i = 0; i < lead && carrier_at.size() <= kept_in_pattern; ++i)
    if (pattern(i) == int(carrier)) carrier_at.push_back(i);

  // Start the carrier's range on a line
  uint32_t in_place = line;
  while ((in_place + lead) % line != 0) ++in_place;
  const uint32_t start = in_place + lead;

  std::vector<uint32_t> counts(partitions, 0);
  counts[donor] = in_place + lead;
  counts[carrier] = lead + kept_in_pattern;
  for (unsigned p = 3; p < partitions; p += 2) counts[p] = 1 + uint32_t(h.rng.below(3 * line));

  BoundJob b;
  auto put = [&](unsigned p, uint32_t n) {
    b.layout.own.insert(b.layout.own.end(), n, p);
    b.layout.half.insert(b.layout.half.end(), n, -1);
  };
  put(donor, in_place);
  for (uint32_t i = 0; i < lead; ++i) {
    b.layout.own.push_back(carrier);
    b.layout.half.push_back(pattern(i));
  }
  put(carrier, kept_in_pattern);
  put(donor, lead);
  for (unsigned p = 2; p < partitions; ++p) put(p, counts[p]);

  const unsigned key_bits = c.key64 && size > 8 ? 64 : 32;
  b.job = place_job(h, uint32_t(b.layout.own.size()), c.code, c.key64, c.hash, c.bits, key_bits);
  b.job.out_addr = b.job.in_addr;
  b.job.in_addr = b.job.out_addr + size / 2;
  b.hot = carrier;
  b.last_kept = start + carrier_at[kept_in_pattern - 1];
  b.first_dropped = start + carrier_at[kept_in_pattern];
  b.fed_empty = {empty, second_empty};
  if (empty == second_empty) b.fed_empty.pop_back();
  write_input(h, b.job, b.layout);
  return b;
}

const AlternateCase kAlternateCases[] = {
    {LHJ_TUPLE_8, false, false, 2, Cut::AfterGap},      {LHJ_TUPLE_8, true, false, 3, Cut::InsideGroup},
    {LHJ_TUPLE_16, false, true, 3, Cut::BetweenGroups}, {LHJ_TUPLE_16, true, false, 2, Cut::AfterGap},
    {LHJ_TUPLE_32, false, false, 3, Cut::AfterGap},     {LHJ_TUPLE_32, true, true, 2, Cut::BetweenGroups},
    {LHJ_TUPLE_64, false, false, 2, Cut::BetweenGroups}, {LHJ_TUPLE_64, true, false, 3, Cut::AfterGap},
};

std::string format_text(const lhj::Job& j) {
  return format("%u-byte tuples, %u-bit %s keys, %u bit%s", j.tuple_bytes(), j.key64 ? 64u : 32u,
                j.hash_mode ? "hash" : "radix", j.bits, j.bits == 1 ? "" : "s");
}

// Run a list of jobs, then a clean job
template <typename Case, typename Build>
void run_cases(Harness& h, const Case* cases, size_t count, const char* kind, Build build) {
  check_contiguous_build(h);
  Watch watch(h);
  const Fabric fabric = fabric_of(h);
  const RunOptions options = set_fabric(h, fabric);
  h.hbm.log_read_data = true;
  const uint64_t lead_bytes = h.plusarg("lead", kLeadBytes);

  std::vector<std::string> findings;
  lhj::Job last;
  bool completed = true;
  for (size_t n = 0; n < count && completed; ++n) {
    BoundJob b = build(cases[n], lead_bytes);
    b.label = format("%s %zu of %zu, %s, %s", kind, n + 1, count, b.label.c_str(), fabric_name(fabric));
    last = b.job;
    completed = keep_finding(findings, "", [&] { run_bound(h, watch, b, options, findings); });
  }
  h.hbm.log_read_data = false;

  // Run a clean job on separate ranges
  if (completed)
    keep_finding(findings, "clean job",
                 [&] { run_clean_after(h, watch, last, 500 + uint32_t(h.rng.below(500)), "clean job", options); });
  report(h, findings);
}

void test_bound_run(Harness& h) {
  run_cases(h, kRunCases, std::size(kRunCases), "run", [&](const RunCase& c, uint64_t lead_bytes) {
    BoundJob b = build_run(h, c, lead_bytes);
    b.label = format("%s, partition %u drops from byte %u of an input line, its range ends at byte %u of a line",
                     format_text(b.job).c_str(), c.hot, c.boundary, c.end);
    return b;
  });
}

void test_bound_alternate(Harness& h) {
  run_cases(h, kAlternateCases, std::size(kAlternateCases), "alternate", [&](const AlternateCase& c,
                                                                              uint64_t lead_bytes) {
    BoundJob b = build_alternate(h, c, lead_bytes);
    b.label = format("%s, input half a tuple past the output, %s", format_text(b.job).c_str(), cut_name(c.cut));
    return b;
  });
}

const RegisterTests registration{
    {"bound_run", "overlapping jobs in which one partition reads a run of tuples past its range, then a clean job",
     test_bound_run},
    {"bound_alternate",
     "overlapping jobs in which a partition's range runs out between groups of other and empty partitions",
     test_bound_alternate},
};

}  // namespace

}  // namespace tb
