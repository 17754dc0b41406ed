// Metadata unit testbench

#include "meta_bench.h"
#include "meta_tests.h"
#include "unit_main.h"

int main(int argc, char** argv) { return unit_tb::run<meta_tb::MetaBench>(argc, argv, meta_tb::test_cases()); }
