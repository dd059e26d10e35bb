// =============================================================================
// stream_driver.h : event stream and orbit marker
// =============================================================================

#ifndef STREAM_DRIVER_H
#define STREAM_DRIVER_H

#include <array>
#include <climits>
#include <cstdint>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

// ---------------------------------------------------------------------------
// Event lines
// ---------------------------------------------------------------------------
enum class EventOp { Ok, Gap, Short, Long, Late, Miss, SofOpen, Extra, Stray };

struct EventLine {
  EventOp op = EventOp::Ok;
  int start = 0;  // first phase of ok and okN
  std::vector<int16_t> features;
};

class EventFile {
 public:
  // Returns false and sets error on any line that does not parse
  bool load(const std::string& path, int features, std::string& error);

  // Generator kinds: valid, mixed, errors, ties (needs cuts)
  bool generate(const std::string& kind, int lines, int features,
                const std::vector<std::array<int16_t, 127>>& cuts, std::mt19937_64& rng, std::string& error);

  const std::vector<EventLine>& lines() const { return lines_; }
  size_t size() const { return lines_.size(); }

 private:
  std::vector<EventLine> lines_;
};

// ---------------------------------------------------------------------------
// Pins
// ---------------------------------------------------------------------------
struct StreamPins {
  bool orbit = false;
  bool tvalid = false;
  std::array<uint8_t, 16> tdata{};
  bool tuser = false;
  bool tlast = false;
};

// ---------------------------------------------------------------------------
// Driver
// ---------------------------------------------------------------------------
class StreamDriver {
 public:
  // The marker pin leads the timebase by marker_lead cycles, the stage
  // between the pin and the timebase.
  StreamDriver(const EventFile& events, int features, int marker_lead);

  // Phase 0 of the lock crossing falls on lock_cycle, so its marker is on the
  // pin marker_lead cycles earlier. Crossings before it (prelock of them)
  // carry events too, which the block must ignore.
  void start(uint64_t lock_cycle, uint32_t orbit_len, int prelock = 0);
  void stop() { running_ = false; }
  bool running() const { return running_; }
  uint64_t lock_cycle() const { return lock_cycle_; }

  // markers, by the crossing and phase at which the timebase takes them
  void skip_marker(int64_t crossing) { skipped_.insert(crossing); }
  void extra_marker(int64_t crossing, int phase) { extra_.insert({crossing, phase}); }

  // Crossings from this one on take the op given instead of their line's
  void force(int64_t crossing, EventOp op, int start = 0) {
    force_from_ = crossing;
    force_op_ = op;
    force_start_ = start;
  }
  void release() { force_from_ = INT64_MAX; }

  void drive(StreamPins& pins, uint64_t cycle);

  int64_t crossing(uint64_t cycle) const;
  size_t line_of(int64_t crossing) const;

 private:
  struct Slot {
    bool valid = false;
    int beat = 0;  // feature beat, -1 for a beat of zeros
    bool sof = false;
    bool last = false;
  };

  void plan(int64_t crossing);

  bool marker(uint64_t cycle) const;

  const EventFile& events_;
  int beats_;
  int marker_lead_;
  bool running_ = false;
  uint64_t lock_cycle_ = 0;
  uint32_t orbit_len_ = 3564;
  int prelock_ = 0;
  int64_t force_from_ = INT64_MAX;
  EventOp force_op_ = EventOp::Ok;
  int force_start_ = 0;
  std::set<int64_t> skipped_;
  std::set<std::pair<int64_t, int>> extra_;

  int64_t planned_ = INT64_MIN;
  std::array<Slot, 10> slots_{};
  const EventLine* line_ = nullptr;
};

#endif  // STREAM_DRIVER_H
