// =============================================================================
// spy_tests.cpp : spy capture scenarios of the top-level testbench
// =============================================================================

#include "bench.h"

namespace etna_tb {

namespace {

constexpr uint32_t kSpyBits[3]    = {ETN_IRQ_SPY_START, ETN_IRQ_SPY_DONE, ETN_IRQ_SPY_ERR};
constexpr uint32_t kSpyIrq        = ETN_IRQ_SPY_START | ETN_IRQ_SPY_DONE | ETN_IRQ_SPY_ERR;
constexpr uint32_t kSpyBase       = 0x50000F50u;  // lines of 3 and 9 beats straddle 4 KB
constexpr uint32_t kSpyStatBase   = 0x5F000000u;
constexpr uint32_t kSpyOtherBase  = 0x58001FC0u;
constexpr uint32_t kScoresBase    = 0x60000FF0u;
constexpr uint32_t kScoresStride  = 0x1018u;  // low bits ignored, 0x1010 taken
constexpr uint32_t kScoresStat    = 0x6F000004u;
constexpr uint32_t kRingBase      = 0x5A000000u;  // with a stride of 0x100 no line crosses 4 KB
constexpr uint32_t kRingStride    = 0x100u;
constexpr int      kSpyLatency    = 160;      // 400 ns
constexpr uint32_t kSpyOrbitLen   = 47;       // crossings per orbit in spy_orbit
constexpr uint64_t kSpyDrainLimit = 400000;
constexpr uint64_t kSpyWaitLimit  = 40000;
constexpr uint64_t kStallCycles   = 800;      // 80 crossings
constexpr uint64_t kOpenWatch     = 12;
constexpr int      kBacklogDelay  = 400;      // write response delay in spy_backlog
constexpr int      kCounterBits   = 16;

int beats() { return ETN_FEATURES / 8; }

// Bits shared by every value from lo to hi
uint32_t agreeing(uint32_t lo, uint32_t hi) {
  uint32_t differ = lo ^ hi;
  for (int shift = 1; shift < 32; shift <<= 1) differ |= differ >> shift;
  return ~differ;
}

bool cleared_between(const std::vector<uint64_t>& clears, uint64_t after, uint64_t before) {
  for (uint64_t cycle : clears)
    if (cycle > after && cycle < before) return true;
  return false;
}

}  // namespace

// =============================================================================
// Per-cycle checks
// =============================================================================
void Bench::spy_cycle(const AxiManagerOut& manager, const AxiManagerIn& memory, bool trig_valid,
                      const std::array<uint8_t, 16>& word) {
  if (!rst_n_) return;

  // timebase
  if (!spy_locked_ && model_.locked()) {
    spy_locked_ = true;
    spy_lock_cycle_ = cycle_;
    if (model_.phase() != 0) fail("spy: model locked at phase " + std::to_string(model_.phase()));
  }

  // word release, with the features as evaluated
  if (const etn::Expected* released = checker_.released(cycle_)) {
    std::vector<int16_t> features(released->features.begin(), released->features.begin() + ETN_FEATURES);
    spy_.release(cycle_, released->seq, trig_valid ? word : released->word.bytes, features);
  }

  // source of the crossing, from the playback model stepped at its cycle 0
  if (spy_locked_ && (cycle_ - spy_lock_cycle_) % kPhases == 0)
    spy_sources_[((cycle_ - spy_lock_cycle_) / kPhases) % 2] = play_ && play_->source();

  // admission, cycle 12 of the crossing
  if (spy_locked_ && cycle_ >= spy_lock_cycle_ + etn::kSpyAdmission &&
      (cycle_ - spy_lock_cycle_ - etn::kSpyAdmission) % kPhases == 0) {
    uint64_t seq = (cycle_ - spy_lock_cycle_ - etn::kSpyAdmission) / kPhases;
    spy_.admit(cycle_, seq, spy_regs(), spy_sources_[seq % 2]);
  }

  // write handshakes
  if (manager.awvalid && memory.awready) spy_.aw(cycle_, manager.awid, manager.awaddr, manager.awlen);
  if (manager.wvalid && memory.wready) spy_.w(cycle_, manager.wdata, manager.wstrb, manager.wlast);
  if (memory.bvalid && manager.bready) spy_.b(cycle_, memory.bid, memory.bresp);

  // W1C and counter clears, in force from the end of this cycle
  for (const AxilWrite& write : acting_) {
    const RegInfo* info = find_reg(write.addr);
    if (!info) continue;
    if (info->offset == ETN_IRQ_STATUS) {
      uint32_t cleared = write_effect(write, 0).cleared;
      for (size_t bit = 0; bit < 3; ++bit)
        if (cleared & kSpyBits[bit]) spy_irq_clears_[bit].push_back(cycle_);
    } else if (info->offset == ETN_SPY_SKIPPED) {
      spy_skip_clears_.push_back(cycle_);
    }
  }

  spy_events();
  mem_.set_write_pending(spy_.writes_pending());
}

etn::SpyRegs Bench::spy_regs() {
  uint32_t ctrl = rw_[ETN_CTRL];
  etn::SpyRegs regs;
  regs.enable = (ctrl & ETN_CTRL_SPY_EN) != 0;
  regs.scores = (ctrl & ETN_CTRL_SPY_SCORE) != 0;
  regs.park = (ctrl & ETN_CTRL_SPY_PARK) != 0;
  regs.base = rw_[ETN_SPY_BASE];
  regs.stride = rw_[ETN_SPY_STRIDE];
  regs.lines = rw_[ETN_SPY_LINES] & 0xFFFFu;
  regs.frames = rw_[ETN_SPY_FRAMES] & 0x3Fu;
  regs.park_store = rw_[ETN_SPY_PARK] & 0x1Fu;
  regs.stat_base = rw_[ETN_SPY_STAT_BASE];
  return regs;
}

// =============================================================================
// Register mirror
// =============================================================================
void Bench::spy_events() {
  for (const etn::SpyEvent& event : spy_.take_events()) {
    SpyWindow window{event.from, event.to};
    switch (event.kind) {
      case etn::SpyEventKind::Start: spy_irq_events_[0].push_back(window); break;
      case etn::SpyEventKind::Done: spy_irq_events_[1].push_back(window); break;
      case etn::SpyEventKind::Error: spy_irq_events_[2].push_back(window); break;
      case etn::SpyEventKind::Skip: spy_skips_.push_back(window); break;
      case etn::SpyEventKind::FrameNumber: spy_frame_changes_.push_back({event.from, event.to, event.value}); break;
      case etn::SpyEventKind::Open: spy_spans_.push_back({event.from, event.to}); break;
      case etn::SpyEventKind::Finish:
        for (SpySpan& span : spy_spans_)
          if (!span.finished) {
            span.finished = true;
            span.finish_from = event.from;
            span.finish_to = event.to;
            break;
          }
        break;
    }
  }

  // Reads from the next cycle on see everything that settled by now
  for (size_t bit = 0; bit < 3; ++bit) {
    auto& events = spy_irq_events_[bit];
    auto& clears = spy_irq_clears_[bit];
    events.erase(std::remove_if(events.begin(), events.end(),
                                [&](const SpyWindow& event) {
                                  return cleared_between(clears, event.to, cycle_ + 1);
                                }),
                 events.end());
    uint64_t oldest = UINT64_MAX;
    for (const SpyWindow& event : events) oldest = std::min(oldest, event.from);
    clears.erase(std::remove_if(clears.begin(), clears.end(), [&](uint64_t cycle) { return cycle <= oldest && oldest != UINT64_MAX; }),
                 clears.end());
    if (events.empty()) clears.clear();
  }
  if (!spy_skip_clears_.empty()) {
    uint64_t last = spy_skip_clears_.back();
    spy_skip_clears_.assign(1, last);
    spy_skips_.erase(std::remove_if(spy_skips_.begin(), spy_skips_.end(),
                                    [&](const SpyWindow& skip) { return skip.to < last; }),
                     spy_skips_.end());
  }
  while (!spy_frame_changes_.empty() && spy_frame_changes_.front().to <= cycle_) {
    spy_frame_value_ = spy_frame_changes_.front().value;
    spy_frame_changes_.pop_front();
  }
  while (!spy_spans_.empty() && spy_spans_.front().finished && spy_spans_.front().finish_to <= cycle_)
    spy_spans_.pop_front();
}

// 1 when the interrupt bit is set in the given cycle, 0 when it is clear,
// and -1 while an event or clear around it has not settled
int Bench::spy_irq_bit(size_t bit, uint64_t cycle) const {
  bool set = false;
  bool clear = true;
  for (const SpyWindow& event : spy_irq_events_[bit]) {
    if (event.from >= cycle) continue;
    if (event.to < cycle && !cleared_between(spy_irq_clears_[bit], event.from, cycle)) set = true;
    if (!cleared_between(spy_irq_clears_[bit], event.to, cycle)) clear = false;
  }
  return set ? 1 : clear ? 0 : -1;
}

// Values settle within the windows the model gives, so a bit or field whose
// event window holds the read cycle is left out of the compare.
void Bench::spy_expect_read(AxilRead& read, uint64_t cycle, const RegInfo& info) {
  bool settled = true;
  switch (info.kind) {
    case Kind::Status: {
      bool busy = false;
      bool idle = true;
      for (const SpySpan& span : spy_spans_) {
        if (span.open_to < cycle && (!span.finished || span.finish_from >= cycle)) busy = true;
        if (!(span.open_from >= cycle || (span.finished && span.finish_to < cycle))) idle = false;
      }
      if (busy) {
        read.expected |= ETN_STATUS_SPY_BUSY;
      } else if (idle) {
        read.expected &= ~ETN_STATUS_SPY_BUSY;
      } else {
        read.mask &= ~ETN_STATUS_SPY_BUSY;
        settled = false;
      }
      break;
    }
    case Kind::IrqStatus:
      for (size_t bit = 0; bit < 3; ++bit) {
        int state = spy_irq_bit(bit, cycle);
        if (state == 1) {
          read.expected |= kSpyBits[bit];
        } else if (state == 0) {
          read.expected &= ~kSpyBits[bit];
        } else {
          read.mask &= ~kSpyBits[bit];
          settled = false;
        }
      }
      break;
    case Kind::SpyFrame: {
      uint32_t value = spy_frame_value_;
      std::vector<uint32_t> candidates;
      for (const SpyChange& change : spy_frame_changes_) {
        if (change.to < cycle) value = change.value;
        else if (change.from < cycle) candidates.push_back(change.value);
      }
      read.expected = value;
      for (uint32_t other : candidates) read.mask &= ~(other ^ value);
      settled = candidates.empty();
      break;
    }
    case Kind::SpySkipped: {
      bool cleared = false;
      uint64_t last = 0;
      for (uint64_t clear : spy_skip_clears_)
        if (clear < cycle) {
          cleared = true;
          last = clear;
        }
      uint32_t low = 0;
      uint32_t high = 0;
      for (const SpyWindow& skip : spy_skips_) {
        if ((!cleared || skip.from >= last) && skip.to < cycle) ++low;
        if ((!cleared || skip.to >= last) && skip.from < cycle) ++high;
      }
      const uint32_t limit = (1u << kCounterBits) - 1;
      low = std::min(low, limit);
      high = std::min(high, limit);
      read.expected = low;
      read.mask = agreeing(low, high);
      settled = low == high;
      break;
    }
    default:
      return;
  }
  ++spy_reads_;
  if (!settled) ++spy_reads_unsettled_;
}

void Bench::spy_reset_mirror() {
  spy_.reset();
  spy_locked_ = false;
  spy_sources_ = {};
  for (auto& events : spy_irq_events_) events.clear();
  for (auto& clears : spy_irq_clears_) clears.clear();
  spy_skips_.clear();
  spy_skip_clears_.clear();
  spy_frame_value_ = 0;
  spy_frame_changes_.clear();
  spy_spans_.clear();
  mem_.set_write_pending(false);
}

// =============================================================================
// Scenario helpers
// =============================================================================
// Mission order: store layout first, then the frame length and status base
void Bench::spy_program(const etn::SpyRegs& regs) {
  write(ETN_SPY_BASE, regs.base);
  write(ETN_SPY_STRIDE, regs.stride);
  write(ETN_SPY_FRAMES, regs.frames);
  write(ETN_SPY_PARK, regs.park_store);
  write(ETN_SPY_LINES, regs.lines);
  write(ETN_SPY_STAT_BASE, regs.stat_base);
}

// An enable from idle is followed by STATUS reads back to back, so
// SPY_BUSY is seen rising with the first frame
void Bench::spy_control(const etn::SpyRegs& regs) {
  uint32_t ctrl = rw_[ETN_CTRL] & kCtrlRw & ~(ETN_CTRL_SPY_EN | ETN_CTRL_SPY_SCORE | ETN_CTRL_SPY_PARK);
  if (regs.enable) ctrl |= ETN_CTRL_SPY_EN;
  if (regs.scores) ctrl |= ETN_CTRL_SPY_SCORE;
  if (regs.park) ctrl |= ETN_CTRL_SPY_PARK;
  if (!regs.enable || !spy_.idle() || !spy_locked_) {
    write(ETN_CTRL, ctrl);
    return;
  }
  wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
  uint64_t opened = spy_.stats().opened;
  WriteHandle enable = axil_.write(ETN_CTRL, ctrl);
  uint64_t start = cycle_;
  uint64_t open = 0;
  while (!enable->done || open == 0 || cycle_ < open + kOpenWatch) {
    if (open == 0 && spy_.stats().opened != opened) open = cycle_;
    if (cycle_ - start > kSpyWaitLimit) {
      fail("watchdog: no spy frame opened after the enable");
      throw RunAbort("watchdog");
    }
    if (axil_.reads_idle()) axil_.read(ETN_STATUS);
    tick();
  }
  wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
  read(ETN_CTRL);
}

// Random reads of the spy registers, W1C of the spy interrupt bits and
// SPY_SKIPPED clears, each checked against the mirror
void Bench::spy_poll() {
  ReadHandle& last = spy_last_read_;
  if (last && last->done && !last->aborted && last->addr == ETN_IRQ_STATUS) spy_irq_seen_ |= last->rdata & kSpyIrq;
  if (!spy_poll_on_ || !axil_.idle()) return;
  uint64_t pick = rng_() % 64;
  if (pick < 3) last = axil_.read(ETN_STATUS);
  else if (pick < 6) last = axil_.read(ETN_IRQ_STATUS);
  else if (pick < 8) last = axil_.read(ETN_SPY_FRAME);
  else if (pick < 10) last = axil_.read(ETN_SPY_SKIPPED);
  else if (pick == 10) axil_.write(ETN_IRQ_STATUS, kSpyBits[rng_() % 3] | (rng_() % 2 ? kSpyBits[rng_() % 3] : 0));
  else if (pick == 11 && spy_poll_clears_ && rng_() % 4 == 0) axil_.write(ETN_SPY_SKIPPED, 0);
}

void Bench::spy_run_to(int64_t target) {
  while (crossing() < target) {
    spy_poll();
    tick();
  }
}

// Until the open frame has admitted the given number of lines
void Bench::spy_wait_line(uint32_t line) {
  uint64_t start = cycle_;
  auto position = [&]() -> int64_t {
    if (!spy_.frame_open()) return -1;
    return static_cast<int64_t>(spy_.last_seq() + spy_.held_lines() - spy_.next_start()) + 1;
  };
  while (position() != static_cast<int64_t>(line)) {
    if (cycle_ - start > kSpyWaitLimit) {
      fail("watchdog: spy frame never reached line " + std::to_string(line));
      throw RunAbort("watchdog");
    }
    spy_poll();
    tick();
  }
}

// SPY_EN cleared, then every frame must finish
void Bench::spy_drain() {
  etn::SpyRegs off = spy_regs();
  off.enable = false;
  spy_control(off);
  uint64_t start = cycle_;
  while (!spy_.idle()) {
    if (cycle_ - start > kSpyDrainLimit) {
      fail("watchdog: spy frames not finished " + std::to_string(kSpyDrainLimit) + " cycles after SPY_EN was cleared");
      throw RunAbort("watchdog");
    }
    spy_poll();
    tick();
  }
  wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
  idle(etn::kSpySettle + 2);
  read(ETN_SPY_FRAME);
  read(ETN_SPY_SKIPPED);
  read(ETN_STATUS);
  uint32_t pending = read(ETN_IRQ_STATUS);
  spy_irq_seen_ |= pending & kSpyIrq;
}

void Bench::spy_report() {
  const etn::SpyStats& stats = spy_.stats();
  std::printf("note: spy: %llu frames opened, %llu finished, %llu skipped, %llu truncated, %llu lines admitted, "
              "%llu lines compared, %llu split at 4 KB, %llu write errors, %llu bursts outstanding at most, "
              "buffer %llu beats at most, %llu register reads checked (%llu unsettled)\n",
              static_cast<unsigned long long>(stats.opened), static_cast<unsigned long long>(stats.done),
              static_cast<unsigned long long>(stats.skipped), static_cast<unsigned long long>(stats.truncated),
              static_cast<unsigned long long>(stats.admitted), static_cast<unsigned long long>(stats.lines_compared),
              static_cast<unsigned long long>(stats.split_lines), static_cast<unsigned long long>(stats.write_errors),
              static_cast<unsigned long long>(stats.max_outstanding), static_cast<unsigned long long>(stats.max_occupancy),
              static_cast<unsigned long long>(spy_reads_), static_cast<unsigned long long>(spy_reads_unsettled_));
}

void Bench::spy_finish() {
  for (const etn::SpyFrameInfo& frame : spy_.unfinished())
    fail("spy frame " + std::to_string(frame.number) + " (store " + std::to_string(frame.store) + ", crossings " +
         std::to_string(frame.first_seq) + " on) never finished");
  if (spy_.stats().opened || spy_.stats().skipped) spy_report();
}

// =============================================================================
// Scenarios
// =============================================================================
void Bench::add_spy_tests(std::map<std::string, void (Bench::*)()>& tests) {
  for (const char* name : {"spy_full", "spy_orbit", "spy_scores", "spy_park_wrap", "spy_before_lock", "spy_stall",
                           "spy_bresp", "spy_mode_change", "spy_reset", "spy_full_rate", "spy_wfirst", "spy_afirst",
                           "spy_lines1", "spy_ring", "spy_backlog"})
    tests[name] = &Bench::test_spy;
  tests["spy_irq"] = &Bench::test_spy_irq;
}

void Bench::test_spy() {
  const std::string& name = options_.test;
  int64_t total = static_cast<int64_t>(options_.crossings);
  const std::vector<etn::SpyFrameInfo>& history = spy_.history();
  const etn::SpyStats& stats = spy_.stats();

  // Full lines load the W channel to (BEATS + 1) / 10 at F64, so random
  // backpressure there stays below the headroom.
  int line_beats = beats() + 1;
  int pressure = line_beats >= 8 ? 5 : 25;
  mem_.set_write_latency(kSpyLatency);
  mem_.set_write_backpressure(pressure, pressure, pressure);

  etn::SpyRegs regs;
  regs.enable = true;
  regs.base = kSpyBase;
  regs.stride = 16u * static_cast<uint32_t>(line_beats);
  regs.lines = 20;
  regs.frames = 8;
  regs.park_store = 3;
  regs.stat_base = kSpyStatBase;

  if (name == "spy_before_lock") {
    load(good_load());
    set_run(true);
    spy_program(regs);
    spy_control(regs);
    spy_poll_on_ = true;
    start_stream(6);
    spy_run_to(total);
    spy_drain();
    finish();
    if (history.empty() || history.front().first_seq != 0 || history.front().number != 0)
      fail("spy_before_lock: first frame did not open at the lock crossing");
    return;
  }

  if (name == "spy_reset") {
    regs.lines = 8;
    regs.frames = 4;
    load(good_load());
    set_run(true);
    start_stream();
    run_to(10);
    spy_program(regs);
    spy_control(regs);
    spy_poll_on_ = true;
    spy_run_to(total / 3);
    uint64_t start = cycle_;
    while (spy_.outstanding() < 4 || !spy_.frame_open()) {
      if (cycle_ - start > kSpyWaitLimit) {
        fail("watchdog: no spy writes outstanding");
        throw RunAbort("watchdog");
      }
      tick();
    }
    uint64_t outstanding = spy_.outstanding();
    wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
    ReadHandle first;
    WriteHandle rearm;
    reset(6, [&] {
      first = axil_.read(ETN_SPY_FRAME);
      rearm = axil_.write(ETN_CTRL, ETN_CTRL_SPY_EN, 0xF, 0, 0);
    });
    uint64_t released = cycle_;
    wait_until([&] { return first->done && rearm->done; }, kAccessLimit, "accesses after reset");
    if (!first->ar_done || first->ar_cycle != released)
      fail("spy_reset: the read presented in the first cycle after reset was accepted at cycle " +
           std::to_string(first->ar_cycle) + ", not " + std::to_string(released));
    if (!rearm->accepted || rearm->accept_cycle != released)
      fail("spy_reset: the CTRL write presented in the first cycle after reset was accepted at cycle " +
           std::to_string(rearm->accept_cycle) + ", not " + std::to_string(released));
    std::printf("note: spy_reset: reset with %llu spy bursts outstanding, read and CTRL write accepted at cycle %llu\n",
                static_cast<unsigned long long>(outstanding), static_cast<unsigned long long>(released));
    check_all_registers();
    uint64_t before = history.size();
    spy_program(regs);
    load(good_load());
    set_run(true);
    start_stream();
    spy_run_to(total - total / 3);
    spy_drain();
    finish();
    if (history.size() <= before || history[before].first_seq != 0 || history[before].number != 0)
      fail("spy_reset: capture after the re-arm did not open at the lock crossing as frame 0");
    return;
  }

  // A short orbit puts orbit wraps inside and between frames, so the ORBIT
  // field of the status records changes from frame to frame
  if (name == "spy_orbit") write(ETN_ORBIT_LEN, kSpyOrbitLen);

  load(good_load());
  set_run(true);
  start_stream();
  run_to(20);
  spy_poll_on_ = true;

  if (name == "spy_full" || name == "spy_orbit") {
    spy_program(regs);
    spy_control(regs);
    spy_run_to(total);
    spy_drain();
    finish();
    if (stats.truncated || stats.skipped)
      fail(name + ": " + std::to_string(stats.truncated) + " frames truncated and " + std::to_string(stats.skipped) +
           " skipped, expected none");
    if (history.size() < 3 * regs.frames) fail(name + ": fewer than three rings finished");
  } else if (name == "spy_scores") {
    regs.scores = true;
    regs.lines = 37;
    regs.frames = 5;
    regs.base = kScoresBase;
    regs.stride = kScoresStride;
    regs.stat_base = kScoresStat;
    mem_.set_write_backpressure(30, 30, 30);
    spy_program(regs);
    spy_control(regs);
    spy_run_to(total / 2);

    // one-line frames on a ring of 32, a status write every crossing
    write(ETN_SPY_FRAMES, static_cast<uint32_t>(etn::kSpyMaxFrames));
    write(ETN_SPY_LINES, 1);
    spy_run_to(total);
    spy_drain();
    finish();
    size_t single = 0;
    uint32_t top_store = 0;
    for (const etn::SpyFrameInfo& frame : history) {
      if (!frame.scores) fail("spy_scores: frame " + std::to_string(frame.number) + " not in scores mode");
      if (frame.planned == 1) {
        ++single;
        top_store = std::max(top_store, frame.store);
      }
    }
    std::printf("note: spy_scores: %zu one-line frames, stores up to %u\n", single, top_store);
    if (history.size() - single < 2 * regs.frames) fail("spy_scores: fewer than two rings of 37 lines finished");
    const uint32_t ring = etn::kSpyMaxFrames;
    if (single < 2 * ring || top_store != ring - 1)
      fail("spy_scores: fewer than two rings of 32 one-line frames finished");
  } else if (name == "spy_park_wrap") {
    regs.park = true;
    regs.frames = 3;
    regs.lines = 12;
    regs.park_store = 1;
    spy_program(regs);
    spy_control(regs);
    spy_run_to(crossing() + 9 * static_cast<int64_t>(regs.lines));
    spy_wait_line(regs.lines / 2);
    write(ETN_SPY_PARK, 2);
    spy_run_to(crossing() + 4 * static_cast<int64_t>(regs.lines));
    spy_wait_line(regs.lines / 2);
    regs.park = false;
    spy_control(regs);
    spy_run_to(std::max<int64_t>(total, crossing() + 8 * static_cast<int64_t>(regs.lines)));
    spy_drain();
    finish();
    int parked_one = 0;
    int parked_two = 0;
    int ring = 0;
    for (const etn::SpyFrameInfo& frame : history) {
      if (frame.parked && frame.store == 1) ++parked_one;
      if (frame.parked && frame.store == 2) ++parked_two;
      if (!frame.parked) ++ring;
    }
    std::printf("note: spy_park_wrap: %d frames parked in store 1, %d in store 2, %d on the ring\n", parked_one,
                parked_two, ring);
    if (parked_one + parked_two <= 2 * static_cast<int>(regs.frames) || parked_two == 0 || ring < 3)
      fail("spy_park_wrap: park mode not held over two ring wraps with a store change and a return to the ring");
  } else if (name == "spy_stall") {
    regs.lines = 4;
    regs.frames = 8;
    spy_program(regs);
    spy_control(regs);
    spy_run_to(crossing() + 60);

    // Stall from a cycle that is not an admission cycle, chosen so that the
    // first line refused is not the first line of a frame
    uint64_t slot = static_cast<uint64_t>(line_beats);
    for (int attempt = 0;; ++attempt) {
      while ((cycle_ - spy_lock_cycle_) % kPhases == etn::kSpyAdmission % kPhases) tick();
      uint64_t room = etn::kSpyBuffer > spy_.occupancy() ? etn::kSpyBuffer - spy_.occupancy() : 0;
      uint64_t refused = spy_.last_seq() + 1 + room / slot;
      if ((refused + regs.lines - spy_.next_start() % regs.lines) % regs.lines != 0 || attempt == 8) break;
      idle(kPhases);
    }
    uint64_t stall_start = cycle_;
    mem_.stall_writes(stall_start, stall_start + kStallCycles);
    uint64_t opened = stats.opened;
    spy_poll_clears_ = false;
    spy_run_to(crossing() + static_cast<int64_t>(kStallCycles / kPhases) + 10);
    uint32_t skipped = read(ETN_SPY_SKIPPED);
    spy_poll_clears_ = true;
    uint32_t pending = read(ETN_IRQ_STATUS);
    spy_irq_seen_ |= pending & kSpyIrq;
    uint64_t opened_in_stall = stats.opened - opened;
    spy_run_to(crossing() + 40);

    // W accepted below the line rate keeps the buffer at its limit, so
    // admissions are decided by the beats drained just before them
    uint64_t marginal = stats.truncated + stats.skipped;
    int throttle = 100 - line_beats * 70 / 9;
    mem_.set_write_backpressure(pressure, throttle, pressure);
    spy_run_to(crossing() + 150);
    mem_.set_write_backpressure(pressure, pressure, pressure);
    marginal = stats.truncated + stats.skipped - marginal;
    spy_run_to(std::max<int64_t>(total, crossing() + 100));
    spy_drain();
    finish();

    int truncated = 0;
    for (const etn::SpyFrameInfo& frame : history)
      if (frame.truncated) {
        ++truncated;
        std::printf("note: spy_stall: frame %u truncated at %u of %u lines\n", frame.number, frame.lines,
                    frame.planned);
      }
    std::printf("note: spy_stall: AW and W stalled in cycles %llu to %llu, %llu frames opened meanwhile, "
                "SPY_SKIPPED read %u after the stall\n",
                static_cast<unsigned long long>(stall_start),
                static_cast<unsigned long long>(stall_start + kStallCycles - 1),
                static_cast<unsigned long long>(opened_in_stall), skipped);
    std::printf("note: spy_stall: %llu frames truncated or skipped with W accepted in %d %% of cycles\n",
                static_cast<unsigned long long>(marginal), 100 - throttle);
    if (truncated == 0) fail("spy_stall: no frame was truncated, the case was not exercised");
    if (stats.skipped == 0 || skipped == 0) fail("spy_stall: no frame was skipped, the case was not exercised");
    if (!(spy_irq_seen_ & ETN_IRQ_SPY_ERR)) fail("spy_stall: SPY_ERR never read set");
    if (stats.opened < opened + opened_in_stall + 5) fail("spy_stall: capture did not resume after the stall");
    if (marginal == 0) fail("spy_stall: no frame lost while W was throttled, the case was not exercised");
  } else if (name == "spy_bresp") {
    regs.lines = 6;
    regs.frames = 8;
    spy_program(regs);
    spy_control(regs);
    spy_run_to(crossing() + 60);

    // line 2 of the frame three ahead of the open one
    std::vector<etn::SpyFrameInfo> ahead = spy_.unfinished();
    uint32_t target = ahead.empty() ? 0 : (ahead.back().store + 3) % regs.frames;
    mem_.inject_write_at(regs.base + (target * regs.lines + 2) * regs.stride, kRespSlverr);
    wait_until([&] { return mem_.write_error_sent(); }, kSpyWaitLimit, "injected line write error");
    uint64_t line_error = mem_.write_error_cycle();
    spy_run_to(crossing() + 30);

    // then the status record of the frame after the open one
    std::vector<etn::SpyFrameInfo> open = spy_.unfinished();
    uint32_t store = open.empty() ? 0 : (open.back().store + 1) % regs.frames;
    uint32_t status_addr = regs.stat_base + 16u * store;
    mem_.inject_write_at(status_addr, kRespDecerr);
    wait_until([&] { return mem_.write_error_cycle() != line_error; }, kSpyWaitLimit, "injected status write error");

    // DECERR on the second burst of a line split at 4 KB, some frames ahead
    open = spy_.unfinished();
    uint32_t split = 0;
    for (uint32_t step = 3; step < 3 + regs.frames && !split && !open.empty(); ++step) {
      uint32_t next = (open.back().store + step) % regs.frames;
      for (uint32_t line = 0; line < regs.lines && !split; ++line) {
        uint32_t addr = regs.base + (next * regs.lines + line) * regs.stride;
        if (addr % 4096 + regs.stride > 4096) split = (addr | 4095u) + 1;
      }
    }
    if (split)
      mem_.inject_write_at(split, kRespDecerr);
    else
      fail("spy_bresp: no line of the ring straddles 4 KB");
    spy_run_to(crossing() + 12 * static_cast<int64_t>(regs.lines));
    spy_run_to(std::max<int64_t>(total, crossing() + 50));
    spy_drain();
    finish();

    int werr = 0;
    int status_errors = 0;
    bool later_open = false;
    for (const etn::SpyFrameInfo& frame : history) {
      if (frame.status_error) ++status_errors;
      if (!frame.werr) continue;
      ++werr;
      for (const etn::SpyFrameInfo& other : history)
        if (other.number > frame.number && other.open_cycle < line_error) later_open = true;
      std::printf("note: spy_bresp: write error on a line burst of frame %u (store %u)\n", frame.number, frame.store);
    }
    std::printf("note: spy_bresp: SLVERR returned at cycle %llu, DECERR on the burst at %s\n",
                static_cast<unsigned long long>(line_error), hex(split).c_str());
    if (werr != 2) fail("spy_bresp: " + std::to_string(werr) + " frames with a write error, expected 2");
    if (!later_open) fail("spy_bresp: no later frame was open when the error returned, ownership not exercised");
    if (status_errors != 1) fail("spy_bresp: the status write error was not injected");
    if (!(spy_irq_seen_ & ETN_IRQ_SPY_ERR)) fail("spy_bresp: SPY_ERR never read set");
  } else if (name == "spy_mode_change") {
    regs.lines = 10;
    regs.frames = 4;
    spy_program(regs);
    spy_control(regs);
    spy_run_to(crossing() + 25);

    // each change lands in mid-frame and applies from the next frame
    struct Change {
      const char* what;
      uint64_t frame;
      bool same_frame;
    };
    std::vector<Change> changes;
    auto change = [&](const char* what, uint32_t line, const std::function<void()>& apply) {
      spy_wait_line(line);
      uint64_t frame = spy_.unfinished().empty() ? 0 : spy_.unfinished().back().serial;
      apply();
      bool same = spy_.frame_open() && !spy_.unfinished().empty() && spy_.unfinished().back().serial == frame;
      changes.push_back({what, frame, same});
    };
    change("SPY_SCORE set", 3, [&] {
      regs.scores = true;
      spy_control(regs);
    });
    change("park, SPY_PARK and SPY_LINES", 2, [&] {
      write(ETN_SPY_PARK, 2);
      write(ETN_SPY_LINES, 7);
      regs.park = true;
      spy_control(regs);
    });
    change("SPY_BASE, SPY_STRIDE, SPY_STAT_BASE, SPY_SCORE and park cleared", 2, [&] {
      write(ETN_SPY_BASE, kSpyOtherBase);
      write(ETN_SPY_STRIDE, regs.stride + 0x100);
      write(ETN_SPY_STAT_BASE, kSpyStatBase + 0x800);
      regs.scores = false;
      regs.park = false;
      spy_control(regs);
    });
    change("SPY_EN cleared", 2, [&] {
      regs.enable = false;
      spy_control(regs);
    });
    uint64_t start = cycle_;
    while (!spy_.idle()) {
      if (cycle_ - start > kSpyDrainLimit) {
        fail("watchdog: spy frames not finished after SPY_EN was cleared");
        throw RunAbort("watchdog");
      }
      spy_poll();
      tick();
    }
    uint64_t before = history.size();
    spy_run_to(crossing() + 30);
    regs.enable = true;
    write(ETN_SPY_LINES, 10);
    spy_control(regs);
    spy_run_to(crossing() + 45);

    // disabled in mid-frame and enabled again as soon as the frame has ended,
    // while its lines still await their responses
    spy_wait_line(4);
    regs.enable = false;
    spy_control(regs);
    wait_until([&] { return !spy_.active(); }, kSpyWaitLimit, "end of the frame");
    uint64_t pending = spy_.outstanding();
    uint64_t again = history.size() + spy_.unfinished().size();
    regs.enable = true;
    spy_control(regs);
    std::printf("note: spy_mode_change: enabled again with %llu bursts outstanding\n",
                static_cast<unsigned long long>(pending));
    spy_run_to(crossing() + 25);

    // SPY_FRAMES out of range at a frame start idles the spy with SPY_EN set,
    // and a valid value starts it again from frame 0
    spy_wait_line(3);
    write(ETN_SPY_FRAMES, etn::kSpyMaxFrames + 1);
    wait_until([&] { return !spy_.active(); }, kSpyWaitLimit, "end of the frame");
    spy_run_to(crossing() + 5);
    uint64_t restart = history.size() + spy_.unfinished().size();
    write(ETN_SPY_FRAMES, regs.frames);
    spy_run_to(std::max<int64_t>(total, crossing() + 60));
    spy_drain();
    finish();
    if (history.size() <= again || history[again].number != 0)
      fail("spy_mode_change: the frame after the quick enable is not numbered 0");
    if (history.size() <= restart || history[restart].number != 0)
      fail("spy_mode_change: the frame after SPY_FRAMES came back in range is not numbered 0");

    for (const Change& item : changes)
      if (!item.same_frame) fail(std::string("spy_mode_change: ") + item.what + " did not land in one frame");
    if (history.size() <= before || history[before].number != 0)
      fail("spy_mode_change: the frame after the new enable is not numbered 0");
    for (size_t i = 0; i < history.size() && i <= before; ++i)
      std::printf("note: spy_mode_change: frame %u store %u lines %u/%u scores %d parked %d\n", history[i].number,
                  history[i].store, history[i].lines, history[i].planned, history[i].scores, history[i].parked);
  } else if (name == "spy_full_rate" || name == "spy_wfirst" || name == "spy_afirst") {
    if (name == "spy_wfirst" && options_.awready == AwReady::Random)
      fail("spy_wfirst: runs with --awready wvalid or wlast, so AWREADY waits for write data");
    if (name == "spy_afirst" && options_.wready != WReady::AfterAw)
      fail("spy_afirst: runs with --wready aw, so WREADY waits for the AW of its burst");
    regs.lines = 16;
    regs.frames = 8;
    mem_.set_write_backpressure(0, 0, 0);
    spy_program(regs);
    spy_control(regs);
    uint64_t beats_start = mem_.write_beats();
    int64_t from = crossing();
    spy_run_to(total);
    int64_t to = crossing();
    spy_drain();
    uint64_t beats_total = mem_.write_beats() - beats_start;
    finish();
    double per_crossing = static_cast<double>(beats_total) / static_cast<double>(std::max<int64_t>(to - from, 1));
    std::printf("note: %s: %llu AXI4 write beats over crossings %lld to %lld and the drain, %.3f beats "
                "per crossing (line %d, status %.4f)\n",
                name.c_str(), static_cast<unsigned long long>(beats_total), static_cast<long long>(from),
                static_cast<long long>(to), per_crossing, line_beats, 1.0 / regs.lines);
    std::printf("note: %s: %llu W beats accepted ahead of their AW (%llu bursts led by data), %llu after it\n",
                name.c_str(), static_cast<unsigned long long>(mem_.leading_beats()),
                static_cast<unsigned long long>(mem_.leading_bursts()),
                static_cast<unsigned long long>(mem_.trailing_beats()));
    if (stats.truncated || stats.skipped)
      fail(name + ": " + std::to_string(stats.truncated) + " frames truncated and " + std::to_string(stats.skipped) +
           " skipped at full rate with 400 ns responses");
    if (history.size() < 10 * regs.frames) fail(name + ": fewer than ten rings finished");
    if (stats.done != stats.opened || stats.lines_compared != stats.admitted)
      fail(name + ": " + std::to_string(stats.done) + " of " + std::to_string(stats.opened) + " frames finished, " +
           std::to_string(stats.lines_compared) + " of " + std::to_string(stats.admitted) + " lines compared");
    if (name == "spy_wfirst" && mem_.leading_bursts() == 0)
      fail("spy_wfirst: no burst had write data ahead of its AW, the case was not exercised");
    if (name == "spy_afirst" && mem_.leading_beats() != 0)
      fail("spy_afirst: W beats were accepted ahead of their AW with WREADY waiting for it");
  } else if (name == "spy_lines1") {
    // One-line frames take all ten write beats and two bursts of a
    // crossing, so frames are skipped wherever the buffer says so. SPY_SKIPPED
    // is not cleared, and its last read gives the count of the whole run.
    regs.lines = 1;
    regs.frames = 8;
    mem_.set_write_backpressure(0, 0, 0);
    spy_poll_clears_ = false;
    spy_program(regs);
    spy_control(regs);
    spy_run_to(total);
    spy_drain();
    uint32_t skipped = read(ETN_SPY_SKIPPED);
    finish();
    std::printf("note: spy_lines1: %llu frames opened, %llu skipped (SPY_SKIPPED %u), %llu finished, %llu lines "
                "compared, %llu bursts outstanding at most\n",
                static_cast<unsigned long long>(stats.opened), static_cast<unsigned long long>(stats.skipped), skipped,
                static_cast<unsigned long long>(stats.done), static_cast<unsigned long long>(stats.lines_compared),
                static_cast<unsigned long long>(stats.max_outstanding));
    if (skipped != std::min<uint64_t>(stats.skipped, kCounterMax))
      fail("spy_lines1: SPY_SKIPPED " + std::to_string(skipped) + ", the model skipped " +
           std::to_string(stats.skipped) + " frames");
    if (stats.done != stats.opened || stats.lines_compared != stats.admitted)
      fail(name + ": " + std::to_string(stats.done) + " of " + std::to_string(stats.opened) + " frames finished, " +
           std::to_string(stats.lines_compared) + " of " + std::to_string(stats.admitted) + " lines compared");
    if (stats.opened < 100) fail("spy_lines1: fewer than 100 frames opened");
  } else if (name == "spy_ring") {
    // Two-line frames with SPY_FRAMES written a set number of cycles before
    // the admission of a frame start, the lead of 1 being cycle 11 of its
    // first crossing. Write backpressure is off, so no frame is skipped and
    // the frame after each change is the next number. No line is split at
    // 4 KB, so a burst to a wrong store still pairs with the line it writes
    // and each change is reported on its own.
    struct RingChange {
      uint32_t from;
      uint32_t frames;
      uint64_t lead;
      uint32_t number = 0;
      uint32_t store = 0;
      bool placed = false;
    };
    std::vector<RingChange> changes = {
        {0, 4, 1},    // grown right after a wrap of a ring of one
        {2, 2, 12},   // shrunk below the next position
        {1, 32, 1},   // grown at the last store of a ring of two
        {30, 8, 12},  // shrunk below the next position
        {3, 6, 1},    // shrunk above it
        {5, 1, 12},   // shrunk to a ring of one
        {0, 2, 1},    // grown right after a wrap of a ring of one
    };
    regs.lines = 2;
    regs.frames = 1;
    regs.base = kRingBase;
    regs.stride = kRingStride;
    mem_.set_write_backpressure(0, 0, 0);
    write_lag();
    spy_program(regs);
    spy_control(regs);
    spy_run_to(crossing() + 6);
    for (RingChange& change : changes) {
      uint64_t start = cycle_;
      uint64_t opened = stats.opened;
      for (;;) {
        if (cycle_ - start > kSpyWaitLimit) {
          fail("watchdog: no spy frame opened in store " + std::to_string(change.from));
          throw RunAbort("watchdog");
        }
        tick();
        if (stats.opened == opened) continue;
        opened = stats.opened;
        if (spy_.frame_open() && spy_.unfinished().back().store == change.from) break;
      }
      change.number = spy_.unfinished().back().number + 1;
      uint64_t admission = spy_lock_cycle_ + etn::kSpyAdmission + kPhases * spy_.next_start();
      WriteHandle handle = write_in(admission - change.lead, ETN_SPY_FRAMES, change.frames);
      wait_until([&] { return handle->done; }, kAccessLimit, "SPY_FRAMES write");
      change.placed = handle->write_cycle == admission - change.lead;
      change.store = change.from + 1 < change.frames ? change.from + 1 : 0;
      if (!change.placed)
        fail("spy_ring: SPY_FRAMES " + std::to_string(change.frames) + " written in cycle " +
             std::to_string(handle->write_cycle) + ", planned " + std::to_string(admission - change.lead) +
             ", the case was not exercised");
    }
    spy_run_to(crossing() + 20);
    spy_drain();
    finish();

    // stores worked out from the rule, beside the model's own address checks
    for (const RingChange& change : changes) {
      auto frame = std::find_if(history.begin(), history.end(),
                                [&](const etn::SpyFrameInfo& item) { return item.number == change.number; });
      std::string what = "spy_ring: frame " + std::to_string(change.number) + " after SPY_FRAMES " +
                         std::to_string(change.frames) + " written with store " + std::to_string(change.from) + " open";
      if (frame == history.end()) {
        fail(what + " never finished");
        continue;
      }
      std::printf("note: %s, %llu cycles before its admission: store %u, status record at %s\n", what.c_str(),
                  static_cast<unsigned long long>(change.lead), frame->store, hex(frame->status_addr).c_str());
      if (frame->store != change.store)
        fail(what + ": store " + std::to_string(frame->store) + ", expected " + std::to_string(change.store));
      if (frame->status_addr != regs.stat_base + 16u * change.store)
        fail(what + ": status record at " + hex(frame->status_addr) + ", expected " +
             hex(regs.stat_base + 16u * change.store));
    }
    if (stats.truncated || stats.skipped)
      fail("spy_ring: " + std::to_string(stats.truncated) + " frames truncated and " + std::to_string(stats.skipped) +
           " skipped, expected none");
  } else if (name == "spy_backlog") {
    // One-beat lines arrive faster than 32 bursts at a time can drain with
    // late write responses, so lines wait until the buffer is full
    regs.scores = true;
    regs.lines = 2;
    regs.base = kScoresBase;
    regs.stride = kScoresStride;
    regs.stat_base = kScoresStat;
    mem_.set_write_latency(kBacklogDelay);
    mem_.set_write_backpressure(0, 0, 0);
    spy_program(regs);
    spy_control(regs);
    spy_run_to(total);
    spy_drain();
    finish();
    std::printf("note: spy_backlog: buffer %llu beats at most, %llu bursts outstanding at most, %llu frames "
                "truncated and %llu skipped\n",
                static_cast<unsigned long long>(stats.max_occupancy),
                static_cast<unsigned long long>(stats.max_outstanding),
                static_cast<unsigned long long>(stats.truncated), static_cast<unsigned long long>(stats.skipped));
    if (stats.max_occupancy < static_cast<uint64_t>(etn::kSpyBuffer))
      fail("spy_backlog: the buffer held at most " + std::to_string(stats.max_occupancy) +
           " beats, the case was not exercised");
    if (stats.done != stats.opened || stats.lines_compared != stats.admitted)
      fail(name + ": " + std::to_string(stats.done) + " of " + std::to_string(stats.opened) + " frames finished, " +
           std::to_string(stats.lines_compared) + " of " + std::to_string(stats.admitted) + " lines compared");
  }
}

// =============================================================================
// Spy interrupts on the irq pin
// =============================================================================
// Each spy bit is enabled alone and then all three, with irq compared in
// every cycle and the bits cleared by the service routine. A line and a
// status write each return SLVERR for SPY_ERR.
void Bench::test_spy_irq() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  const etn::SpyStats& stats = spy_.stats();
  mem_.set_write_latency(kSpyLatency);
  mem_.set_write_backpressure(5, 5, 5);

  etn::SpyRegs regs;
  regs.enable = true;
  regs.base = kSpyBase;
  regs.stride = 16u * static_cast<uint32_t>(beats() + 1);
  regs.lines = 6;
  regs.frames = 4;
  regs.stat_base = kSpyStatBase;

  load(good_load());
  set_run(true);
  start_stream();
  run_to(20);
  write(ETN_IRQ_ENABLE, 0);
  irq_check_ = true;
  irq_service_ = true;
  spy_program(regs);
  spy_control(regs);

  const uint32_t phases[] = {ETN_IRQ_SPY_START, ETN_IRQ_SPY_DONE, ETN_IRQ_SPY_ERR, kSpyIrq};
  int64_t step = total / 5;
  int injected = 0;
  for (uint32_t enable : phases) {
    write(ETN_IRQ_ENABLE, enable);
    if (enable & ETN_IRQ_SPY_ERR) {
      injected += 2;
      std::vector<etn::SpyFrameInfo> open = spy_.unfinished();
      uint32_t store = open.empty() ? 0 : (open.back().store + 2) % regs.frames;
      mem_.inject_write_at(regs.base + (store * regs.lines + 1) * regs.stride, kRespSlverr);
      spy_run_to(crossing() + step / 2);
      open = spy_.unfinished();
      store = open.empty() ? 0 : (open.back().store + 1) % regs.frames;
      mem_.inject_write_at(regs.stat_base + 16u * store, kRespSlverr);
      spy_run_to(crossing() + step / 2);
    } else {
      spy_run_to(crossing() + step);
    }
  }
  spy_drain();

  // service off, then every spy bit cleared at once
  irq_service_ = false;
  wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
  write(ETN_IRQ_STATUS, kSpyIrq);
  idle(20);
  if (irq_) fail("spy_irq: irq high after every spy bit was cleared");
  read(ETN_IRQ_STATUS);
  finish();

  irq_report(options_.test);
  int errors = 0;
  for (const etn::SpyFrameInfo& frame : spy_.history()) errors += (frame.werr ? 1 : 0) + (frame.status_error ? 1 : 0);
  if (errors != injected)
    fail("spy_irq: " + std::to_string(errors) + " write errors seen, " + std::to_string(injected) + " injected");
  const uint32_t first = 4;
  for (uint32_t bit = 0; bit < 3; ++bit)
    if (irq_cleared_[first + bit] < 2)
      fail("spy_irq: bit " + std::to_string(first + bit) + " cleared by the service fewer than twice");
  if (irq_checked_ < 4 * irq_unsure_) fail("spy_irq: irq unsettled in more than a fifth of the compared cycles");
  if (stats.done < 20) fail("spy_irq: fewer than 20 frames finished");
}

}  // namespace etna_tb
