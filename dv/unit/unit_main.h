// Unit testbench main

#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <memory>
#include <string>
#include <vector>

#include <unistd.h>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace unit_tb {

inline int usage(const char* program) {
  std::fprintf(stderr, "usage: %s --test NAME --seed N [+verilator+...]\n       %s --list\n", program, program);
  return 2;
}

// Mix the test name into the seed so that tests of one seed differ
inline uint64_t mix_seed(const std::string& name, uint64_t seed) {
  uint64_t hash = 1469598103934665603ull;
  for (char letter : name) hash = (hash ^ uint8_t(letter)) * 1099511628211ull;
  return hash ^ (seed * 0x9e3779b97f4a7c15ull);
}

// Save coverage into LHJ_COVERAGE_DIR, one file per run
inline void save_coverage(VerilatedContext* context, const char* test, uint64_t seed) {
#if VM_COVERAGE
  const char* folder = std::getenv("LHJ_COVERAGE_DIR");
  if (!folder || !*folder) return;
  std::string path =
      std::string(folder) + "/" + test + "_" + std::to_string(seed) + "_" + std::to_string(getpid()) + ".dat";
  context->coveragep()->write(path);
#else
  (void)context;
  (void)test;
  (void)seed;
#endif
}

// Run one test of a unit testbench, or list its tests
template <typename Bench, typename TestCase>
int run(int argc, char** argv, const std::vector<TestCase>& cases) {
  std::string test_name;
  std::string seed_text;
  bool list = false;

  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    if (argument == "--list") {
      list = true;
    } else if (argument == "--test" && index + 1 < argc) {
      test_name = argv[++index];
    } else if (argument == "--seed" && index + 1 < argc) {
      seed_text = argv[++index];
    } else if (argument.empty() || argument[0] != '+') {
      return usage(argv[0]);
    }
  }

  if (list) {
    for (const TestCase& test : cases) std::printf("%s\n", test.name);
    return 0;
  }
  if (test_name.empty() || seed_text.empty()) return usage(argv[0]);

  const TestCase* selected = nullptr;
  for (const TestCase& test : cases)
    if (test_name == test.name) selected = &test;
  char* end = nullptr;
  uint64_t seed = std::strtoull(seed_text.c_str(), &end, 10);
  if (!selected || *end != '\0') {
    std::printf("FAIL %s %s: no such test or a bad seed\n", test_name.c_str(), seed_text.c_str());
    return 1;
  }

  // Pass the plusargs to Verilator before the model is built
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::printf("test %s, seed %llu\n", selected->name, (unsigned long long)seed);
  std::fflush(stdout);
  try {
    Bench bench(context.get(), mix_seed(selected->name, seed));
    bench.reset();
    selected->body(bench, bench.random());
    bench.idle_cycles(16);
    save_coverage(context.get(), selected->name, seed);
    std::printf("PASS %s %llu (%llu cycles)\n", selected->name, (unsigned long long)seed,
                (unsigned long long)bench.cycle());
    return 0;
  } catch (const std::exception& error) {
    std::printf("FAIL %s %llu: %s\n", selected->name, (unsigned long long)seed, error.what());
    return 1;
  }
}

}  // namespace unit_tb
