// =============================================================================
// checker.cpp : trigger word checker
// =============================================================================

#include "checker.h"

#include <cstdio>

namespace {

constexpr uint64_t kRelease  = 90;
constexpr uint64_t kPhases   = 10;
constexpr int      kTrigLsb  = 76;
constexpr int      kModelBit = 113;
constexpr int      kPerrLsb  = 116;

struct Field {
  const char* name;
  int lsb;
  int width;
  bool is_signed;
  bool model_only;  // defined only while MODEL is set
  bool read_path;   // open while a node flip of the bank was in flight
};

const Field kFields[] = {
    {"SCORE0", 0, 18, true, true, true},     {"SCORE1", 18, 18, true, true, true},
    {"SCORE2", 36, 18, true, true, true},    {"SCORE3", 54, 18, true, true, true},
    {"CLASS", 72, 4, false, true, true},     {"TRIG", 76, 4, false, false, true},
    {"BX", 80, 12, false, false, false},     {"ORBIT", 92, 16, false, false, false},
    {"STATUS", 108, 3, false, false, false}, {"PLAY", 111, 1, false, false, false},
    {"RUN", 112, 1, false, false, false},    {"MODEL", 113, 1, false, false, false},
    {"OERR", 114, 1, false, false, false},   {"BANK", 115, 1, false, false, false},
    {"PERR", 116, 4, false, false, true},    {"SEQ", 120, 8, false, false, false},
};

std::string text_of(uint64_t value, const Field& field) {
  char text[32];
  if (field.is_signed) {
    int64_t number = static_cast<int64_t>(value);
    if (value >> (field.width - 1)) number -= int64_t{1} << field.width;
    std::snprintf(text, sizeof text, "%lld", static_cast<long long>(number));
  } else {
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  }
  return text;
}

std::string hex_digit(uint64_t value) {
  char text[20];
  std::snprintf(text, sizeof text, "%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

uint64_t Checker::field(const Bytes& word, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((word[static_cast<size_t>(bit / 8)] >> (bit % 8)) & 1u) value |= uint64_t{1} << i;
  }
  return value;
}

void Checker::lock(uint64_t lock_cycle) {
  locked_ = true;
  lock_cycle_ = lock_cycle;
}

void Checker::miss(uint64_t cycle, int64_t crossing, const std::string& field, const std::string& expected,
                   const std::string& seen) {
  ++misses_;
  report_(cycle, "word miss: crossing " + std::to_string(crossing) + " field " + field + " expected " + expected +
                     " seen " + seen);
}

// ---------------------------------------------------------------------------
// One cycle
// ---------------------------------------------------------------------------
void Checker::step(uint64_t cycle, bool trig_valid, const Bytes& word, etn::RefModel& model) {
  // release grid, from the lock alone
  bool grid = locked_ && cycle >= lock_cycle_ + kRelease && (cycle - lock_cycle_) % kPhases == 0;
  int64_t grid_crossing = grid ? static_cast<int64_t>((cycle - lock_cycle_ - kRelease) / kPhases) : -1;
  if (trig_valid) {
    ++words_;
    seen_valid_ = true;
    seen_cycle_ = cycle;
    seen_word_ = word;
    if (locked_ && cycle >= lock_cycle_ + kRelease) {
      uint64_t since = cycle - lock_cycle_;
      uint64_t latency = since - ((since - kRelease) / kPhases) * kPhases;
      if (latency < min_latency_) min_latency_ = latency;
      if (latency > max_latency_) max_latency_ = latency;
    }
  }
  if (grid != trig_valid)
    miss(cycle, grid_crossing, "trig_valid", grid ? "1 (release of a locked crossing)" : "0 (off the release grid)",
         trig_valid ? "1" : "0");
  if (grid && trig_valid) {
    uint64_t seq = field(word, 120, 8);
    if (seq != (static_cast<uint64_t>(grid_crossing) & 0xFF))
      miss(cycle, grid_crossing, "SEQ", std::to_string(grid_crossing & 0xFF), std::to_string(seq));
    // PERR rules that hold whatever the model says
    uint64_t perr = field(word, kPerrLsb, 4);
    if (perr && !parity_faults_)
      miss(cycle, grid_crossing, "PERR", "0 (no node flip or injection in this run)", "0x" + hex_digit(perr));
    if (perr && !field(word, kModelBit, 1))
      miss(cycle, grid_crossing, "PERR", "0 (MODEL clear)", "0x" + hex_digit(perr));
    if (perr & field(word, kTrigLsb, 4))
      miss(cycle, grid_crossing, "TRIG", "clear in every PERR class", "0x" + hex_digit(field(word, kTrigLsb, 4)));
    if (capture_ && static_cast<uint64_t>(grid_crossing) < capture_limit_) {
      if (observed_.size() <= static_cast<size_t>(grid_crossing)) observed_.resize(static_cast<size_t>(grid_crossing) + 1);
      observed_[static_cast<size_t>(grid_crossing)] = {true, word};
    }
  }

  // against the model
  if (!compare_) {
    while (model.has_expected()) {
      last_ = model.pop_expected();
      popped_ = true;
    }
    return;
  }
  bool expected_word = false;
  etn::Expected expected;
  while (model.has_expected()) {
    etn::Expected next = model.pop_expected();
    if (next.cycle != cycle) {
      report_(cycle, "model word of crossing " + std::to_string(next.seq) + " for cycle " +
                         std::to_string(next.cycle) + " popped late");
      continue;
    }
    expected = next;
    expected_word = true;
    last_ = next;
    popped_ = true;
  }
  if (expected_word) {
    uint64_t release = lock_cycle_ + expected.seq * kPhases + kRelease;
    if (!locked_ || expected.cycle != release)
      report_(cycle, "model releases crossing " + std::to_string(expected.seq) + " at cycle " +
                         std::to_string(expected.cycle) + ", lock + 10 n + 90 gives " + std::to_string(release));
  }
  if (expected_word != trig_valid) {
    if (grid == trig_valid)  // the grid check above did not already flag it
      miss(cycle, expected_word ? static_cast<int64_t>(expected.seq) : grid_crossing, "trig_valid",
           expected_word ? "1" : "0", trig_valid ? "1" : "0");
    return;
  }
  if (!trig_valid) return;

  ++checked_;
  if (expected.model_defined) ++bank_words_[expected.bank & 1];
  if (expected.parity_unsure) ++unsure_;
  Bytes want = expected.word.bytes;
  for (const Field& item : kFields) {
    if (item.model_only && !expected.model_defined) continue;
    if (item.read_path && expected.parity_unsure) continue;
    uint64_t a = field(want, item.lsb, item.width);
    uint64_t b = field(word, item.lsb, item.width);
    if (a != b) miss(cycle, static_cast<int64_t>(expected.seq), item.name, text_of(a, item), text_of(b, item));
  }
}
