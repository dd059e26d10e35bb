// =============================================================================
// checker.h : trigger word checker
// =============================================================================

#ifndef CHECKER_H
#define CHECKER_H

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "etn_ref_model.h"

class Checker {
 public:
  using Report = std::function<void(uint64_t cycle, const std::string& text)>;
  using Bytes = std::array<uint8_t, 16>;

  Checker(bool compare, Report report) : compare_(compare), report_(std::move(report)) {}

  // Phase 0 of the lock crossing; unlock() on reset
  void lock(uint64_t lock_cycle);
  void unlock() { locked_ = false; capture_ = false; }
  void capture(uint64_t crossings) { capture_ = true; capture_limit_ = crossings; observed_.clear(); }

  // A run that flips a node bit or arms an injection allows PERR in its
  // words. Every other run must show PERR clear in every word.
  void allow_parity_faults() { parity_faults_ = true; }
  bool parity_faults() const { return parity_faults_; }

  // After the model has stepped the cycle
  void step(uint64_t cycle, bool trig_valid, const Bytes& word, etn::RefModel& model);

  uint64_t words() const { return words_; }
  uint64_t checked() const { return checked_; }
  uint64_t min_latency() const { return words_ ? min_latency_ : 0; }
  uint64_t max_latency() const { return max_latency_; }
  uint64_t misses() const { return misses_; }
  uint64_t bank_words(int bank) const { return bank_words_[bank & 1]; }  // compared with MODEL set
  uint64_t unsure() const { return unsure_; }  // read path fields left open after a flip in flight

  // Word on the pins in this cycle, when trig_valid was high
  const Bytes* seen(uint64_t cycle) const { return seen_valid_ && seen_cycle_ == cycle ? &seen_word_ : nullptr; }

  // Model word popped for this cycle, compared or not
  const etn::Expected* released(uint64_t cycle) const { return popped_ && last_.cycle == cycle ? &last_ : nullptr; }

  // Words seen for crossings 0 .. crossings-1 of the captured lock
  const std::vector<std::pair<bool, Bytes>>& observed() const { return observed_; }

  static uint64_t field(const Bytes& word, int lsb, int width);

 private:
  void miss(uint64_t cycle, int64_t crossing, const std::string& field, const std::string& expected,
            const std::string& seen);

  bool compare_;
  Report report_;
  bool locked_ = false;
  uint64_t lock_cycle_ = 0;
  bool capture_ = false;
  bool parity_faults_ = false;
  uint64_t capture_limit_ = 0;
  std::vector<std::pair<bool, Bytes>> observed_;

  uint64_t words_ = 0;
  uint64_t checked_ = 0;
  uint64_t min_latency_ = UINT64_MAX;
  uint64_t max_latency_ = 0;
  uint64_t misses_ = 0;
  uint64_t bank_words_[2] = {0, 0};
  uint64_t unsure_ = 0;
  bool popped_ = false;
  bool seen_valid_ = false;
  uint64_t seen_cycle_ = 0;
  Bytes seen_word_{};
  etn::Expected last_;
};

#endif  // CHECKER_H
