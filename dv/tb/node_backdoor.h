// =============================================================================
// node_backdoor.h : node word read and bit flip in the RAM models
// =============================================================================
// The node of engine e, level l, model bank b and row r is the word that the
// image's node row r of level l holds for engine e (r = slot * 2^l + j). A
// flip changes the stored word only, so a later load of the row rewrites it.
// The build must contain dv/tb/etn_ram_backdoor.sv, as build_sim.sh does. A
// netlist build has no RAM wrappers to bind it into and defines
// ETN_NO_BACKDOOR, and there every node reads as missing.

#pragma once

#include <string>
#include <utility>

#ifndef ETN_NO_BACKDOOR
#include "svdpi.h"

extern "C" {
int etn_ram_words();
int etn_ram_width();
int etn_ram_bit(int addr, int bit_index);
int etn_ram_flip(int addr, int bit_index);
}
#endif

namespace etn {

constexpr int kNodeWordBits = 14;
constexpr int kNodeSlotBits = 4;
constexpr int kNodeSlots = 10;

class NodeBackdoor {
 public:
  // Scope of the instance that holds g_engine, "etn_top.etn_top" for a model
  // built as Vetn_top(context, "etn_top")
  explicit NodeBackdoor(std::string top = "etn_top.etn_top") : top_(std::move(top)) {}

#ifdef ETN_NO_BACKDOOR
  int read(int, int, int, int) const { return -1; }
  bool flip(int, int, int, int, int) const { return false; }
#else
  // Stored 14-bit word, or -1 when the build has no such node
  int read(int engine, int level, int bank, int row) const {
    Place place = find(engine, level, bank, row);
    if (place.scope == nullptr) return -1;
    svScope previous = svSetScope(place.scope);
    int word = 0;
    for (int b = 0; b < kNodeWordBits; b++) {
      int value = etn_ram_bit(place.addr, b);
      if (value < 0) word = -1;
      if (word >= 0) word |= value << b;
    }
    svSetScope(previous);
    return word;
  }

  // Inverts bit 0 to 13 of the stored word, false when there is no such bit
  bool flip(int engine, int level, int bank, int row, int bit) const {
    if (bit < 0 || bit >= kNodeWordBits) return false;
    Place place = find(engine, level, bank, row);
    if (place.scope == nullptr) return false;
    svScope previous = svSetScope(place.scope);
    int value = etn_ram_flip(place.addr, bit);
    svSetScope(previous);
    return value >= 0;
  }

 private:
  struct Place {
    svScope scope = nullptr;
    int addr = 0;
  };

  // Levels whose two banks share one register file take the bank as the top
  // address bit, and the others hold one RAM per bank
  Place find(int engine, int level, int bank, int row) const {
    Place place;
    if (engine < 0 || level < 0 || bank < 0 || bank > 1) return place;
    if (row < 0 || row >= (kNodeSlots << level)) return place;
    std::string base = top_ + ".g_engine[" + std::to_string(engine) + "].u_engine.g_level[" +
                       std::to_string(level) + "].u_level.";
    std::string bank_base = base + "g_banks.g_bank[" + std::to_string(bank) + "].";
    svScope shared = svGetScopeFromName((base + "g_regfile.u_nodes.u_backdoor").c_str());
    svScope regfile = svGetScopeFromName((bank_base + "g_regfile.u_nodes.u_backdoor").c_str());
    svScope ram = svGetScopeFromName((bank_base + "g_ram.u_nodes.u_backdoor").c_str());
    if (shared != nullptr) {
      place.scope = shared;
      place.addr = (bank << (kNodeSlotBits + level)) | row;
    } else {
      place.scope = (regfile != nullptr) ? regfile : ram;
      place.addr = row;
    }
    if (place.scope == nullptr) return place;
    svScope previous = svSetScope(place.scope);
    bool fits = etn_ram_width() == kNodeWordBits && place.addr < etn_ram_words();
    svSetScope(previous);
    if (!fits) place.scope = nullptr;
    return place;
  }
#endif

  std::string top_;
};

}  // namespace etn
