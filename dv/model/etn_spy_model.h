// =============================================================================
// etn_spy_model.h : transaction-level model of the spy capture
// =============================================================================

#ifndef ETN_SPY_MODEL_H
#define ETN_SPY_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

namespace etn {

// ---------------------------------------------------------------------------
// Fixed values
// ---------------------------------------------------------------------------
constexpr int      kSpyBuffer      = 256;  // line buffer, beats
constexpr int      kSpyAdmission   = 12;   // admission cycle within the crossing
constexpr int      kSpyMaxFrames   = 32;
constexpr uint32_t kSpyPage        = 4096;
constexpr uint32_t kSpyBeat        = 16;
constexpr uint32_t kSpyId          = 2;
constexpr uint64_t kSpyStartWithin = 2;  // SPY_START after the admission cycle
constexpr uint64_t kSpySettle      = 4;  // response events, not bounded by the interface

// status record fields
constexpr int kRecordFrame  = 0;
constexpr int kRecordBx     = 32;
constexpr int kRecordOrbit  = 44;
constexpr int kRecordLines  = 64;
constexpr int kRecordTrunc  = 80;
constexpr int kRecordWerr   = 81;
constexpr int kRecordScores = 82;
constexpr int kRecordParked = 83;

using Beat = std::array<uint8_t, 16>;

// Register state in force in the admission cycle
struct SpyRegs {
  bool enable = false;
  bool scores = false;
  bool park = false;
  uint32_t base = 0;
  uint32_t stride = 0;
  uint32_t lines = 0;
  uint32_t frames = 0;
  uint32_t park_store = 0;
  uint32_t stat_base = 0;
};

// Register and interrupt events, raised at the end of a cycle from..to
enum class SpyEventKind { Start, Done, Error, Skip, Open, Finish, FrameNumber };

struct SpyEvent {
  SpyEventKind kind;
  uint64_t from;
  uint64_t to;
  uint32_t value;
};

// A frame as the model closed it, kept for the scenario checks
struct SpyFrameInfo {
  uint64_t serial = 0;
  uint32_t number = 0;
  uint32_t store = 0;
  uint64_t first_seq = 0;
  uint32_t lines = 0;
  uint32_t planned = 0;
  bool truncated = false;
  bool werr = false;
  bool scores = false;
  bool parked = false;
  bool status_error = false;
  uint32_t status_addr = 0;
  uint64_t open_cycle = 0;
  uint64_t done_cycle = 0;
  bool done = false;
};

struct SpyStats {
  uint64_t admitted = 0;
  uint64_t opened = 0;
  uint64_t skipped = 0;
  uint64_t truncated = 0;
  uint64_t done = 0;
  uint64_t line_beats = 0;
  uint64_t status_beats = 0;
  uint64_t line_bursts = 0;
  uint64_t split_lines = 0;
  uint64_t lines_compared = 0;
  uint64_t write_errors = 0;
  uint64_t max_outstanding = 0;
  uint64_t max_occupancy = 0;
};

// ---------------------------------------------------------------------------
// Model
// ---------------------------------------------------------------------------
// Calls within one cycle: admit() or release() for the crossing of that
// cycle, then aw(), w() and b() for the handshakes of the cycle, in this
// order, so a W beat can belong to an AW accepted in the same cycle. W beats
// may also lead their AW, and are then placed on the next burst in order.
class SpyModel {
 public:
  using Report = std::function<void(uint64_t cycle, const std::string& text)>;

  SpyModel(int beats, Report report);
  void reset();

  void admit(uint64_t cycle, uint64_t seq, const SpyRegs& regs, bool from_play);
  void release(uint64_t cycle, uint64_t seq, const Beat& word, const std::vector<int16_t>& features);
  void aw(uint64_t cycle, uint32_t id, uint32_t addr, uint32_t len);
  void w(uint64_t cycle, const Beat& data, uint32_t strb, bool last);
  void b(uint64_t cycle, uint32_t id, uint32_t resp);

  // events since the last call
  std::vector<SpyEvent> take_events();

  bool active() const { return active_; }
  bool frame_open() const { return open_; }
  bool writes_pending() const { return !frames_.empty() || !bursts_.empty() || !leading_.empty(); }
  bool idle() const { return !active_ && frames_.empty() && bursts_.empty() && leading_.empty(); }
  uint64_t occupancy() const { return reserved_ - drained_; }
  uint64_t outstanding() const { return outstanding_; }
  uint64_t next_start() const { return next_start_; }
  uint64_t last_seq() const { return last_seq_; }
  uint32_t held_lines() const { return held_.lines; }
  const SpyStats& stats() const { return stats_; }
  const std::vector<SpyFrameInfo>& history() const { return history_; }
  std::vector<SpyFrameInfo> unfinished() const;

  static uint64_t field(const Beat& beat, int lsb, int width);
  static void set_field(Beat& beat, int lsb, int width, uint64_t value);

 private:
  struct Line {
    uint64_t seq = 0;
    uint32_t addr = 0;
    int beats = 0;
    int bursts = 1;
    bool released = false;
    std::vector<Beat> expected;
    std::vector<Beat> written;
    std::vector<bool> seen;
  };
  struct Frame {
    SpyFrameInfo info;
    SpyRegs regs;
    uint64_t boundary_seq = 0;
    uint64_t boundary_cycle = 0;
    std::vector<Line> lines;
    int bursts = 0;
    int responses = 0;
    bool closed = false;
    bool status_issued = false;
    bool status_written = false;
    bool from_play = false;
    Beat first_word{};
  };
  enum class Kind { Line, Status, Stray };
  struct Burst {
    Kind kind = Kind::Stray;
    uint64_t frame = 0;
    int line = 0;
    int first = 0;
    int beats = 0;
    int received = 0;
    uint32_t addr = 0;
    uint64_t last_cycle = 0;
  };

  Frame* find(uint64_t serial);
  void open_frame(uint64_t cycle, uint64_t seq, const SpyRegs& regs, bool scores, bool from_play);
  void admit_line(uint64_t seq, Frame& frame);
  void close(Frame& frame);
  bool finished(const Frame& frame) const { return frame.closed && frame.responses == frame.bursts; }
  Frame* status_candidate();
  Burst* claim(uint64_t cycle, const Beat& data);
  std::string describe(const Burst& burst);
  Beat record_of(const Frame& frame) const;
  void compare_lines(uint64_t cycle, Frame& frame);
  void check_record(uint64_t cycle, Frame& frame, const Beat& data);
  uint64_t drained_before(uint64_t cycle);
  void event(SpyEventKind kind, uint64_t from, uint64_t to, uint32_t value = 0);
  std::string name(const Frame& frame) const;

  int beats_;
  Report report_;

  // buffer
  uint64_t reserved_ = 0;
  uint64_t drained_ = 0;
  uint64_t drained_base_ = 0;
  std::deque<std::pair<uint64_t, uint64_t>> drain_log_;

  // frame sequencing
  bool active_ = false;
  bool open_ = false;
  bool have_seq_ = false;
  uint64_t last_seq_ = 0;
  uint64_t next_start_ = 0;
  uint32_t number_ = 0;
  uint32_t position_ = 0;  // ring position of the last frame opened
  uint64_t serial_ = 0;
  SpyRegs held_;
  bool held_scores_ = false;

  // frames not yet done, oldest first
  std::deque<Frame> frames_;
  std::map<uint64_t, std::pair<uint64_t, int>> waiting_;  // seq -> frame, line
  std::deque<Burst> expected_;                            // line bursts in write order
  std::deque<Burst> bursts_;                              // accepted, awaiting W or B
  std::deque<Burst> leading_;                             // W beats ahead of their AW
  uint64_t outstanding_ = 0;

  std::vector<SpyEvent> events_;
  std::vector<SpyFrameInfo> history_;
  SpyStats stats_;
};

}  // namespace etn

#endif  // ETN_SPY_MODEL_H
