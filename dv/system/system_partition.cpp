// System join, partitioner side

#include <algorithm>
#include <deque>

#include "job_builder.h"
#include "lhj_regs.h"
#include "paged_ring.h"
#include "system_files.h"
#include "tests.h"

namespace tb {

namespace {

using system_join::Bytes;

constexpr uint64_t kInputBase = 0x1000'0000'0000ull;
constexpr uint64_t kOutputBase = 0x2000'0000'0000ull;
constexpr uint64_t kMetaBase = 0x3000'0000'0000ull;
constexpr uint64_t kSideStride = 0x1000'0000ull;
constexpr uint64_t kLowPages = 0x8000'0000ull;
constexpr uint64_t kHighPages = 0x5123'0000'0000ull;
constexpr unsigned kPollCycles = 16;

// A free page from one of two regions, so that PAGE_PUSH_HI changes between pushes
lhj::RingPage next_page(Harness& h, uint64_t cursors[2], unsigned code) {
  uint64_t& cursor = cursors[h.rng.below(2)];
  const lhj::RingPage page{cursor + 4096 * h.rng.below(3), code};
  cursor = page.addr + (4096ull << code);
  return page;
}

// Free pages and the ring mirror, kept over both jobs because the block keeps PAGE_PUSH_HI
struct PageSupply {
  uint64_t cursors[2] = {kLowPages, kHighPages};
  RingMirror ring;
};

// Run one paged job, feeding pages as the ring has room, and check it with the model
std::vector<lhj::RingPage> run_paged_job(Harness& h, PageSupply& pages, const lhj::Job& j, const std::string& label) {
  const lhj::Expected expected = lhj::run_model(j, h.memory, kPartitionBitsMax, paged_options());
  if (expected.status != lhj::kStatusOk) h.fail(format("%s: the model rejects the job with 0x%02x", label.c_str(),
                                                       expected.status));
  std::deque<lhj::RingPage> supply;
  for (uint64_t i = 0; i < expected.pages_needed; ++i) supply.push_back(next_page(h, pages.cursors, j.page_code));

  // Submit with the ring filled as far as it goes, then keep it filled
  RingMirror& ring = pages.ring;
  ring.queued.clear();
  ring.offered.clear();
  auto feed = [&] {
    unsigned count = page_count(h);
    while (count < lhj::kPageRingDepth && !supply.empty()) {
      push_page(h, ring, supply.front());
      supply.pop_front();
      ++count;
    }
  };
  feed();
  arm_jobs(h, {j});
  start_paged(h, j, label);
  const uint64_t bound = 20000 + 4ull * j.length + 8 * j.in_bytes() / kBeatBytes + 400 * expected.pages_needed;
  h.set_deadline(h.cycle() + bound, format("job '%s'", label.c_str()));
  while (h.completions_waiting() == 0) {
    feed();
    h.step(kPollCycles);
  }
  h.clear_deadline();
  const Completion record = h.pop_completion();
  progress(format("[%llu] done '%s': status 0x%02x count %u", (unsigned long long)h.cycle(), label.c_str(),
                  record.status, record.count));
  if (record.tag != j.tag || record.status != lhj::kStatusOk || record.count != j.length)
    h.fail(format("%s: completion tag %u status 0x%02x count %u, expected tag %u status 0 count %u", label.c_str(),
                  record.tag, record.status, record.count, j.tag, j.length));
  if (!supply.empty() || page_count(h) != 0)
    h.fail(format("%s: %u pages left in the ring and %zu not pushed, the model needs %llu", label.c_str(),
                  page_count(h), supply.size(), (unsigned long long)expected.pages_needed));

  // Check the chains and the directory against the model
  std::vector<uint64_t> written;
  for (const ByteWrite& w : h.hbm.byte_writes()) written.push_back(w.addr);
  const lhj::PagedCheck check = lhj::check_paged(j, expected, h.memory, ring.offered, written);
  if (!check.ok()) {
    for (size_t i = 0; i < check.findings.size() && i < 8; ++i)
      progress(format("  page error at %s: %s", hex(check.findings[i].addr).c_str(), check.findings[i].text.c_str()));
    h.fail(format("%s: %zu page errors, first at %s: %s", label.c_str(), check.findings.size(),
                  hex(check.findings[0].addr).c_str(), check.findings[0].text.c_str()));
  }
  progress(format("  checked '%s': %zu pages", label.c_str(), check.used.size()));
  return check.used;
}

Bytes read_bytes(Harness& h, uint64_t addr, uint64_t size) {
  Bytes bytes(size);
  h.memory.read_block(addr, bytes.data(), bytes.size());
  return bytes;
}

void append_region(Harness& h, Bytes& runs, uint64_t addr, uint64_t size) {
  const Bytes bytes = read_bytes(h, addr, size);
  lhj_dump::append_run(runs, addr, bytes.data(), bytes.size());
}

// Partition both tables of the system join and write what the engine needs
void test_system_partition(Harness& h) {
  const std::string folder = system_join::folder();
  const system_join::Settings tables = system_join::read_settings(folder + "/tables.txt");
  const bool paged = h.read_reg(LHJ_REG_BUILD_INFO) & LHJ_BUILD_INFO_PAGED;
  progress(format("system join partitioning in the %s build, folder %s", paged ? "paged" : "contiguous",
                  folder.c_str()));

  PageSupply pages;
  const char* sides[2] = {"build", "probe"};
  for (unsigned side = 0; side < 2; ++side) {
    const std::string name = sides[side];
    const Bytes input = system_join::read_file(folder + "/" + name + ".bin");

    // Describe the job
    lhj::Job j;
    j.tuple_code = unsigned(system_join::setting(tables, name + "_code"));
    j.key64 = system_join::setting(tables, "key64");
    j.hash_mode = system_join::setting(tables, "hash_mode");
    j.bits = unsigned(system_join::setting(tables, "bits"));
    j.shift = unsigned(system_join::setting(tables, "shift"));
    j.hash_const = system_join::setting(tables, "hash_const");
    j.page_code = unsigned(system_join::setting(tables, "page_code"));
    if (input.size() % j.tuple_bytes()) h.fail(name + ".bin is not a whole number of tuples");
    j.length = uint32_t(input.size() / j.tuple_bytes());
    j.in_addr = kInputBase + side * kSideStride + h.rng.below(64);
    j.out_addr = paged ? 0 : kOutputBase + side * kSideStride + 64 * h.rng.below(64);
    j.meta_addr = kMetaBase + side * kSideStride + 64 * h.rng.below(64);
    j.tag = uint16_t(1 + side);
    h.memory.write_block(j.in_addr, input.data(), input.size());
    const std::string label = format("%s table, %u tuples of %u bytes", name.c_str(), j.length, j.tuple_bytes());

    // Run it and keep the partitioned side
    Bytes runs;
    if (paged) {
      for (const lhj::RingPage& page : run_paged_job(h, pages, j, label))
        append_region(h, runs, page.addr, 4096ull << page.size_code);
      append_region(h, runs, j.meta_addr, j.directory_bytes());
    } else {
      run_checked(h, j, label);
      append_region(h, runs, j.out_addr, j.in_bytes());
      append_region(h, runs, j.meta_addr, j.meta_bytes());
    }
    system_join::write_file(folder + "/" + name + "_image.bin", runs);
    system_join::write_settings(folder + "/" + name + "_layout.txt",
                                {{"paged", paged}, {"out_addr", j.out_addr}, {"meta_addr", j.meta_addr},
                                 {"bits", j.bits}, {"tuple_code", j.tuple_code}, {"length", j.length}});
    progress(format("[%llu] %s side written, %zu image bytes", (unsigned long long)h.cycle(), name.c_str(),
                    runs.size()));
  }
}

const RegisterTests registration{
    {"system_partition", "partition the two tables of the system join (LHJ_SYSTEM_DIR)", test_system_partition},
};

}  // namespace

}  // namespace tb
