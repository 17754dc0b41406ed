// Engine control unit tests

#include "ctrl_tests.h"

#include <algorithm>
#include <cstdio>
#include <string>

#include "ctrl_model.h"
#include "lhj_bp_regs.h"

namespace bp_ctrl_tb {

namespace {

void check(bool condition, const std::string& what) {
  if (!condition) throw TestFailure(what);
}

void check_equal(uint64_t actual, uint64_t expected, const std::string& what) {
  if (actual != expected)
    throw TestFailure(what + ": got " + std::to_string(actual) + ", expected " + std::to_string(expected));
}

// Table number of the last round, followed across jobs as the model sees it
struct Tables {
  unsigned number = 0;
};

// Wait for the reset sweep and enable the engine
void start_engine(CtrlBench& bench) {
  check(bench.wait_phase(kIdle), "reset sweep did not end");
  bench.enable(true);
}

// A descriptor that passes validation, with fields drawn from the seed
Descriptor legal_descriptor(Random& random, uint16_t tag) {
  Descriptor d;
  d.build_size = unsigned(random.below(4));
  d.probe_size = unsigned(random.below(4));
  d.build_addr = random.range(1, 1ull << 40) & ~7ull;
  d.probe_addr = random.range(1, 1ull << 40) & ~7ull;
  d.build_count = uint32_t(random.range(1, LHJ_BP_NODE_CAPACITY(d.build_size)));
  d.probe_count = uint32_t(random.range(1, 5000));
  d.bits = unsigned(random.range(1, 15));
  d.shift = unsigned(random.below(64));
  d.hash_mode = random.chance(0.5);
  d.key_64 = random.chance(0.5);
  d.irq = random.chance(0.3);
  d.hash_const = random.next() | 1;
  d.out_addr = random.range(0, 1ull << 44) & ~63ull;
  d.capacity = random.range(0, 1ull << 30);
  d.ovf_addr = random.range(0, 1ull << 44) & ~63ull;
  d.ovf_length = random.range(0, 1ull << 30);
  d.tag = tag;
  return d;
}

// Events of kind and phase logged from a given index on
std::vector<Event> starts_since(const CtrlBench& bench, size_t from, unsigned phase) {
  std::vector<Event> found;
  for (size_t index = from; index < bench.events.size(); ++index) {
    const Event& event = bench.events[index];
    if (event.kind == kPhaseEnter && event.phase == phase && event.start) found.push_back(event);
  }
  return found;
}

unsigned count_since(const CtrlBench& bench, size_t from, EventKind kind) {
  unsigned count = 0;
  for (size_t index = from; index < bench.events.size(); ++index)
    if (bench.events[index].kind == kind) ++count;
  return count;
}

void check_completion(const Completion& record, uint16_t tag, unsigned status, uint32_t rounds, uint64_t count) {
  std::string expected = Completion{tag, status, rounds, count}.text();
  check(record.tag == tag && record.status == status && record.rounds == rounds && record.count == count,
        "completion " + record.text() + ", expected " + expected);
}

// Run one job to its completion and compare it with the model
Completion run_job(CtrlBench& bench, const Descriptor& descriptor, Tables& tables) {
  size_t from = bench.events.size();
  unsigned before = bench.cpl_count();
  bench.submit(descriptor);
  bench.wait_cpl_count(before + 1);
  ExpectedJob expected = expected_job(descriptor, bench.script, tables.number);

  std::vector<Event> builds = starts_since(bench, from, kBuild);
  std::vector<Event> probes = starts_since(bench, from, kProbe);
  check_equal(builds.size(), expected.builds.size(), "build phases of job " + std::to_string(descriptor.tag));
  check_equal(probes.size(), expected.probes.size(), "probe phases of job " + std::to_string(descriptor.tag));
  for (size_t round = 0; round < builds.size(); ++round) {
    check(builds[round].read == expected.builds[round],
          "round " + std::to_string(round) + " build read " + builds[round].read.text() + ", expected " +
              expected.builds[round].text());
    check(builds[round].round == expected.build_rounds[round],
          "round " + std::to_string(round) + " settings " + builds[round].round.text() + ", expected " +
              expected.build_rounds[round].text());
    check(probes[round].read == expected.probes[round],
          "round " + std::to_string(round) + " probe read " + probes[round].read.text() + ", expected " +
              expected.probes[round].text());
    check(probes[round].round == expected.build_rounds[round], "round settings changed within round " +
                                                                   std::to_string(round));
    std::string differences = builds[round].job->differences(descriptor);
    check(differences.empty(), "job_o in round " + std::to_string(round) + ":" + differences);
  }
  check_equal(count_since(bench, from, kSweepStart), expected.sweeps, "table sweeps in the job");

  // Phases in order, each entered with its start pulse
  std::vector<unsigned> phases;
  for (size_t index = from; index < bench.events.size(); ++index) {
    const Event& event = bench.events[index];
    if (event.kind != kPhaseEnter) continue;
    check(event.start, std::string("phase ") + phase_name(event.phase) + " entered without its start pulse");
    phases.push_back(event.phase);
  }
  std::string seen, wanted;
  for (unsigned phase : phases) seen += std::string(phase_name(phase)) + " ";
  for (unsigned phase : expected.phases) wanted += std::string(phase_name(phase)) + " ";
  check(seen == wanted, "phases " + seen + "expected " + wanted);
  check_equal(count_since(bench, from, kAbortRise), 0, "aborts in the job");

  // Closes: one deferred close per round, then one result close
  unsigned deferred_closes = 0, result_closes = 0;
  for (size_t index = from; index < bench.events.size(); ++index) {
    const Event& event = bench.events[index];
    if (event.kind != kClose) continue;
    if (event.stream == 1) {
      check(event.phase == kSettle && result_closes == 0, "deferred stream closed outside its round");
      ++deferred_closes;
    } else {
      check(event.phase == kFinish, "result stream closed outside the finish");
      ++result_closes;
    }
  }
  check_equal(deferred_closes, expected.rounds, "deferred stream closes");
  check_equal(result_closes, expected.rounds ? 1 : 0, "result stream closes");

  Completion record = bench.pop_completion();
  check_completion(record, descriptor.tag, expected.status, expected.rounds, expected.count);
  std::printf("job %u: %s, %u rounds\n", descriptor.tag, record.text().c_str(), expected.rounds);
  return record;
}

// Cycle of the first event of a phase from an index on
uint64_t first_phase_cycle(const CtrlBench& bench, size_t from, unsigned phase) {
  for (size_t index = from; index < bench.events.size(); ++index)
    if (bench.events[index].kind == kPhaseEnter && bench.events[index].phase == phase)
      return bench.events[index].cycle;
  throw TestFailure(std::string("no ") + phase_name(phase) + " phase seen");
}

// Submit a job and return the cycles of the submit handshake, the take and the post
// The post is found from the close of the result stream, because a table sweep
// before a round moves it by the sweep's length.
struct JobTiming {
  uint64_t submit = 0;
  uint64_t take = 0;
  uint64_t post = 0;
  uint64_t close_to_post = 0;
};

// Tick until the result stream of the running job is closed, and return that cycle
uint64_t wait_result_close(CtrlBench& bench, size_t from) {
  for (unsigned step = 0; step < 100000; ++step) {
    for (size_t index = from; index < bench.events.size(); ++index)
      if (bench.events[index].kind == kClose && bench.events[index].stream == 0) return bench.events[index].cycle;
    bench.tick();
  }
  throw TestFailure("result stream never closed");
}

JobTiming time_job(CtrlBench& bench, const Descriptor& descriptor) {
  size_t from = bench.events.size();
  JobTiming timing;
  timing.submit = bench.submit(descriptor);
  check(bench.wait_phase(kPost), "job did not post");
  bench.tick();
  timing.take = first_phase_cycle(bench, from, kFetch) - 1;
  timing.post = first_phase_cycle(bench, from, kPost);
  for (size_t index = from; index < bench.events.size(); ++index)
    if (bench.events[index].kind == kClose && bench.events[index].stream == 0)
      timing.close_to_post = timing.post - bench.events[index].cycle;
  bench.wait_phase(kIdle);
  return timing;
}

// Post of a job whose ABORT handshake falls in a cycle relative to its reference timing
Completion abort_at(CtrlBench& bench, const Descriptor& descriptor, const JobTiming& reference, int64_t offset,
                    bool from_post) {
  unsigned before = bench.cpl_count();
  size_t from = bench.events.size();
  uint64_t submitted = bench.submit(descriptor);
  uint64_t base = from_post ? wait_result_close(bench, from) + reference.close_to_post
                            : submitted + reference.take - reference.submit;
  bench.write_at(uint64_t(int64_t(base) + offset), LHJ_BP_REG_CONTROL,
                 LHJ_BP_CONTROL_ENABLE | LHJ_BP_CONTROL_ABORT);
  bench.wait_cpl_count(before + 1);
  return bench.pop_completion();
}

// Registers after reset and during the reset sweep
void test_reset_state(CtrlBench& bench, Random& random) {
  bench.script.sweep_cycles = 400;
  check_equal(bench.read(LHJ_BP_REG_STATUS), LHJ_BP_STATUS_SWEEPING, "STATUS during the reset sweep");
  check_equal(bench.read(LHJ_BP_REG_ID), LHJ_BP_ID_VALUE, "ID");
  check_equal(bench.read(LHJ_BP_REG_VERSION), LHJ_BP_VERSION_VALUE, "VERSION");
  uint32_t info = bench.read(LHJ_BP_REG_BUILD_INFO);
  check_equal(LHJ_BP_BUILD_INFO_BITS_MAX(info), 15, "BUILD_INFO bucket bits limit");
  check_equal(LHJ_BP_BUILD_INFO_RING_DEPTH(info), 64, "BUILD_INFO ring depth");
  check_equal(LHJ_BP_BUILD_INFO_CPL_DEPTH(info), 64, "BUILD_INFO queue depth");
  check_equal(info & ~0x7F7F000Fu, 0, "BUILD_INFO unassigned bits");
  for (uint32_t offset : {LHJ_BP_REG_CONTROL, LHJ_BP_REG_EVENTS, LHJ_BP_REG_IRQ_ENABLE, LHJ_BP_REG_RING_COUNT,
                          LHJ_BP_REG_CPL_COUNT, LHJ_BP_REG_CPL_HEAD_LO, LHJ_BP_REG_CPL_HEAD_ROUNDS,
                          LHJ_BP_REG_CPL_HEAD_COUNT_LO, LHJ_BP_REG_CPL_HEAD_COUNT_HI, 0x01Cu, 0x030u, 0x084u,
                          0x09Cu, 0x0A8u, 0x100u, 0xFFCu})
    check_equal(bench.read(offset), 0, "register at offset " + std::to_string(offset) + " after reset");
  for (unsigned word = 0; word < 16; ++word)
    check_equal(bench.read(LHJ_BP_REG_DESC(word)), 0, "DESC" + std::to_string(word) + " after reset");

  // Submit and enable while the sweep runs: nothing is taken before it ends
  Descriptor d = legal_descriptor(random, 5);
  d.build_count = 10;
  bench.submit(d);
  bench.enable(true);
  check(bench.phase() == kSweep, "sweep ended before the bench could submit");
  check_equal(bench.read(LHJ_BP_REG_STATUS) & LHJ_BP_STATUS_BUSY, 0, "busy during the reset sweep");
  bench.wait_cpl_count(1);
  uint64_t sweep_end = first_phase_cycle(bench, 0, kIdle);
  uint64_t fetch = first_phase_cycle(bench, 0, kFetch);
  check(fetch > sweep_end, "descriptor taken before the reset sweep ended");
  check_equal(count_since(bench, 0, kSweepStart), 1, "sweeps after reset");
  check_equal(bench.events.front().cycle, 0, "first event cycle");
  check(bench.events.front().kind == kPhaseEnter && bench.events.front().phase == kSweep,
        "the unit does not start in the sweep");
  Completion record = bench.pop_completion();
  check_equal(record.tag, 5, "tag of the first job");
  check_equal(bench.read(LHJ_BP_REG_STATUS), 0, "STATUS after the job");
}

// Staging words, byte strobes, read-only and write-one registers
void test_register_access(CtrlBench& bench, Random& random) {
  uint32_t shadow[16] = {};
  for (unsigned step = 0; step < 200; ++step) {
    unsigned word = unsigned(random.below(16));
    uint32_t data = uint32_t(random.next());
    unsigned strb = unsigned(random.below(16));
    bench.write(LHJ_BP_REG_DESC(word), data, strb);
    for (unsigned lane = 0; lane < 4; ++lane)
      if (strb & (1u << lane)) shadow[word] = (shadow[word] & ~(0xFFu << 8 * lane)) | (data & (0xFFu << 8 * lane));
    unsigned probe_word = unsigned(random.below(16));
    check_equal(bench.read(LHJ_BP_REG_DESC(probe_word)), shadow[probe_word], "DESC" + std::to_string(probe_word));
  }

  bench.write(LHJ_BP_REG_IRQ_ENABLE, 0xFFFFFFFF, 0x2);
  check_equal(bench.read(LHJ_BP_REG_IRQ_ENABLE), 0, "IRQ_ENABLE written without byte 0");
  bench.write(LHJ_BP_REG_IRQ_ENABLE, 0xFFFFFFFF);
  check_equal(bench.read(LHJ_BP_REG_IRQ_ENABLE), 7, "IRQ_ENABLE");
  bench.write(LHJ_BP_REG_IRQ_ENABLE, 0);
  bench.write(LHJ_BP_REG_ID, 0);
  bench.write(LHJ_BP_REG_RING_COUNT, 5);
  check_equal(bench.read(LHJ_BP_REG_ID), LHJ_BP_ID_VALUE, "ID after a write");
  check_equal(bench.read(LHJ_BP_REG_RING_COUNT), 0, "RING_COUNT after a write");
  bench.write(LHJ_BP_REG_CONTROL, 0x3, 0xE);
  check_equal(bench.read(LHJ_BP_REG_CONTROL), 0, "CONTROL written without byte 0");
  bench.write(LHJ_BP_REG_CONTROL, 0xFFFFFFFF);
  check_equal(bench.read(LHJ_BP_REG_CONTROL), 1, "CONTROL reads ENABLE only");
  check_equal(bench.read(LHJ_BP_REG_CPL_COUNT), 0, "ABORT while idle posted a completion");
  bench.idle_cycles(40);
  check_equal(count_since(bench, 0, kAbortRise), 0, "ABORT while idle raised the abort");
}

// Every validation code, in order, with no phase that touches memory
void test_validation_order(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Tables tables;
  uint16_t tag = 100;
  for (unsigned step = 0; step < 6; ++step) {
    for (unsigned code = 1; code <= 8; ++code) {
      Descriptor d = legal_descriptor(random, tag++);
      // Fail check code and, where it can be done, every later one
      if (code <= 1) d.bits = 0;
      if (code <= 2) (random.chance(0.5) ? d.build_size : d.probe_size) = unsigned(random.range(4, 7));
      if (code <= 3) {
        d.build_chain = true;
        d.build_addr |= 0x800;
        d.probe_chain = random.chance(0.5);
      }
      if (code <= 4) d.out_addr |= random.range(1, 63);
      if (code <= 5) d.ovf_addr |= random.range(1, 63);
      if (code <= 6) {
        d.hash_mode = true;
        d.hash_const &= ~1ull;
      }
      if (code <= 7) {
        // Keep the misaligned build page of the codes before
        unsigned which = unsigned(random.below(4));
        if (code <= 3 && which == 2) which = 0;
        switch (which) {
          case 0: d.capacity = (1ull << 48) - (d.out_addr & ~63ull) + 1; break;
          case 1: d.ovf_length = (1ull << 48) - (d.ovf_addr & ~63ull) + 64; break;
          case 2:
            d.build_chain = false;
            d.build_addr = (1ull << 48) - 8;
            d.build_count = 2;
            break;
          default:
            d.probe_chain = false;
            d.probe_addr = (1ull << 48) - 16;
            d.probe_count = 3;
            break;
        }
      }
      if (code <= 8 && !(code == 7)) {
        d.build_count = uint32_t(LHJ_BP_NODE_CAPACITY(d.build_size) + random.range(1, 1000));
        uint64_t region = (uint64_t(d.probe_count) * LHJ_BP_TUPLE_BYTES(d.probe_size) + 63) / 64 * 64;
        d.ovf_length = 2 * region - 1;
      }
      if (code == 8) d.build_addr &= (1ull << 40) - 1;
      unsigned expected = expected_validation(d);
      check_equal(expected, code, "the bench's descriptor for code " + std::to_string(code));
      run_job(bench, d, tables);
    }
  }

  // Boundaries that pass: ranges that end exactly at 2^48, empty ranges at the top,
  // N equal to C, and an overflow area of exactly two regions
  for (unsigned variant = 0; variant < 6; ++variant) {
    Descriptor d = legal_descriptor(random, tag++);
    d.build_count = 16;
    switch (variant) {
      case 0: d.capacity = (1ull << 48) - d.out_addr; break;
      case 1: d.ovf_length = (1ull << 48) - d.ovf_addr; break;
      case 2:
        d.build_size = 0;
        d.build_addr = (1ull << 48) - 8 * 16;
        break;
      case 3:
        d.capacity = 0;
        d.out_addr = (1ull << 48) - 64;
        d.ovf_length = 0;
        d.ovf_addr = (1ull << 48) - 64;
        break;
      case 4: d.build_count = uint32_t(LHJ_BP_NODE_CAPACITY(d.build_size)); d.ovf_length = 0; break;
      default: {
        d.build_count = uint32_t(LHJ_BP_NODE_CAPACITY(d.build_size) + 1);
        d.ovf_length = 2 * ((uint64_t(d.probe_count) * LHJ_BP_TUPLE_BYTES(d.probe_size) + 63) / 64 * 64);
        break;
      }
    }
    check_equal(expected_validation(d), LHJ_BP_STATUS_OK, "boundary variant " + std::to_string(variant));
    bench.script.results = {3};
    bench.script.deferred = {0};
    run_job(bench, d, tables);
  }
}

// Jobs with an empty side complete at once with no rounds
void test_empty_sides(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Tables tables;
  for (unsigned step = 0; step < 9; ++step) {
    Descriptor d = legal_descriptor(random, uint16_t(200 + step));
    if (step % 3 != 1) d.build_count = 0;
    if (step % 3 != 0) d.probe_count = 0;
    d.build_chain = step >= 6;
    d.build_addr &= ~0xFFFull;
    run_job(bench, d, tables);
  }
  check_equal(count_since(bench, 0, kSweepStart), 1, "sweeps");
}

// Jobs of one to three rounds on dense and chained sources
void run_rounds(CtrlBench& bench, Random& random, bool chains) {
  start_engine(bench);
  Tables tables;
  for (unsigned step = 0; step < 8; ++step) {
    Descriptor d = legal_descriptor(random, uint16_t(300 + step));
    uint64_t capacity = LHJ_BP_NODE_CAPACITY(d.build_size);
    unsigned rounds = 1 + step % 3;
    d.build_count = uint32_t((rounds - 1) * capacity + random.range(1, capacity));
    d.probe_count = uint32_t(random.range(1, 3000));
    d.build_chain = chains && random.chance(0.7);
    d.probe_chain = chains && random.chance(0.7);
    d.build_addr &= ~0xFFFull;
    d.probe_addr &= ~0xFFFull;
    uint64_t region = (uint64_t(d.probe_count) * LHJ_BP_TUPLE_BYTES(d.probe_size) + 63) / 64 * 64;
    d.ovf_length = 2 * region + random.below(256);
    bench.script.deferred.clear();
    bench.script.results.clear();
    for (unsigned round = 0; round < 3; ++round) {
      bench.script.deferred.push_back(uint32_t(random.range(1, d.probe_count)));
      bench.script.results.push_back(random.below(1000));
    }
    bench.script.build_cycles = unsigned(random.range(3, 30));
    bench.script.drain_cycles = unsigned(random.range(1, 12));
    run_job(bench, d, tables);
  }
}

void test_rounds_dense(CtrlBench& bench, Random& random) { run_rounds(bench, random, false); }
void test_rounds_chain(CtrlBench& bench, Random& random) { run_rounds(bench, random, true); }

// A job that could overflow ends once a round defers nothing
void test_early_finish(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Tables tables;
  for (unsigned step = 0; step < 4; ++step) {
    Descriptor d = legal_descriptor(random, uint16_t(400 + step));
    d.build_count = uint32_t(3 * LHJ_BP_NODE_CAPACITY(d.build_size));
    d.ovf_length = 1ull << 36;
    bench.script.deferred = {step == 0 ? 0u : 7u, 0u, 5u};
    bench.script.results = {11, 12, 13};
    Completion record = run_job(bench, d, tables);
    check_equal(record.rounds, step == 0 ? 1 : 2, "rounds of a job that stops deferring");
  }
}

// Results past the capacity give OUTPUT_FULL with the full count
void test_output_full(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Tables tables;
  for (unsigned step = 0; step < 12; ++step) {
    Descriptor d = legal_descriptor(random, uint16_t(500 + step));
    d.build_count = uint32_t(random.range(1, LHJ_BP_NODE_CAPACITY(d.build_size)));
    uint64_t record_bytes = 2 * std::max(LHJ_BP_TUPLE_BYTES(d.build_size), LHJ_BP_TUPLE_BYTES(d.probe_size));
    uint64_t fit = random.below(5000);
    d.capacity = fit * record_bytes + random.below(record_bytes);
    uint64_t results = step % 3 == 0 ? fit : step % 3 == 1 ? fit + 1 : fit + random.range(2, 1u << 20);
    if (step == 11) {
      d.capacity = random.below(record_bytes);
      results = 1ull << 33;
    }
    bench.script.results = {results};
    bench.script.deferred = {0};
    Completion record = run_job(bench, d, tables);
    check_equal(record.status, results > fit ? LHJ_BP_STATUS_OUTPUT_FULL : LHJ_BP_STATUS_OK, "status");
  }
}

// ABORT in the take cycle, in the fetch, while running and near the post
void test_abort_timing(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Descriptor d = legal_descriptor(random, 600);
  d.build_count = uint32_t(LHJ_BP_NODE_CAPACITY(d.build_size) + 5);
  d.ovf_length = 1ull << 36;
  bench.script.deferred = {3};
  bench.script.results = {9, 4};
  JobTiming reference = time_job(bench, d);
  Completion first = bench.pop_completion();
  check_equal(first.status, LHJ_BP_STATUS_OK, "reference job status");
  std::printf("reference: take %llu, post %llu cycles after the submit\n",
              (unsigned long long)(reference.take - reference.submit),
              (unsigned long long)(reference.post - reference.submit));

  // In the take cycle the abort has no effect, one cycle later it aborts the job
  d.tag = 601;
  check_completion(abort_at(bench, d, reference, 0, false), 601, LHJ_BP_STATUS_OK, 2, 13);
  d.tag = 602;
  check_completion(abort_at(bench, d, reference, 1, false), 602, LHJ_BP_STATUS_ABORTED, 0, 0);

  // In the post cycle and the two before it the job keeps its status
  for (int offset = 0; offset >= -4; --offset) {
    d.tag = uint16_t(610 - offset);
    bool keeps = offset >= -2;
    Completion record = abort_at(bench, d, reference, offset, true);
    check_completion(record, d.tag, keeps ? LHJ_BP_STATUS_OK : LHJ_BP_STATUS_ABORTED, 2, keeps ? 13 : 0);
  }

  // Anywhere in between the job is aborted with the rounds it started
  for (unsigned step = 0; step < 6; ++step) {
    d.tag = uint16_t(620 + step);
    int64_t span = int64_t(reference.post - reference.take);
    int64_t offset = int64_t(random.range(2, uint64_t(span - 4)));
    size_t from = bench.events.size();
    Completion record = abort_at(bench, d, reference, offset, false);
    check_equal(record.status, LHJ_BP_STATUS_ABORTED, "status of a job aborted at " + std::to_string(offset));
    check_equal(record.count, 0, "count of an aborted job");
    check_equal(record.rounds, starts_since(bench, from, kBuild).size(), "rounds of an aborted job");
    check_equal(count_since(bench, from, kAbortRise), 1, "abort rises");
  }

  // The abort reaches the units in the cycle after the handshake
  d.tag = 630;
  size_t from = bench.events.size();
  uint64_t submitted = bench.submit(d);
  uint64_t handshake = bench.write_at(submitted + 40, LHJ_BP_REG_CONTROL, LHJ_BP_CONTROL_ENABLE | LHJ_BP_CONTROL_ABORT);
  bench.wait_cpl_count(1);
  bool seen = false;
  for (size_t index = from; index < bench.events.size(); ++index)
    if (bench.events[index].kind == kAbortRise) {
      check_equal(bench.events[index].cycle, handshake + 1, "cycle of the abort");
      seen = true;
    }
  check(seen, "abort never raised");
  check_equal(bench.pop_completion().status, LHJ_BP_STATUS_ABORTED, "status");
}

// ABORT in the fetch or validation of empty and bad descriptors
void test_abort_validation(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Descriptor empty = legal_descriptor(random, 700);
  empty.probe_count = 0;
  Descriptor bad = legal_descriptor(random, 701);
  bad.hash_mode = true;
  bad.hash_const = 2;
  for (const Descriptor& d : {empty, bad}) {
    JobTiming reference = time_job(bench, d);
    unsigned own = bench.pop_completion().status;
    check_equal(own, d.tag == 700 ? LHJ_BP_STATUS_OK : LHJ_BP_STATUS_BAD_HASH, "reference status");
    int64_t span = int64_t(reference.post - reference.take);
    for (int64_t offset = 1; offset <= span; ++offset) {
      size_t from = bench.events.size();
      Completion record = abort_at(bench, d, reference, offset, false);
      bool near_post = offset >= span - 2;
      unsigned expected = (d.tag == 700 && !near_post) ? LHJ_BP_STATUS_ABORTED : own;
      check_completion(record, d.tag, expected, 0, 0);
      check_equal(starts_since(bench, from, kBuild).size(), 0, "build phases of a job that never ran");
    }
  }
}

// Error responses, their order in one cycle, and how they meet ABORT
void test_errors(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Descriptor d = legal_descriptor(random, 800);
  d.build_count = 50;
  bench.script.results = {8};
  bench.script.deferred = {0};
  bench.script.build_cycles = 40;

  struct Case {
    unsigned kinds;  // bit per ErrorKind
    unsigned status;
  };
  const Case cases[] = {
      {1u << kReadError, LHJ_BP_STATUS_READ_ERROR},
      {1u << kChainError, LHJ_BP_STATUS_CHAIN_ERROR},
      {1u << kWriteError, LHJ_BP_STATUS_WRITE_ERROR},
      {(1u << kReadError) | (1u << kWriteError), LHJ_BP_STATUS_READ_ERROR},
      {(1u << kChainError) | (1u << kWriteError), LHJ_BP_STATUS_CHAIN_ERROR},
      {7u, LHJ_BP_STATUS_READ_ERROR},
  };
  for (const Case& item : cases) {
    d.tag = uint16_t(d.tag + 1);
    size_t from = bench.events.size();
    bench.submit(d);
    check(bench.wait_phase(kBuild), "no build phase");
    uint64_t at = bench.cycle() + random.range(1, 20);
    for (unsigned kind = 0; kind < 3; ++kind)
      if (item.kinds & (1u << kind)) bench.pulse_error(ErrorKind(kind), at);
    // A later error of another kind is ignored
    bench.pulse_error(kWriteError, at + 3);
    bench.wait_cpl_count(1);
    check_completion(bench.pop_completion(), d.tag, item.status, 1, 0);
    for (const Event& event : std::vector<Event>(bench.events.begin() + from, bench.events.end()))
      if (event.kind == kAbortRise) check_equal(event.cycle, at + 1, "abort after the error");
  }

  // ABORT and an error: the error in the handshake cycle or before wins, one cycle later it loses
  for (int offset = -2; offset <= 2; ++offset) {
    d.tag = uint16_t(d.tag + 1);
    bench.submit(d);
    check(bench.wait_phase(kBuild), "no build phase");
    uint64_t handshake = bench.cycle() + 8;
    bench.pulse_error(kReadError, uint64_t(int64_t(handshake) + offset));
    bench.write_at(handshake, LHJ_BP_REG_CONTROL, LHJ_BP_CONTROL_ENABLE | LHJ_BP_CONTROL_ABORT);
    bench.wait_cpl_count(1);
    unsigned expected = offset <= 0 ? LHJ_BP_STATUS_READ_ERROR : LHJ_BP_STATUS_ABORTED;
    check_completion(bench.pop_completion(), d.tag, expected, 1, 0);
  }

  // Errors outside a running job are ignored
  bench.pulse_error(kReadError, bench.cycle() + 2);
  bench.idle_cycles(20);
  check_equal(bench.cpl_count(), 0, "completion from an error while idle");
  // Every round so far took the next table number
  unsigned builds = 0;
  for (const Event& event : bench.events) builds += event.kind == kPhaseEnter && event.phase == kBuild;
  Tables tables{(builds - 1) % kTableNumbers + 1};
  d.tag = uint16_t(d.tag + 1);
  run_job(bench, d, tables);
}

// Table numbers run 1 to TABLE_NUMBERS and wrap through a sweep
void test_table_wrap(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Tables tables;
  for (unsigned step = 0; step < 10; ++step) {
    Descriptor d = legal_descriptor(random, uint16_t(900 + step));
    unsigned rounds = 1 + unsigned(random.below(3));
    uint64_t capacity = LHJ_BP_NODE_CAPACITY(d.build_size);
    d.build_count = uint32_t((rounds - 1) * capacity + random.range(1, capacity));
    d.ovf_length = 1ull << 36;
    bench.script.deferred = {1, 2, 3};
    bench.script.results = {1, 1, 1};
    run_job(bench, d, tables);
    check(bench.read(LHJ_BP_REG_STATUS) == 0, "busy or sweeping after a job");
  }

  // An aborted job leaves its numbers used, and an abort in the sweep waits for it
  Descriptor d = legal_descriptor(random, 950);
  d.build_count = uint32_t(LHJ_BP_NODE_CAPACITY(d.build_size) * 2 + 1);
  d.ovf_length = 1ull << 36;
  bench.script.deferred = {4, 4, 4};
  while (tables.number != kTableNumbers) {
    bench.submit(d);
    check(bench.wait_phase(kProbe), "no probe phase");
    bench.write(LHJ_BP_REG_CONTROL, LHJ_BP_CONTROL_ENABLE | LHJ_BP_CONTROL_ABORT);
    bench.wait_cpl_count(1);
    check_equal(bench.pop_completion().status, LHJ_BP_STATUS_ABORTED, "status");
    ++tables.number;
  }
  bench.script.sweep_cycles = 200;
  size_t from = bench.events.size();
  bench.submit(d);
  check(bench.wait_phase(kSweep), "no sweep before the job's first round");
  check_equal(bench.read(LHJ_BP_REG_STATUS), LHJ_BP_STATUS_BUSY | LHJ_BP_STATUS_SWEEPING, "STATUS in a sweep");
  bench.write(LHJ_BP_REG_CONTROL, LHJ_BP_CONTROL_ENABLE | LHJ_BP_CONTROL_ABORT);
  bench.wait_cpl_count(1);
  uint64_t sweep_start = 0;
  for (size_t index = from; index < bench.events.size(); ++index)
    if (bench.events[index].kind == kSweepStart) sweep_start = bench.events[index].cycle;
  check(first_phase_cycle(bench, from, kPost) > sweep_start + bench.script.sweep_cycles,
        "aborted job posted before its sweep ended");
  check_completion(bench.pop_completion(), 950, LHJ_BP_STATUS_ABORTED, 0, 0);
  tables.number = 0;
  bench.script.sweep_cycles = 24;
  d.tag = 951;
  run_job(bench, d, tables);
}

// Ring full, dropped submits, wrap with completions unread and a full queue
void test_ring_and_queue(CtrlBench& bench, Random& random) {
  check(bench.wait_phase(kIdle), "reset sweep did not end");
  bench.script.build_cycles = 3;
  bench.script.probe_cycles = 3;
  bench.script.results = {2};
  bench.script.deferred = {0};
  Descriptor d = legal_descriptor(random, 0);
  d.build_count = 1;
  for (unsigned job = 0; job < 64; ++job) {
    d.tag = uint16_t(job);
    bench.submit(d);
  }
  check_equal(bench.ring_count(), 64, "RING_COUNT when full");
  check_equal(bench.read(LHJ_BP_REG_EVENTS), 0, "EVENTS before a drop");
  d.tag = 999;
  bench.submit(d);
  check_equal(bench.ring_count(), 64, "RING_COUNT after a dropped submit");
  check_equal(bench.read(LHJ_BP_REG_EVENTS), LHJ_BP_EVENT_SUBMIT_OVERFLOW, "EVENTS after a drop");
  bench.write(LHJ_BP_REG_EVENTS, LHJ_BP_EVENT_SUBMIT_OVERFLOW);

  // Run 40 jobs, refill to wrap the ring, and fill the completion queue unread
  bench.enable(true);
  bench.wait_cpl_count(40);
  for (unsigned job = 64; job < 100; ++job) {
    d.tag = uint16_t(job);
    bench.submit(d);
  }
  bench.wait_cpl_count(64);
  bench.idle_cycles(200);
  check_equal(bench.cpl_count(), 64, "CPL_COUNT when full");
  unsigned waiting = bench.ring_count();
  check_equal(waiting, 36, "descriptors left when the queue is full");
  check_equal(bench.read(LHJ_BP_REG_STATUS) & LHJ_BP_STATUS_BUSY, 0, "busy with the queue full");

  // Each pop lets exactly one more job run, in submission order
  for (unsigned job = 0; job < 100; ++job) {
    Completion record = bench.pop_completion();
    check_completion(record, uint16_t(job), LHJ_BP_STATUS_OK, 1, 2);
    bench.idle_cycles(120);
    unsigned expected = std::min(64u, 100u - job - 1);
    check_equal(bench.cpl_count(), expected, "CPL_COUNT after pop " + std::to_string(job));
  }
  check_equal(bench.ring_count(), 0, "RING_COUNT at the end");
  bench.write(LHJ_BP_REG_CPL_POP, 0);
  check_equal(bench.cpl_count(), 0, "CPL_POP on an empty queue");
  check_equal(bench.read(LHJ_BP_REG_CPL_HEAD_LO), 0, "head of an empty queue");
}

// Submits at every offset around the take of a descriptor, into a full ring and into one with three waiting
// A job is held in its build phase while the descriptors queue behind it. Its
// release starts the post and the take of the next descriptor, whose cycle a
// reference trial finds. The interface drops a submit into a full ring one
// cycle before the take and accepts one in the take cycle or later.
void test_submit_meets_take(CtrlBench& bench, Random& random) {
  bench.script.results = {1};
  bench.script.deferred = {0};
  Descriptor d = legal_descriptor(random, 0);
  d.build_count = 1;
  const uint16_t late_tag = 999;

  // Queue jobs behind a held job, stage the late descriptor, and return the release cycle
  auto fill_ring = [&](unsigned waiting, bool stage) {
    bench.reset();
    start_engine(bench);
    bench.hold_done(true);
    d.tag = 500;
    bench.submit(d);
    check(bench.wait_phase(kBuild), "held job did not reach its build phase");
    for (unsigned job = 0; job < waiting; ++job) {
      d.tag = uint16_t(job);
      bench.submit(d);
    }
    check_equal(bench.ring_count(), waiting, "RING_COUNT behind the held job");
    if (stage) {
      d.tag = late_tag;
      std::array<uint32_t, 16> words = d.words();
      for (unsigned index = 0; index < 16; ++index) bench.write(LHJ_BP_REG_DESC(index), words[index]);
    }
    bench.idle_cycles(8);
    bench.hold_done(false);
    return bench.cycle();
  };

  // Run every job and return the tags in completion order
  auto drain = [&](unsigned jobs) {
    std::vector<uint16_t> tags;
    for (unsigned job = 0; job < jobs; ++job) {
      bench.wait_cpl_count(1);
      Completion record = bench.pop_completion();
      check_equal(record.status, LHJ_BP_STATUS_OK, "status of job " + std::to_string(record.tag));
      tags.push_back(record.tag);
    }
    bench.idle_cycles(400);
    check_equal(bench.cpl_count(), 0, "records after the last job");
    check_equal(bench.ring_count(), 0, "descriptors after the last job");
    return tags;
  };

  // Reference trial without the late submit
  uint64_t release = fill_ring(64, false);
  size_t from = bench.events.size();
  bench.idle_cycles(400);
  int64_t release_to_take = int64_t(first_phase_cycle(bench, from, kFetch) - 1) - int64_t(release);
  check(release_to_take > 8, "take too soon after the release to place submits before it");
  drain(65);

  // Trials with a full ring and with three descriptors waiting, which accepts every submit
  for (int trial = 0; trial < 17; ++trial) {
    bool full = trial < 8;
    int offset = full ? trial - 4 : trial - 12;
    release = fill_ring(full ? 64 : 3, true);
    bench.write_at(uint64_t(int64_t(release) + release_to_take + offset), LHJ_BP_REG_SUBMIT, 0);
    bool dropped = full && offset < 0;
    unsigned waiting = full ? 64 : 3;
    std::string trial_name = " for a submit " + std::to_string(offset) + " cycles from the take with " +
                             std::to_string(waiting) + " waiting";
    check_equal(bench.read(LHJ_BP_REG_EVENTS) & LHJ_BP_EVENT_SUBMIT_OVERFLOW,
                dropped ? LHJ_BP_EVENT_SUBMIT_OVERFLOW : 0u, "EVENTS" + trial_name);
    std::vector<uint16_t> tags = drain(waiting + (dropped ? 1 : 2));
    std::vector<uint16_t> expected = {500};
    for (uint16_t job = 0; job < waiting; ++job) expected.push_back(job);
    if (!dropped) expected.push_back(late_tag);
    check(tags == expected, "completion order" + trial_name);
    bench.write(LHJ_BP_REG_EVENTS, LHJ_BP_EVENT_SUBMIT_OVERFLOW);
  }
}

// A CPL_POP that acts in the cycle of a post
void test_pop_meets_post(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Descriptor d = legal_descriptor(random, 1);
  d.build_count = 1;
  bench.script.results = {5};
  bench.script.deferred = {0};
  JobTiming reference = time_job(bench, d);
  for (int offset = -4; offset <= 0; ++offset) {
    // One record waits, and the next job posts while the pop acts or just after
    check_equal(bench.cpl_count(), 1, "records waiting");
    d.tag = uint16_t(d.tag + 1);
    size_t from = bench.events.size();
    bench.submit(d);
    uint64_t post = wait_result_close(bench, from) + reference.close_to_post;
    uint64_t handshake = uint64_t(int64_t(post) - 2 + offset);
    bench.write_at(handshake, LHJ_BP_REG_CPL_POP, 0);
    bench.idle_cycles(30);
    check_equal(bench.cpl_count(), 1, "CPL_COUNT after a pop and a post");
    check_equal(LHJ_BP_CPL_TAG(bench.read(LHJ_BP_REG_CPL_HEAD_LO)), d.tag, "head after a pop and a post");
  }
}

// Events, their enables and the interrupt
void test_irq_events(CtrlBench& bench, Random& random) {
  start_engine(bench);
  bench.script.results = {1};
  bench.script.deferred = {0};
  Descriptor d = legal_descriptor(random, 1);
  d.build_count = 4;
  d.irq = false;
  Tables tables;
  run_job(bench, d, tables);
  check_equal(bench.read(LHJ_BP_REG_EVENTS), 0, "EVENTS after a job without interrupt");
  check(!bench.irq(), "irq_o without events");

  d.irq = true;
  d.tag = 2;
  run_job(bench, d, tables);
  check_equal(bench.read(LHJ_BP_REG_EVENTS), LHJ_BP_EVENT_COMPLETION, "EVENTS after an interrupt job");
  check(!bench.irq(), "irq_o while disabled");
  bench.write(LHJ_BP_REG_IRQ_ENABLE, LHJ_BP_EVENT_JOB_ERROR);
  bench.idle_cycles(2);
  check(!bench.irq(), "irq_o for a disabled event");
  bench.write(LHJ_BP_REG_IRQ_ENABLE, LHJ_BP_EVENT_COMPLETION);
  bench.idle_cycles(2);
  check(bench.irq(), "irq_o for an enabled event");
  bench.write(LHJ_BP_REG_EVENTS, LHJ_BP_EVENT_COMPLETION, 0x2);
  check_equal(bench.read(LHJ_BP_REG_EVENTS), LHJ_BP_EVENT_COMPLETION, "EVENTS cleared without byte 0");
  bench.write(LHJ_BP_REG_EVENTS, LHJ_BP_EVENT_COMPLETION);
  bench.idle_cycles(2);
  check(!bench.irq(), "irq_o after a clear");

  // A failed job sets bit 1 whatever its interrupt flag, and OUTPUT_FULL counts as failed
  d.irq = false;
  d.tag = 3;
  d.bits = 0;
  run_job(bench, d, tables);
  check_equal(bench.read(LHJ_BP_REG_EVENTS), LHJ_BP_EVENT_JOB_ERROR, "EVENTS after a failed job");
  bench.write(LHJ_BP_REG_EVENTS, 7);
  d.bits = 4;
  d.capacity = 0;
  d.irq = true;
  d.tag = 4;
  run_job(bench, d, tables);
  check_equal(bench.read(LHJ_BP_REG_EVENTS), LHJ_BP_EVENT_COMPLETION | LHJ_BP_EVENT_JOB_ERROR,
              "EVENTS after OUTPUT_FULL");
  bench.write(LHJ_BP_REG_IRQ_ENABLE, 7);
  bench.idle_cycles(2);
  check(bench.irq(), "irq_o with every event enabled");
  bench.write(LHJ_BP_REG_EVENTS, 7);
  bench.idle_cycles(2);
  check(!bench.irq(), "irq_o after clearing every event");

  // A clear in the cycle the bit is set leaves it set
  JobTiming reference = time_job(bench, d);
  bench.pop_completion();
  bench.write(LHJ_BP_REG_EVENTS, 7);
  d.tag = 5;
  size_t from = bench.events.size();
  bench.submit(d);
  uint64_t post = wait_result_close(bench, from) + reference.close_to_post;
  // The clear acts a cycle after its handshake, as every register write does
  bench.write_at(post - 1, LHJ_BP_REG_EVENTS, 7);
  bench.idle_cycles(4);
  check_equal(bench.read(LHJ_BP_REG_EVENTS), LHJ_BP_EVENT_COMPLETION | LHJ_BP_EVENT_JOB_ERROR,
              "EVENTS set and cleared in one cycle");
}

// ENABLE cleared in the take cycle lets that job run and takes no other
void test_enable_at_take(CtrlBench& bench, Random& random) {
  start_engine(bench);
  Descriptor d = legal_descriptor(random, 1);
  d.build_count = 3;
  bench.script.results = {1};
  bench.script.deferred = {0};
  JobTiming reference = time_job(bench, d);
  bench.pop_completion();
  d.tag = 2;
  uint64_t submitted = bench.submit(d);
  bench.write_at(submitted + reference.take - reference.submit, LHJ_BP_REG_CONTROL, 0);
  d.tag = 3;
  bench.submit(d);
  bench.idle_cycles(400);
  check_equal(bench.cpl_count(), 1, "jobs run after ENABLE was cleared");
  check_equal(bench.pop_completion().tag, 2, "job taken in the cycle ENABLE was cleared");
  check_equal(bench.ring_count(), 1, "descriptors left in the ring");
  bench.enable(true);
  bench.wait_cpl_count(1);
  check_equal(bench.pop_completion().tag, 3, "job after ENABLE was set again");
}

// A reset in the middle of a job empties the ring and queue and sweeps the table again
void test_reset_mid_job(CtrlBench& bench, Random& random) {
  for (unsigned step = 0; step < 6; ++step) {
    start_engine(bench);
    bench.script.deferred = {5, 5, 5};
    bench.script.results = {1, 2, 3};
    Descriptor d = legal_descriptor(random, uint16_t(1000 + step));
    d.build_count = uint32_t(2 * LHJ_BP_NODE_CAPACITY(d.build_size) + 1);
    d.ovf_length = 1ull << 36;
    bench.submit(d);
    bench.submit(d);
    bench.idle_cycles(unsigned(random.range(1, 120)));
    std::printf("reset in phase %s\n", phase_name(bench.phase()));
    bench.reset();

    size_t from = bench.events.size();
    check_equal(bench.read(LHJ_BP_REG_STATUS), LHJ_BP_STATUS_SWEEPING, "STATUS after a reset");
    check_equal(bench.ring_count(), 0, "RING_COUNT after a reset");
    check_equal(bench.cpl_count(), 0, "CPL_COUNT after a reset");
    check_equal(bench.read(LHJ_BP_REG_CONTROL), 0, "CONTROL after a reset");
    check(bench.wait_phase(kIdle), "reset sweep did not end");
    check_equal(count_since(bench, from, kSweepStart), 1, "sweeps after the reset");

    // The next job starts again from table number 1
    Tables tables;
    bench.enable(true);
    d.tag = uint16_t(1100 + step);
    run_job(bench, d, tables);
    bench.reset();
  }
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"reset_state", test_reset_state},
      {"register_access", test_register_access},
      {"validation_order", test_validation_order},
      {"empty_sides", test_empty_sides},
      {"rounds_dense", test_rounds_dense},
      {"rounds_chain", test_rounds_chain},
      {"early_finish", test_early_finish},
      {"output_full", test_output_full},
      {"abort_timing", test_abort_timing},
      {"abort_validation", test_abort_validation},
      {"errors", test_errors},
      {"table_wrap", test_table_wrap},
      {"ring_and_queue", test_ring_and_queue},
      {"submit_meets_take", test_submit_meets_take},
      {"pop_meets_post", test_pop_meets_post},
      {"irq_events", test_irq_events},
      {"enable_at_take", test_enable_at_take},
      {"reset_mid_job", test_reset_mid_job},
  };
  return cases;
}

}  // namespace bp_ctrl_tb
