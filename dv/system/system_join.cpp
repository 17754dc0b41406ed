// System join, engine side

#include <algorithm>

#include "bp_bench.h"
#include "system_files.h"
#include "tests.h"

namespace bp {

namespace {

using system_join::Bytes;
using system_join::setting;
using tb::format;
using tb::Harness;
using tb::hex;
using tb::progress;

constexpr uint64_t kResultBase = 0x6000'0000'0000ull;
constexpr uint64_t kPageHeaderBytes = 64;
constexpr uint8_t kLastPage = 0x01;

struct Partitioned {
  system_join::Settings layout;
  unsigned size = 0;
};

uint64_t read_le(Harness& h, uint64_t addr, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) value |= uint64_t(h.memory.read(addr + i)) << (8 * i);
  return value;
}

// Load one partitioned table into memory as the partitioner left it
Partitioned load_side(Harness& h, const std::string& folder, const std::string& name) {
  Partitioned side;
  side.layout = system_join::read_settings(folder + "/" + name + "_layout.txt");
  side.size = 8u << setting(side.layout, "tuple_code");
  for (const auto& [addr, bytes] : system_join::read_runs(system_join::read_file(folder + "/" + name + "_image.bin")))
    h.memory.write_block(addr, bytes.data(), bytes.size());
  return side;
}

// Partition p of a table, as a dense array from the counts and end offsets or
// as the chain that the directory names
Side partition_side(Harness& h, const Partitioned& table, unsigned p) {
  Side side;
  const uint64_t meta = setting(table.layout, "meta_addr");
  const unsigned bits = unsigned(setting(table.layout, "bits"));
  side.chain = setting(table.layout, "paged");
  if (!side.chain) {
    const uint64_t stride = std::max<uint64_t>(64, 4ull << bits);
    const uint64_t count = read_le(h, meta + 4 * p, 4);
    const uint64_t end = read_le(h, meta + stride + 4 * p, 4);
    if (count > end) h.fail(format("partition %u: count %llu above its end offset %llu", p, (unsigned long long)count,
                                   (unsigned long long)end));
    side.addr = setting(table.layout, "out_addr") + (end - count) * table.size;
    side.tuples.assign(count, Bytes(table.size));
    for (uint64_t i = 0; i < count; ++i) h.memory.read_block(side.addr + i * table.size, side.tuples[i].data(), table.size);
    return side;
  }

  // Walk the chain from its directory entry
  const uint64_t entry = meta + 16 * uint64_t(p);
  side.addr = read_le(h, entry, 8);
  const uint64_t count = read_le(h, entry + 8, 4);
  const uint64_t pages = read_le(h, entry + 12, 4);
  uint64_t page = side.addr;
  while (side.tuples.size() < count) {
    const uint64_t next = read_le(h, page, 8);
    const uint32_t tuples = uint32_t(read_le(h, page + 8, 4));
    const uint8_t flags = uint8_t(read_le(h, page + 14, 1));
    const unsigned code = unsigned(read_le(h, page + 15, 1));
    if (tuples == 0 || side.pages.size() >= pages)
      h.fail(format("partition %u: chain at page %s does not hold the %llu tuples of the directory", p,
                    hex(page).c_str(), (unsigned long long)count));
    side.pages.push_back({page, code, tuples, uint32_t(side.tuples.size())});
    for (uint32_t i = 0; i < tuples && side.tuples.size() < count; ++i) {
      side.tuples.emplace_back(table.size);
      h.memory.read_block(page + kPageHeaderBytes + uint64_t(i) * table.size, side.tuples.back().data(), table.size);
    }
    if (flags & kLastPage) break;
    page = next;
  }
  if (side.tuples.size() != count || side.pages.size() != pages)
    h.fail(format("partition %u: chain holds %zu tuples in %zu pages, directory %llu in %llu", p, side.tuples.size(),
                  side.pages.size(), (unsigned long long)count, (unsigned long long)pages));
  return side;
}

// Join every partition pair of the two tables and write the records of all of them
void test_system_join(Harness& h) {
  const std::string folder = system_join::folder();
  const system_join::Settings tables = system_join::read_settings(folder + "/tables.txt");
  const Partitioned build = load_side(h, folder, "build");
  const Partitioned probe = load_side(h, folder, "probe");
  const unsigned bits = unsigned(setting(build.layout, "bits"));
  if (setting(probe.layout, "bits") != bits) h.fail("the two tables have different partition bits");
  start_engine(h);

  Arena arena(h.rng, kResultBase);
  Bytes records;
  std::string summary;
  uint64_t total = 0, rounds = 0;
  for (unsigned p = 0; p < (1u << bits); ++p) {
    Plan plan;
    plan.build = partition_side(h, build, p);
    plan.probe = partition_side(h, probe, p);
    lhj_bp::Job& job = plan.job;
    set_sources(plan);
    job.build_code = unsigned(setting(build.layout, "tuple_code"));
    job.probe_code = unsigned(setting(probe.layout, "tuple_code"));
    job.key64 = setting(tables, "key64");
    job.hash_mode = setting(tables, "bucket_hash_mode");
    job.bits = unsigned(setting(tables, "bucket_bits"));
    job.shift = unsigned(setting(tables, "bucket_shift"));
    job.hash_const = setting(tables, "bucket_hash_const");
    job.tag = uint16_t(p);
    job.irq = true;

    // Give the pair room for every record and the overflow area of its rounds
    progress(format("[%llu] partition %u", (unsigned long long)h.cycle(), p));
    plan.output = Output::Ample;
    place_areas(h, plan, arena);

    // Run the pair against the model and keep its records
    const RunResult result = run_plan(h, plan);
    const uint64_t size = result.completion.count * job.record_bytes();
    const size_t at = records.size();
    records.resize(at + size);
    h.memory.read_block(job.out_addr, records.data() + at, size);
    total += result.completion.count;
    rounds += result.completion.rounds;
    summary += format("partition %u build %u probe %u rounds %u count %llu\n", p, job.build_count, job.probe_count,
                      result.completion.rounds, (unsigned long long)result.completion.count);
  }
  system_join::write_file(folder + "/records.bin", records);
  system_join::write_file(folder + "/pairs.txt", lhj_dump::text_bytes(summary));
  progress(format("[%llu] %u partition pairs joined, %llu records, %llu rounds", (unsigned long long)h.cycle(),
                  1u << bits, (unsigned long long)total, (unsigned long long)rounds));
}

const tb::RegisterTests registration{
    {"system_join", "join every partition pair of the system join (LHJ_SYSTEM_DIR)", test_system_join},
};

}  // namespace

}  // namespace bp
