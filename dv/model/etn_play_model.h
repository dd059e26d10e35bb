// =============================================================================
// etn_play_model.h : playback unit model and read checker
// =============================================================================

#ifndef ETN_PLAY_MODEL_H
#define ETN_PLAY_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>

#include "etn_ref_model.h"

namespace etn {

// ---------------------------------------------------------------------------
// Fixed values
// ---------------------------------------------------------------------------
constexpr int      kPlayBufferLines = 32;
constexpr int      kPlaySwitchLines = 24;
constexpr int      kPlayMaxBeats    = 16;
constexpr int      kPlayBufferDelay = 2;
constexpr uint32_t kPlayReadId      = 1;

// Last cycle, counted from cycle 0 of a take, in which a playback read first
// shown on the pins may still carry the taken line
constexpr uint64_t kPlayTakenShown  = 0;

// ---------------------------------------------------------------------------
// Inputs of one cycle
// ---------------------------------------------------------------------------
// Register state during the cycle, before a write in it takes effect
struct PlayRegs {
  bool enable = false;     // CTRL.PLAY_EN
  bool park_mode = false;  // CTRL.PLAY_PARK
  uint32_t base = 0;
  uint32_t stride = 0;
  uint32_t lines = 0;
  uint32_t frames = 0;
  uint32_t park = 0;
};

// AXI4 read channels at the pins
struct PlayPins {
  bool arvalid = false;
  bool arready = false;
  uint32_t arid = 0;
  uint32_t araddr = 0;
  uint32_t arlen = 0;
  uint32_t arsize = 0;
  uint32_t arburst = 0;
  bool rvalid = false;
  bool rready = false;
  uint32_t rid = 0;
  uint32_t rresp = 0;
  bool rlast = false;
};

struct PlayIn {
  bool rst_n = false;
  PlayRegs regs;
  PlayPins pins;
  bool crossing_start = false;  // cycle 0 of a crossing at or after the lock crossing
};

// ---------------------------------------------------------------------------
// Decisions and events of one cycle
// ---------------------------------------------------------------------------
struct PlayOut {
  bool enabled = false;   // the enable was taken
  bool disabled = false;  // first cycle with PLAY_EN clear after an enable
  bool take = false;      // the crossing starting here comes from playback
  bool ready = false;     // its line is buffered and not an error line
  bool miss = false;      // playmiss, counted in ERR_PLAY
  bool frame_start = false;
  bool frame_done = false;
  uint64_t line = 0;      // line number since the enable
  uint64_t frame = 0;
  uint32_t index = 0;     // line within the frame
  uint32_t address = 0;
  std::array<int16_t, kMaxFeatures> features{};
  bool read_error = false;          // error beat of a read of the running enable
  bool drained_read_error = false;  // error beat of a read being drained
};

struct PlayStats {
  uint64_t enables = 0;
  uint64_t reads = 0;
  uint64_t multi_line_reads = 0;
  uint64_t split_reads = 0;
  uint64_t beats = 0;
  uint64_t dropped_beats = 0;
  uint64_t skipped_lines = 0;  // taken before their read and never read
  uint64_t taken_reads = 0;    // accepted after the take of a line that starts in them
  uint64_t late_reads = 0;     // the same, first shown after cycle kPlayTakenShown of the take
  std::array<uint64_t, kPlayTakenShown + 1> taken_after{};  // the others by cycle of the take, earlier in 0
  uint64_t skip_reads = 0;         // starting past lines taken before them
  uint64_t second_line_reads = 0;  // the same, shown for the rest of a read of contiguous lines
  uint64_t lines_buffered = 0;
  uint64_t error_lines = 0;
  uint64_t takes = 0;
  uint64_t misses = 0;
  uint64_t frames_started = 0;
  uint64_t frames_done = 0;
  uint64_t parked_frames = 0;
  uint64_t ring_frames = 0;
  uint64_t switches = 0;
  int max_reserved = 0;
  int max_outstanding = 0;
  int outstanding_at_disable = 0;
  uint64_t faults = 0;
};

// ---------------------------------------------------------------------------
// Model
// ---------------------------------------------------------------------------
class PlayModel {
 public:
  using Memory = std::function<uint8_t(uint32_t addr)>;
  using Report = std::function<void(uint64_t cycle, const std::string& text)>;

  PlayModel(const Params& params, Memory memory, Report report);

  // One cycle, before the event input model steps the same cycle
  PlayOut step(const PlayIn& in, uint64_t cycle);

  // State after the last step
  bool enabled() const { return enabled_; }
  bool source() const { return window_; }
  bool busy() const { return enabled_ || !reads_.empty() || ar_pending_; }
  int outstanding() const { return static_cast<int>(reads_.size()); }
  uint64_t taken() const { return taken_; }
  int buffered(uint64_t cycle) const;
  const PlayRegs& held() const { return held_; }
  const PlayStats& stats() const { return stats_; }
  const std::map<std::string, uint64_t>& rule_faults() const { return rule_faults_; }
  uint32_t line_address(uint64_t line) const;
  uint32_t store_of(uint64_t frame) const;

 private:
  struct Read {
    uint64_t line;
    uint32_t first_beat;
    uint32_t beats;
    uint32_t sent;
    bool current;  // belongs to the running enable
  };
  struct Line {
    uint32_t address = 0;
    uint32_t beats = 0;
    bool error = false;
    bool complete = false;
    uint64_t done = 0;
    std::array<int16_t, kMaxFeatures> features{};
  };

  void reset();
  void fault(uint64_t cycle, const std::string& rule, const std::string& text);
  void add_candidate();
  std::map<uint32_t, int> allowed_stores(uint64_t frame) const;
  void skip_taken(uint32_t address);
  void accept_read(const PlayPins& pins, uint64_t cycle);
  void check_taken(const PlayPins& pins, uint64_t cycle, uint64_t first_line, uint32_t first_beat, uint64_t last_line);
  uint32_t group_size(uint64_t line) const;
  void count_group(uint64_t expected, uint32_t count);
  void accept_beat(const PlayPins& pins, uint64_t cycle, PlayOut& out);
  void take(uint64_t cycle, PlayOut& out);
  std::string where(uint64_t line, uint32_t beat) const;

  Params params_;
  int beats_;
  Memory memory_;
  Report report_;

  // enable
  PlayRegs regs_;
  bool enabled_ = false;
  PlayRegs held_;
  bool source_ = false;
  bool window_ = false;  // the crossing in the event window came from playback

  // reads, in AR order
  std::deque<Read> reads_;
  bool ar_pending_ = false;
  bool ar_pending_current_ = false;
  uint64_t ar_shown_ = 0;  // first cycle of the request on the pins
  uint64_t next_line_ = 0;
  uint32_t next_beat_ = 0;

  // frame stores, fixed at the first read of each frame
  // and chosen from the stores that the park settings allowed since the
  // first read of the frame before (bit 0 ring position, bit 1 park store)
  std::map<uint64_t, uint32_t> stores_;
  std::map<uint32_t, int> candidates_;
  uint64_t candidate_frame_ = 0;

  // lines from the next one to take up to the last one read
  std::map<uint64_t, Line> lines_;
  uint64_t taken_ = 0;
  std::map<uint64_t, uint64_t> take_cycles_;  // cycle 0 of each take from the next line to read on

  PlayStats stats_;
  std::map<std::string, uint64_t> rule_faults_;
};

}  // namespace etn

#endif  // ETN_PLAY_MODEL_H
