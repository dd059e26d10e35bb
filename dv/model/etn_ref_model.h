// =============================================================================
// etn_ref_model.h : transaction-level reference model of Etna-BDT
// =============================================================================

#ifndef ETN_REF_MODEL_H
#define ETN_REF_MODEL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace etn {

// ---------------------------------------------------------------------------
// Build parameters
// ---------------------------------------------------------------------------
struct Params {
  int features = 64;
  int engines = 16;
  int depth = 6;
  int classes = 4;
};

// ---------------------------------------------------------------------------
// One clock cycle at the block's pins and in its registers
// ---------------------------------------------------------------------------
struct CycleIn {
  bool rst_n = false;
  bool orbit = false;
  bool tvalid = false;
  std::array<uint8_t, 16> tdata{};
  bool tuser = false;
  bool tlast = false;

  // register state during this cycle, as mirrored by the testbench
  bool run = false;
  bool model_ok = false;
  uint32_t orbit_len = 3564;
  std::array<uint32_t, 4> prescale{{1, 1, 1, 1}};
  std::array<bool, 4> prescale_write{};  // a PRESCALE write accepted this cycle
};

struct Word {
  std::array<uint8_t, 16> bytes{};  // bit j of the word in byte j / 8
  uint64_t field(int lsb, int width) const;
};

// Expected trigger word with the cycle it must appear in
struct Expected {
  uint64_t cycle = 0;  // count of step() calls before the one it appears in
  uint64_t seq = 0;    // crossing number since lock, 0 at the lock crossing
  Word word;
  bool model_defined = false;  // scores and class bits defined (MODEL bit)
};

struct Counters {
  uint32_t short_events = 0;
  uint32_t long_events = 0;
  uint32_t late_events = 0;
  uint32_t missing_events = 0;
  uint32_t extra_events = 0;
  uint32_t stray_beats = 0;
  uint32_t orbit_errors = 0;
};

// ---------------------------------------------------------------------------
// Model
// ---------------------------------------------------------------------------
class RefModel {
 public:
  explicit RefModel(const Params& params);

  // Parse and check an image as the loader would; on success the tables are
  // replaced. Returns the load cause code of the specification.
  int load_image(const std::vector<uint8_t>& image, uint32_t model_len);

  // Advance one cycle. Expected words become available through pop().
  void step(const CycleIn& in);

  // Expected words in release order
  bool has_expected() const;
  Expected pop_expected();

  const Counters& counters() const;
  bool locked() const;

  // Direct evaluation of one event on the loaded tables, for tools
  std::array<int32_t, 4> scores(const std::vector<int16_t>& features) const;

 private:
  struct Impl;
  Impl* impl_;
};

}  // namespace etn

#endif  // ETN_REF_MODEL_H
