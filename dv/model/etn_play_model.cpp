// =============================================================================
// etn_play_model.cpp : playback unit model and read checker
// =============================================================================

#include "etn_play_model.h"

#include <algorithm>
#include <cstdio>

namespace etn {

namespace {

constexpr uint32_t kBeatBytes  = 16;
constexpr uint32_t kPage       = 4096;
constexpr uint32_t kBurstIncr  = 1;
constexpr uint32_t kSize16     = 4;
constexpr uint32_t kLowBits    = 0xFu;
constexpr uint32_t kLinesMask  = 0xFFFFu;
constexpr uint32_t kFramesMask = 0x3Fu;
constexpr uint32_t kParkMask   = 0x1Fu;
constexpr uint32_t kMaxFrames  = 32;
constexpr uint32_t kRespOkay   = 0;
constexpr int      kRing       = 1;
constexpr int      kParked     = 2;
constexpr uint64_t kShownFaults = 3;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

PlayModel::PlayModel(const Params& params, Memory memory, Report report)
    : params_(params), beats_(params.features / 8), memory_(std::move(memory)), report_(std::move(report)) {}

void PlayModel::reset() {
  regs_ = PlayRegs{};
  enabled_ = false;
  held_ = PlayRegs{};
  source_ = false;
  window_ = false;
  reads_.clear();
  ar_pending_ = false;
  ar_pending_current_ = false;
  next_line_ = 0;
  next_beat_ = 0;
  stores_.clear();
  candidates_.clear();
  candidate_frame_ = 0;
  lines_.clear();
  taken_ = 0;
  take_cycles_.clear();
}

// A rule broken by every read of a kind would flood the log, so each rule is
// shown a few times and then only counted.
void PlayModel::fault(uint64_t cycle, const std::string& rule, const std::string& text) {
  stats_.faults++;
  uint64_t count = ++rule_faults_[rule];
  if (count <= kShownFaults) report_(cycle, "playback: " + text);
  if (count == kShownFaults) report_(cycle, "playback: further faults of this kind are counted only");
}

// ---------------------------------------------------------------------------
// Addresses
// ---------------------------------------------------------------------------
uint32_t PlayModel::store_of(uint64_t frame) const {
  auto found = stores_.find(frame);
  if (found != stores_.end()) return found->second;
  return held_.frames ? static_cast<uint32_t>(frame % held_.frames) : 0;
}

uint32_t PlayModel::line_address(uint64_t line) const {
  if (!held_.lines) return held_.base;
  uint64_t frame = line / held_.lines;
  uint32_t index = static_cast<uint32_t>(line % held_.lines);
  return held_.base + store_of(frame) * held_.lines * held_.stride + index * held_.stride;
}

std::string PlayModel::where(uint64_t line, uint32_t beat) const {
  std::string text = "line " + std::to_string(line);
  if (held_.lines)
    text += " (frame " + std::to_string(line / held_.lines) + " line " + std::to_string(line % held_.lines) + ")";
  if (beat) text += " from beat " + std::to_string(beat);
  return text;
}

int PlayModel::buffered(uint64_t cycle) const {
  int count = 0;
  for (const auto& entry : lines_)
    if (entry.second.complete && entry.second.done + kPlayBufferDelay <= cycle) count++;
  return count;
}

// Each cycle of the window adds the store its park settings select
void PlayModel::add_candidate() {
  if (regs_.park_mode)
    candidates_[regs_.park & kParkMask] |= kParked;
  else
    candidates_[static_cast<uint32_t>(candidate_frame_ % held_.frames)] |= kRing;
}

// The stores open to a frame not read yet. A frame taken whole before any of
// its reads was issued is never read, so the frame after it can be the next
// one read. Its ring position is one further on, and the park stores are
// those of the same window.
std::map<uint32_t, int> PlayModel::allowed_stores(uint64_t frame) const {
  std::map<uint32_t, int> allowed;
  for (const auto& entry : candidates_) {
    if (entry.second & kParked) allowed[entry.first] |= kParked;
    if (entry.second & kRing) allowed[static_cast<uint32_t>(frame % held_.frames)] |= kRing;
  }
  return allowed;
}

// ---------------------------------------------------------------------------
// Read requests
// ---------------------------------------------------------------------------
void PlayModel::skip_taken(uint32_t address) {
  uint32_t frame_bytes = held_.lines * held_.stride;
  for (uint64_t line = next_line_; line <= taken_; line++) {
    uint64_t frame = line / held_.lines;
    uint32_t offset = static_cast<uint32_t>(line % held_.lines) * held_.stride;
    auto known = stores_.find(frame);
    bool hit = false;
    uint32_t store = 0;
    int kind = 0;
    if (known != stores_.end()) {
      hit = held_.base + known->second * frame_bytes + offset == address;
      store = known->second;
    } else {
      for (const auto& entry : allowed_stores(frame))
        if (held_.base + entry.first * frame_bytes + offset == address) {
          hit = true;
          store = entry.first;
          kind = entry.second;
        }
    }
    if (!hit) continue;
    if (line == next_line_) return;
    stats_.skipped_lines += line - next_line_;
    next_line_ = line;
    if (known == stores_.end()) {
      stores_[frame] = store;
      if (kind == kParked) stats_.parked_frames++;
      if (kind == kRing) stats_.ring_frames++;
      candidate_frame_ = frame + 1;
      candidates_.clear();
      add_candidate();
    }
    return;
  }
}

void PlayModel::accept_read(const PlayPins& pins, uint64_t cycle) {
  uint32_t count = pins.arlen + 1;
  stats_.reads++;
  if (pins.arburst != kBurstIncr || pins.arsize != kSize16)
    fault(cycle, "attributes", "read at " + hex(pins.araddr) + " with ARBURST " + std::to_string(pins.arburst) +
                                   " ARSIZE " + std::to_string(pins.arsize) + ", expected INCR of 16 bytes");
  if (count > kPlayMaxBeats)
    fault(cycle, "length", "read at " + hex(pins.araddr) + " of " + std::to_string(count) + " beats");
  if (!ar_pending_current_) {
    reads_.push_back({0, 0, count, 0, false});
    return;
  }

  // Lines already taken are never played, so a read may leave them out and
  // start at a later line up to the next one to take.
  uint64_t expected_line = next_line_;
  bool skipped = false;
  if (next_beat_ == 0 && next_line_ < taken_) {
    skip_taken(pins.araddr);
    skipped = next_line_ != expected_line;
  }

  // store of a frame, at its first read
  uint64_t frame = next_line_ / held_.lines;
  if (next_beat_ == 0 && next_line_ % held_.lines == 0 && frame == candidate_frame_) {
    uint32_t frame_bytes = held_.lines * held_.stride;
    auto chosen = candidates_.end();
    for (auto it = candidates_.begin(); it != candidates_.end(); ++it)
      if (held_.base + it->first * frame_bytes == pins.araddr) chosen = it;
    if (chosen == candidates_.end()) {
      std::string allowed;
      for (const auto& entry : candidates_)
        allowed += " " + std::to_string(entry.first) + " (" + hex(held_.base + entry.first * frame_bytes) + ")";
      fault(cycle, "store", "first read of frame " + std::to_string(frame) + " at " + hex(pins.araddr) +
                       ", expected the start of store" + allowed);
      chosen = candidates_.begin();
    }
    stores_[frame] = chosen->first;
    if (chosen->second == kParked) stats_.parked_frames++;
    if (chosen->second == kRing) stats_.ring_frames++;
    stores_.erase(stores_.begin(), stores_.lower_bound(taken_ / held_.lines));
    candidate_frame_++;
    candidates_.clear();
    add_candidate();
  }

  // the next beats in line order, whole lines or one side of a 4 KB boundary
  uint32_t expected = line_address(next_line_) + next_beat_ * kBeatBytes;
  if (pins.araddr != expected)
    fault(cycle, "address", "read at " + hex(pins.araddr) + " for " + where(next_line_, next_beat_) + ", expected " +
                     hex(expected));
  uint32_t page_left = (kPage - expected % kPage) / kBeatBytes;
  uint32_t line_left = static_cast<uint32_t>(beats_) - next_beat_;
  uint32_t index = static_cast<uint32_t>(next_line_ % held_.lines);
  std::string what = "read at " + hex(pins.araddr) + " of " + std::to_string(count) + " beats for " +
                     where(next_line_, next_beat_);
  if (page_left < line_left) {
    if (count != page_left)
      fault(cycle, "split", what + ": the line crosses 4 KB after " + std::to_string(page_left) +
                       " beats, so the burst must end there");
    stats_.split_reads++;
  } else if (count < line_left) {
    fault(cycle, "part", what + " ends inside the line away from a 4 KB boundary");
  } else if (count > line_left) {
    uint32_t contiguous = kBeatBytes * static_cast<uint32_t>(beats_);
    uint32_t lines = (next_beat_ + count + beats_ - 1) / beats_;
    if (next_beat_) fault(cycle, "joined", what + " joins the end of a split line to the next line");
    if (held_.stride != contiguous)
      fault(cycle, "stride",
            what + " holds several lines with PLAY_STRIDE " + hex(held_.stride) + ", not " + hex(contiguous));
    if ((next_beat_ + count) % beats_) fault(cycle, "whole", what + " ends inside a line");
    if (index + lines > held_.lines) fault(cycle, "frames", what + " holds lines of two frames");
    if (count > page_left) fault(cycle, "page", what + " crosses a 4 KB boundary");
    stats_.multi_line_reads++;
  }

  if (skipped) count_group(expected_line, count);
  Read read{next_line_, next_beat_, count, 0, true};
  uint64_t first = next_line_ * beats_ + next_beat_;
  uint64_t last_line = (first + count - 1) / beats_;
  check_taken(pins, cycle, read.line, read.first_beat, last_line);
  next_line_ = (first + count) / beats_;
  next_beat_ = static_cast<uint32_t>((first + count) % beats_);
  for (uint64_t line = read.line; line <= last_line; line++)
    if (line >= taken_ && !lines_.count(line)) lines_[line].address = line_address(line);

  // Space is counted as freed when a line is taken, which is the earliest a
  // design can free it.
  int reserved = static_cast<int>(static_cast<int64_t>(last_line + 1) - static_cast<int64_t>(taken_));
  stats_.max_reserved = std::max(stats_.max_reserved, reserved);
  if (reserved > kPlayBufferLines)
    fault(cycle, "space", what + " reserves " + std::to_string(reserved) + " lines, above the " +
                     std::to_string(kPlayBufferLines) + "-line buffer");
  reads_.push_back(read);
  stats_.max_outstanding = std::max(stats_.max_outstanding, static_cast<int>(reads_.size()));
  take_cycles_.erase(take_cycles_.begin(), take_cycles_.lower_bound(next_line_));
}

// A line taken before its read is issued is not read. The second burst of a
// line split at 4 KB belongs to a read already issued, so only the lines
// that start in the burst are checked.
void PlayModel::check_taken(const PlayPins& pins, uint64_t cycle, uint64_t first_line, uint32_t first_beat,
                            uint64_t last_line) {
  uint64_t line = first_beat ? first_line + 1 : first_line;
  uint64_t worst = 0;
  uint64_t worst_line = 0;
  bool taken = false;
  for (; line <= last_line && line < taken_; line++) {
    auto found = take_cycles_.find(line);
    if (found == take_cycles_.end()) continue;
    uint64_t after = ar_shown_ >= found->second ? ar_shown_ - found->second : 0;
    if (!taken || after > worst) {
      worst = after;
      worst_line = line;
    }
    taken = true;
  }
  if (!taken) return;
  stats_.taken_reads++;
  if (worst <= kPlayTakenShown) {
    stats_.taken_after[worst]++;
    return;
  }
  stats_.late_reads++;
  fault(cycle, "taken", "read at " + hex(pins.araddr) + " first shown in cycle " + std::to_string(ar_shown_) +
                            " carries " + where(worst_line, 0) + ", whose take had its cycle 0 in cycle " +
                            std::to_string(ar_shown_ - worst) + ", so it was first shown in cycle " +
                            std::to_string(worst) + " of the take, after cycle " + std::to_string(kPlayTakenShown));
}

// Lines in the read of contiguous lines that starts at a line, as many whole
// lines as fit in 16 beats before the frame end and the next 4 KB boundary,
// or the line alone when it crosses the boundary
uint32_t PlayModel::group_size(uint64_t line) const {
  uint32_t index = static_cast<uint32_t>(line % held_.lines);
  uint32_t page_left = (kPage - line_address(line) % kPage) / kBeatBytes;
  uint32_t fit = page_left < static_cast<uint32_t>(beats_) ? 1 : page_left / beats_;
  return std::min({static_cast<uint32_t>(kPlayMaxBeats / beats_), fit, held_.lines - index});
}

// A read that starts past taken lines holds the rest of a request made for
// the line before it when its length is that of such a request and not that
// of a request made at its own first line.
void PlayModel::count_group(uint64_t expected, uint32_t count) {
  stats_.skip_reads++;
  if (held_.stride != kBeatBytes * static_cast<uint32_t>(beats_) || next_line_ % held_.lines == 0) return;
  uint32_t size = group_size(next_line_ - 1);
  if (next_line_ - 1 < expected || size < 2) return;
  if (count == (size - 1) * static_cast<uint32_t>(beats_) && group_size(next_line_) != size - 1)
    stats_.second_line_reads++;
}

// ---------------------------------------------------------------------------
// Read beats
// ---------------------------------------------------------------------------
void PlayModel::accept_beat(const PlayPins& pins, uint64_t cycle, PlayOut& out) {
  if (reads_.empty()) {
    fault(cycle, "beat", "read beat with RID 1 and no playback read outstanding");
    return;
  }
  Read& head = reads_.front();
  bool error = pins.rresp != kRespOkay;
  bool last = head.sent + 1 == head.beats;
  if (pins.rlast != last)
    fault(cycle, "rlast", "RLAST " + std::to_string(pins.rlast) + " on beat " + std::to_string(head.sent) + " of a " +
                     std::to_string(head.beats) + "-beat read");
  stats_.beats++;

  if (!head.current) {
    stats_.dropped_beats++;
    if (error) out.drained_read_error = true;
  } else {
    if (error) out.read_error = true;
    uint64_t position = head.line * beats_ + head.first_beat + head.sent;
    uint64_t number = position / beats_;
    uint32_t beat = static_cast<uint32_t>(position % beats_);
    auto found = lines_.find(number);
    if (found == lines_.end()) {
      stats_.dropped_beats++;
    } else {
      Line& line = found->second;
      line.beats++;
      line.error = line.error || error;
      if (beat == static_cast<uint32_t>(beats_) - 1) {
        line.complete = true;
        line.done = cycle;
        stats_.lines_buffered++;
        if (line.error) stats_.error_lines++;
        for (int f = 0; f < params_.features; f++) {
          uint32_t at = line.address + 2 * static_cast<uint32_t>(f);
          line.features[f] = static_cast<int16_t>(memory_(at) | (memory_(at + 1) << 8));
        }
      }
    }
  }
  head.sent++;
  if (head.sent == head.beats) reads_.pop_front();
}

// ---------------------------------------------------------------------------
// Lines taken at cycle 0
// ---------------------------------------------------------------------------
void PlayModel::take(uint64_t cycle, PlayOut& out) {
  if (!source_) {
    if (!enabled_ || buffered(cycle) < kPlaySwitchLines) return;
    source_ = true;
    stats_.switches++;
  }
  uint64_t line = taken_++;
  take_cycles_[line] = cycle;
  out.take = true;
  out.line = line;
  out.frame = line / held_.lines;
  out.index = static_cast<uint32_t>(line % held_.lines);
  out.address = line_address(line);
  out.frame_start = out.index == 0;
  out.frame_done = out.index + 1 == held_.lines;

  // A line still in flight is taken all the same and its beats are dropped
  auto found = lines_.find(line);
  if (found != lines_.end()) {
    const Line& entry = found->second;
    out.ready = entry.complete && entry.done + kPlayBufferDelay <= cycle && !entry.error;
    if (out.ready) out.features = entry.features;
    lines_.erase(found);
  }
  out.miss = !out.ready;
  stats_.takes++;
  if (out.miss) stats_.misses++;
  if (out.frame_start) stats_.frames_started++;
  if (out.frame_done) stats_.frames_done++;
}

// ---------------------------------------------------------------------------
// Cycle
// ---------------------------------------------------------------------------
PlayOut PlayModel::step(const PlayIn& in, uint64_t cycle) {
  PlayOut out;
  if (!in.rst_n) {
    reset();
    return out;
  }
  regs_ = in.regs;
  const PlayPins& pins = in.pins;

  // The disable is seen in the cycle after the write, so a crossing starting
  // here already comes from the stream. The crossing already in its window
  // stays a playback crossing, and PLAY_SRC with it, up to the next cycle 0.
  if (enabled_ && !regs_.enable) {
    enabled_ = false;
    source_ = false;
    lines_.clear();
    take_cycles_.clear();
    candidates_.clear();
    for (Read& read : reads_) read.current = false;
    ar_pending_current_ = false;
    stats_.outstanding_at_disable = static_cast<int>(reads_.size()) + (ar_pending_ ? 1 : 0);
    out.disabled = true;
  }
  uint32_t frames = regs_.frames & kFramesMask;
  if (!enabled_ && regs_.enable && (regs_.lines & kLinesMask) >= 1 && frames >= 1 && frames <= kMaxFrames &&
      reads_.empty() && !ar_pending_) {
    enabled_ = true;
    held_.enable = true;
    held_.base = regs_.base & ~kLowBits;
    held_.stride = regs_.stride & ~kLowBits;
    held_.lines = regs_.lines & kLinesMask;
    held_.frames = frames;
    next_line_ = 0;
    next_beat_ = 0;
    taken_ = 0;
    lines_.clear();
    take_cycles_.clear();
    stores_.clear();
    candidates_.clear();
    candidate_frame_ = 0;
    stats_.enables++;
    out.enabled = true;
  }
  if (enabled_) add_candidate();

  if (in.crossing_start) {
    take(cycle, out);
    window_ = out.take;
  }

  // read requests, held until ARREADY
  bool request = pins.arvalid && pins.arid == kPlayReadId;
  if (request && !ar_pending_) {
    if (!enabled_)
      fault(cycle, "stopped", "read request at " + hex(pins.araddr) + " presented while playback is " +
                       (busy() ? "draining after a disable" : "not enabled"));
    ar_pending_current_ = enabled_;
    ar_shown_ = cycle;
  }
  if (request && pins.arready) accept_read(pins, cycle);
  ar_pending_ = request && !pins.arready;

  if (pins.rvalid && pins.rready && pins.rid == kPlayReadId) accept_beat(pins, cycle, out);
  return out;
}

}  // namespace etn
