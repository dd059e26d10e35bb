// =============================================================================
// test_spy_model.cpp : self-test of the spy capture model
// =============================================================================

#include "etn_spy_model.h"

#include <cstdio>
#include <iterator>
#include <string>
#include <vector>

using etn::Beat;
using etn::SpyEvent;
using etn::SpyEventKind;
using etn::SpyModel;
using etn::SpyRegs;

namespace {

// ---------------------------------------------------------------------------
// Checks
// ---------------------------------------------------------------------------
int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

void check_eq(uint64_t actual, uint64_t expected, const std::string& name) {
  check(actual == expected, name + ": " + std::to_string(actual) + ", expected " + std::to_string(expected));
}

// ---------------------------------------------------------------------------
// Bench
// ---------------------------------------------------------------------------
constexpr int kBeats = 8;

struct Bench {
  std::vector<std::string> reports;
  std::vector<SpyEvent> events;
  SpyModel model{kBeats, [this](uint64_t cycle, const std::string& text) {
                   reports.push_back(std::to_string(cycle) + ": " + text);
                 }};

  void collect() {
    for (const SpyEvent& item : model.take_events()) events.push_back(item);
  }
  int count(SpyEventKind kind) const {
    int total = 0;
    for (const SpyEvent& item : events) total += item.kind == kind ? 1 : 0;
    return total;
  }
  bool quiet(const std::string& name) {
    for (const std::string& text : reports) std::printf("  %s: %s\n", name.c_str(), text.c_str());
    return reports.empty();
  }
  bool reported(const std::string& part) const {
    for (const std::string& text : reports)
      if (text.find(part) != std::string::npos) return true;
    return false;
  }

  // One burst of consecutive beats, accepted one per cycle from the given cycle
  uint64_t burst(uint64_t cycle, uint32_t addr, const std::vector<Beat>& data) {
    model.aw(cycle, etn::kSpyId, addr, static_cast<uint32_t>(data.size() - 1));
    for (size_t i = 0; i < data.size(); ++i) model.w(cycle + i, data[i], 0xFFFF, i + 1 == data.size());
    return cycle + data.size();
  }

  // The same burst with every W beat ahead of its AW
  uint64_t lead(uint64_t cycle, uint32_t addr, const std::vector<Beat>& data) {
    for (size_t i = 0; i < data.size(); ++i) model.w(cycle + i, data[i], 0xFFFF, i + 1 == data.size());
    model.aw(cycle + data.size(), etn::kSpyId, addr, static_cast<uint32_t>(data.size() - 1));
    return cycle + data.size() + 1;
  }
};

SpyRegs full_regs() {
  SpyRegs regs;
  regs.enable = true;
  regs.base = 0x10000;
  regs.stride = 0x100;
  regs.lines = 4;
  regs.frames = 8;
  regs.stat_base = 0x80000;
  return regs;
}

// Word of crossing n with a recognisable BX, orbit and SEQ
Beat word_of(uint64_t seq) {
  Beat word{};
  SpyModel::set_field(word, 0, 18, 0x1234 + seq);
  SpyModel::set_field(word, 80, 12, 100 + seq);
  SpyModel::set_field(word, 92, 16, 7);
  SpyModel::set_field(word, 120, 8, seq & 0xFF);
  return word;
}

std::vector<int16_t> features_of(uint64_t seq) {
  std::vector<int16_t> features(kBeats * 8);
  for (size_t f = 0; f < features.size(); ++f) features[f] = static_cast<int16_t>(seq * 100 + f - 30);
  return features;
}

// Line beats written by hand: feature 8k+i in bytes 2i and 2i+1 of beat k
std::vector<Beat> line_of(uint64_t seq) {
  std::vector<Beat> beats;
  std::vector<int16_t> features = features_of(seq);
  for (int k = 0; k < kBeats; ++k) {
    Beat beat{};
    for (int i = 0; i < 8; ++i) {
      uint16_t value = static_cast<uint16_t>(features[static_cast<size_t>(8 * k + i)]);
      beat[static_cast<size_t>(2 * i)] = static_cast<uint8_t>(value);
      beat[static_cast<size_t>(2 * i + 1)] = static_cast<uint8_t>(value >> 8);
    }
    beats.push_back(beat);
  }
  beats.push_back(word_of(seq));
  return beats;
}

uint64_t admission(uint64_t seq) { return 10 * seq + etn::kSpyAdmission; }
uint64_t release(uint64_t seq) { return 10 * seq + 90; }

// ---------------------------------------------------------------------------
// Two-line frame whose first line crosses 4 KB
// ---------------------------------------------------------------------------
void test_split() {
  Bench bench;
  SpyRegs regs = full_regs();
  regs.base = 0x2FC0;  // 64 bytes below 0x3000
  regs.stride = 144;
  regs.lines = 2;
  regs.frames = 1;
  regs.stat_base = 0x9008;  // low bits ignored
  bench.model.admit(admission(0), 0, regs, false);
  bench.model.admit(admission(1), 1, regs, false);
  SpyRegs off = regs;
  off.enable = false;
  bench.model.admit(admission(2), 2, off, false);
  check(!bench.model.active(), "split: idle after SPY_EN clear at the frame start");

  bench.model.release(release(0), 0, word_of(0), features_of(0));
  bench.model.release(release(1), 1, word_of(1), features_of(1));
  std::vector<Beat> line0 = line_of(0);
  std::vector<Beat> line1 = line_of(1);
  uint64_t cycle = bench.burst(release(1) + 1, 0x2FC0, {line0.begin(), line0.begin() + 4});
  cycle = bench.burst(cycle, 0x3000, {line0.begin() + 4, line0.end()});
  cycle = bench.burst(cycle, 0x2FC0 + 144, line1);
  check_eq(bench.model.outstanding(), 3, "split: bursts outstanding");
  bench.model.b(cycle + 160, etn::kSpyId, 0);
  bench.model.b(cycle + 161, etn::kSpyId, 0);
  bench.model.b(cycle + 162, etn::kSpyId, 0);

  // record: frame 0, BX 100, orbit 7, 2 lines, nothing else set
  Beat record{};
  record[4] = 100;
  record[5] = 7 << 4;
  record[8] = 2;
  cycle = bench.burst(cycle + 163, 0x9000, {record});
  bench.model.b(cycle + 5, etn::kSpyId, 0);
  bench.collect();

  check(bench.quiet("split"), "split: no report");
  check_eq(bench.model.stats().split_lines, 1, "split: lines split at 4 KB");
  check_eq(bench.model.stats().lines_compared, 2, "split: lines compared");
  check_eq(bench.model.history().size(), 1, "split: frames finished");
  check_eq(bench.count(SpyEventKind::Start), 1, "split: SPY_START events");
  check_eq(bench.count(SpyEventKind::Done), 1, "split: SPY_DONE events");
  check_eq(bench.count(SpyEventKind::Error), 0, "split: SPY_ERR events");
  check(bench.model.idle(), "split: model idle at the end");
}

// A wrong feature beat, a record written early, and a line left unsplit
void test_split_faults() {
  SpyRegs regs = full_regs();
  regs.base = 0x2FC0;
  regs.stride = 144;
  regs.lines = 1;
  regs.frames = 1;
  SpyRegs off = regs;
  off.enable = false;

  Bench bench;
  bench.model.admit(admission(0), 0, regs, false);
  bench.model.admit(admission(1), 1, off, false);
  bench.model.release(release(0), 0, word_of(0), features_of(0));
  std::vector<Beat> line0 = line_of(0);
  line0[6][3] ^= 1;
  uint64_t cycle = bench.burst(release(0) + 1, 0x2FC0, {line0.begin(), line0.begin() + 4});
  cycle = bench.burst(cycle, 0x3000, {line0.begin() + 4, line0.end()});
  Beat record{};
  record[8] = 1;
  bench.burst(cycle, regs.stat_base, {record});
  check(bench.reported("still awaiting a response"), "split faults: early record reported");
  check(bench.reported("feature beat 6 written"), "split faults: wrong feature beat reported");

  Bench unsplit;
  unsplit.model.admit(admission(0), 0, regs, false);
  unsplit.model.release(release(0), 0, word_of(0), features_of(0));
  unsplit.burst(release(0) + 1, 0x2FC0, line_of(0));
  check(unsplit.reported("AW at 0x2fc0 of 9 beats"), "split faults: unsplit burst reported");
}

// ---------------------------------------------------------------------------
// W beats ahead of their AW
// ---------------------------------------------------------------------------
// Line 0 is written data first, line 1 with its AW between beats 3 and 4,
// and the status record data first. A second bench gives an AW that does
// not match the burst its data went ahead for.
void test_lead() {
  SpyRegs regs = full_regs();
  regs.lines = 2;
  regs.frames = 1;
  SpyRegs off = regs;
  off.enable = false;

  Bench bench;
  bench.model.admit(admission(0), 0, regs, false);
  bench.model.admit(admission(1), 1, regs, false);
  bench.model.admit(admission(2), 2, off, false);
  bench.model.release(release(0), 0, word_of(0), features_of(0));
  bench.model.release(release(1), 1, word_of(1), features_of(1));
  std::vector<Beat> line0 = line_of(0);
  std::vector<Beat> line1 = line_of(1);
  uint64_t cycle = bench.lead(release(1) + 1, 0x10000, line0);
  for (size_t k = 0; k < 4; ++k) bench.model.w(cycle + k, line1[k], 0xFFFF, false);
  bench.model.aw(cycle + 4, etn::kSpyId, 0x10100, 8);
  for (size_t k = 4; k < 9; ++k) bench.model.w(cycle + k, line1[k], 0xFFFF, k == 8);
  check(bench.model.writes_pending(), "lead: writes pending");
  bench.model.b(cycle + 160, etn::kSpyId, 0);
  bench.model.b(cycle + 161, etn::kSpyId, 0);
  Beat record{};
  record[4] = 100;
  record[5] = 7 << 4;
  record[8] = 2;
  cycle = bench.lead(cycle + 162, regs.stat_base, {record});
  bench.model.b(cycle + 5, etn::kSpyId, 0);
  bench.collect();
  check(bench.quiet("lead"), "lead: no report");
  check_eq(bench.model.stats().lines_compared, 2, "lead: lines compared");
  check_eq(bench.model.history().size(), 1, "lead: frames finished");
  check(bench.model.idle(), "lead: model idle at the end");

  Bench wrong;
  wrong.model.admit(admission(0), 0, regs, false);
  wrong.model.release(release(0), 0, word_of(0), features_of(0));
  wrong.lead(release(0) + 1, 0x10100, line_of(0));
  check(wrong.reported("while the W beats ahead of it belong to line burst 0x10000"),
        "lead: AW of another burst reported");
}

// ---------------------------------------------------------------------------
// Buffer full in mid-frame, and the two-cycle drain rule
// ---------------------------------------------------------------------------
// 28 lines of 9 beats hold 252 beats, and 4 beats of line 0 are drained
// early. Crossing 28 then needs a fifth beat drained by its admission cycle
// less two. The rest of line 0 drains before crossing 30, which must still
// not be admitted.
void run_truncation(uint64_t fifth_beat_cycle, uint32_t& lines, bool& truncated) {
  Bench bench;
  SpyRegs regs = full_regs();
  regs.lines = 40;
  std::vector<Beat> line0 = line_of(0);
  for (uint64_t seq = 0; seq < 40; ++seq) {
    if (seq == 9) {
      bench.model.release(release(0), 0, word_of(0), features_of(0));
      bench.model.aw(release(0) + 1, etn::kSpyId, 0x10000, 8);
      for (size_t k = 0; k < 4; ++k) bench.model.w(release(0) + 1 + k, line0[k], 0xFFFF, false);
    }
    if (seq == 28) bench.model.w(fifth_beat_cycle, line0[4], 0xFFFF, false);
    if (seq == 30)
      for (size_t k = 5; k < 9; ++k) bench.model.w(admission(29) + k, line0[k], 0xFFFF, k == 8);
    bench.model.admit(admission(seq), seq, regs, false);
  }
  bench.collect();
  std::vector<etn::SpyFrameInfo> open = bench.model.unfinished();
  truncated = !open.empty() && open.front().truncated;
  lines = open.empty() ? 0 : open.front().lines;
  check_eq(bench.count(SpyEventKind::Error), 1, "truncation: SPY_ERR events");
  check(bench.quiet("truncation"), "truncation: no report");
}

void test_truncation() {
  bool truncated = false;
  uint32_t lines = 0;
  run_truncation(admission(28) - 2, lines, truncated);
  check(truncated, "truncation: frame truncated");
  check_eq(lines, 29, "truncation: beat drained two cycles before admission counts");
  run_truncation(admission(28) - 1, lines, truncated);
  check(truncated, "truncation: frame truncated");
  check_eq(lines, 28, "truncation: beat drained one cycle before admission does not count");
}

// ---------------------------------------------------------------------------
// First line of a frame not admitted
// ---------------------------------------------------------------------------
void test_skip() {
  Bench bench;
  SpyRegs regs = full_regs();
  uint64_t seq = 0;
  for (; seq < 37; ++seq) bench.model.admit(admission(seq), seq, regs, false);
  bench.collect();
  check_eq(bench.count(SpyEventKind::Start), 7, "skip: frames opened before the buffer filled");
  check_eq(bench.count(SpyEventKind::Skip), 3, "skip: frames at crossings 28, 32 and 36 skipped");
  check_eq(bench.model.next_start(), 40, "skip: next frame start");

  // frame 0 drains, so the frame at crossing 40 opens
  for (uint64_t line = 0; line < 4; ++line) {
    bench.model.release(release(line), line, word_of(line), features_of(line));
    bench.burst(373 + 9 * line, 0x10000 + 0x100 * static_cast<uint32_t>(line), line_of(line));
  }
  for (; seq < 41; ++seq) bench.model.admit(admission(seq), seq, regs, false);
  bench.collect();
  std::vector<etn::SpyFrameInfo> open = bench.model.unfinished();
  check(bench.quiet("skip"), "skip: no report");
  check_eq(open.size(), 8, "skip: frames in flight");
  if (open.size() == 8) {
    check_eq(open.back().number, 7, "skip: skipped frames take no number");
    check_eq(open.back().store, 7, "skip: skipped frames take no store");
    check_eq(open.back().first_seq, 40, "skip: frame start after the skips");
  }
}

// ---------------------------------------------------------------------------
// Park mode over ring wraps, then unparked
// ---------------------------------------------------------------------------
void test_park() {
  Bench bench;
  SpyRegs regs = full_regs();
  regs.scores = true;
  regs.park = true;
  regs.park_store = 2;
  regs.lines = 2;
  regs.frames = 3;
  uint64_t seq = 0;
  for (; seq < 14; ++seq) {
    if (seq == 9) regs.park_store = 0;  // mid-frame, taken at crossing 10
    bench.model.admit(admission(seq), seq, regs, false);
  }
  regs.park = false;
  for (; seq < 18; ++seq) bench.model.admit(admission(seq), seq, regs, false);
  std::vector<etn::SpyFrameInfo> frames = bench.model.unfinished();
  const uint32_t stores[] = {2, 2, 2, 2, 2, 0, 0, 1, 2};
  check_eq(frames.size(), 9, "park: frames opened");
  for (size_t i = 0; i < frames.size() && i < 9; ++i) {
    check_eq(frames[i].number, i, "park: frame number " + std::to_string(i));
    check_eq(frames[i].store, stores[i], "park: store of frame " + std::to_string(i));
    check_eq(frames[i].status_addr, 0x80000 + 16 * stores[i], "park: record address of frame " + std::to_string(i));
    check(frames[i].parked == (i < 7), "park: PARKED of frame " + std::to_string(i));
  }

  // line 1 of frame 0 lands at BASE + 2 x 2 x STRIDE + STRIDE
  bench.model.release(release(0), 0, word_of(0), features_of(0));
  bench.model.release(release(1), 1, word_of(1), features_of(1));
  bench.burst(release(1) + 1, 0x10400, {word_of(0)});
  bench.burst(release(1) + 2, 0x10500, {word_of(1)});
  check(bench.quiet("park"), "park: no report");

  // disable at a frame start, then a new enable numbers from 0 again
  SpyRegs off = regs;
  off.enable = false;
  bench.model.admit(admission(seq), seq, off, false);
  ++seq;
  check(!bench.model.active(), "park: idle after the disable");
  bench.model.admit(admission(seq), seq, regs, false);
  frames = bench.model.unfinished();
  check(!frames.empty() && frames.back().number == 0 && frames.back().store == 0,
        "park: new enable restarts frame number and ring position");
}

// ---------------------------------------------------------------------------
// SPY_FRAMES changed between frame starts
// ---------------------------------------------------------------------------
// Scores-mode frames of one line, with SPY_FRAMES set before the admission
// of chosen frames. Each store is the one before plus one, or 0 when that is
// not below the SPY_FRAMES of its own start.
void test_ring_change() {
  Bench bench;
  SpyRegs regs = full_regs();
  regs.scores = true;
  regs.lines = 1;
  regs.frames = 1;
  const struct {
    uint64_t seq;
    uint32_t frames;
  } changes[] = {{2, 4}, {9, 2}, {11, 32}, {14, 3}, {17, 2}};
  const uint32_t stores[] = {0, 0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3, 4, 0, 1, 2, 0, 1};
  size_t next = 0;
  for (uint64_t seq = 0; seq < 19; ++seq) {
    if (next < std::size(changes) && changes[next].seq == seq) regs.frames = changes[next++].frames;
    bench.model.admit(admission(seq), seq, regs, false);
  }
  std::vector<etn::SpyFrameInfo> frames = bench.model.unfinished();
  check_eq(frames.size(), 19, "ring: frames opened");
  for (size_t i = 0; i < frames.size() && i < 19; ++i) {
    check_eq(frames[i].store, stores[i], "ring: store of frame " + std::to_string(i));
    check_eq(frames[i].status_addr, 0x80000 + 16 * stores[i], "ring: record address of frame " + std::to_string(i));
  }
  check(bench.quiet("ring"), "ring: no report");
}

}  // namespace

int main() {
  test_split();
  test_split_faults();
  test_lead();
  test_truncation();
  test_skip();
  test_park();
  test_ring_change();
  std::printf("test_spy_model: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
