// Engine write manager testbench

#include "bp_wr_bench.h"
#include "bp_wr_tests.h"
#include "unit_main.h"

int main(int argc, char** argv) { return unit_tb::run<bp_wr_tb::WrBench>(argc, argv, bp_wr_tb::test_cases()); }
