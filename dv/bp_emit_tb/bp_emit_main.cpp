// Emit unit testbench

#include "bp_emit_bench.h"
#include "bp_emit_tests.h"
#include "unit_main.h"

int main(int argc, char** argv) {
  return unit_tb::run<bp_emit_tb::EmitBench>(argc, argv, bp_emit_tb::test_cases());
}
