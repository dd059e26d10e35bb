// =============================================================================
// spy_tests.cpp : spy capture scenarios of the top-level testbench
// =============================================================================

#include "bench.h"

namespace etna_tb {

void Bench::add_spy_tests(std::map<std::string, void (Bench::*)()>& tests) {
  (void)tests;
}

}  // namespace etna_tb
