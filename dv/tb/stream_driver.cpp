// =============================================================================
// stream_driver.cpp : event stream and orbit marker
// =============================================================================

#include "stream_driver.h"

#include <climits>
#include <cstdio>
#include <fstream>
#include <sstream>

namespace {

constexpr int kPhases = 10;
constexpr int kCuts   = 127;

bool parse_op(const std::string& text, int beats, EventLine& line, std::string& error) {
  line.start = 0;
  if (text == "ok") {
    line.op = EventOp::Ok;
  } else if (text.size() == 3 && text.compare(0, 2, "ok") == 0 && text[2] >= '1' && text[2] <= '9') {
    line.op = EventOp::Ok;
    line.start = text[2] - '0';
    if (line.start + beats - 1 > 9) {
      error = "op " + text + " does not fit the window at " + std::to_string(beats) + " beats";
      return false;
    }
  } else if (text == "gap") {
    line.op = EventOp::Gap;
  } else if (text == "short") {
    line.op = EventOp::Short;
  } else if (text == "long") {
    line.op = EventOp::Long;
  } else if (text == "late") {
    line.op = EventOp::Late;
  } else if (text == "miss") {
    line.op = EventOp::Miss;
  } else if (text == "sofopen") {
    line.op = EventOp::SofOpen;
  } else if (text == "extra") {
    line.op = EventOp::Extra;
  } else if (text == "stray") {
    line.op = EventOp::Stray;
  } else {
    error = "unknown op '" + text + "'";
    return false;
  }
  return true;
}

int16_t random_feature(std::mt19937_64& rng) {
  int pick = static_cast<int>(rng() % 10);
  if (pick == 0) return static_cast<int16_t>(rng() % 2 ? 32767 : -32768);
  if (pick < 5) return static_cast<int16_t>(static_cast<int>(rng() % 65536) - 32768);
  return static_cast<int16_t>(static_cast<int>(rng() % 6001) - 3000);
}

}  // namespace

// ---------------------------------------------------------------------------
// Event file
// ---------------------------------------------------------------------------
bool EventFile::load(const std::string& path, int features, std::string& error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot open event file " + path;
    return false;
  }
  lines_.clear();
  int beats = features / 8;
  bool header = false;
  std::string text;
  int number = 0;
  while (std::getline(in, text)) {
    ++number;
    while (!text.empty() && (text.back() == '\r' || text.back() == ' ' || text.back() == '\t')) text.pop_back();
    if (text.empty()) continue;
    std::string where = path + ":" + std::to_string(number) + ": ";
    if (text[0] == '#') {
      if (text.find("etna-events") != std::string::npos) {
        int declared = 0;
        if (std::sscanf(text.c_str(), "# etna-events v1 features=%d", &declared) != 1) {
          error = where + "malformed header";
          return false;
        }
        if (declared != features) {
          error = where + "file has " + std::to_string(declared) + " features, build has " +
                  std::to_string(features);
          return false;
        }
        header = true;
      }
      continue;
    }
    if (!header) {
      error = where + "data line before the '# etna-events v1' header";
      return false;
    }
    std::istringstream fields(text);
    std::string op;
    fields >> op;
    EventLine line;
    std::string reason;
    if (!parse_op(op, beats, line, reason)) {
      error = where + reason;
      return false;
    }
    long value = 0;
    while (fields >> value) {
      if (value < -32768 || value > 32767) {
        error = where + "feature " + std::to_string(value) + " out of the 16-bit range";
        return false;
      }
      line.features.push_back(static_cast<int16_t>(value));
    }
    if (!fields.eof()) {
      error = where + "feature that is not a decimal number";
      return false;
    }
    if (static_cast<int>(line.features.size()) != features) {
      error = where + std::to_string(line.features.size()) + " features, expected " + std::to_string(features);
      return false;
    }
    lines_.push_back(std::move(line));
  }
  if (lines_.empty()) {
    error = path + ": no data line";
    return false;
  }
  return true;
}

bool EventFile::generate(const std::string& kind, int count, int features,
                         const std::vector<std::array<int16_t, 127>>& cuts, std::mt19937_64& rng,
                         std::string& error) {
  static const EventOp kErrorOps[] = {EventOp::Short, EventOp::Long,    EventOp::Late,  EventOp::Miss,
                                      EventOp::SofOpen, EventOp::Extra, EventOp::Stray};
  if (kind != "valid" && kind != "mixed" && kind != "errors" && kind != "ties") {
    error = "unknown event kind '" + kind + "'";
    return false;
  }
  if (kind == "ties" && static_cast<int>(cuts.size()) != features) {
    error = "tie events need the cuts of the model";
    return false;
  }
  int beats = features / 8;
  lines_.clear();
  for (int n = 0; n < count; ++n) {
    EventLine line;
    int pick = static_cast<int>(rng() % 100);
    bool error_op = kind == "errors" ? pick < 75 : kind == "mixed" ? pick < 15 : false;
    if (error_op) {
      line.op = kErrorOps[rng() % 7];
    } else if (pick % 5 == 1) {
      line.op = EventOp::Gap;
    } else if (pick % 5 == 2) {
      line.op = EventOp::Ok;
      line.start = static_cast<int>(rng() % static_cast<unsigned>(kPhases - beats + 1));
    }
    for (int f = 0; f < features; ++f) {
      if (kind == "ties") {
        int used = 0;
        while (used < kCuts && cuts[f][used] != 32767) ++used;
        int choice = static_cast<int>(rng() % 8);
        int value = used ? cuts[f][rng() % static_cast<unsigned>(used)] : 0;
        if (choice == 5) value -= 1;
        if (choice == 6) value += 1;
        if (choice == 7) value = rng() % 2 ? 32767 : -32768;
        if (value > 32767) value = 32767;
        if (value < -32768) value = -32768;
        line.features.push_back(static_cast<int16_t>(value));
      } else {
        line.features.push_back(random_feature(rng));
      }
    }
    lines_.push_back(std::move(line));
  }
  return true;
}

// ---------------------------------------------------------------------------
// Driver
// ---------------------------------------------------------------------------
StreamDriver::StreamDriver(const EventFile& events, int features, int marker_lead)
    : events_(events), beats_(features / 8), marker_lead_(marker_lead) {}

void StreamDriver::start(uint64_t lock_cycle, uint32_t orbit_len, int prelock) {
  running_ = true;
  lock_cycle_ = lock_cycle;
  orbit_len_ = orbit_len ? orbit_len : 1;
  prelock_ = prelock;
  planned_ = INT64_MIN;
  force_from_ = INT64_MAX;
  skipped_.clear();
  extra_.clear();
}

int64_t StreamDriver::crossing(uint64_t cycle) const {
  int64_t offset = static_cast<int64_t>(cycle) - static_cast<int64_t>(lock_cycle_);
  return offset >= 0 ? offset / kPhases : -((-offset + kPhases - 1) / kPhases);
}

size_t StreamDriver::line_of(int64_t crossing) const {
  int64_t count = static_cast<int64_t>(events_.size());
  return static_cast<size_t>(((crossing % count) + count) % count);
}

void StreamDriver::plan(int64_t crossing) {
  planned_ = crossing;
  slots_ = {};
  line_ = &events_.lines()[line_of(crossing)];
  bool forced = crossing >= force_from_;
  EventOp op = forced ? force_op_ : line_->op;
  int start = forced ? force_start_ : line_->start;
  int last = beats_ - 1;

  auto put = [&](int phase, int beat, bool sof, bool tlast) {
    if (phase < 0 || phase >= kPhases) return;
    slots_[phase] = Slot{true, beat, sof, tlast};
  };
  auto event = [&](int first) {
    for (int k = 0; k <= last; ++k) put(first + k, k, k == 0, k == last);
  };

  switch (op) {
    case EventOp::Ok:
      event(start);
      break;
    case EventOp::Gap:
      put(0, 0, true, false);
      for (int k = 1; k <= last; ++k) put(k + 1, k, false, k == last);
      break;
    case EventOp::Short:
      for (int k = 0; k < last; ++k) put(k, k, k == 0, k == last - 1);
      break;
    case EventOp::Long:
      for (int k = 0; k <= last; ++k) put(k, k, k == 0, false);
      put(beats_, -1, false, true);
      break;
    case EventOp::Late:
      put(kPhases - beats_, 0, true, false);
      for (int k = 1; kPhases - beats_ + 1 + k <= kPhases - 1; ++k) put(kPhases - beats_ + 1 + k, k, false, false);
      break;
    case EventOp::Miss:
      break;
    case EventOp::SofOpen:
      put(0, 0, true, false);
      put(1, 1, false, false);
      event(2);
      break;
    case EventOp::Extra:
      event(0);
      put(9, 0, true, true);
      break;
    case EventOp::Stray:
      put(0, 0, false, false);
      event(1);
      break;
  }
}

// Marker on the pin for the timebase cycle marker_lead cycles on
bool StreamDriver::marker(uint64_t cycle) const {
  uint64_t seen = cycle + static_cast<uint64_t>(marker_lead_);
  if (seen < lock_cycle_) return false;
  int64_t now = crossing(seen);
  int phase = static_cast<int>(static_cast<int64_t>(seen - lock_cycle_) - now * kPhases);
  if (phase == 0 && now % orbit_len_ == 0 && !skipped_.count(now)) return true;
  return extra_.count({now, phase}) != 0;
}

void StreamDriver::drive(StreamPins& pins, uint64_t cycle) {
  pins = StreamPins{};
  if (!running_) return;
  pins.orbit = marker(cycle);
  int64_t offset = static_cast<int64_t>(cycle) - static_cast<int64_t>(lock_cycle_);
  if (offset < -static_cast<int64_t>(kPhases) * prelock_) return;
  int64_t now = crossing(cycle);
  int phase = static_cast<int>(offset - now * kPhases);
  if (now != planned_) plan(now);

  const Slot& slot = slots_[phase];
  if (!slot.valid) return;
  pins.tvalid = true;
  pins.tuser = slot.sof;
  pins.tlast = slot.last;
  if (slot.beat >= 0)
    for (int i = 0; i < 8; ++i) {
      auto value = static_cast<uint16_t>(line_->features[static_cast<size_t>(8 * slot.beat + i)]);
      pins.tdata[2 * i] = static_cast<uint8_t>(value & 0xFF);
      pins.tdata[2 * i + 1] = static_cast<uint8_t>(value >> 8);
    }
}
