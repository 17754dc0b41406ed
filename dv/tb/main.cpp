// Testbench entry point

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include <unistd.h>

#include "harness.h"
#include "tests.h"
#if VM_COVERAGE
#include "verilated.h"
#include "verilated_cov.h"
#endif

// Save coverage into LHJ_COVERAGE_DIR, one file per run
static void save_coverage(const char* test, uint64_t seed) {
#if VM_COVERAGE
  const char* folder = std::getenv("LHJ_COVERAGE_DIR");
  if (!folder || !*folder) return;
  std::string path = tb::format("%s/%s_%llu_%d.dat", folder, test, (unsigned long long)seed, (int)getpid());
  Verilated::threadContextp()->coveragep()->write(path);
#else
  (void)test;
  (void)seed;
#endif
}

static int usage() {
  std::fprintf(stderr, "usage: lhj_tb --test NAME [--seed N] [+verilator+...]\n       lhj_tb --list\n");
  return 2;
}

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;

  // Parse options, leaving plusargs to the simulator
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--list")) {
      for (const auto& entry : tb::tests()) std::printf("%-14s %s\n", entry.name, entry.summary);
      return 0;
    }
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) {
      name = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (argv[i][0] != '+') {
      return usage();
    }
  }

  const tb::TestEntry* entry = nullptr;
  for (const auto& candidate : tb::tests())
    if (name == candidate.name) entry = &candidate;
  if (!entry) {
    std::fprintf(stderr, "unknown test '%s'\n", name.c_str());
    return usage();
  }

  tb::progress(tb::format("test %s seed %llu", entry->name, (unsigned long long)seed));
  try {
    tb::Harness harness(argc, argv, entry->name, seed);
    harness.reset();
    entry->run(harness);
    harness.step(20);
    save_coverage(entry->name, seed);
    tb::progress(tb::format("PASS %s seed %llu at cycle %llu", entry->name, (unsigned long long)seed,
                            (unsigned long long)harness.cycle()));
    return 0;
  } catch (const tb::TestFailure& failure) {
    tb::progress(tb::format("FAIL %s seed %llu: %s", entry->name, (unsigned long long)seed, failure.what()));
    return 1;
  } catch (const std::exception& error) {
    tb::progress(tb::format("FAIL %s seed %llu: exception: %s", entry->name, (unsigned long long)seed, error.what()));
    return 1;
  }
}
