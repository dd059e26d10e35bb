// =============================================================================
// mix_tests.cpp : spy, playback, loads and registers run together
// =============================================================================

#include "bench.h"

namespace etna_tb {

namespace {

constexpr uint32_t kMixPlayBase    = 0x4C000040u;  // contiguous lines, some cross 4 KB
constexpr uint32_t kMixStrideBase  = 0x4D000FC0u;  // strided lines, line 0 crosses 4 KB
constexpr uint32_t kMixSpyBase     = 0x48000F50u;
constexpr uint32_t kMixSpyStat     = 0x4F000000u;
constexpr uint32_t kMixTripBase    = 0x49000F50u;
constexpr uint32_t kMixTripStat    = 0x4F100000u;
constexpr int      kMixLatency     = 160;  // 400 ns
constexpr int      kMixWritePress  = 20;
constexpr uint32_t kMixOrbit       = 300;
constexpr uint64_t kMixGap         = 48;
constexpr uint64_t kMixWaitLimit   = 40000;
constexpr uint32_t kMixIrqClear    = 0x3FCu;  // every bit but LOAD_DONE and LOAD_ERR
constexpr int      kMixPlayBit     = 111;
constexpr int      kMixStatusBit   = 108;
constexpr int      kMixModelBit    = 113;
constexpr int      kMixScoreBits   = 76;  // SCORE0 to SCORE3 and CLASS
constexpr uint64_t kMixLoaderWait  = 15;  // playback reads ahead of a waiting loader read
constexpr int64_t  kMixShortAfter  = 5;   // crossings from SPY_EN to the first short event
constexpr int64_t  kMixShortEvents = 3;

constexpr int beats() { return ETN_FEATURES / 8; }
constexpr uint32_t line_pitch() { return 16u * (ETN_FEATURES / 8 + 1); }

bool same_scores(const std::array<uint8_t, 16>& a, const std::array<uint8_t, 16>& b) {
  return Checker::field(a, 0, 64) == Checker::field(b, 0, 64) &&
         Checker::field(a, 64, kMixScoreBits - 64) == Checker::field(b, 64, kMixScoreBits - 64);
}

}  // namespace

void Bench::add_mix_tests(std::map<std::string, void (Bench::*)()>& tests) {
  tests["play_spy"] = &Bench::test_play_spy;
  tests["all_at_once"] = &Bench::test_all_at_once;
  tests["long_random"] = &Bench::test_long_random;
  tests["reset_counters"] = &Bench::test_reset_counters;
}

// =============================================================================
// Helpers
// =============================================================================
void Bench::mix_begin() { mix_poll_on_ = true; }

// Reads of every register in turn, W1C of the interrupt bits that no load
// check depends on, and new rate windows, at random gaps
void Bench::mix_poll() {
  if (!mix_poll_on_ || cycle_ < mix_next_access_ || !axil_.idle()) return;
  mix_next_access_ = cycle_ + rng_() % kMixGap;
  uint64_t pick = rng_() % 16;
  if (pick < 12) {
    const size_t count = sizeof kRegs / sizeof kRegs[0];
    axil_.read(kRegs[mix_next_reg_++ % count].offset);
    ++mix_reg_reads_;
  } else if (pick < 15) {
    axil_.write(ETN_IRQ_STATUS, static_cast<uint32_t>(rng_()) & kMixIrqClear);
    ++mix_reg_writes_;
  } else {
    axil_.write(ETN_RATE_WINDOW, 20 + static_cast<uint32_t>(rng_() % 400));
    ++mix_reg_writes_;
  }
}

void Bench::mix_tick() {
  mix_poll();
  tick();
  if (!mix_record_) return;
  if (const etn::Expected* released = checker_.released(cycle_ - 1)) mix_words_[released->seq] = released->word.bytes;
  if (play_->taken() != mix_taken_) {
    mix_taken_ = play_->taken();
    if (mix_taken_ && play_->source()) mix_lines_[static_cast<uint64_t>(stream_.crossing(cycle_ - 1))] = mix_taken_ - 1;
  }
}

void Bench::mix_run(int64_t target) {
  while (crossing() < target) mix_tick();
}

void Bench::mix_until(const std::function<bool()>& done, int64_t crossings, const std::string& what) {
  int64_t limit = crossing() + crossings;
  while (!done()) {
    if (crossing() >= limit) {
      fail("watchdog: " + what + " not reached in " + std::to_string(crossings) + " crossings");
      throw RunAbort("watchdog");
    }
    mix_tick();
  }
}

// A write that ticks through mix_tick, so no word or take goes unrecorded
void Bench::mix_write(uint32_t addr, uint32_t data) {
  mix_until([&] { return axil_.idle(); }, 20, "register access");
  WriteHandle handle = axil_.write(addr, data);
  mix_until([&] { return handle->done; }, 20, "register write " + hex(addr));
}

// Register traffic goes on while the load runs. An abort follows the first
// beats of the image.
void Bench::mix_load(const LoadSpec& spec, bool abort) {
  LoadSpec run = spec;
  if (abort) run.forced_cause = ETN_CAUSE_ABORT;
  begin_load(run);
  if (abort) {
    uint64_t start = cycle_;
    while (mem_.loader_beats() < 64) {
      if (cycle_ - start > kLoadLimit) {
        fail("watchdog: " + run.label + ": no image beats read");
        throw RunAbort("watchdog");
      }
      mix_tick();
    }
    mix_until([&] { return axil_.idle(); }, 20, "register access");
    write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_ABORT);
  }  else {
    mix_until([&] { return !load_running_; }, static_cast<int64_t>(kLoadLimit / kPhases), run.label);
  }
  mix_until([&] { return axil_.idle(); }, 20, "register access");
  finish_load();
}

void Bench::mix_play_off() {
  mix_write(ETN_CTRL, rw_[ETN_CTRL] & kCtrlRw & ~ETN_CTRL_PLAY_EN);
  mix_until([&] { return !play_->busy(); }, kMixWaitLimit / kPhases, "playback drain");
}

void Bench::mix_spy_off() {
  mix_write(ETN_CTRL, rw_[ETN_CTRL] & kCtrlRw & ~ETN_CTRL_SPY_EN);
  mix_until([&] { return spy_.idle(); }, kMixWaitLimit / kPhases, "spy drain");
  mix_run(crossing() + 2);
  read(ETN_SPY_FRAME);
  read(ETN_STATUS);
}

// =============================================================================
// Playback and spy together, then a captured frame played back
// =============================================================================
void Bench::test_play_spy() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  const std::vector<etn::SpyFrameInfo>& history = spy_.history();

  // armed before the lock, so the lock crossing is line 0 and opens frame 0
  PlaySetup setup = play_contig_setup(kMixPlayBase, 40, 3);
  play_store(setup);
  etn::SpyRegs regs;
  regs.enable = true;
  regs.base = kMixSpyBase;
  regs.stride = line_pitch();
  regs.lines = 16;
  regs.frames = 4;
  regs.stat_base = kMixSpyStat;
  load(good_load());
  set_run(true);
  spy_program(regs);
  spy_control(regs);
  play_enable(setup);
  wait_until([&] { return play_->buffered(cycle_) >= etn::kPlaySwitchLines; }, kMixWaitLimit, "lines buffered");
  mix_record_ = true;
  mix_begin();
  start_stream();
  checker_.capture(UINT64_MAX / 2);
  mix_run(total / 3);
  mix_spy_off();

  size_t played = history.size();
  uint64_t lines_played = 0;
  for (const etn::SpyFrameInfo& frame : history) {
    if (!frame.scores) fail("play_spy: frame " + std::to_string(frame.number) + " not in scores mode");
    for (uint64_t seq = frame.first_seq; seq < frame.first_seq + frame.lines; ++seq) {
      auto word = mix_words_.find(seq);
      if (word == mix_words_.end() || !Checker::field(word->second, kMixPlayBit, 1) || !mix_lines_.count(seq))
        fail("play_spy: frame " + std::to_string(frame.number) + " holds crossing " + std::to_string(seq) +
             ", which did not come from playback");
      ++lines_played;
    }
  }
  if (played < 3) fail("play_spy: " + std::to_string(played) + " spy frames during playback, expected at least 3");
  if (history.empty() || history.front().first_seq != 0) fail("play_spy: frame 0 did not open at the lock crossing");
  mix_play_off();

  // full-mode frame from the stream
  regs.base = kMixTripBase;
  regs.stat_base = kMixTripStat;
  regs.lines = 30;
  mix_write(ETN_SPY_BASE, regs.base);
  mix_write(ETN_SPY_LINES, regs.lines);
  mix_write(ETN_SPY_STAT_BASE, regs.stat_base);
  mix_write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_SPY_EN);

  // short events inside the frame, which opens within two crossings
  int64_t short_from = crossing() + kMixShortAfter;
  stream_.force(short_from, EventOp::Short);
  mix_until([&] { return crossing() >= short_from + kMixShortEvents; }, kMixWaitLimit / kPhases, "short events");
  stream_.release();
  mix_until([&] { return history.size() > played; }, kMixWaitLimit / kPhases, "captured frame");
  mix_spy_off();
  etn::SpyFrameInfo captured = history[played];
  if (captured.scores || captured.truncated || captured.lines != regs.lines)
    fail("play_spy: captured frame " + std::to_string(captured.number) + " has " + std::to_string(captured.lines) +
         " lines, scores " + std::to_string(captured.scores) + ", truncated " + std::to_string(captured.truncated));

  // played back from its store at the line pitch
  PlaySetup trip = play_strided_setup(kMixTripBase + captured.store * regs.lines * regs.stride, regs.stride,
                                      captured.lines, 1);
  uint64_t misses = play_->stats().misses;
  mix_lines_.clear();
  mix_write(ETN_PLAY_BASE, trip.base);
  mix_write(ETN_PLAY_STRIDE, trip.stride);
  mix_write(ETN_PLAY_LINES, trip.lines);
  mix_write(ETN_PLAY_FRAMES, trip.frames);
  mix_write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_PLAY_EN);
  mix_until([&] { return play_->taken() >= 3ull * captured.lines; }, kMixWaitLimit / kPhases, "three replays");
  uint64_t trip_misses = play_->stats().misses - misses;
  mix_play_off();
  mix_run(std::max<int64_t>(crossing() + 20, total));
  finish();

  // every replayed word against the model word of its captured crossing
  const auto& observed = checker_.observed();
  uint64_t compared = 0;
  uint64_t invalid = 0;
  for (const auto& entry : mix_lines_) {
    uint64_t seq = entry.first;
    uint64_t line = entry.second % captured.lines;
    if (seq >= observed.size() || !observed[seq].first) continue;
    auto source = mix_words_.find(captured.first_seq + line);
    if (source == mix_words_.end()) {
      fail("play_spy: no model word of captured crossing " + std::to_string(captured.first_seq + line));
      continue;
    }
    const auto& replayed = observed[seq].second;
    const auto& original = source->second;
    uint64_t status = Checker::field(original, kMixStatusBit, 3);
    if (status) ++invalid;
    if (!Checker::field(original, kMixModelBit, 1) || !Checker::field(replayed, kMixModelBit, 1))
      fail("play_spy: MODEL clear in crossing " + std::to_string(seq) + " or its capture");
    if (!Checker::field(replayed, kMixPlayBit, 1) || Checker::field(replayed, kMixStatusBit, 3))
      fail("play_spy: replayed crossing " + std::to_string(seq) + " has PLAY " +
           std::to_string(Checker::field(replayed, kMixPlayBit, 1)) + " and status " +
           std::to_string(Checker::field(replayed, kMixStatusBit, 3)) + ", expected 1 and valid");
    if (!same_scores(replayed, original))
      fail("play_spy: replayed crossing " + std::to_string(seq) + " (line " + std::to_string(line) +
           ") scores or class bits differ from captured crossing " + std::to_string(captured.first_seq + line) +
           " with status " + std::to_string(status));
    ++compared;
  }
  std::printf("note: play_spy: %zu scores-mode frames during playback (%llu lines), frame %u captured in store %u "
              "from crossing %llu, %llu replayed words compared, %llu of them captured as invalid, %llu playmiss\n",
              played, static_cast<unsigned long long>(lines_played), captured.number, captured.store,
              static_cast<unsigned long long>(captured.first_seq), static_cast<unsigned long long>(compared),
              static_cast<unsigned long long>(invalid), static_cast<unsigned long long>(trip_misses));
  if (trip_misses) fail("play_spy: " + std::to_string(trip_misses) + " playmiss crossings in the round trip");
  if (compared < 2ull * captured.lines) fail("play_spy: fewer than two replays of the captured frame compared");
  if (invalid == 0) fail("play_spy: no captured crossing was invalid, the case was not exercised");
}

// =============================================================================
// Everything at once at 400 ns
// =============================================================================
void Bench::test_all_at_once() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  const etn::SpyStats& spy_stats = spy_.stats();
  const etn::PlayStats& play_stats = play_->stats();
  mem_.set_write_latency(kMixLatency);
  mem_.set_write_backpressure(kMixWritePress, kMixWritePress, kMixWritePress);

  PlaySetup setup = play_contig_setup(kMixPlayBase, 48, 4);
  play_store(setup);
  load(good_load());
  set_run(true);
  start_stream();
  mix_begin();
  mix_run(20);
  play_enable(setup);
  mix_until([&] { return play_->source(); }, 400, "source switch");

  etn::SpyRegs regs;
  regs.enable = true;
  regs.base = kMixSpyBase;
  regs.stride = line_pitch();
  regs.lines = 25;
  regs.frames = 8;
  regs.stat_base = kMixSpyStat;
  mix_until([&] { return axil_.idle(); }, 20, "register access");
  spy_program(regs);
  spy_control(regs);

  int64_t from = crossing();
  uint64_t write_beats = mem_.write_beats();
  uint64_t read_beats = play_stats.beats;
  mix_run(total / 2);
  uint64_t misses_before = play_stats.misses;

  int64_t load_from = crossing();
  mix_until([&] { return axil_.idle(); }, 20, "register access");
  mix_load(second_load("load with playback and spy"), false);
  int64_t load_to = crossing();
  uint64_t misses_load = play_stats.misses - misses_before;
  uint64_t loader_beats = mem_.loader_beats();

  mix_run(total);
  int64_t to = crossing();
  write_beats = mem_.write_beats() - write_beats;
  read_beats = play_stats.beats - read_beats;
  uint64_t misses_after = play_stats.misses - misses_before - misses_load;
  int64_t last_miss = play_missed_ ? stream_.crossing(play_miss_cycle_) : -1;
  mix_until([&] { return axil_.idle(); }, 20, "register access");
  spy_drain();
  mix_play_off();
  finish();

  double span = static_cast<double>(std::max<int64_t>(to - from, 1));
  std::printf("note: all_at_once: crossings %lld to %lld, %.3f spy write beats and %.3f playback read beats per "
              "crossing (scores line 1 + status 1/%u, features %d)\n",
              static_cast<long long>(from), static_cast<long long>(to), static_cast<double>(write_beats) / span,
              static_cast<double>(read_beats) / span, regs.lines, beats());
  std::printf("note: all_at_once: load in crossings %lld to %lld read %llu beats, load time %llu cycles, playmiss "
              "%llu before it, %llu during it, %llu after it, last in crossing %lld, at most %llu playback reads "
              "between two loader reads\n",
              static_cast<long long>(load_from), static_cast<long long>(load_to),
              static_cast<unsigned long long>(loader_beats),
              static_cast<unsigned long long>(commit_cycle_ - load_cycle_), static_cast<unsigned long long>(misses_before),
              static_cast<unsigned long long>(misses_load), static_cast<unsigned long long>(misses_after),
              static_cast<long long>(last_miss), static_cast<unsigned long long>(play_between_max_));
  std::printf("note: all_at_once: at most %llu playback reads while a loader read could go, over %llu loader reads; "
              "%llu playback reads while 2 loader reads held their places and %llu while the cut queue lacked room\n",
              static_cast<unsigned long long>(bound_max_), static_cast<unsigned long long>(bound_waits_),
              static_cast<unsigned long long>(bound_place_held_), static_cast<unsigned long long>(bound_room_held_));
  std::printf("note: all_at_once: %llu register reads and %llu writes issued in the background, %llu counter reads "
              "compared exactly\n",
              static_cast<unsigned long long>(mix_reg_reads_), static_cast<unsigned long long>(mix_reg_writes_),
              static_cast<unsigned long long>(counter_reads_exact_));

  for (const etn::SpyFrameInfo& frame : spy_.history())
    if (!frame.scores) fail("all_at_once: spy frame " + std::to_string(frame.number) + " not in scores mode");
  if (spy_stats.truncated || spy_stats.skipped)
    fail("all_at_once: " + std::to_string(spy_stats.truncated) + " spy frames truncated and " +
         std::to_string(spy_stats.skipped) + " skipped");
  if (spy_stats.done < 10) fail("all_at_once: fewer than ten spy frames finished");
  if (play_stats.misses)
    fail("all_at_once: " + std::to_string(play_stats.misses) + " playmiss crossings, last in crossing " +
         std::to_string(last_miss));
  if (!committed_) fail("all_at_once: the load with playback and spy did not commit");
  if (bound_max_ > kMixLoaderWait)
    fail("all_at_once: " + std::to_string(bound_max_) + " playback reads while a loader read could go, limit " +
         std::to_string(kMixLoaderWait));
  if (checker_.words() < static_cast<uint64_t>(total)) fail("all_at_once: fewer words than crossings");
}

// =============================================================================
// Long random run
// =============================================================================
void Bench::test_long_random() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  int64_t earlier = 0;
  const char* names[] = {"event errors", "orbit faults", "loads", "aborts", "spy changes", "playback changes",
                         "resets"};
  std::array<uint64_t, 7> done{};
  const EventOp errors[] = {EventOp::Short, EventOp::Long, EventOp::Late, EventOp::Miss,
                            EventOp::SofOpen, EventOp::Extra, EventOp::Stray};

  std::vector<PlaySetup> stores = {play_contig_setup(kMixPlayBase, 40, 3),
                                   play_strided_setup(kMixStrideBase, line_pitch() + 0x40u, 24, 4)};
  for (const PlaySetup& setup : stores) play_store(setup);
  auto start = [&] {
    write(ETN_ORBIT_LEN, kMixOrbit);
    load(good_load());
    set_run(true);
    start_stream();
    mix_begin();
  };
  start();

  // At F64_E16_D6_C4 a run has few actions, because a load takes thousands
  // of cycles, so it goes on past its length until every kind has occurred,
  // or three times that length
  auto all_done = [&] { return std::all_of(done.begin(), done.end(), [](uint64_t n) { return n > 0; }); };
  bool second = false;
  etn::SpyRegs regs;
  while (earlier + crossing() < total || (!all_done() && earlier + crossing() < 3 * total)) {
    mix_run(crossing() + 50 + static_cast<int64_t>(rng_() % 400));
    mix_until([&] { return axil_.idle(); }, 20, "register access");
    uint32_t ctrl = rw_[ETN_CTRL] & kCtrlRw;
    size_t action = rng_() % done.size();
    ++done[action];
    switch (action) {
      case 0:
        stream_.force(crossing() + 1, errors[rng_() % 7], static_cast<int>(rng_() % 3));
        mix_run(crossing() + 2 + static_cast<int64_t>(rng_() % 5));
        stream_.release();
        break;
      case 1:
        if (rng_() % 2) {
          stream_.extra_marker(crossing() + 3, static_cast<int>(rng_() % kPhases));
        } else {
          int64_t wrap = (crossing() / kMixOrbit + 1) * kMixOrbit;
          if (wrap < crossing() + 3) wrap += kMixOrbit;
          stream_.skip_marker(wrap);
        }
        break;
      case 2:
      case 3: {
        LoadSpec spec = second ? good_load() : second_load("random load");
        spec.label = action == 3 ? "random abort" : "random load";
        bool abort = action == 3;
        mix_load(spec, abort);
        second = !second;

        // A model is committed again at once, so masked words do not pile up
        if (abort) mix_load(good_load(), false);
        break;
      }
      case 4:
        if (!(ctrl & ETN_CTRL_SPY_EN)) {
          regs.enable = true;
          regs.scores = rng_() % 2;
          regs.park = rng_() % 4 == 0;
          regs.base = kMixSpyBase;
          regs.stride = regs.scores && rng_() % 2 ? 16u : line_pitch();
          regs.lines = 2 + static_cast<uint32_t>(rng_() % 40);
          regs.frames = 1 + static_cast<uint32_t>(rng_() % 8);
          regs.park_store = static_cast<uint32_t>(rng_() % 32);
          regs.stat_base = kMixSpyStat;
          spy_program(regs);
          spy_control(regs);
        } else if (rng_() % 2) {
          regs = spy_regs();
          if (rng_() % 2) regs.scores = !regs.scores;
          else regs.park = !regs.park;
          if (regs.stride < line_pitch()) regs.scores = true;
          spy_control(regs);
        } else {
          regs = spy_regs();
          regs.enable = false;
          spy_control(regs);
        }
        break;
      case 5:
        if (!(ctrl & ETN_CTRL_PLAY_EN)) {
          PlaySetup setup = stores[rng_() % stores.size()];
          setup.park_mode = rng_() % 4 == 0;
          setup.park = static_cast<uint32_t>(rng_() % setup.frames);
          play_enable(setup);
        } else if (rng_() % 3 == 0) {
          write(ETN_CTRL, ctrl ^ ETN_CTRL_PLAY_PARK);
        } else {
          play_disable();
        }
        break;
      case 6:
        earlier += crossing();
        reset(6);
        check_all_registers();
        start();
        break;
      default:
        break;
    }
  }

  mix_until([&] { return axil_.idle(); }, 20, "register access");
  if (rw_[ETN_CTRL] & ETN_CTRL_SPY_EN) spy_drain();
  if (play_->busy()) mix_play_off();
  earlier += crossing();
  finish();

  std::string counts;
  for (size_t i = 0; i < done.size(); ++i) counts += std::string(i ? ", " : "") + std::to_string(done[i]) + " " + names[i];
  std::printf("note: long_random: %lld crossings with %s\n", static_cast<long long>(earlier), counts.c_str());
  std::printf("note: long_random: %llu register reads and %llu writes issued in the background, %llu counter reads "
              "compared exactly\n",
              static_cast<unsigned long long>(mix_reg_reads_), static_cast<unsigned long long>(mix_reg_writes_),
              static_cast<unsigned long long>(counter_reads_exact_));
  for (size_t i = 0; i < done.size(); ++i)
    if (done[i] == 0) fail(std::string("long_random: no ") + names[i] + ", the case was not exercised");
}

// =============================================================================
// Counters across a reset
// =============================================================================
namespace {

constexpr uint32_t kCountSpyBase   = 0x4A000F50u;
constexpr uint32_t kCountSpyStat   = 0x4F200000u;
constexpr uint32_t kCountPlayBase  = 0x4B000040u;
constexpr uint32_t kCountPlayAfter = 0x4B100040u;
constexpr uint32_t kCountPlayLines = 8;
constexpr uint32_t kCountOrbit     = 40;
constexpr uint32_t kCountWindow    = 20;
constexpr int      kCountWriteLag  = 40;
constexpr int      kCountReset     = 3;
constexpr int      kCountUnlocked  = 12;        // crossings from the reset to the lock marker
constexpr uint32_t kCountThreshold = 0x20000u;  // lowest 18-bit score
constexpr uint32_t kCountPlayId    = 1;

const uint32_t kCounted[] = {ETN_ERR_SHORT,     ETN_ERR_LONG,      ETN_ERR_LATE,      ETN_ERR_MISSING,
                             ETN_ERR_EXTRA,     ETN_ERR_STRAY,     ETN_ERR_ORBIT,     ETN_ERR_PLAY,
                             ETN_SPY_SKIPPED,   ETN_RATE_SEQ,      ETN_RATE_COUNT(0), ETN_RATE_COUNT(1),
                             ETN_RATE_COUNT(2), ETN_RATE_COUNT(3), ETN_ORBIT_COUNT,   ETN_SPY_FRAME,
                             ETN_PLAY_FRAME,    ETN_BX_STATUS};

const EventOp kCountOps[] = {EventOp::Short,   EventOp::Long,  EventOp::Late, EventOp::Miss,
                             EventOp::SofOpen, EventOp::Stray, EventOp::Extra};

// Counters that the traffic must have moved, by the build's classes
bool must_count(uint32_t addr) {
  if (addr == ETN_BX_STATUS) return false;
  for (int c = ETN_CLASSES; c < 4; ++c)
    if (addr == ETN_RATE_COUNT(c)) return false;
  return true;
}

}  // namespace

// One crossing of each input error from crossing first on. The last is an
// extra event with an orbit marker at phase 9, so two counters are decided
// in the last cycle of the run.
void Bench::count_errors(int64_t first) {
  int64_t at = first;
  stream_.extra_marker(first + static_cast<int64_t>(std::size(kCountOps)) - 1, kPhases - 1);
  for (EventOp op : kCountOps) {
    stream_.force(at, op);
    run_to(at + 1);
    ++at;
  }
  stream_.release();
}

// Skipped spy frames, orbit errors, every input error, rate windows with
// trigger bits and playback misses, on a locked stream
void Bench::count_traffic(const LoadSpec& spec, uint32_t play_base, bool prescale) {
  if (prescale)
    for (int c = 0; c < ETN_CLASSES; ++c) write(ETN_PRESCALE(c), 2 + static_cast<uint32_t>(c));
  load(spec);
  set_run(true);
  write(ETN_RATE_WINDOW, kCountWindow);

  // spy frames skipped while the write channels stall
  etn::SpyRegs regs;
  regs.enable = true;
  regs.base = kCountSpyBase;
  regs.stride = line_pitch();
  regs.lines = 2;
  regs.frames = 4;
  regs.stat_base = kCountSpyStat;
  mem_.set_write_latency(kCountWriteLag);
  mem_.set_write_backpressure(0, 0, 0);
  spy_program(regs);
  spy_control(regs);
  uint64_t skipped = spy_.stats().skipped;
  uint64_t stall = static_cast<uint64_t>(etn::kSpyBuffer / (beats() + 1) + 30) * kPhases;
  mem_.stall_writes(cycle_, cycle_ + stall);
  run_to(crossing() + static_cast<int64_t>(stall / kPhases) + 10);
  if (spy_.stats().skipped == skipped) fail("reset_counters: no spy frame skipped during the stall");

  // a marker off phase and one missing at a wrap
  int64_t wrap = (crossing() / kCountOrbit + 2) * kCountOrbit;
  stream_.extra_marker(crossing() + 2, 4);
  stream_.skip_marker(wrap);
  run_to(wrap + 1);
  count_errors(crossing() + 1);

  // playback until two frames are done, then a line lost to a read error
  PlaySetup setup = play_contig_setup(play_base, kCountPlayLines, 2);
  play_store(setup);
  play_enable(setup);
  play_until([&] { return play_->source() && play_->taken() > 2 * kCountPlayLines; }, 400, "two playback frames");
  uint64_t misses = play_->stats().misses;
  mem_.inject_read(kCountPlayId, 2, kRespSlverr, AxiMem::kEveryBeat);
  play_until([&] { return play_->stats().misses > misses; }, 400, "playmiss crossing");
  play_disable();
  play_until([&] { return !play_->source() && !play_->busy(); }, 400, "playback drain");
}

// Every counter read back to back, each compared with the model at its AR
// cycle. With required set, each that the traffic moves must be non-zero.
std::vector<ReadHandle> Bench::read_counters(bool required) {
  std::vector<ReadHandle> reads;
  for (uint32_t addr : kCounted) {
    reads.push_back(axil_.read(addr, 0));
    reads.back()->r_hold = 0;
  }
  if (!required) return reads;
  wait_until([&] { return reads.back()->done; }, kAccessLimit, "counter reads");
  std::string values;
  for (const ReadHandle& read : reads) {
    std::string name = find_reg(read->addr)->name;
    values += (values.empty() ? "" : ", ") + name + " " + hex(read->rdata);
    if (must_count(read->addr) && read->expected == 0)
      fail("reset_counters: " + name + " is 0 in the model at cycle " + std::to_string(read->ar_cycle) +
           ", the traffic did not move it");
  }
  std::printf("note: reset_counters: read from cycle %llu: %s\n",
              static_cast<unsigned long long>(reads.front()->ar_cycle), values.c_str());
  return reads;
}

// Counters are moved, then reset with increments in flight and read from the
// first cycle after the reset, and moved again and read later
void Bench::test_reset_counters() {
  LoadSpec spec = good_load();
  for (int c = 0; c < ETN_CLASSES; ++c) set_bits(spec.image.data(), 2 * 128 + 18 * c, 18, kCountThreshold);
  refresh_crc(spec.image);

  write(ETN_ORBIT_LEN, kCountOrbit);
  start_stream();
  count_traffic(spec, kCountPlayBase, true);
  read_counters(true);

  // Reset from the cycle after the last decisions, with events on the pins
  // and no marker until the lock, so every read below must return zero
  count_errors(crossing() + 1);
  uint64_t released = 0;
  uint64_t lock = 0;
  std::vector<ReadHandle> first;
  reset(kCountReset, [&] {
    released = cycle_;
    lock = cycle_ + static_cast<uint64_t>(kCountUnlocked * kPhases);
    stream_.start(lock, kCountOrbit, kCountUnlocked);
    checker_.lock(lock);
    first = read_counters(false);
  });
  wait_until([&] { return first.back()->done; }, kAccessLimit, "counter reads after reset");
  if (!first.front()->ar_done || first.front()->ar_cycle != released)
    fail("reset_counters: the first read after reset was accepted at cycle " +
         std::to_string(first.front()->ar_cycle) + ", not in the first cycle " + std::to_string(released));
  for (const ReadHandle& read : first)
    if (read->mask != 0xFFFFFFFFu || read->expected != 0)
      fail("reset_counters: " + std::string(find_reg(read->addr)->name) + " read at cycle " +
           std::to_string(read->ar_cycle) + " expects " + hex(read->expected) + " under mask " + hex(read->mask) +
           ", not 0 exactly");
  std::printf("note: reset_counters: reset in cycles %llu to %llu, %zu counters read at AR cycles %llu to %llu\n",
              static_cast<unsigned long long>(released - kCountReset), static_cast<unsigned long long>(released - 1),
              first.size(), static_cast<unsigned long long>(first.front()->ar_cycle),
              static_cast<unsigned long long>(first.back()->ar_cycle));

  AxilWrite length = write(ETN_ORBIT_LEN, kCountOrbit);
  if (length.write_cycle >= lock) fail("reset_counters: ORBIT_LEN written after the lock marker");
  run_to(1);

  // the prescale counts are left at PRESCALE 1, where a count kept over the
  // reset would change the trigger bits
  count_traffic(spec, kCountPlayAfter, false);
  read_counters(true);
  spy_drain();
  run_to(std::max<int64_t>(crossing() + 20, static_cast<int64_t>(options_.crossings)));
  finish();
}

}  // namespace etna_tb
