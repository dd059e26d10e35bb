// =============================================================================
// node_access.cpp : node backdoor calls of the engine unit testbench
// =============================================================================

#include "node_backdoor.h"

namespace {

// The testbench holds g_engine itself, so its own scope is the top scope
const etn::NodeBackdoor& nodes() {
  static const etn::NodeBackdoor backdoor(svGetNameFromScope(svGetScope()));
  return backdoor;
}

}  // namespace

extern "C" int etn_tb_node_flip(int engine, int level, int bank, int row, int bit_index) {
  return nodes().flip(engine, level, bank, row, bit_index) ? 1 : 0;
}

extern "C" int etn_tb_node_read(int engine, int level, int bank, int row) {
  return nodes().read(engine, level, bank, row);
}
