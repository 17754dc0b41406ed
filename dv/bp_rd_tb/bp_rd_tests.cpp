// Read manager unit tests

#include <algorithm>
#include <numeric>

#include "bp_rd_bench.h"
#include "tb_common.h"
#include "unit_main.h"

namespace bp_rd_tb {

namespace {

struct TestCase {
  const char* name;
  void (*body)(BpRdBench& bench, Random& random);
};

const char* const kSizeNames[4] = {"8", "16", "32", "64"};

uint64_t page_capacity(unsigned size_code, unsigned size) { return ((kPageBytes << size_code) - 64) >> (3 + size); }

// Chain of pages as the paged partitioner leaves them
struct Chain {
  uint64_t head = 0;
  uint64_t tuples = 0;
  std::vector<uint64_t> pages;
  std::vector<uint64_t> counts;
};

enum class Fill { kFull, kPartial, kRandom };

// Place pages at scattered 4 KB aligned addresses and link them
Chain make_chain(BpRdBench& bench, Random& random, unsigned size, const std::vector<unsigned>& codes, Fill fill,
                 uint64_t base) {
  Chain chain;
  const size_t count = codes.size();
  std::vector<uint64_t> order(count);
  std::iota(order.begin(), order.end(), 0);
  for (size_t index = count; index > 1; --index) std::swap(order[index - 1], order[random.below(index)]);
  for (size_t index = 0; index < count; ++index) chain.pages.push_back(base + order[index] * 0x10000 * 2);
  for (size_t index = 0; index < count; ++index) {
    const uint64_t capacity = page_capacity(codes[index], size);
    uint64_t tuples = capacity;
    if (fill == Fill::kPartial || (fill == Fill::kRandom && random.chance(0.5))) tuples = random.range(1, capacity);
    PageHeader header;
    const bool last = index + 1 == count;
    // A last page's next address is left unaligned, because the chain does not continue from it.
    header.next = last ? 0x123 : chain.pages[index + 1];
    header.tuples = uint32_t(tuples);
    header.partition = uint16_t(random.below(4096));
    header.flags = last ? 1 : 0;
    header.size_code = uint8_t(codes[index]);
    bench.write_header(chain.pages[index], header);
    chain.counts.push_back(tuples);
    chain.tuples += tuples;
  }
  chain.head = chain.pages.front();
  return chain;
}

ReadCommand chain_read(const Chain& chain, unsigned size, uint64_t tuples) {
  ReadCommand command;
  command.addr = chain.head;
  command.tuples = uint32_t(tuples);
  command.size = size;
  command.chain = true;
  return command;
}

RunResult run_checked(BpRdBench& bench, const ReadCommand& command, const RunOptions& options = RunOptions{},
                      const ResumePoint& resume = ResumePoint{}) {
  const Expectation expected = bench.expect(command, resume);
  return bench.run(command, expected, options);
}

// Dense reads at odd addresses, short and long
void dense_size(BpRdBench& bench, Random& random, unsigned size) {
  const uint64_t tuple_bytes = 8ull << size;
  for (unsigned round = 0; round < 12; ++round) {
    ReadCommand command;
    command.addr = 0x2000'0000ull + random.below(1 << 20) * 64 + random.below(64);
    command.size = size;
    command.tuples = uint32_t(round < 6 ? random.range(1, 9) : random.range(600, 2500) * 8 / tuple_bytes + 1);
    command.build = random.chance(0.5);
    tb::progress(tb::format("dense read of %u tuples of %llu bytes at %s", command.tuples,
                            (unsigned long long)tuple_bytes, tb::hex(command.addr).c_str()));
    run_checked(bench, command);
  }
}

void test_dense_8(BpRdBench& bench, Random& random) { dense_size(bench, random, 0); }
void test_dense_16(BpRdBench& bench, Random& random) { dense_size(bench, random, 1); }
void test_dense_32(BpRdBench& bench, Random& random) { dense_size(bench, random, 2); }
void test_dense_64(BpRdBench& bench, Random& random) { dense_size(bench, random, 3); }

// Dense reads that end just below the top of the address space
void test_dense_top(BpRdBench& bench, Random& random) {
  for (unsigned size = 0; size < 4; ++size) {
    ReadCommand command;
    command.size = size;
    command.tuples = uint32_t(random.range(1, 200));
    command.addr = kAddressLimit - uint64_t(command.tuples) * (8ull << size) - random.below(3) * 8;
    tb::progress(tb::format("dense read of %u tuples ending at %s", command.tuples,
                            tb::hex(command.addr + uint64_t(command.tuples) * (8ull << size)).c_str()));
    run_checked(bench, command);
  }
}

// Page chains of one page size for every tuple size
void chain_sizes(BpRdBench& bench, Random& random, unsigned code, unsigned pages) {
  for (unsigned size = 0; size < 4; ++size) {
    for (Fill fill : {Fill::kFull, Fill::kPartial}) {
      const std::vector<unsigned> codes(pages, code);
      const Chain chain = make_chain(bench, random, size, codes, fill, 0x4000'0000ull + size * 0x400'0000ull);
      tb::progress(tb::format("chain of %u pages of %llu KB, %s-byte tuples, %s, %llu tuples", pages,
                              (unsigned long long)(4u << code), kSizeNames[size],
                              fill == Fill::kFull ? "full" : "partly filled", (unsigned long long)chain.tuples));
      run_checked(bench, chain_read(chain, size, chain.tuples));
    }
  }
}

void test_chain_4k(BpRdBench& bench, Random& random) { chain_sizes(bench, random, 0, 9); }
void test_chain_64k(BpRdBench& bench, Random& random) { chain_sizes(bench, random, 4, 3); }

// Pages of mixed sizes and fills, with pages of one tuple
void test_chain_mixed(BpRdBench& bench, Random& random) {
  for (unsigned round = 0; round < 6; ++round) {
    const unsigned size = unsigned(random.below(4));
    std::vector<unsigned> codes(random.range(2, 12));
    for (auto& code : codes) code = unsigned(random.below(5));
    Chain chain = make_chain(bench, random, size, codes, Fill::kRandom, 0x6000'0000ull);
    // Leave some pages with a single tuple
    for (size_t index = 0; index < chain.pages.size(); ++index) {
      if (!random.chance(0.3)) continue;
      PageHeader header = bench.read_header(chain.pages[index]);
      chain.tuples -= header.tuples - 1;
      header.tuples = 1;
      bench.write_header(chain.pages[index], header);
    }
    tb::progress(tb::format("mixed chain of %zu pages, %s-byte tuples, %llu tuples", chain.pages.size(),
                            kSizeNames[size], (unsigned long long)chain.tuples));
    run_checked(bench, chain_read(chain, size, chain.tuples));
  }
}

// Stop at the tuple count inside a page that is not the last
void test_chain_stop(BpRdBench& bench, Random& random) {
  for (unsigned size = 0; size < 4; ++size) {
    const std::vector<unsigned> codes(5, unsigned(random.below(5)));
    const Chain chain = make_chain(bench, random, size, codes, Fill::kPartial, 0x8000'0000ull);
    const uint64_t before = chain.counts[0] + chain.counts[1];
    const uint64_t tuples = before + random.range(1, chain.counts[2]);
    tb::progress(tb::format("chain of %llu tuples read up to %llu, %s-byte tuples", (unsigned long long)chain.tuples,
                            (unsigned long long)tuples, kSizeNames[size]));
    run_checked(bench, chain_read(chain, size, tuples));
  }
}

// Check the cycle of a chain error and that no address follows it
void check_chain_error(const RunResult& result) {
  if (!result.chain_error) throw TestFailure("no chain error");
  if (result.chain_error_cycle != result.last_header_cycle + 4)
    throw TestFailure(tb::format("chain error at cycle %llu, the bad header's first beat at %llu",
                                 (unsigned long long)result.chain_error_cycle,
                                 (unsigned long long)result.last_header_cycle));
  if (result.last_fresh_ar_cycle > result.chain_error_cycle)
    throw TestFailure(tb::format("ARVALID newly asserted at cycle %llu, after the chain error at %llu",
                                 (unsigned long long)result.last_fresh_ar_cycle,
                                 (unsigned long long)result.chain_error_cycle));
  tb::progress(tb::format("chain error at cycle %llu, 4 cycles after the bad header's first beat",
                          (unsigned long long)result.chain_error_cycle));
}

// Break one header of a chain and expect the chain error
// Every other read holds the beats back, so that the bad header often meets a
// busy segment register.
void chain_error_case(BpRdBench& bench, Random& random, const char* what, void (*breaker)(PageHeader&, Random&),
                      bool on_head) {
  for (unsigned run = 0; run < 8; ++run) {
    const unsigned size = run % 4;
    const bool slow = run >= 4;
    const std::vector<unsigned> codes(slow ? 8 : 4, 0);
    const Chain chain = make_chain(bench, random, size, codes, Fill::kPartial, 0xA000'0000ull);
    const size_t broken = on_head ? 0 : size_t(slow ? random.range(2, 6) : random.range(1, 2));
    PageHeader header = bench.read_header(chain.pages[broken]);
    breaker(header, random);
    bench.write_header(chain.pages[broken], header);
    tb::progress(tb::format("chain with %s on page %zu, %s-byte tuples%s", what, broken, kSizeNames[size],
                            slow ? ", beats held back" : ""));
    const ReadCommand command = chain_read(chain, size, chain.tuples);
    const Expectation expected = bench.expect(command, ResumePoint{});
    if (!expected.chain_error) throw TestFailure("the reference finds no chain error");
    RunOptions options;
    options.beat_ready = slow ? 0.1 : 1.0;
    check_chain_error(bench.run(command, expected, options));
  }
}

void test_chain_error_zero(BpRdBench& bench, Random& random) {
  chain_error_case(bench, random, "no tuples", [](PageHeader& header, Random&) { header.tuples = 0; }, false);
  chain_error_case(bench, random, "no tuples", [](PageHeader& header, Random&) { header.tuples = 0; }, true);
}

void test_chain_error_over(BpRdBench& bench, Random& random) {
  chain_error_case(
      bench, random, "one tuple above the capacity",
      [](PageHeader& header, Random&) { header.tuples = 8184 + 1; header.size_code = 4; }, false);
  chain_error_case(
      bench, random, "a count above the capacity",
      [](PageHeader& header, Random& draw) { header.tuples = uint32_t(draw.range(600, 0xFFFF'FFFFull)); }, false);
}

void test_chain_error_code(BpRdBench& bench, Random& random) {
  chain_error_case(
      bench, random, "a size code above 4",
      [](PageHeader& header, Random& draw) { header.size_code = uint8_t(draw.range(5, 255)); }, false);
}

void test_chain_error_unaligned(BpRdBench& bench, Random& random) {
  chain_error_case(
      bench, random, "an unaligned next page",
      [](PageHeader& header, Random& draw) { header.next += draw.range(1, 4095); }, false);
}

void test_chain_error_next_high(BpRdBench& bench, Random& random) {
  chain_error_case(
      bench, random, "a next page at or above 2^48",
      [](PageHeader& header, Random& draw) { header.next = kAddressLimit + draw.below(1 << 20) * kPageBytes; }, false);
}

void test_chain_error_last(BpRdBench& bench, Random& random) {
  chain_error_case(bench, random, "an early last-page flag", [](PageHeader& header, Random&) { header.flags |= 1; },
                   false);
}

// A page whose end passes 2^48
void test_chain_error_end(BpRdBench& bench, Random& random) {
  for (unsigned size = 0; size < 4; ++size) {
    const uint64_t page = kAddressLimit - kPageBytes * random.range(1, 8);
    PageHeader header;
    header.tuples = uint32_t(random.range(1, 20));
    header.flags = 1;
    header.size_code = 4;
    bench.write_header(page, header);
    ReadCommand command;
    command.addr = page;
    command.tuples = header.tuples;
    command.size = size;
    command.chain = true;
    tb::progress(tb::format("single 64 KB page at %s, %s-byte tuples", tb::hex(page).c_str(), kSizeNames[size]));
    const Expectation expected = bench.expect(command, ResumePoint{});
    if (!expected.chain_error) throw TestFailure("the reference finds no chain error");
    check_chain_error(bench.run(command, expected, RunOptions{}));

    // A 4 KB page that ends exactly at 2^48 is legal
    header.size_code = 0;
    const uint64_t last_page = kAddressLimit - kPageBytes;
    bench.write_header(last_page, header);
    command.addr = last_page;
    tb::progress("single 4 KB page ending at 2^48");
    run_checked(bench, command);
  }
}

// Build read, then resumed build reads from tuple C of each
void resume_case(BpRdBench& bench, Random& random, unsigned size, bool boundary, unsigned rounds) {
  const uint64_t round_capacity = 32768ull >> size;
  const unsigned code = unsigned(random.below(5));
  const uint64_t page_tuples = page_capacity(code, size);
  const uint64_t total = round_capacity * rounds + random.range(1, 3 * page_tuples);
  std::vector<unsigned> codes(size_t(2 * total / page_tuples + 8), code);
  Chain chain = make_chain(bench, random, size, codes, Fill::kFull, 0xC000'0000ull + size * 0x1000'0000ull);

  // Shape the page counts so that tuple C falls on a page start or inside a page
  std::vector<uint64_t> counts;
  uint64_t placed = 0;
  for (size_t index = 0; index < chain.pages.size(); ++index) {
    uint64_t count = random.range(page_tuples / 2, page_tuples);
    const uint64_t next_cut = ((placed / round_capacity) + 1) * round_capacity;
    if (boundary && placed < next_cut && placed + count > next_cut) count = next_cut - placed;
    if (!boundary && placed + count == next_cut) count -= 1;
    if (count == 0) count = 1;
    counts.push_back(count);
    placed += count;
    if (placed >= total) break;
  }
  chain.pages.resize(counts.size());
  chain.tuples = placed;
  for (size_t index = 0; index < chain.pages.size(); ++index) {
    PageHeader header = bench.read_header(chain.pages[index]);
    header.tuples = uint32_t(counts[index]);
    const bool last = index + 1 == chain.pages.size();
    header.flags = last ? 1 : 0;
    if (last) header.next = 0x7;
    bench.write_header(chain.pages[index], header);
  }

  ReadCommand command = chain_read(chain, size, chain.tuples);
  command.build = true;
  ResumePoint resume;
  for (unsigned round = 0; round < rounds + 1 && command.tuples > 0; ++round) {
    const Expectation expected = bench.expect(command, resume);
    tb::progress(tb::format("round %u: %u tuples of %s bytes, %s", round, command.tuples, kSizeNames[size],
                            command.resume ? "resumed" : "from the head page"));
    bench.run(command, expected, RunOptions{});
    if (command.tuples <= round_capacity) break;
    if (!expected.records) throw TestFailure("the reference records no resume point");
    tb::progress(tb::format("next round starts at page %s, tuple %llu", tb::hex(expected.record_page).c_str(),
                            (unsigned long long)expected.record_index));
    if (boundary != (expected.record_index == 0))
      throw TestFailure("the chain does not place tuple C where the test meant it");
    resume.valid = true;
    resume.page = expected.record_page;
    resume.index = expected.record_index;
    command.resume = true;
    command.tuples = uint32_t(command.tuples - round_capacity);
    command.addr = 0xDEAD'0000ull;
  }
}

void test_resume_boundary(BpRdBench& bench, Random& random) {
  for (unsigned size = 0; size < 4; ++size) resume_case(bench, random, size, true, 1);
}

void test_resume_inside(BpRdBench& bench, Random& random) {
  for (unsigned size = 0; size < 4; ++size) resume_case(bench, random, size, false, 1);
}

void test_resume_rounds(BpRdBench& bench, Random& random) {
  resume_case(bench, random, 3, false, 3);
  resume_case(bench, random, 2, true, 2);
}

// A probe read between build rounds must not move the resume point
void test_resume_probe_between(BpRdBench& bench, Random& random) {
  const unsigned size = 3;
  const std::vector<unsigned> codes(6, 4);
  const Chain chain = make_chain(bench, random, size, codes, Fill::kFull, 0xE000'0000ull);
  ReadCommand build = chain_read(chain, size, chain.tuples);
  build.build = true;
  const Expectation first = bench.expect(build, ResumePoint{});
  bench.run(build, first, RunOptions{});
  const Chain other = make_chain(bench, random, 1, std::vector<unsigned>(3, 0), Fill::kPartial, 0xF000'0000ull);
  tb::progress("probe read between the rounds");
  run_checked(bench, chain_read(other, 1, other.tuples));
  ReadCommand again = build;
  again.resume = true;
  again.tuples = uint32_t(chain.tuples - (32768 >> size));
  ResumePoint resume{true, first.record_page, first.record_index};
  tb::progress("resumed build read");
  run_checked(bench, again, RunOptions{}, resume);
}

// A resume page whose count has dropped to the recorded index or below
void test_resume_lying(BpRdBench& bench, Random& random) {
  for (unsigned size = 0; size < 4; ++size) {
    const std::vector<unsigned> codes(size_t((32768 >> size) / page_capacity(4, size) + 3), 4);
    const Chain chain = make_chain(bench, random, size, codes, Fill::kFull, 0x1'E000'0000ull);
    ReadCommand build = chain_read(chain, size, chain.tuples);
    build.build = true;
    const Expectation first = bench.expect(build, ResumePoint{});
    tb::progress(tb::format("build read of %u tuples of %s bytes", build.tuples, kSizeNames[size]));
    bench.run(build, first, RunOptions{});
    if (!first.records) throw TestFailure("the reference records no resume point");
    PageHeader header = bench.read_header(first.record_page);
    header.tuples = uint32_t(random.range(0, first.record_index));
    bench.write_header(first.record_page, header);
    ReadCommand again = build;
    again.resume = true;
    again.tuples = uint32_t(chain.tuples - (32768 >> size));
    const ResumePoint resume{true, first.record_page, first.record_index};
    const Expectation expected = bench.expect(again, resume);
    if (!expected.chain_error) throw TestFailure("the reference finds no chain error");
    tb::progress(tb::format("resumed read at tuple %llu of a page that now holds %u",
                            (unsigned long long)first.record_index, header.tuples));
    check_chain_error(bench.run(again, expected, RunOptions{}));
  }
}

// Partly filled pages behind a slow fabric
// Long and varying latency, interleaved bursts and gaps in the data let a
// header's second beat arrive long after its first, while the next page is
// already known.
void test_chain_slow_headers(BpRdBench& bench, Random& random) {
  bench.hbm().config.min_latency = 20;
  bench.hbm().config.max_latency = 900;
  bench.hbm().config.interleave_reads = true;
  bench.hbm().config.backpressure = true;
  bench.hbm().config.gaps = true;
  bench.hbm().config.gap_probability = 0.6;
  bench.hbm().config.ready_probability = 0.3;
  bench.hbm().config.channels = tb::kChannelAr | tb::kChannelR;
  for (unsigned round = 0; round < 8; ++round) {
    const unsigned size = round % 4;
    const Chain chain = make_chain(bench, random, size, std::vector<unsigned>(random.range(8, 16), 0), Fill::kPartial,
                                   0x2'4000'0000ull);
    RunOptions options;
    options.beat_ready = round < 4 ? 1.0 : 0.5;
    tb::progress(tb::format("slow chain of %zu partly filled 4 KB pages, %s-byte tuples, %llu tuples",
                            chain.pages.size(), kSizeNames[size], (unsigned long long)chain.tuples));
    run_checked(bench, chain_read(chain, size, chain.tuples), options);
  }
}

// Reordered and held-back bursts
void test_reorder(BpRdBench& bench, Random& random) {
  for (unsigned round = 0; round < 4; ++round) {
    bench.hbm().config.interleave_reads = round % 2 == 0;
    bench.hbm().config.oldest_read_last = round >= 2;
    const unsigned size = unsigned(random.below(4));
    const Chain chain =
        make_chain(bench, random, size, std::vector<unsigned>(4, unsigned(random.below(5))), Fill::kRandom,
                   0x1'0000'0000ull);
    tb::progress(tb::format("reordered chain read, %s-byte tuples, interleave %d, oldest last %d", kSizeNames[size],
                            int(bench.hbm().config.interleave_reads), int(bench.hbm().config.oldest_read_last)));
    run_checked(bench, chain_read(chain, size, chain.tuples));
    ReadCommand dense;
    dense.addr = 0x3000'0000ull + random.below(4096);
    dense.size = size;
    dense.tuples = uint32_t(random.range(100, 3000));
    run_checked(bench, dense);
  }
}

// Backpressure on the beats and on the address channel
void test_backpressure(BpRdBench& bench, Random& random) {
  bench.hbm().config.backpressure = true;
  bench.hbm().config.channels = tb::kChannelAr;
  bench.hbm().config.ready_probability = 0.4;
  for (unsigned round = 0; round < 4; ++round) {
    const unsigned size = round;
    const Chain chain = make_chain(bench, random, size, std::vector<unsigned>(3, unsigned(random.below(5))),
                                   Fill::kRandom, 0x1'4000'0000ull);
    RunOptions options;
    options.beat_ready = 0.3 + 0.15 * round;
    tb::progress(tb::format("chain read with beat ready %.2f, %s-byte tuples", options.beat_ready, kSizeNames[size]));
    run_checked(bench, chain_read(chain, size, chain.tuples), options);
    ReadCommand dense;
    dense.addr = 0x3800'0000ull + random.below(4096);
    dense.size = size;
    dense.tuples = uint32_t(random.range(50, 1500));
    run_checked(bench, dense, options);
  }
}

// Abort in mid-stream, then a clean read
void test_abort(BpRdBench& bench, Random& random) {
  for (unsigned round = 0; round < 6; ++round) {
    const unsigned size = unsigned(random.below(4));
    const Chain chain =
        make_chain(bench, random, size, std::vector<unsigned>(3, 4), Fill::kFull, 0x1'8000'0000ull);
    const ReadCommand command = round % 2 ? chain_read(chain, size, chain.tuples)
                                          : ReadCommand{0x3C00'0000ull + random.below(512), 20000, size};
    RunOptions options;
    options.abort_cycle = random.range(2, round < 2 ? 400 : 3000);
    options.beat_ready = 0.7;
    tb::progress(tb::format("%s read aborted %llu cycles after its start", command.chain ? "chain" : "dense",
                            (unsigned long long)options.abort_cycle));
    run_checked(bench, command, options);
    tb::progress("clean read after the abort");
    run_checked(bench, chain_read(chain, size, chain.counts[0]));
  }
}

// Abort at every cycle of a chain of small pages, so that some aborts meet a
// header request waiting for the address register
void test_abort_sweep(BpRdBench& bench, Random& random) {
  const unsigned size = unsigned(random.below(4));
  Chain chain = make_chain(bench, random, size, std::vector<unsigned>(12, 0), Fill::kPartial, 0x1'C000'0000ull);
  for (size_t index = 0; index < chain.pages.size(); ++index) {
    PageHeader header = bench.read_header(chain.pages[index]);
    chain.tuples -= header.tuples;
    header.tuples = uint32_t(random.range(1, 6));
    chain.tuples += header.tuples;
    bench.write_header(chain.pages[index], header);
  }
  const ReadCommand command = chain_read(chain, size, chain.tuples);
  const RunResult whole = run_checked(bench, command);
  tb::progress(tb::format("aborting at each of %llu cycles", (unsigned long long)whole.cycles));
  for (uint64_t cycle = 1; cycle < whole.cycles; ++cycle) {
    RunOptions options;
    options.abort_cycle = cycle;
    const Expectation expected = bench.expect(command, ResumePoint{});
    bench.run(command, expected, options);
  }
}

// Error responses on a body beat and on a header beat
void test_read_error(BpRdBench& bench, Random& random) {
  for (unsigned round = 0; round < 4; ++round) {
    const unsigned size = unsigned(random.below(4));
    const Chain chain =
        make_chain(bench, random, size, std::vector<unsigned>(4, 1), Fill::kFull, 0x2'0000'0000ull);
    tb::ErrorRule rule;
    rule.resp = round % 2 ? tb::kRespSlverr : tb::kRespDecerr;
    const bool header = round >= 2;
    const uint64_t page = chain.pages[random.range(1, 3)];
    rule.range = header ? tb::AddressRange{page, page + 32} : tb::AddressRange{page + 4096, page + 4096 + 32};
    bench.hbm().config.errors = {rule};
    RunOptions options;
    options.expect_read_error = true;
    tb::progress(tb::format("error response on a %s beat of page %s", header ? "header" : "body",
                            tb::hex(page).c_str()));
    run_checked(bench, chain_read(chain, size, chain.tuples), options);
    bench.hbm().config.errors.clear();
    tb::progress("clean read after the error");
    run_checked(bench, chain_read(chain, size, chain.tuples));
  }
}

// Beat rate of a page chain against the same tuples read dense
double measure(BpRdBench& bench, const ReadCommand& command) {
  const RunResult result = run_checked(bench, command);
  return double(result.beats) / double(result.last_beat_cycle - result.start_cycle + 1);
}

void rate_case(BpRdBench& bench, Random& random, unsigned code, unsigned pages, double bound) {
  bench.hbm().config.fixed_latency = true;
  bench.hbm().config.fixed_cycles = 120;
  const Chain chain = make_chain(bench, random, 0, std::vector<unsigned>(pages, code), Fill::kFull,
                                 0x3'0000'0000ull);

  // Copy the chain's tuples into one dense array
  const uint64_t dense_addr = 0x5'0000'0000ull;
  uint64_t offset = 0;
  std::vector<uint8_t> bytes;
  for (size_t index = 0; index < chain.pages.size(); ++index) {
    bytes.resize(chain.counts[index] * 8);
    bench.memory().read_block(chain.pages[index] + 64, bytes.data(), bytes.size());
    bench.memory().write_block(dense_addr + offset, bytes.data(), bytes.size());
    offset += bytes.size();
  }
  ReadCommand dense;
  dense.addr = dense_addr;
  dense.tuples = uint32_t(chain.tuples);
  const double dense_rate = measure(bench, dense);
  const double chain_rate = measure(bench, chain_read(chain, 0, chain.tuples));
  tb::progress(tb::format("rate: dense %.4f beats per cycle, chain of %u KB pages %.4f beats per cycle (%.1f%%)",
                          dense_rate, 4u << code, chain_rate, 100.0 * chain_rate / dense_rate));
  if (chain_rate < bound * dense_rate)
    throw TestFailure(tb::format("chain rate below %.0f%% of the dense rate", 100.0 * bound));
}

void test_rate_64k(BpRdBench& bench, Random& random) { rate_case(bench, random, 4, 8, 0.95); }
void test_rate_4k(BpRdBench& bench, Random& random) { rate_case(bench, random, 0, 64, 0.0); }

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"dense_8", test_dense_8},
      {"dense_16", test_dense_16},
      {"dense_32", test_dense_32},
      {"dense_64", test_dense_64},
      {"dense_top", test_dense_top},
      {"chain_4k", test_chain_4k},
      {"chain_64k", test_chain_64k},
      {"chain_mixed", test_chain_mixed},
      {"chain_stop", test_chain_stop},
      {"chain_slow_headers", test_chain_slow_headers},
      {"chain_error_zero", test_chain_error_zero},
      {"chain_error_over", test_chain_error_over},
      {"chain_error_code", test_chain_error_code},
      {"chain_error_unaligned", test_chain_error_unaligned},
      {"chain_error_next_high", test_chain_error_next_high},
      {"chain_error_last", test_chain_error_last},
      {"chain_error_end", test_chain_error_end},
      {"resume_boundary", test_resume_boundary},
      {"resume_inside", test_resume_inside},
      {"resume_rounds", test_resume_rounds},
      {"resume_probe_between", test_resume_probe_between},
      {"resume_lying", test_resume_lying},
      {"reorder", test_reorder},
      {"backpressure", test_backpressure},
      {"abort", test_abort},
      {"abort_sweep", test_abort_sweep},
      {"read_error", test_read_error},
      {"rate_64k", test_rate_64k},
      {"rate_4k", test_rate_4k},
  };
  return cases;
}

}  // namespace

}  // namespace bp_rd_tb

int main(int argc, char** argv) {
  return unit_tb::run<bp_rd_tb::BpRdBench>(argc, argv, bp_rd_tb::test_cases());
}
