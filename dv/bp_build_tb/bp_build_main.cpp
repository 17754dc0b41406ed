// Build and table unit testbench

#include "bp_build_bench.h"
#include "bp_build_tests.h"
#include "unit_main.h"

int main(int argc, char** argv) {
  return unit_tb::run<bp_build_tb::BuildBench>(argc, argv, bp_build_tb::test_cases());
}
