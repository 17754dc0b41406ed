// Overlapping job ranges

#include <algorithm>
#include <map>
#include <vector>

#include "control_kit.h"
#include "job_builder.h"
#include "lhj_regs.h"
#include "overlap_kit.h"
#include "tests.h"

namespace tb {

namespace {

// Run a contiguous job whose output overlaps its input. The contents of the
// output and metadata are undefined, so only the record, the reads, the
// bounds of the writes and the partition ranges are checked.
std::string run_overlapped(Harness& h, Watch& watch, const lhj::Job& j, const std::string& label,
                           unsigned slowdown) {
  if (!lhj::ranges_overlap(j) || lhj::validate(j, kPartitionBitsMax) != lhj::kStatusOk)
    throw TestFailure(format("test setup: '%s' (%s) is not a valid job with overlapping ranges", label.c_str(),
                             describe(j).c_str()));
  const std::string name = format("job '%s' (%s)", label.c_str(), describe(j).c_str());
  const std::vector<uint32_t> starts = partition_starts(h, j);
  begin_job(h, j);
  StrayWrites stray;
  stray.origin = j.out_addr;
  stray.allowed = {{j.out_addr, j.out_addr + j.in_bytes()}, {j.meta_addr, j.meta_addr + j.meta_bytes()}};
  Follow follow(watch, stray, name);
  const uint64_t out_beats = j.in_bytes() / kBeatBytes + 2;
  const uint64_t limit =
      (4000 + 2ull * j.length + 8 * input_beats(j) + 4 * out_beats + (16ull << j.bits)) * slowdown + 400;
  std::string finding = run_to_record(h, watch, j, name, limit, stray);

  // Sum the bytes by range
  std::map<uint64_t, unsigned> times;
  uint64_t in_output = 0, in_meta = 0;
  for (const ByteWrite& w : h.hbm.byte_writes()) {
    ++times[w.addr];
    in_output += stray.allowed[0].contains(w.addr);
    in_meta += stray.allowed[1].contains(w.addr);
  }
  uint64_t repeated = 0;
  for (const auto& [addr, count] : times) repeated += count > 1;
  progress(format("  %zu bytes written in %zu bursts: %llu in the output range, %llu in the metadata range, "
                  "%llu outside, %llu written more than once",
                  h.hbm.byte_writes().size(), h.hbm.writes().size(), (unsigned long long)in_output,
                  (unsigned long long)in_meta, (unsigned long long)stray.bytes, (unsigned long long)repeated));

  JobCase c;
  c.job = j;
  c.label = label;
  check_read_sequence(h, c);
  const std::string ranges = check_partition_ranges(h, j, starts);
  if (!ranges.empty()) finding += (finding.empty() ? name + ": " : ", and ") + ranges;
  return finding;
}

// Where the output sits against the input
enum class Placement { SameLine, Below, Halfway };

const char* placement_name(Placement placement) {
  switch (placement) {
    case Placement::SameLine:
      return "output at the input's line";
    case Placement::Below:
      return "output lines below the input";
    default:
      return "output half way into the input";
  }
}

void place_output(Harness& h, lhj::Job& j, Placement placement) {
  const uint64_t line = j.in_addr & ~uint64_t(63);
  if (placement == Placement::SameLine) j.out_addr = line;
  if (placement == Placement::Below) j.out_addr = line - 64 * (1 + h.rng.below(4));
  if (placement == Placement::Halfway) j.out_addr = (j.in_addr + j.in_bytes() / 2) & ~uint64_t(63);
}

// Write 8-byte tuples with odd 32-bit keys in the first count and even keys after
void write_odd_then_even(Harness& h, const lhj::Job& j, uint32_t odd) {
  for (uint32_t i = 0; i < j.length; ++i) {
    const uint32_t key = uint32_t(h.rng.next());
    const uint64_t tuple = (uint64_t(h.rng.next()) << 32) | (i < odd ? key | 1u : key & ~1u);
    for (unsigned b = 0; b < 8; ++b) h.memory.write(j.in_addr + 8ull * i + b, uint8_t(tuple >> (8 * b)));
  }
}

Fabric fabric_of(bool busy) { return busy ? Fabric::Busy : Fabric::Fixed; }

// Once the first half has been written over the second, the scatter pass
// reads odd keys where the count pass found even ones
void test_overlap_in_place(Harness& h) {
  Watch watch(h);
  const bool busy = h.plusarg("busy", 0) != 0;
  const RunOptions options = set_fabric(h, fabric_of(busy));

  // With +top+1 the output range ends exactly at 2^48, so the lines past it
  // address a line that does not exist
  const bool top = h.plusarg("top", 0) != 0;
  lhj::Job j = make_job(h, 2000, LHJ_TUPLE_8, false, false, 1, 0);
  j.in_addr = (j.in_addr & ~uint64_t(63)) + kInputLead;
  if (top) j.in_addr = (uint64_t(1) << 48) - j.in_bytes();
  j.out_addr = j.in_addr;
  write_odd_then_even(h, j, 1000);

  std::vector<std::string> findings;
  std::string finding;
  const std::string label =
      format("in place%s, odd keys then even keys, %s", top ? " at the top of memory" : "", fabric_name(fabric_of(busy)));
  if (keep_finding(findings, "", [&] { finding = run_overlapped(h, watch, j, label, options.slowdown); })) {
    if (!finding.empty()) findings.push_back(finding);
    keep_finding(findings, "clean job after the in-place job",
                 [&] { run_clean_after(h, watch, j, 2000, "clean job after the in-place job", options); });
  }
  report(h, findings);
}

void test_overlap_random(Harness& h) {
  Watch watch(h);
  const unsigned jobs = unsigned(h.plusarg("jobs", 6));
  const Placement placements[] = {Placement::SameLine, Placement::Below, Placement::Halfway};
  std::vector<std::string> findings;
  for (unsigned n = 0; n < jobs; ++n) {
    const Placement placement = placements[n % 3];
    const bool busy = n % 2 == 1;
    const RunOptions options = set_fabric(h, fabric_of(busy));

    // Draw the format, with 1 bit and high bit counts first
    const unsigned code = unsigned(h.rng.below(4));
    const bool key64 = h.rng.below(2) != 0;
    const bool hash = h.rng.below(2) != 0;
    unsigned bits = 1 + unsigned(h.rng.below(kPartitionBitsMax));
    if (n == 0) bits = 1;
    if (n == 1) bits = kPartitionBitsMax;
    if (n == 2) bits = kPartitionBitsMax - 1 - unsigned(h.rng.below(2));
    const unsigned key_bits = hash || key64 ? 64 : 32;
    const unsigned shift = unsigned(h.rng.below(key_bits - bits + 1));
    const uint32_t length = 200 + uint32_t(h.rng.below(code == LHJ_TUPLE_64 ? 1000 : 2300));

    // Place the input off a line and the output against it
    lhj::Job j = make_job(h, length, code, key64, hash, bits, shift);
    j.in_addr += kInputLead;
    place_output(h, j, placement);
    fill(h, j);

    const std::string label =
        format("job %u of %u, %s, %s", n + 1, jobs, placement_name(placement), fabric_name(fabric_of(busy)));
    std::string finding;
    if (!keep_finding(findings, "", [&] { finding = run_overlapped(h, watch, j, label, options.slowdown); })) break;
    if (!finding.empty()) findings.push_back(finding);
    const std::string clean = format("clean job after job %u", n + 1);
    if (!keep_finding(findings, clean,
                      [&] { run_clean_after(h, watch, j, 300 + uint32_t(h.rng.below(700)), clean, options); }))
      break;
  }
  report(h, findings);
}

// Paged jobs whose first pages lie over their own input
struct PagedOverlap {
  unsigned code;
  bool key64;
  bool hash;
  unsigned bits;
  unsigned page_code;
  uint32_t length;
  bool busy;
  bool odd_then_even;
};

void test_overlap_paged(Harness& h) {
  Kit kit(h);
  if (!kit.paged) h.fail("BUILD_INFO shows the contiguous build, the test needs the paged build");
  Watch watch(h);

  const PagedOverlap cases[] = {
      {LHJ_TUPLE_8, false, false, 1, 0, 6000, false, true},
      {LHJ_TUPLE_16, true, true, 4, 1, 5000, true, false},
      {LHJ_TUPLE_64, true, false, 3, 0, 2000, false, false},
  };
  std::vector<std::string> findings;
  unsigned index = 0;
  for (const PagedOverlap& spec : cases) {
    ++index;
    const RunOptions options = set_fabric(h, fabric_of(spec.busy));

    // Place the input a few bytes past a page boundary
    lhj::Job j = make_job(h, spec.length, spec.code, spec.key64, spec.hash, spec.bits,
                          spec.hash ? unsigned(h.rng.below(64 - spec.bits + 1)) : 0);
    j.in_addr = (j.in_addr & ~uint64_t(4095)) + 65536 + h.rng.below(64);
    j.page_code = spec.page_code;
    j.out_addr = 0;
    if (spec.odd_then_even)
      write_odd_then_even(h, j, j.length / 2);
    else
      fill(h, j);

    // Push pages over the input first, then enough pages elsewhere for any split of the tuples
    JobCase c = kit.prepare(j, format("paged job %u, pages over the input, %s", index, fabric_name(fabric_of(spec.busy))));
    const uint64_t page_bytes = j.page_bytes();
    StrayWrites stray;
    stray.origin = j.in_addr & ~uint64_t(4095);
    stray.origin_name = "first input page";
    stray.allowed = {{j.meta_addr, j.meta_addr + j.directory_bytes()}};
    for (uint64_t addr = stray.origin; addr < j.in_addr + j.in_bytes(); addr += page_bytes) {
      kit.ring.push({addr, j.page_code});
      stray.allowed.push_back({addr, addr + page_bytes});
    }
    const size_t over_input = kit.ring.queued();
    const uint64_t spare = j.length / j.page_tuples() + j.partitions() + 1;
    for (uint64_t i = 0; i < spare; ++i) {
      const lhj::RingPage page = kit.ring.push_new(j.page_code);
      stray.allowed.push_back({page.addr, page.addr + page_bytes});
    }
    progress(format("%zu pages in the ring, %zu of them over the input", kit.ring.queued(), over_input));

    kit.begin({&c});
    const std::string name = format("job '%s' (%s)", c.label.c_str(), describe_paged(j).c_str());
    std::string finding;
    const bool completed = keep_finding(findings, "", [&] {
      Follow follow(watch, stray, name);
      finding = run_to_record(h, watch, j, name, kit.bound(j) * options.slowdown, stray);
    });
    if (!completed) break;
    if (!finding.empty()) findings.push_back(finding);

    // Check the bounds only, because the chains hold whatever the pass read
    const unsigned left = kit.ring.count();
    const uint64_t taken = kit.ring.queued() - left;
    progress(format("  job took %llu pages, the model %llu for the input as it was before the job",
                    (unsigned long long)taken, (unsigned long long)c.expected.pages_needed));
    c.error_injected = true;
    std::vector<JobCase> jobs{c};
    if (!keep_finding(findings, format("pages of paged job %u", index), [&] { kit.check(jobs, {taken}); })) break;

    // Discard the pages left over, which may be of another size than the clean job's
    while (kit.ring.queued() > 0) kit.ring.discard_head();
    const std::string clean = format("clean job after paged job %u", index);
    watch.job = clean;
    if (!keep_finding(findings, clean, [&] { kit.run_clean(clean); })) break;
  }
  report(h, findings);
}

const RegisterTests registration{
    {"overlap_in_place", "2000 tuples partitioned in place, odd keys then even keys, then a clean job",
     test_overlap_in_place},
    {"overlap_random", "random jobs with the output at, below or half way into the input, each then a clean job",
     test_overlap_random},
    {"overlap_paged", "paged jobs whose first pages lie over their input, each then a clean job", test_overlap_paged},
};

}  // namespace

}  // namespace tb
