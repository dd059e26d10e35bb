// =============================================================================
// play_tests.cpp : playback scenarios of the top-level testbench
// =============================================================================

#include "bench.h"

namespace etna_tb {

void Bench::add_play_tests(std::map<std::string, void (Bench::*)()>& tests) {
  (void)tests;
}

}  // namespace etna_tb
