// Probe unit testbench

#include "probe_bench.h"
#include "probe_tests.h"
#include "unit_main.h"

int main(int argc, char** argv) {
  return unit_tb::run<bp_probe_tb::ProbeBench>(argc, argv, bp_probe_tb::test_cases());
}
