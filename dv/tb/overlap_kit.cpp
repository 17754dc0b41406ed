// Overlapping-range test kit

#include "overlap_kit.h"

#include <algorithm>
#include <array>
#include <map>

#include "control_kit.h"
#include "job_builder.h"
#include "lhj_regs.h"
#include "verilated.h"

namespace tb {

namespace {

bool allowed(const StrayWrites& stray, uint64_t addr) {
  for (const AddressRange& range : stray.allowed)
    if (range.contains(addr)) return true;
  return false;
}

long long offset(const StrayWrites& stray, uint64_t addr) { return (long long)(addr - stray.origin); }

std::string first_stray_text(const Harness& h, const StrayWrites& stray) {
  const WriteRecord& r = h.hbm.writes()[stray.first_burst];
  return format("first write outside the ranges is burst AWADDR %s AWLEN %u AWID %u with %u stray bytes from %s "
                "(%s %+lld), AW at cycle %llu, last W at cycle %llu",
                hex(r.addr).c_str(), r.len, r.id, stray.first_burst_bytes, hex(stray.first_addr).c_str(),
                stray.origin_name, offset(stray, stray.first_addr), (unsigned long long)r.aw_cycle,
                (unsigned long long)r.last_w_cycle);
}

}  // namespace

const char* fabric_name(Fabric fabric) {
  switch (fabric) {
    case Fabric::Fixed:
      return "fixed fabric";
    case Fabric::WritePressure:
      return "AW and W throttled, 200 to 400 cycles of latency";
    default:
      return "random fabric with backpressure";
  }
}

RunOptions set_fabric(Harness& h, Fabric fabric) {
  if (fabric == Fabric::Busy) return busy_fabric(h);
  if (fabric == Fabric::Fixed) {
    fixed_fabric(h);
    return RunOptions{};
  }

  // Throttle AW and W and answer late
  h.hbm.config = HbmConfig{};
  h.hbm.config.backpressure = true;
  h.hbm.config.gaps = true;
  h.hbm.config.channels = kChannelAw | kChannelW | kChannelB;
  h.hbm.config.ready_probability = 0.25;
  h.hbm.config.min_latency = 200;
  h.hbm.config.max_latency = 400;
  RunOptions options;
  options.slowdown = 8;
  return options;
}

std::string stray_text(const Harness& h, const StrayWrites& stray) {
  return format("%llu bytes written outside the ranges, from %s to %s (%s %+lld to %+lld), %s",
                (unsigned long long)stray.bytes, hex(stray.lowest).c_str(), hex(stray.highest).c_str(),
                stray.origin_name, offset(stray, stray.lowest), offset(stray, stray.highest),
                first_stray_text(h, stray).c_str());
}

void scan(Harness& h, StrayWrites& stray) {
  const auto& bytes = h.hbm.byte_writes();
  for (; stray.scanned < bytes.size(); ++stray.scanned) {
    const ByteWrite& w = bytes[stray.scanned];
    if (allowed(stray, w.addr)) continue;
    ++stray.bytes;
    stray.lowest = std::min(stray.lowest, w.addr);
    stray.highest = std::max(stray.highest, w.addr);
    if (stray.found) continue;

    // Count the stray bytes of the first burst, which are logged together
    stray.found = true;
    stray.first_burst = w.burst;
    stray.first_addr = w.addr;
    for (size_t k = stray.scanned; k < bytes.size() && bytes[k].burst == w.burst; ++k)
      stray.first_burst_bytes += !allowed(stray, bytes[k].addr);
    progress(format("[%llu] %s", (unsigned long long)h.cycle(), first_stray_text(h, stray).c_str()));
  }
}

Watch::Watch(Harness& h) : h_(h) {
  Verilated::threadContextp()->fatalOnError(false);
  h_.monitor = [this](const PortSample&, uint64_t cycle) { check(cycle); };
}

Watch::~Watch() {
  h_.monitor = nullptr;
  Verilated::threadContextp()->fatalOnError(true);
}

void Watch::check(uint64_t cycle) {
  if (stray) scan(h_, *stray);
  if (Verilated::threadContextp()->gotError())
    throw TestFailure(format("%s: RTL assertion failed by cycle %llu (see the %%Error line above)", job.c_str(),
                             (unsigned long long)cycle));
}

void begin_job(Harness& h, const lhj::Job& j) {
  h.hbm.clear_logs();
  h.checker.read_windows.assign(1, {j.in_addr, j.in_addr + j.in_bytes()});
  h.checker.request_valid_cycles = 0;
  h.checker.error_seen = false;
}

std::string run_to_record(Harness& h, Watch& watch, const lhj::Job& j, const std::string& name, uint64_t limit,
                          StrayWrites& stray) {
  // Submit and wait, keeping the first stray write in a failure
  h.set_deadline(h.cycle() + limit, name);
  try {
    h.submit(j);
    progress(format("[%llu] submit %s", (unsigned long long)h.cycle(), name.c_str()));
    unsigned waiting = 0;
    while ((waiting = h.completions_waiting()) == 0) h.step(16);
    if (waiting > 1) h.fail(format("CPL_COUNT %u with one job submitted", waiting));
  } catch (const TestFailure& failure) {
    h.clear_deadline();
    if (!stray.found) throw;
    throw TestFailure(format("%s, after %s", failure.what(), stray_text(h, stray).c_str()));
  }
  h.clear_deadline();

  if (h.hbm.reads_outstanding() || h.hbm.writes_outstanding() || h.checker.aw_without_data() ||
      h.checker.w_without_address())
    h.fail(format("%s: completion posted with %zu reads and %zu writes outstanding", name.c_str(),
                  h.hbm.reads_outstanding(), h.hbm.writes_outstanding()));
  const Completion record = h.pop_completion();
  watch.check(h.cycle());
  progress(format("[%llu] done: status 0x%02x (%s) count %u", (unsigned long long)h.cycle(), record.status,
                  status_name(record.status), record.count));

  std::string finding;
  if (record.tag != j.tag || record.status != LHJ_STATUS_OK || record.count != j.length)
    finding = format("completion tag %u status 0x%02x (%s) count %u, expected tag %u status OK count %u", record.tag,
                     record.status, status_name(record.status), record.count, j.tag, j.length);
  if (stray.found) finding += (finding.empty() ? "" : ", and ") + stray_text(h, stray);
  return finding.empty() ? finding : name + ": " + finding;
}

std::vector<uint32_t> partition_starts(const Harness& h, const lhj::Job& j) {
  std::vector<uint32_t> starts(j.partitions() + 1, 0);
  std::vector<uint8_t> key(8);
  for (uint32_t i = 0; i < j.length; ++i) {
    h.memory.read_block(j.in_addr + uint64_t(i) * j.tuple_bytes(), key.data(), j.key_bytes());
    ++starts[partition_of(j, key.data()) + 1];
  }
  for (unsigned p = 0; p < j.partitions(); ++p) starts[p + 1] += starts[p];
  return starts;
}

std::string check_partition_ranges(const Harness& h, const lhj::Job& j, const std::vector<uint32_t>& starts) {
  struct Tuple {
    std::array<uint8_t, 8> key{};
    unsigned key_bytes = 0;
  };
  std::map<std::pair<uint32_t, uint32_t>, Tuple> written;
  const uint64_t out_end = j.out_addr + j.in_bytes();
  for (const ByteWrite& w : h.hbm.byte_writes()) {
    if (w.addr < j.out_addr || w.addr >= out_end) continue;
    const uint32_t index = uint32_t((w.addr - j.out_addr) / j.tuple_bytes());
    const unsigned byte = unsigned((w.addr - j.out_addr) % j.tuple_bytes());
    Tuple& tuple = written[{w.burst, index}];
    if (byte < j.key_bytes()) tuple.key[byte] = w.value, ++tuple.key_bytes;
  }

  uint64_t misplaced = 0, unplaced = 0;
  uint64_t first_cycle = UINT64_MAX;
  std::string first;
  for (const auto& [where, tuple] : written) {
    if (tuple.key_bytes != j.key_bytes()) {
      ++unplaced;
      continue;
    }
    const unsigned p = partition_of(j, tuple.key.data());
    const uint32_t index = where.second;
    if (index >= starts[p] && index < starts[p + 1]) continue;
    ++misplaced;
    const WriteRecord& r = h.hbm.writes()[where.first];
    if (r.aw_cycle >= first_cycle) continue;
    first_cycle = r.aw_cycle;
    const std::string range = starts[p + 1] == starts[p]
                                  ? std::string("no tuples")
                                  : format("tuples %u to %u", starts[p], starts[p + 1] - 1);
    first = format("burst AWADDR %s AWID %u (AW at cycle %llu) writes a tuple of partition %u at output tuple %u, "
                   "and the count pass gave partition %u %s",
                   hex(r.addr).c_str(), r.id, (unsigned long long)r.aw_cycle, p, index, p, range.c_str());
  }
  progress(format("  %zu tuple writes: %llu outside their partition's range, %llu without their key in the burst",
                  written.size(), (unsigned long long)misplaced, (unsigned long long)unplaced));
  if (!misplaced) return "";
  return format("%llu tuples written outside their partition's range, the first by %s", (unsigned long long)misplaced,
                first.c_str());
}

void run_clean_after(Harness& h, Watch& watch, const lhj::Job& previous, uint32_t length, const std::string& label,
                     const RunOptions& options) {
  lhj::Job j = make_job(h, length, previous.tuple_code, previous.key64, previous.hash_mode, previous.bits,
                        previous.shift);
  j.hash_const = previous.hash_const;
  fill(h, j);
  watch.job = format("job '%s' (%s)", label.c_str(), describe(j).c_str());
  run_checked(h, j, label, options);
}

bool keep_finding(std::vector<std::string>& findings, const std::string& what, const std::function<void()>& run) {
  try {
    run();
  } catch (const TestFailure& failure) {
    findings.push_back(what.empty() ? failure.what() : what + ": " + failure.what());
    return false;
  }
  return true;
}

void report(Harness& h, const std::vector<std::string>& findings) {
  if (findings.empty()) return;
  for (size_t i = 0; i < findings.size(); ++i) progress(format("  finding %zu: %s", i + 1, findings[i].c_str()));
  throw TestFailure(format("%s (%zu finding%s in all, seed %llu)", findings[0].c_str(), findings.size(),
                           findings.size() == 1 ? "" : "s", (unsigned long long)h.seed));
}

}  // namespace tb
