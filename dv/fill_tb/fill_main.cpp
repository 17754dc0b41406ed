// Fill unit testbench

#include "fill_bench.h"
#include "fill_tests.h"
#include "unit_main.h"

int main(int argc, char** argv) { return unit_tb::run<fill_tb::FillBench>(argc, argv, fill_tb::test_cases()); }
