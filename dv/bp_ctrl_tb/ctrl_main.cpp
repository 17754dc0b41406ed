// Engine control unit testbench

#include "ctrl_bench.h"
#include "ctrl_tests.h"
#include "unit_main.h"

int main(int argc, char** argv) {
  return unit_tb::run<bp_ctrl_tb::CtrlBench>(argc, argv, bp_ctrl_tb::test_cases());
}
