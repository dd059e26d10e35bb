// =============================================================================
// etn_spy_model.cpp : transaction-level model of the spy capture
// =============================================================================

#include "etn_spy_model.h"

#include <algorithm>
#include <cstdio>

namespace etn {

namespace {

constexpr int kPhases     = 10;
constexpr int kFieldPlay  = 111;
constexpr int kFieldBx    = 80;
constexpr int kFieldOrbit = 92;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string beat_text(const Beat& beat) {
  std::string text = "0x";
  char digits[4];
  for (int j = 15; j >= 0; --j) {
    std::snprintf(digits, sizeof digits, "%02x", beat[static_cast<size_t>(j)]);
    text += digits;
  }
  return text;
}

bool in_range(const SpyRegs& regs) {
  return regs.lines >= 1 && regs.frames >= 1 && regs.frames <= static_cast<uint32_t>(kSpyMaxFrames);
}

bool error_response(uint32_t resp) { return resp == 2 || resp == 3; }

}  // namespace

SpyModel::SpyModel(int beats, Report report) : beats_(beats), report_(std::move(report)) {}

uint64_t SpyModel::field(const Beat& beat, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((beat[static_cast<size_t>(bit / 8)] >> (bit % 8)) & 1u) value |= uint64_t{1} << i;
  }
  return value;
}

void SpyModel::set_field(Beat& beat, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    auto& byte = beat[static_cast<size_t>(bit / 8)];
    if ((value >> i) & 1u)
      byte = static_cast<uint8_t>(byte | (1u << (bit % 8)));
    else
      byte = static_cast<uint8_t>(byte & ~(1u << (bit % 8)));
  }
}

// A reset abandons every frame and line. Frame serials, the history and the
// statistics run on, so a scenario can look back across the reset.
void SpyModel::reset() {
  reserved_ = 0;
  drained_ = 0;
  drained_base_ = 0;
  drain_log_.clear();
  active_ = false;
  open_ = false;
  have_seq_ = false;
  last_seq_ = 0;
  next_start_ = 0;
  number_ = 0;
  position_ = 0;
  held_ = SpyRegs{};
  held_scores_ = false;
  frames_.clear();
  waiting_.clear();
  expected_.clear();
  bursts_.clear();
  leading_.clear();
  outstanding_ = 0;
  events_.clear();
}

std::vector<SpyEvent> SpyModel::take_events() {
  std::vector<SpyEvent> taken;
  taken.swap(events_);
  return taken;
}

std::vector<SpyFrameInfo> SpyModel::unfinished() const {
  std::vector<SpyFrameInfo> frames;
  for (const Frame& frame : frames_) frames.push_back(frame.info);
  return frames;
}

void SpyModel::event(SpyEventKind kind, uint64_t from, uint64_t to, uint32_t value) {
  events_.push_back({kind, from, to, value});
}

SpyModel::Frame* SpyModel::find(uint64_t serial) {
  for (Frame& frame : frames_)
    if (frame.info.serial == serial) return &frame;
  return nullptr;
}

std::string SpyModel::name(const Frame& frame) const {
  return "spy frame " + std::to_string(frame.info.number) + " (store " + std::to_string(frame.info.store) +
         ", crossings " + std::to_string(frame.info.first_seq) + " on)";
}

// Line beats accepted on W in cycles up to two before the given cycle
uint64_t SpyModel::drained_before(uint64_t cycle) {
  uint64_t limit = cycle >= 2 ? cycle - 2 : 0;
  while (!drain_log_.empty() && drain_log_.front().first <= limit) {
    drained_base_ = drain_log_.front().second;
    drain_log_.pop_front();
  }
  return drained_base_;
}

// =============================================================================
// Admission
// =============================================================================
void SpyModel::admit(uint64_t cycle, uint64_t seq, const SpyRegs& regs, bool from_play) {
  if (have_seq_ && seq != last_seq_ + 1)
    report_(cycle, "spy model: admission of crossing " + std::to_string(seq) + " follows crossing " +
                       std::to_string(last_seq_));
  have_seq_ = true;
  last_seq_ = seq;
  uint64_t occupancy = reserved_ - drained_before(cycle);
  stats_.max_occupancy = std::max(stats_.max_occupancy, occupancy);

  // frame boundary
  bool start = false;
  if (!active_) {
    if (!regs.enable || !in_range(regs)) return;
    active_ = true;
    number_ = 0;
    position_ = 0;
    start = true;
  } else if (seq == next_start_) {
    open_ = false;
    if (!regs.enable || !in_range(regs)) {
      active_ = false;
      return;
    }
    start = true;
  }

  if (start) {
    held_ = regs;
    held_scores_ = regs.scores || from_play;
    next_start_ = seq + regs.lines;
    uint64_t slot = held_scores_ ? 1 : static_cast<uint64_t>(beats_ + 1);
    if (occupancy + slot > static_cast<uint64_t>(kSpyBuffer)) {
      ++stats_.skipped;
      event(SpyEventKind::Skip, cycle, cycle + kSpyStartWithin);
      event(SpyEventKind::Error, cycle, cycle + kSpyStartWithin);
      return;
    }
    open_frame(cycle, seq, regs, held_scores_, from_play);
  } else {
    if (!open_) return;
    uint64_t slot = held_scores_ ? 1 : static_cast<uint64_t>(beats_ + 1);
    if (occupancy + slot > static_cast<uint64_t>(kSpyBuffer)) {
      Frame& frame = frames_.back();
      frame.info.truncated = true;
      ++stats_.truncated;
      event(SpyEventKind::Error, cycle, cycle + kSpyStartWithin);
      close(frame);
      return;
    }
  }

  Frame& frame = frames_.back();
  admit_line(seq, frame);
  if (seq + 1 == next_start_) close(frame);
}

void SpyModel::open_frame(uint64_t cycle, uint64_t seq, const SpyRegs& regs, bool scores, bool from_play) {
  Frame frame;
  frame.regs = regs;
  frame.info.serial = serial_++;
  frame.info.number = number_++;

  // The ring position steps from that of the frame before against the
  // SPY_FRAMES of this start, so a ring grown right after a wrap goes on to
  // the next store instead of store 0.
  if (frame.info.number == 0 || position_ + 1 >= regs.frames)
    position_ = 0;
  else
    ++position_;
  frame.info.store = regs.park ? (regs.park_store & 0x1Fu) : position_;

  frame.info.first_seq = seq;
  frame.info.planned = regs.lines;
  frame.info.scores = scores;
  frame.info.parked = regs.park;
  frame.info.status_addr = (regs.stat_base & ~0xFu) + kSpyBeat * frame.info.store;
  frame.info.open_cycle = cycle;
  frame.boundary_seq = seq + regs.lines;
  frame.boundary_cycle = cycle + static_cast<uint64_t>(kPhases) * regs.lines;
  frame.from_play = from_play;
  frames_.push_back(std::move(frame));
  open_ = true;
  ++stats_.opened;
  event(SpyEventKind::Start, cycle, cycle + kSpyStartWithin);
  event(SpyEventKind::Open, cycle, cycle + kSpyStartWithin);
}

void SpyModel::admit_line(uint64_t seq, Frame& frame) {
  Line line;
  line.seq = seq;
  line.beats = frame.info.scores ? 1 : beats_ + 1;
  uint32_t index = static_cast<uint32_t>(frame.lines.size());
  uint32_t stride = frame.regs.stride & ~0xFu;
  line.addr = (frame.regs.base & ~0xFu) + frame.info.store * frame.regs.lines * stride + index * stride;

  // split at a 4 KB boundary, never two lines in one burst
  uint32_t room = (kSpyPage - line.addr % kSpyPage) / kSpyBeat;
  int first = std::min<int>(line.beats, static_cast<int>(room));
  Burst burst;
  burst.kind = Kind::Line;
  burst.frame = frame.info.serial;
  burst.line = static_cast<int>(index);
  burst.first = 0;
  burst.beats = first;
  burst.addr = line.addr;
  expected_.push_back(burst);
  if (first < line.beats) {
    burst.first = first;
    burst.beats = line.beats - first;
    burst.addr = line.addr + static_cast<uint32_t>(first) * kSpyBeat;
    expected_.push_back(burst);
    line.bursts = 2;
    ++stats_.split_lines;
  }

  frame.bursts += line.bursts;
  reserved_ += static_cast<uint64_t>(line.beats);
  line.written.resize(static_cast<size_t>(line.beats));
  line.seen.assign(static_cast<size_t>(line.beats), false);
  waiting_[seq] = {frame.info.serial, static_cast<int>(index)};
  frame.lines.push_back(std::move(line));
  ++frame.info.lines;
  ++stats_.admitted;
}

void SpyModel::close(Frame& frame) {
  frame.closed = true;
  open_ = false;
}

// =============================================================================
// Release of a crossing's word
// =============================================================================
void SpyModel::release(uint64_t cycle, uint64_t seq, const Beat& word, const std::vector<int16_t>& features) {
  auto found = waiting_.find(seq);
  if (found == waiting_.end()) return;
  Frame* frame = find(found->second.first);
  int index = found->second.second;
  waiting_.erase(found);
  if (!frame) return;
  Line& line = frame->lines[static_cast<size_t>(index)];

  line.expected.clear();
  if (line.beats > 1) {
    for (int k = 0; k < beats_; ++k) {
      Beat beat{};
      for (int i = 0; i < 8; ++i) {
        size_t f = static_cast<size_t>(8 * k + i);
        uint16_t value = f < features.size() ? static_cast<uint16_t>(features[f]) : 0;
        beat[static_cast<size_t>(2 * i)] = static_cast<uint8_t>(value & 0xFFu);
        beat[static_cast<size_t>(2 * i + 1)] = static_cast<uint8_t>(value >> 8);
      }
      line.expected.push_back(beat);
    }
  }
  line.expected.push_back(word);
  line.released = true;

  // The frame mode was taken at admission from the source the caller gave
  if (index == 0) {
    frame->first_word = word;
    bool play = field(word, kFieldPlay, 1) != 0;
    if (play != frame->from_play)
      report_(cycle, "spy model: crossing " + std::to_string(seq) + " opened " + name(*frame) + " as " +
                         (frame->from_play ? "a playback" : "a stream") + " crossing, its word has PLAY " +
                         (play ? "1" : "0"));
  }
}

// =============================================================================
// AXI4 write handshakes
// =============================================================================
SpyModel::Frame* SpyModel::status_candidate() {
  for (Frame& frame : frames_)
    if (!frame.status_issued) return &frame;
  return nullptr;
}

std::string SpyModel::describe(const Burst& burst) {
  Frame* frame = find(burst.frame);
  std::string owner = frame ? name(*frame) : std::string("spy frame");
  if (burst.kind == Kind::Status) return "status record at " + hex(burst.addr) + " of " + owner;
  if (burst.kind == Kind::Line)
    return "line burst " + hex(burst.addr) + " of " + std::to_string(burst.beats) + " beats (" + owner + ", line " +
           std::to_string(burst.line) + ")";
  return "no burst";
}

// A W beat ahead of its AW belongs to the next burst in write order: the
// oldest line burst not yet written, or the status record of the oldest
// closed frame. Where both could come next, the data tells them apart.
SpyModel::Burst* SpyModel::claim(uint64_t cycle, const Beat& data) {
  const Burst* line = expected_.empty() ? nullptr : &expected_.front();
  bool line_fits = false;
  if (line) {
    Frame* frame = find(line->frame);
    const Line* held = frame ? &frame->lines[static_cast<size_t>(line->line)] : nullptr;
    line_fits = held && held->released && held->expected[static_cast<size_t>(line->first)] == data;
  }
  Frame* status = status_candidate();
  if (status && !status->closed) status = nullptr;
  bool status_fits = status && record_of(*status) == data;

  Burst burst;
  if (line && (line_fits || !status_fits)) {
    burst = expected_.front();
    expected_.pop_front();
  } else if (status) {
    burst.kind = Kind::Status;
    burst.frame = status->info.serial;
    burst.beats = 1;
    burst.addr = status->info.status_addr;
    status->status_issued = true;
    if (!finished(*status))
      report_(cycle, name(*status) + ": status record presented on W with " +
                         std::to_string(status->bursts - status->responses) + " line bursts still awaiting a response");
  } else {
    return nullptr;
  }
  leading_.push_back(burst);
  return &leading_.back();
}

void SpyModel::aw(uint64_t cycle, uint32_t id, uint32_t addr, uint32_t len) {
  (void)id;
  int beats = static_cast<int>(len) + 1;

  // address of a burst whose data went ahead
  if (!leading_.empty()) {
    Burst burst = leading_.front();
    leading_.pop_front();
    if (burst.addr != addr || burst.beats != beats)
      report_(cycle, "spy write: AW at " + hex(addr) + " of " + std::to_string(beats) +
                         " beats, while the W beats ahead of it belong to " + describe(burst));
    if (burst.kind == Kind::Line) ++stats_.line_bursts;
    bursts_.push_back(burst);
    ++outstanding_;
    stats_.max_outstanding = std::max(stats_.max_outstanding, outstanding_);
    return;
  }

  Frame* status = status_candidate();
  bool line_head = !expected_.empty() && expected_.front().addr == addr && expected_.front().beats == beats;
  bool status_hit = status && status->closed && status->info.status_addr == addr && beats == 1;

  Burst burst;
  if (line_head) {
    burst = expected_.front();
    expected_.pop_front();
  } else if (status_hit) {
    burst.kind = Kind::Status;
    burst.frame = status->info.serial;
    burst.beats = 1;
    burst.addr = addr;
  } else {
    std::string wanted;
    if (!expected_.empty()) {
      const Burst& head = expected_.front();
      Frame* frame = find(head.frame);
      wanted = "line burst " + hex(head.addr) + " of " + std::to_string(head.beats) + " beats (" +
               (frame ? name(*frame) : std::string("spy frame")) + ", line " + std::to_string(head.line) + ")";
    }
    if (status && status->closed) {
      if (!wanted.empty()) wanted += " or ";
      wanted += "status record at " + hex(status->info.status_addr) + " of " + name(*status);
    }
    if (wanted.empty()) wanted = "no write";
    report_(cycle, "spy write: AW at " + hex(addr) + " of " + std::to_string(beats) + " beats, expected " + wanted);

    // keep step with the design where the burst can still be placed
    if (!expected_.empty() && expected_.front().beats == beats) {
      burst = expected_.front();
      expected_.pop_front();
    } else if (status && status->closed && beats == 1) {
      burst.kind = Kind::Status;
      burst.frame = status->info.serial;
      burst.beats = 1;
    } else {
      burst.kind = Kind::Stray;
      burst.beats = beats;
    }
    burst.addr = addr;
  }

  if (burst.kind == Kind::Status) {
    Frame* frame = find(burst.frame);
    frame->status_issued = true;
    if (!finished(*frame))
      report_(cycle, name(*frame) + ": status record written with " +
                         std::to_string(frame->bursts - frame->responses) + " line bursts still awaiting a response");
  } else if (burst.kind == Kind::Line) {
    ++stats_.line_bursts;
  }
  bursts_.push_back(burst);
  ++outstanding_;
  stats_.max_outstanding = std::max(stats_.max_outstanding, outstanding_);
}

void SpyModel::w(uint64_t cycle, const Beat& data, uint32_t strb, bool last) {
  (void)strb;
  (void)last;
  Burst* burst = nullptr;
  for (Burst& open : bursts_)
    if (open.received < open.beats) {
      burst = &open;
      break;
    }
  if (!burst && !leading_.empty() && leading_.back().received < leading_.back().beats) burst = &leading_.back();
  if (!burst) burst = claim(cycle, data);
  if (!burst) {
    report_(cycle, "spy write: W beat with no line or status record left to write");
    return;
  }
  int index = burst->received++;
  burst->last_cycle = cycle;

  if (burst->kind == Kind::Line) {
    Frame* frame = find(burst->frame);
    Line& line = frame->lines[static_cast<size_t>(burst->line)];
    size_t beat = static_cast<size_t>(burst->first + index);
    if (!line.released)
      report_(cycle, name(*frame) + ": W beat " + std::to_string(beat) + " of crossing " + std::to_string(line.seq) +
                         " before its word was released");
    line.written[beat] = data;
    line.seen[beat] = true;
    ++drained_;
    ++stats_.line_beats;
    if (!drain_log_.empty() && drain_log_.back().first == cycle)
      drain_log_.back().second = drained_;
    else
      drain_log_.push_back({cycle, drained_});
  } else if (burst->kind == Kind::Status) {
    Frame* frame = find(burst->frame);
    ++stats_.status_beats;
    check_record(cycle, *frame, data);
    compare_lines(cycle, *frame);
    frame->status_written = true;
  }
}

void SpyModel::b(uint64_t cycle, uint32_t id, uint32_t resp) {
  if (id != kSpyId) report_(cycle, "spy write: BID " + std::to_string(id) + ", expected 2");
  if (bursts_.empty()) {
    report_(cycle, "spy write: write response with no burst outstanding");
    return;
  }
  Burst burst = bursts_.front();
  bursts_.pop_front();
  --outstanding_;
  if (burst.received < burst.beats || burst.last_cycle >= cycle)
    report_(cycle, "spy write: response to the burst at " + hex(burst.addr) + " before its last W beat");
  bool error = error_response(resp);

  if (burst.kind == Kind::Line) {
    Frame* frame = find(burst.frame);
    ++frame->responses;
    if (error) {
      frame->info.werr = true;
      ++stats_.write_errors;
      event(SpyEventKind::Error, cycle, cycle + kSpySettle);
    }
  } else if (burst.kind == Kind::Status) {
    Frame* frame = find(burst.frame);
    frame->info.done = true;
    frame->info.done_cycle = cycle;
    frame->info.status_error = error;
    event(SpyEventKind::FrameNumber, cycle, cycle + kSpySettle, frame->info.number);
    event(SpyEventKind::Done, cycle, cycle + kSpySettle);
    if (error) event(SpyEventKind::Error, cycle, cycle + kSpySettle);

    // A truncated frame may count as open up to its boundary
    uint64_t until = cycle + kSpySettle;
    if (frame->info.truncated) until = std::max(until, frame->boundary_cycle + kSpyStartWithin);
    event(SpyEventKind::Finish, cycle, until);
    if (!frame->status_written) report_(cycle, name(*frame) + ": status response with no status beat");
    history_.push_back(frame->info);
    ++stats_.done;
    auto at = std::find_if(frames_.begin(), frames_.end(),
                           [&](const Frame& item) { return item.info.serial == burst.frame; });
    if (at != frames_.begin()) report_(cycle, name(*frame) + ": finished before an earlier frame");
    frames_.erase(at);
  } else if (error) {
    event(SpyEventKind::Error, cycle, cycle + kSpySettle);
  }
}

// =============================================================================
// Frame checks
// =============================================================================
Beat SpyModel::record_of(const Frame& frame) const {
  Beat want{};
  set_field(want, kRecordFrame, 32, frame.info.number);
  set_field(want, kRecordBx, 12, field(frame.first_word, kFieldBx, 12));
  set_field(want, kRecordOrbit, 16, field(frame.first_word, kFieldOrbit, 16));
  set_field(want, kRecordLines, 16, frame.info.lines);
  set_field(want, kRecordTrunc, 1, frame.info.truncated ? 1 : 0);
  set_field(want, kRecordWerr, 1, frame.info.werr ? 1 : 0);
  set_field(want, kRecordScores, 1, frame.info.scores ? 1 : 0);
  set_field(want, kRecordParked, 1, frame.info.parked ? 1 : 0);
  return want;
}

void SpyModel::check_record(uint64_t cycle, Frame& frame, const Beat& data) {
  Beat want = record_of(frame);
  const struct {
    const char* name;
    int lsb;
    int width;
  } fields[] = {
      {"FRAME", kRecordFrame, 32}, {"BX", kRecordBx, 12},       {"ORBIT", kRecordOrbit, 16},
      {"LINES", kRecordLines, 16}, {"TRUNC", kRecordTrunc, 1},  {"WERR", kRecordWerr, 1},
      {"SCORES", kRecordScores, 1}, {"PARKED", kRecordParked, 1}, {"bits 127:84", 84, 44},
  };
  for (const auto& item : fields) {
    uint64_t expected = field(want, item.lsb, item.width);
    uint64_t seen = field(data, item.lsb, item.width);
    if (expected != seen)
      report_(cycle, name(frame) + ": status record " + item.name + " " + hex(seen) + ", expected " + hex(expected));
  }
}

void SpyModel::compare_lines(uint64_t cycle, Frame& frame) {
  for (size_t i = 0; i < frame.lines.size(); ++i) {
    Line& line = frame.lines[i];
    std::string where = name(frame) + " line " + std::to_string(i) + " (crossing " + std::to_string(line.seq) + ")";
    ++stats_.lines_compared;
    if (!line.released) {
      report_(cycle, where + ": finished before the word of the crossing was released");
      continue;
    }
    for (size_t k = 0; k < line.written.size(); ++k) {
      if (!line.seen[k]) {
        report_(cycle, where + ": beat " + std::to_string(k) + " never written");
        break;
      }
      if (line.written[k] != line.expected[k]) {
        bool word = k + 1 == line.written.size();
        report_(cycle, where + ": " + (word ? "word beat" : "feature beat " + std::to_string(k)) + " written " +
                           beat_text(line.written[k]) + ", expected " + beat_text(line.expected[k]));
        break;
      }
    }
  }
}

}  // namespace etn
