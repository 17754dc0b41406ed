// Expected behaviour of the control unit

#include "ctrl_model.h"

#include <algorithm>

#include "lhj_bp_regs.h"

namespace bp_ctrl_tb {

namespace {

constexpr uint64_t kAddressLimit = 1ull << 48;
constexpr uint64_t kMask48 = kAddressLimit - 1;

bool ends_above_limit(uint64_t base, uint64_t bytes) { return (base & kMask48) + bytes > kAddressLimit; }

uint64_t roundup_line(uint64_t bytes) { return (bytes + 63) / 64 * 64; }

}  // namespace

unsigned expected_validation(const Descriptor& d) {
  unsigned bits = d.bits & 0xF;
  if (bits == 0 || bits > 15) return LHJ_BP_STATUS_BAD_BITS;
  if (d.build_size > 3 || d.probe_size > 3) return LHJ_BP_STATUS_BAD_TUPLE;
  if ((d.build_chain && (d.build_addr & 0xFFF)) || (d.probe_chain && (d.probe_addr & 0xFFF)))
    return LHJ_BP_STATUS_BAD_PAGE;
  if (d.out_addr & 63) return LHJ_BP_STATUS_BAD_OUT_ADDR;
  if (d.ovf_addr & 63) return LHJ_BP_STATUS_BAD_OVF_ADDR;
  if (d.hash_mode && !(d.hash_const & 1)) return LHJ_BP_STATUS_BAD_HASH;

  uint64_t build_bytes = uint64_t(d.build_count) * LHJ_BP_TUPLE_BYTES(d.build_size);
  uint64_t probe_bytes = uint64_t(d.probe_count) * LHJ_BP_TUPLE_BYTES(d.probe_size);
  if ((!d.build_chain && ends_above_limit(d.build_addr, build_bytes)) ||
      (!d.probe_chain && ends_above_limit(d.probe_addr, probe_bytes)) ||
      ends_above_limit(d.out_addr, d.capacity & kMask48) || ends_above_limit(d.ovf_addr, d.ovf_length & kMask48))
    return LHJ_BP_STATUS_BAD_RANGE;

  uint64_t node_capacity = LHJ_BP_NODE_CAPACITY(d.build_size);
  if (d.build_count > node_capacity && (d.ovf_length & kMask48) < 2 * roundup_line(probe_bytes))
    return LHJ_BP_STATUS_BAD_OVERFLOW;
  return LHJ_BP_STATUS_OK;
}

ExpectedJob expected_job(const Descriptor& d, const Script& script, unsigned& table_number) {
  ExpectedJob job;
  job.status = expected_validation(d);
  job.phases = {kFetch, kValidate};
  if (job.status != LHJ_BP_STATUS_OK || d.build_count == 0 || d.probe_count == 0) {
    job.phases.insert(job.phases.end(), {kPost, kIdle});
    return job;
  }

  uint64_t node_capacity = LHJ_BP_NODE_CAPACITY(d.build_size);
  uint64_t region = roundup_line(uint64_t(d.probe_count) * LHJ_BP_TUPLE_BYTES(d.probe_size));
  uint64_t ovf = d.ovf_addr & kMask48;
  uint64_t n = d.build_count;

  for (uint32_t round = 0;; ++round) {
    if (table_number == kTableNumbers) {
      ++job.sweeps;
      table_number = 0;
      job.phases.push_back(kSweep);
    }
    ++table_number;
    job.phases.insert(job.phases.end(), {kBuild, kProbe, kSettle});

    ReadCommand build;
    build.addr = d.build_chain ? (d.build_addr & kMask48) : (d.build_addr & kMask48) + uint64_t(round) * 262144;
    build.tuples = uint32_t(n - round * node_capacity);
    build.size = d.build_size;
    build.chain = d.build_chain;
    build.resume = d.build_chain && round > 0;
    build.build = true;
    job.builds.push_back(build);

    RoundSettings settings;
    settings.round = round;
    settings.table_number = table_number;
    settings.defer_addr = ovf + (round & 1) * region;
    settings.last_round = n <= (round + 1) * node_capacity;
    job.build_rounds.push_back(settings);

    ReadCommand probe;
    probe.size = d.probe_size;
    if (round == 0) {
      probe.addr = d.probe_addr & kMask48;
      probe.tuples = d.probe_count;
      probe.chain = d.probe_chain;
    } else {
      probe.addr = ovf + ((round - 1) & 1) * region;
      probe.tuples = script.deferred[round - 1];
    }
    job.probes.push_back(probe);

    job.count += round < script.results.size() ? script.results[round] : 0;
    ++job.rounds;
    uint32_t deferred = round < script.deferred.size() ? script.deferred[round] : 0;
    if (!(n > (round + 1) * node_capacity && deferred != 0)) break;
  }

  job.phases.insert(job.phases.end(), {kFinish, kPost, kIdle});
  uint64_t record_bytes = 2 * std::max(LHJ_BP_TUPLE_BYTES(d.build_size), LHJ_BP_TUPLE_BYTES(d.probe_size));
  uint64_t records_fit = (d.capacity & kMask48) / record_bytes;
  job.status = job.count > records_fit ? LHJ_BP_STATUS_OUTPUT_FULL : LHJ_BP_STATUS_OK;
  return job;
}

}  // namespace bp_ctrl_tb
