// =============================================================================
// play_tests.cpp : playback checks and scenarios of the top-level testbench
// =============================================================================

#include "bench.h"

namespace etna_tb {

namespace {

constexpr uint32_t kPlayContigBase  = 0x50000050u;  // lines cross 4 KB at every build
constexpr uint32_t kPlayStrideBase  = 0x60000FC3u;  // low bits ignored, line 0 crosses 4 KB
constexpr uint32_t kPlayAlignedBase = 0x64000003u;  // low bits ignored, no line crosses 4 KB at stride 0x600
constexpr uint32_t kPlayOtherBase   = 0x70000000u;
constexpr uint32_t kPlayParkBase    = 0x68000000u;
constexpr uint32_t kPlayResetBase   = 0x58000000u;
constexpr uint32_t kPlayTakenBase   = 0x6C000000u;  // no line of the ring crosses 4 KB
constexpr uint32_t kPlayGroupBase   = 0x6E000000u;  // no group of contiguous lines crosses 4 KB
constexpr uint32_t kPlayGroupLines  = 40;           // whole groups at every build
constexpr int      kPlayArLow       = 50;           // percent of cycles with ARREADY low in play_taken
constexpr int      kPlayGroupArLow  = 80;           // the same in play_taken_contig
constexpr uint32_t kPlayReadId      = 1;
constexpr uint64_t kPlayLoaderWait  = 15;  // playback reads ahead of a waiting loader read
constexpr int      kPlayLoaderReads = 2;   // loader reads outstanding while playback is enabled
constexpr int      kPlayAllReads    = 16;
constexpr uint64_t kCutQueueRows    = 32;
constexpr uint64_t kCutFirstWord    = 3;
constexpr uint32_t kLoaderReadId    = 0;
constexpr uint32_t kPlaySplitStride = 0x537u;  // 0x530 taken, 9 of 300 lines cross 4 KB at F64
constexpr uint64_t kPlaySet         = 1;    // cycle 0 to the cycle that sets PLAY_START, PLAY_DONE and PLAY_ERR
constexpr uint64_t kPlayRaise       = 2;    // cycle 0 to ERR_PLAY and PLAY_FRAME
constexpr uint64_t kPlayErrorRaise  = 10;   // error beat to PLAY_ERR, not bounded by the interface
constexpr uint64_t kPlaySettle      = 3;    // PLAY_SRC and PLAY_BUSY around a change
constexpr int      kPlayPollGap     = 150;
constexpr uint64_t kPlayWaitLimit   = 40000;
constexpr uint32_t kPlayIrqBits[3]  = {ETN_IRQ_PLAY_START, ETN_IRQ_PLAY_DONE, ETN_IRQ_PLAY_ERR};

constexpr uint32_t line_bytes() { return 16u * (ETN_FEATURES / 8); }

}  // namespace

// =============================================================================
// Mirrored interrupt bits
// =============================================================================
// Crossing events set a bit at the end of one known cycle
void Bench::PlayFlag::set_at(uint64_t cycle) {
  set_due = true;
  set_cycle = cycle;
}

// Read errors set a bit at some cycle of a window
void Bench::PlayFlag::raise(uint64_t cycle, uint64_t within) {
  if (!(value == 1 && cycle > unsure_through)) {
    value = 1;
    unsure_through = std::max(unsure_through, cycle + within);
  }
  raise_until = std::max(raise_until, cycle + within);
}

// End of a cycle. A clear in the set cycle loses to the event, and a clear
// before it leaves the bit low until the set. A clear inside a raise window
// leaves the bit unknown until the next clear, because the raise may land on
// either side of it.
void Bench::PlayFlag::commit(uint64_t cycle) {
  bool set = set_due && set_cycle == cycle;
  if (set) set_due = false;
  if (clear_due && !set) {
    if (raise_until >= cycle) {
      value = -1;
    } else {
      value = 0;
      unsure_through = std::max(unsure_through, cycle);
    }
  }
  clear_due = false;
  if (set) {
    value = 1;
    unsure_through = std::min(unsure_through, cycle);
  }
}

// =============================================================================
// Per-cycle model and mirror
// =============================================================================
void Bench::play_cycle(const AxiManagerOut& manager, const AxiManagerIn& memory, etn::CycleIn& in) {
  play_src_start_ = play_->source();
  play_busy_start_ = play_->busy();

  etn::PlayIn step;
  step.rst_n = rst_n_;
  uint32_t ctrl = rw_[ETN_CTRL];
  step.regs.enable = (ctrl & ETN_CTRL_PLAY_EN) != 0;
  step.regs.park_mode = (ctrl & ETN_CTRL_PLAY_PARK) != 0;
  step.regs.base = rw_[ETN_PLAY_BASE];
  step.regs.stride = rw_[ETN_PLAY_STRIDE];
  step.regs.lines = rw_[ETN_PLAY_LINES];
  step.regs.frames = rw_[ETN_PLAY_FRAMES];
  step.regs.park = rw_[ETN_PLAY_PARK];
  step.pins.arvalid = manager.arvalid;
  step.pins.arready = memory.arready;
  step.pins.arid = manager.arid;
  step.pins.araddr = manager.araddr;
  step.pins.arlen = manager.arlen;
  step.pins.arsize = manager.arsize;
  step.pins.arburst = manager.arburst;
  step.pins.rvalid = memory.rvalid;
  step.pins.rready = manager.rready;
  step.pins.rid = memory.rid;
  step.pins.rresp = memory.rresp;
  step.pins.rlast = memory.rlast;
  step.crossing_start = rst_n_ && (model_.locked() ? model_.phase() == kPhases - 1 : in.orbit);
  etn::PlayOut out = play_->step(step, cycle_);
  if (!rst_n_) {
    play_reads_.clear();
    return;
  }

  // crossing from playback
  if (out.take) {
    in.play = true;
    in.play_ready = out.ready;
    in.play_features = out.features;
    bool zero = std::all_of(out.features.begin(), out.features.end(), [](int16_t value) { return value == 0; });
    if (out.ready && zero) ++play_zero_lines_;
  }
  if (options_.trace && (out.enabled || out.disabled || (out.take && (out.miss || out.frame_start))))
    std::printf("trace %llu: playback%s%s%s%s line %llu frame %llu at %s\n", static_cast<unsigned long long>(cycle_),
                out.enabled ? " enable" : "", out.disabled ? " disable" : "", out.take && out.miss ? " miss" : "",
                out.take && out.frame_start ? " frame start" : "", static_cast<unsigned long long>(out.line),
                static_cast<unsigned long long>(out.frame), hex(out.address).c_str());

  if (options_.trace && manager.arvalid && memory.arready && manager.arid == kPlayReadId)
    std::printf("trace %llu: playback AR %s, %u beats, %d reads outstanding, %d lines buffered\n",
                static_cast<unsigned long long>(cycle_), hex(manager.araddr).c_str(), manager.arlen + 1,
                play_->outstanding(), play_->buffered(cycle_));

  // events, then W1C and counter clears of the same cycle
  if (out.frame_start) play_start_flag_.set_at(cycle_ + kPlaySet);
  if (out.frame_done) {
    play_done_flag_.set_at(cycle_ + kPlaySet);
    play_frame_ = static_cast<uint32_t>(out.frame);
    play_frame_unsure_ = cycle_ + kPlayRaise;
  }
  if (out.miss) {
    play_err_flag_.set_at(cycle_ + kPlaySet);
    play_missed_ = true;
    play_miss_cycle_ = cycle_;
  }
  if (out.read_error) play_err_flag_.raise(cycle_, kPlayErrorRaise);
  if (out.drained_read_error) {
    play_err_flag_.unknown();
    play_err_flag_.raise_until = std::max(play_err_flag_.raise_until, cycle_ + kPlayErrorRaise);
  }
  PlayFlag* flags[3] = {&play_start_flag_, &play_done_flag_, &play_err_flag_};
  for (const AxilWrite& write : acting_) {
    if (write.addr == ETN_IRQ_STATUS) {
      uint32_t cleared = write_effect(write, 0).cleared;
      for (size_t bit = 0; bit < 3; ++bit)
        if (cleared & kPlayIrqBits[bit]) flags[bit]->clear();
    }
    if (write.addr == ETN_ERR_PLAY)
      play_count_unsure_ = play_missed_ && play_miss_cycle_ < cycle_ && play_miss_cycle_ + kPlayRaise >= cycle_;
  }

  // STATUS changes
  if (play_->source() != play_src_start_) play_src_change_ = cycle_;
  if (play_->busy() != play_busy_start_) play_busy_change_ = cycle_;

  // loader and playback sharing the read channel
  bound_cycle(manager, memory);
  int play_reads = play_->outstanding();
  if (play_reads > 0 && mem_.outstanding() > play_reads) ++play_shared_cycles_;
  if (load_running_ && manager.arvalid && memory.arready && manager.arid == kPlayReadId) ++play_reads_in_load_;

  // playback reads between two loader reads, and playback reads held, in a load
  if (!load_running_) {
    play_between_ = 0;
  } else if (manager.arvalid && memory.arready) {
    if (manager.arid == kPlayReadId) {
      ++play_between_;
    } else {
      play_between_max_ = std::max(play_between_max_, play_between_);
      play_between_ = 0;
    }
  }
  if (load_running_) play_held_max_ = std::max(play_held_max_, play_->outstanding());

  // A loader request put on the pins after the enable waits until fewer than
  // 2 loader reads are outstanding. The memory model retires a read at RLAST,
  // a cycle before the port does, so its count is never above the port's.
  if (out.enabled) play_enable_cycle_ = cycle_;
  const auto& starts = mem_.loader_request_starts();
  bool loader_ar = manager.arvalid && memory.arready && manager.arid == 0 && !starts.empty();
  if (loader_ar && play_->enabled() && (ctrl & ETN_CTRL_PLAY_EN) && starts.back() > play_enable_cycle_) {
    int loader_reads = mem_.outstanding_of(0);
    play_loader_max_ = std::max(play_loader_max_, loader_reads);
    if (loader_reads > kPlayLoaderReads)
      fail("playback: loader read issued beside playback with " + std::to_string(loader_reads) +
           " loader reads outstanding, limit " + std::to_string(kPlayLoaderReads));
  }

  // reads of this cycle see the bits before its own sets and clears
  play_fix_reads();
  for (PlayFlag* flag : flags) flag->commit(cycle_);
}

// =============================================================================
// Playback reads ahead of a loader read
// =============================================================================
// A loader read may go in a cycle when fewer than 2 loader reads hold their
// places at the port and, for a read with cut rows, the cut queue surely has
// room for all of them. The queue is taken at its slowest: a row that reaches
// the pins in cycle c can be written from c + 2, rows leave in order at
// 10 - BEATS per crossing while the timebase is locked, and the room shows at
// the pins two cycles after the write. The playback reads in the cycles in
// which the next loader read may go are counted when that read is issued.
uint64_t Bench::bound_word(uint32_t addr) const {
  uint32_t offset = addr - pending_.base;
  return (offset / pending_.stride * pending_.line + offset % pending_.stride) / 16;
}

// 0 when the loader read may go, 1 held by its places, 2 by the cut queue
int Bench::bound_hold(uint64_t cycle, uint64_t cut_rows) const {
  int held = 0;
  for (const BoundRead& read : bound_reads_)
    if (read.last == UINT64_MAX || read.last + 2 > cycle) ++held;
  if (held >= kPlayLoaderReads) return 1;
  if (!cut_rows) return 0;
  uint64_t written = 0;
  if (cycle >= 2)
    written = static_cast<uint64_t>(std::upper_bound(bound_written_.begin(), bound_written_.end(), cycle - 2) -
                                    bound_written_.begin());
  return bound_cut_issued_ - written + cut_rows <= kCutQueueRows ? 0 : 2;
}

void Bench::bound_cycle(const AxiManagerOut& manager, const AxiManagerIn& memory) {
  if (!load_running_) {
    bound_play_.clear();
    return;
  }
  if (load_cycle_ != bound_load_) {
    bound_load_ = load_cycle_;
    bound_reads_.clear();
    bound_written_.clear();
    bound_cut_issued_ = 0;
    bound_play_.clear();
  }
  if (!pending_.stride) return;
  const uint64_t cut_end = kCutFirstWord + 127u * static_cast<uint64_t>(ETN_FEATURES / 8);
  const size_t slots = static_cast<size_t>(kPhases - ETN_FEATURES / 8);

  // cut rows into the queue, and loader reads that end
  if (memory.rvalid && manager.rready && memory.rid == kLoaderReadId) {
    uint64_t word = mem_.loader_beat_in(cycle_) ? bound_word(mem_.loader_beat_addr()) : 0;
    if (word >= kCutFirstWord && word < cut_end) {
      size_t row = bound_written_.size();
      uint64_t ahead = row >= slots ? bound_written_[row - slots] : 0;
      uint64_t written = UINT64_MAX;
      bool known = model_.locked() && ahead != UINT64_MAX && (!row || bound_written_.back() != UINT64_MAX);
      if (known) written = std::max<uint64_t>(cycle_ + 1, ahead) + kPhases;
      bound_written_.push_back(written);
    }
    if (memory.rlast)
      for (BoundRead& read : bound_reads_)
        if (read.last == UINT64_MAX) {
          read.last = cycle_;
          break;
        }
  }

  // address handshakes
  if (!manager.arvalid || !memory.arready) return;
  if (manager.arid == kPlayReadId) {
    if (cycle_ > load_start_) bound_play_.push_back(cycle_);
    return;
  }
  if (manager.arid != kLoaderReadId) return;
  uint64_t cut_rows = 0;
  for (uint32_t beat = 0; beat <= manager.arlen; ++beat) {
    uint64_t word = bound_word(manager.araddr + 16u * beat);
    if (word >= kCutFirstWord && word < cut_end) ++cut_rows;
  }
  uint64_t waited = 0;
  for (uint64_t cycle : bound_play_) {
    int hold = bound_hold(cycle, cut_rows);
    if (hold == 0) ++waited;
    if (hold == 1) ++bound_place_held_;
    if (hold == 2) ++bound_room_held_;
  }
  if (waited) ++bound_waits_;
  bound_max_ = std::max(bound_max_, waited);
  bound_play_.clear();
  while (!bound_reads_.empty() && bound_reads_.front().last != UINT64_MAX && bound_reads_.front().last + 2 <= cycle_)
    bound_reads_.pop_front();
  bound_reads_.push_back({cycle_, UINT64_MAX});
  bound_cut_issued_ += cut_rows;
}

void Bench::play_reset_mirror() {
  if (!play_)
    play_.reset(new etn::PlayModel(
        params_, [this](uint32_t addr) { return mem_.byte(addr); },
        [this](uint64_t cycle, const std::string& text) { fail(cycle, text); }));
  play_reads_.clear();
  play_start_flag_ = PlayFlag{};
  play_done_flag_ = PlayFlag{};
  play_err_flag_ = PlayFlag{};
  play_frame_ = 0;
  play_frame_unsure_ = 0;
  play_src_change_ = 0;
  play_busy_change_ = 0;
  play_missed_ = false;
  play_miss_cycle_ = 0;
  play_count_unsure_ = false;
  bound_load_ = UINT64_MAX;
  bound_reads_.clear();
  bound_written_.clear();
  bound_play_.clear();
}

int Bench::play_irq_bit(size_t bit, uint64_t cycle) const {
  const PlayFlag* flags[3] = {&play_start_flag_, &play_done_flag_, &play_err_flag_};
  return flags[bit]->known(cycle) ? flags[bit]->value : -1;
}

// =============================================================================
// Register reads
// =============================================================================
// The expectation is completed after the playback model has stepped the read
// cycle, so events of that cycle widen the unsure windows.
void Bench::play_expect_read(AxilRead& read, uint64_t cycle) {
  (void)cycle;
  if (read.addr == ETN_STATUS || read.addr == ETN_IRQ_STATUS || read.addr == ETN_ERR_PLAY ||
      read.addr == ETN_PLAY_FRAME)
    play_reads_.push_back(&read);
}

void Bench::play_fix_reads() {
  uint64_t now = cycle_;
  for (AxilRead* read : play_reads_) {
    uint32_t mask_before = read->mask;
    if (read->addr == ETN_STATUS) {
      const struct {
        uint32_t bit;
        bool value;
        uint64_t change;
      } bits[2] = {{ETN_STATUS_PLAY_SRC, play_src_start_, play_src_change_},
                   {ETN_STATUS_PLAY_BUSY, play_busy_start_, play_busy_change_}};
      for (const auto& item : bits) {
        read->expected &= ~item.bit;
        if (item.change && now <= item.change + kPlaySettle)
          read->mask &= ~item.bit;
        else if (item.value)
          read->expected |= item.bit;
      }
    } else if (read->addr == ETN_IRQ_STATUS) {
      const PlayFlag* flags[3] = {&play_start_flag_, &play_done_flag_, &play_err_flag_};
      for (size_t bit = 0; bit < 3; ++bit) {
        read->expected &= ~kPlayIrqBits[bit];
        if (!flags[bit]->known(now))
          read->mask &= ~kPlayIrqBits[bit];
        else if (flags[bit]->value)
          read->expected |= kPlayIrqBits[bit];
      }
    } else if (read->addr == ETN_ERR_PLAY) {
      if (play_count_unsure_ || (play_missed_ && play_miss_cycle_ + kPlayRaise >= now)) read->mask = 0;
    } else if (read->addr == ETN_PLAY_FRAME) {
      read->expected = play_frame_;
      if (play_frame_unsure_ && now <= play_frame_unsure_) read->mask = 0;
    }
    if (read->mask == mask_before)
      ++play_reads_exact_;
    else
      ++play_reads_unsure_;
  }
  play_reads_.clear();
}

// =============================================================================
// Helpers
// =============================================================================
Bench::PlaySetup Bench::play_contig_setup(uint32_t base, uint32_t lines, uint32_t frames) const {
  PlaySetup setup;
  setup.base = base;
  setup.stride = line_bytes();
  setup.lines = lines;
  setup.frames = frames;
  setup.seed = options_.seed * 977 + base;
  return setup;
}

Bench::PlaySetup Bench::play_strided_setup(uint32_t base, uint32_t stride, uint32_t lines, uint32_t frames) const {
  PlaySetup setup = play_contig_setup(base, lines, frames);
  setup.stride = stride;
  return setup;
}

// Every store of the ring holds its own features. Bytes between lines, such
// as the word beat of a spy line, are random and never read.
void Bench::play_store(const PlaySetup& setup) {
  uint32_t base = setup.base & ~0xFu;
  uint32_t stride = setup.stride & ~0xFu;
  std::mt19937_64 rng(setup.seed);
  uint32_t pitch = std::max(stride, line_bytes());
  std::vector<uint8_t> bytes(pitch);
  uint32_t every = static_cast<uint32_t>(setup.zero_every);
  for (uint32_t store = 0; store < setup.frames; ++store)
    for (uint32_t line = 0; line < setup.lines; ++line) {
      for (uint8_t& byte : bytes) byte = static_cast<uint8_t>(rng());
      if (every && line % every == every - 1) std::fill(bytes.begin(), bytes.begin() + line_bytes(), 0);
      mem_.write_bytes(base + (store * setup.lines + line) * stride, bytes.data(), pitch);
    }
}

void Bench::play_enable(const PlaySetup& setup) {
  write(ETN_PLAY_BASE, setup.base);
  write(ETN_PLAY_STRIDE, setup.stride);
  write(ETN_PLAY_LINES, setup.lines);
  write(ETN_PLAY_FRAMES, setup.frames);
  write(ETN_PLAY_PARK, setup.park);
  uint32_t ctrl = rw_[ETN_CTRL] & kCtrlRw & ~ETN_CTRL_PLAY_PARK;
  if (setup.park_mode) ctrl |= ETN_CTRL_PLAY_PARK;
  write(ETN_CTRL, ctrl | ETN_CTRL_PLAY_EN);
}

void Bench::play_disable() { write(ETN_CTRL, rw_[ETN_CTRL] & kCtrlRw & ~ETN_CTRL_PLAY_EN); }

// Runs with the playback registers polled at random gaps
void Bench::play_run(int64_t target) {
  static const uint32_t polled[] = {ETN_STATUS, ETN_IRQ_STATUS, ETN_ERR_PLAY, ETN_PLAY_FRAME};
  size_t next = 0;
  while (crossing() < target) {
    int gap = static_cast<int>(rng_() % kPlayPollGap);
    for (int i = 0; i < gap && crossing() < target; ++i) tick();
    if (crossing() < target) read(polled[next++ % 4]);
  }
}

void Bench::play_until(const std::function<bool()>& done, int64_t crossings, const std::string& what) {
  static const uint32_t polled[] = {ETN_STATUS, ETN_IRQ_STATUS, ETN_ERR_PLAY, ETN_PLAY_FRAME};
  int64_t limit = crossing() + crossings;
  size_t next = 0;
  uint64_t poll = cycle_ + rng_() % kPlayPollGap;
  while (!done()) {
    if (crossing() >= limit) {
      fail("watchdog: " + what + " not reached in " + std::to_string(crossings) + " crossings");
      throw RunAbort("watchdog");
    }
    if (cycle_ >= poll && axil_.reads_idle()) {
      axil_.read(polled[next++ % 4]);
      poll = cycle_ + rng_() % kPlayPollGap;
    }
    tick();
  }
}

void Bench::play_require(bool ok, const std::string& text) {
  if (!ok) fail("playback: " + text);
}

void Bench::play_note(const std::string& name) {
  const etn::PlayStats& stats = play_->stats();
  std::printf("note: %s: %llu enables, %llu reads (%llu of several lines, %llu split at 4 KB), %llu lines buffered "
              "(%llu error lines), %llu taken, %llu playmiss, %llu frames started, %llu done, %llu parked, %llu on "
              "the ring, %llu beats dropped, %llu lines left unread, at most %d reads and %d lines reserved\n",
              name.c_str(), static_cast<unsigned long long>(stats.enables),
              static_cast<unsigned long long>(stats.reads), static_cast<unsigned long long>(stats.multi_line_reads),
              static_cast<unsigned long long>(stats.split_reads),
              static_cast<unsigned long long>(stats.lines_buffered),
              static_cast<unsigned long long>(stats.error_lines), static_cast<unsigned long long>(stats.takes),
              static_cast<unsigned long long>(stats.misses), static_cast<unsigned long long>(stats.frames_started),
              static_cast<unsigned long long>(stats.frames_done), static_cast<unsigned long long>(stats.parked_frames),
              static_cast<unsigned long long>(stats.ring_frames),
              static_cast<unsigned long long>(stats.dropped_beats),
              static_cast<unsigned long long>(stats.skipped_lines), stats.max_outstanding, stats.max_reserved);
}

void Bench::play_finish() {
  if (play_->stats().enables) {
    play_note("playback " + options_.test);
    std::printf("note: playback registers: %llu reads of STATUS, IRQ_STATUS, ERR_PLAY and PLAY_FRAME compared in "
                "full, %llu with a playback field left out near its change\n",
                static_cast<unsigned long long>(play_reads_exact_),
                static_cast<unsigned long long>(play_reads_unsure_));
  }
  for (const auto& rule : play_->rule_faults())
    if (rule.second > 1)
      std::printf("note: playback: %llu faults of kind '%s' in all\n", static_cast<unsigned long long>(rule.second),
                  rule.first.c_str());
}

// =============================================================================
// Scenarios
// =============================================================================
void Bench::add_play_tests(std::map<std::string, void (Bench::*)()>& tests) {
  tests["play_contig"] = &Bench::test_play_contig;
  tests["play_strided"] = &Bench::test_play_strided;
  tests["play_slow"] = &Bench::test_play_strided;
  tests["play_toggle"] = &Bench::test_play_toggle;
  tests["play_rerr"] = &Bench::test_play_rerr;
  tests["play_park"] = &Bench::test_play_park;
  tests["play_invalid"] = &Bench::test_play_invalid;
  tests["play_load"] = &Bench::test_play_load;
  tests["play_load_strided"] = &Bench::test_play_load;
  tests["play_load_bound"] = &Bench::test_play_load;
  tests["play_load_enable"] = &Bench::test_play_load;
  tests["play_strided_split"] = &Bench::test_play_strided;
  tests["play_reset"] = &Bench::test_play_reset;
  tests["play_irq"] = &Bench::test_play_irq;
  tests["play_taken"] = &Bench::test_play_taken;
  tests["play_taken_contig"] = &Bench::test_play_taken;
}

// Contiguous lines, buffered before the lock so the lock crossing plays line 0
void Bench::test_play_contig() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  PlaySetup setup = play_contig_setup(kPlayContigBase, 45, 3);
  play_store(setup);
  load(good_load());
  set_run(true);
  play_enable(setup);
  wait_until([&] { return play_->buffered(cycle_) >= etn::kPlaySwitchLines; }, kPlayWaitLimit, "lines buffered");
  idle(300);
  start_stream();
  run_to(1);
  play_require(play_->source() && play_->taken() == 1, "the lock crossing did not take line 0");

  // held registers apply at the next enable only
  play_run(total / 2);
  write(ETN_PLAY_BASE, setup.base + 0x01000000u);
  write(ETN_PLAY_STRIDE, 0x1000);
  write(ETN_PLAY_LINES, 7);
  write(ETN_PLAY_FRAMES, 0);
  play_run(total);

  const etn::PlayStats& stats = play_->stats();
  play_require(stats.misses == 0, std::to_string(stats.misses) + " playmiss crossings with contiguous lines");
  play_require(stats.takes >= 3ull * setup.lines * setup.frames, "fewer than three rings played");
  play_require(stats.split_reads > 0, "no line crossed 4 KB, the case was not exercised");
  finish();
}

// Strided lines enabled while the stream runs, then a disable. play_strided
// runs at the covered latency with lines that never cross 4 KB, because a
// line read in two bursts takes two of the 16 reads. play_slow runs above
// that latency with lines that do, and play_strided_split at it, where the
// playmiss count is whatever the model gives.
void Bench::test_play_strided() {
  bool slow = options_.test == "play_slow";
  bool split = options_.test == "play_strided_split";
  int64_t total = static_cast<int64_t>(options_.crossings);
  PlaySetup setup = slow    ? play_strided_setup(kPlayStrideBase, line_bytes() + 0x4B7u, 60, 5)
                    : split ? play_strided_setup(kPlayStrideBase, kPlaySplitStride, 60, 5)
                            : play_strided_setup(kPlayAlignedBase, 0x607u, 60, 5);
  play_store(setup);
  load(good_load());
  set_run(true);
  start_stream();
  run_to(30);
  play_enable(setup);
  play_until([&] { return play_->source(); }, 400, "source switch");
  play_run(total - 60);

  const etn::PlayStats& stats = play_->stats();
  if (slow) {
    play_require(stats.misses > 0, "no playmiss above the covered latency");
  } else if (!split) {
    play_require(stats.misses == 0, std::to_string(stats.misses) + " playmiss crossings at the covered latency");
  }
  if (slow || split) play_require(stats.split_reads > 0, "no line crossed 4 KB, the case was not exercised");

  // no hang: the reads drain and the stream takes over
  play_disable();
  wait_until([&] { return !play_->busy(); }, kPlayWaitLimit, "playback drain");
  idle(20);
  uint32_t missed = read(ETN_ERR_PLAY);
  play_require(missed == std::min<uint64_t>(stats.misses, kCounterMax),
               "ERR_PLAY " + std::to_string(missed) + ", " + std::to_string(stats.misses) + " playmiss crossings");
  uint32_t pending = read(ETN_IRQ_STATUS);
  play_require(((pending & ETN_IRQ_PLAY_ERR) != 0) == (stats.misses > 0), "IRQ_STATUS.PLAY_ERR " +
                                                                           std::to_string((pending >> 9) & 1) +
                                                                           " after " + std::to_string(stats.misses) +
                                                                           " playmiss crossings");
  read(ETN_STATUS);
  run_to(total);
  finish();
}

// Enable rules, a disable with reads in flight and an enable of another
// store while they drain
void Bench::test_play_toggle() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  PlaySetup first = play_contig_setup(kPlayContigBase, 30, 2);
  PlaySetup second = play_strided_setup(kPlayOtherBase, line_bytes() + 0x100u, 25, 3);
  second.seed += 1;
  play_store(first);
  play_store(second);
  load(good_load());
  set_run(true);
  start_stream();
  run_to(20);

  // PLAY_EN with PLAY_FRAMES out of range takes no enable
  PlaySetup waiting = first;
  waiting.frames = 0;
  play_enable(waiting);
  idle(300);
  read(ETN_STATUS);
  write(ETN_PLAY_FRAMES, 33);
  idle(300);
  read(ETN_STATUS);
  play_require(play_->stats().enables == 0, "an enable was taken with PLAY_FRAMES 0 or 33");
  write(ETN_PLAY_FRAMES, first.frames);
  play_until([&] { return play_->source() && play_->taken() >= 100; }, 1000, "100 lines played");

  wait_until([&] { return play_->outstanding() >= 4; }, kPlayWaitLimit, "reads in flight");
  play_disable();
  play_require(play_->stats().outstanding_at_disable > 0,
               "no read outstanding at the disable, the case was not exercised");
  play_enable(second);
  play_require(play_->busy() && !play_->enabled(),
               "the reads had drained before the new enable was written, the case was not exercised");
  play_until([&] { return play_->enabled(); }, 200, "enable after the drain");
  play_until([&] { return play_->source() && play_->taken() >= 150; }, 1000, "150 lines of the second store");
  play_require(play_->stats().dropped_beats > 0, "no beat was drained");

  // stream in between, then the first store again
  play_disable();
  play_run(crossing() + 40);
  play_enable(first);
  play_run(total);
  play_require(play_->stats().enables == 3, std::to_string(play_->stats().enables) + " enables, expected 3");
  play_require(play_->stats().misses == 0, std::to_string(play_->stats().misses) + " playmiss crossings");
  finish();
}

// Error responses: every beat of one read, then one beat of another
void Bench::test_play_rerr() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  PlaySetup setup = play_contig_setup(kPlayContigBase, 40, 2);
  play_store(setup);
  load(good_load());
  set_run(true);
  start_stream();
  play_enable(setup);
  play_until([&] { return play_->source() && play_->taken() >= 50; }, 1000, "50 lines played");

  const struct {
    uint32_t resp;
    int beat;
  } errors[2] = {{kRespSlverr, AxiMem::kEveryBeat}, {kRespDecerr, 1}};
  for (const auto& error : errors) {
    write(ETN_IRQ_STATUS, ETN_IRQ_PLAY_ERR);
    uint64_t misses = play_->stats().misses;
    mem_.inject_read(kPlayReadId, 3, error.resp, error.beat);
    wait_until([&] { return mem_.read_inject_sent(); }, kPlayWaitLimit, "injected error beat");
    idle(kPlayErrorRaise + 2);
    play_require(play_->stats().misses == misses, "a line was missed before the error line was due");
    uint32_t pending = read(ETN_IRQ_STATUS);
    play_require((pending & ETN_IRQ_PLAY_ERR) != 0, "IRQ_STATUS.PLAY_ERR clear after a read error response");
    play_until([&] { return play_->stats().misses > misses; }, 200, "error line taken");
    play_run(crossing() + 60);
  }
  play_run(total);

  const etn::PlayStats& stats = play_->stats();
  play_require(stats.error_lines >= 2, std::to_string(stats.error_lines) + " error lines");
  play_require(stats.misses == stats.error_lines, std::to_string(stats.misses) + " playmiss crossings for " +
                                                      std::to_string(stats.error_lines) + " error lines");
  read(ETN_ERR_PLAY);
  finish();
}

// Park mode over two ring wraps, then the ring, then another park store
void Bench::test_play_park() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  PlaySetup setup = play_strided_setup(kPlayParkBase, line_bytes() + 0x40u, 12, 3);
  setup.park = 1;
  setup.park_mode = true;
  play_store(setup);
  load(good_load());
  set_run(true);
  start_stream();
  play_enable(setup);
  play_until([&] { return play_->stats().frames_started >= 7; }, 1000, "seven parked frames");
  write(ETN_CTRL, rw_[ETN_CTRL] & kCtrlRw & ~ETN_CTRL_PLAY_PARK);
  play_until([&] { return play_->stats().frames_started >= 12; }, 1000, "frames on the ring");
  write(ETN_PLAY_PARK, 2);
  write(ETN_CTRL, (rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_PLAY_PARK);
  play_until([&] { return play_->stats().frames_started >= 17; }, 1000, "frames in store 2");
  play_run(total);

  const etn::PlayStats& stats = play_->stats();
  play_require(stats.parked_frames >= 6, std::to_string(stats.parked_frames) + " parked frames");
  play_require(stats.ring_frames >= 3, std::to_string(stats.ring_frames) + " frames on the ring");
  play_require(stats.misses == 0, std::to_string(stats.misses) + " playmiss crossings");
  finish();
}

// A full-mode spy frame with invalid crossings stored as zero features
void Bench::test_play_invalid() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  PlaySetup setup = play_strided_setup(kPlayOtherBase, line_bytes() + 16u, 20, 2);
  setup.zero_every = 3;
  play_store(setup);
  load(good_load());
  set_run(true);
  start_stream();
  play_enable(setup);
  play_run(total);
  play_require(play_zero_lines_ >= 10, std::to_string(play_zero_lines_) + " zero lines played as valid events");
  play_require(play_->stats().misses == 0, std::to_string(play_->stats().misses) + " playmiss crossings");
  finish();
}

// A model load while playback runs. Playback reads go first, so contiguous
// lines at 400 ns never miss, and the loader takes what playback leaves.
// play_load_strided loads under strided lines at 375 ns, where the load must
// still finish and its playmiss count is reported. play_load_bound is the
// same load at a read latency where no crossing may miss. play_load_enable
// enables playback while the loader holds all 16 reads.
void Bench::test_play_load() {
  bool bound = options_.test == "play_load_bound";
  bool strided = options_.test == "play_load_strided" || bound;
  bool enable_in_load = options_.test == "play_load_enable";
  int64_t total = static_cast<int64_t>(options_.crossings);
  PlaySetup setup = strided ? play_strided_setup(kPlayAlignedBase, 0x607u, 60, 5)
                            : play_contig_setup(kPlayContigBase, 40, 3);
  play_store(setup);
  load(good_load());
  set_run(true);
  start_stream();
  uint64_t misses = 0;
  uint64_t reads = 0;

  // A loader read may wait for 15 playback reads, about one a crossing
  // under strided lines, so the load watchdog allows that for every read
  if (strided) load_limit_ = kLoadLimit + (second_image_.size() / 256 + 1) * (kPlayLoaderWait + 1) * kPhases;
  if (enable_in_load) {
    run_to(20);
    begin_load(second_load("load with a playback enable"));
    wait_until([&] { return mem_.outstanding() >= kPlayAllReads; }, kPlayWaitLimit, "16 loader reads outstanding");
    play_enable(setup);
    finish_load();
  } else {
    play_enable(setup);
    play_until([&] { return play_->source() && play_->taken() >= 40; }, 1000, "40 lines played");
    misses = play_->stats().misses;
    reads = play_->stats().reads;
    load(second_load("load during playback"));
  }
  uint64_t load_misses = play_->stats().misses - misses;
  std::printf("note: %s: load time %llu cycles, %llu playback reads and %llu loader reads meanwhile, %llu cycles "
              "with both sources outstanding, %llu playmiss crossings up to the commit\n",
              options_.test.c_str(), static_cast<unsigned long long>(commit_cycle_ - load_cycle_),
              static_cast<unsigned long long>(play_->stats().reads - reads),
              static_cast<unsigned long long>(mem_.loader_requests()),
              static_cast<unsigned long long>(play_shared_cycles_), static_cast<unsigned long long>(load_misses));
  std::printf("note: %s: at most %llu playback reads between two loader reads, %d playback reads outstanding "
              "during the load and %d loader reads outstanding at a loader AR beside playback\n",
              options_.test.c_str(), static_cast<unsigned long long>(play_between_max_), play_held_max_,
              play_loader_max_);
  std::printf("note: %s: at most %llu playback reads while a loader read could go, over %llu loader reads; "
              "%llu playback reads while 2 loader reads held their places and %llu while the cut queue lacked room\n",
              options_.test.c_str(), static_cast<unsigned long long>(bound_max_),
              static_cast<unsigned long long>(bound_waits_), static_cast<unsigned long long>(bound_place_held_),
              static_cast<unsigned long long>(bound_room_held_));

  play_require(committed_, "the load during playback did not commit");
  play_require(bound_max_ <= kPlayLoaderWait,
               std::to_string(bound_max_) + " playback reads while a loader read could go, limit " +
                   std::to_string(kPlayLoaderWait));
  play_require(play_reads_in_load_ > 0, "no playback read was issued during the load");
  play_require(play_shared_cycles_ > 0, "loader and playback never had reads outstanding together");

  play_run(std::max<int64_t>(total, crossing() + 100));
  const etn::PlayStats& stats = play_->stats();
  std::printf("note: %s: %llu playmiss crossings before the load, %llu during it, %llu after it\n",
              options_.test.c_str(), static_cast<unsigned long long>(misses),
              static_cast<unsigned long long>(load_misses),
              static_cast<unsigned long long>(stats.misses - misses - load_misses));
  if (!strided) {
    play_require(stats.misses == 0, std::to_string(stats.misses) + " playmiss crossings in the run");
    finish();
    return;
  }

  // A second load with playback disabled while both sources want reads, so
  // playback requests held behind the loader are withdrawn
  LoadSpec again = good_load();
  again.label = "load with a playback disable";
  begin_load(again);
  wait_until([&] { return mem_.loader_requests() >= 8; }, kPlayWaitLimit, "loader reads");
  uint64_t issued = play_->stats().reads;
  uint64_t loader_reads = mem_.loader_requests();
  play_disable();
  finish_load();
  play_until([&] { return !play_->busy(); }, 400, "playback drain");
  std::printf("note: %s: playback disabled with %d reads outstanding after %llu loader reads, %llu playback reads "
              "issued from the start of the disable write\n",
              options_.test.c_str(), play_->stats().outstanding_at_disable,
              static_cast<unsigned long long>(loader_reads),
              static_cast<unsigned long long>(play_->stats().reads - issued));
  play_require(committed_, "the load with a playback disable did not commit");
  play_require(play_->stats().outstanding_at_disable > 0, "no playback read outstanding at the disable");
  if (bound) play_require(stats.misses == 0, std::to_string(stats.misses) + " playmiss crossings in the run");
  run_to(crossing() + 50);
  finish();
}

// Playback at a read latency above its budget falls behind, so its
// crossings take lines whose reads are not issued yet. A load beside it,
// with ARREADY low in half of the cycles, then holds playback requests
// behind the loader's turn while their lines are taken. The playback model
// fails every read first shown after cycle kPlayTakenShown of the take of a
// line that starts in it. play_taken reads strided lines, one a read.
// play_taken_contig reads contiguous lines, several a read, with ARREADY low
// in 80 % of the cycles from the load to the disable. A request whose first
// line is taken while it waits is shown for the rest of its lines, and the
// run fails when it saw no such request.
void Bench::test_play_taken() {
  bool contig = options_.test == "play_taken_contig";
  const char* name = options_.test.c_str();
  int64_t total = static_cast<int64_t>(options_.crossings);
  uint32_t stride = 16u * static_cast<uint32_t>(ETN_FEATURES / 8 + 3);
  PlaySetup setup = contig ? play_contig_setup(kPlayGroupBase, kPlayGroupLines, 2)
                           : play_strided_setup(kPlayTakenBase, stride, 10, 2);
  play_store(setup);
  load(good_load());
  set_run(true);
  start_stream();
  run_to(20);
  play_enable(setup);
  play_until([&] { return play_->source(); }, 400, "source switch");
  play_run(crossing() + 100);

  const etn::PlayStats& stats = play_->stats();
  uint64_t misses = stats.misses;
  uint64_t late = stats.late_reads;
  uint64_t reads = stats.reads;
  uint64_t second = stats.second_line_reads;
  mem_.set_ar_backpressure(contig ? kPlayGroupArLow : kPlayArLow);
  load_limit_ = kLoadLimit + (second_image_.size() / 256 + 1) * (kPlayLoaderWait + 1) * kPhases;
  load(second_load("load beside late playback"));
  if (!contig) mem_.set_ar_backpressure(-1);
  uint64_t load_misses = stats.misses - misses;
  uint64_t load_late = stats.late_reads - late;
  uint64_t load_second = stats.second_line_reads - second;
  std::printf("note: %s: load time %llu cycles, %llu playback reads and %llu loader reads meanwhile, "
              "%llu playmiss crossings up to the commit, at most %llu playback reads while a loader read could go\n",
              name, static_cast<unsigned long long>(commit_cycle_ - load_cycle_),
              static_cast<unsigned long long>(stats.reads - reads),
              static_cast<unsigned long long>(mem_.loader_requests()), static_cast<unsigned long long>(load_misses),
              static_cast<unsigned long long>(bound_max_));
  play_require(committed_, "the load beside playback did not commit");
  play_require(play_reads_in_load_ > 0, "no playback read was issued during the load");
  play_require(play_shared_cycles_ > 0, "loader and playback never had reads outstanding together");
  play_require(bound_max_ <= kPlayLoaderWait,
               std::to_string(bound_max_) + " playback reads while a loader read could go, limit " +
                   std::to_string(kPlayLoaderWait));

  // no hang: the reads drain and the stream takes over
  play_run(std::max<int64_t>(total - 60, crossing() + 60));
  mem_.set_ar_backpressure(-1);
  play_disable();
  wait_until([&] { return !play_->busy(); }, kPlayWaitLimit, "playback drain");
  idle(20);
  uint32_t missed = read(ETN_ERR_PLAY);
  play_require(missed == std::min<uint64_t>(stats.misses, kCounterMax),
               "ERR_PLAY " + std::to_string(missed) + ", " + std::to_string(stats.misses) + " playmiss crossings");
  uint32_t pending = read(ETN_IRQ_STATUS);
  play_require((pending & ETN_IRQ_PLAY_ERR) != 0, "IRQ_STATUS.PLAY_ERR clear after playmiss crossings");
  read(ETN_STATUS);
  run_to(std::max<int64_t>(total, crossing() + 20));
  finish();

  std::printf("note: %s: %llu playback reads accepted after the take of a line that starts in them, %llu of them "
              "first shown after cycle %llu of the take (%llu in the load)\n",
              name, static_cast<unsigned long long>(stats.taken_reads),
              static_cast<unsigned long long>(stats.late_reads),
              static_cast<unsigned long long>(etn::kPlayTakenShown), static_cast<unsigned long long>(load_late));
  for (size_t after = 0; after < stats.taken_after.size(); ++after)
    std::printf("note: %s: %llu reads first shown in cycle %zu of the take%s\n", name,
                static_cast<unsigned long long>(stats.taken_after[after]), after, after ? "" : " or before it");
  if (contig)
    std::printf("note: %s: %llu requests shown for the second line of a group and the rest of it (%llu in the "
                "load), of %llu reads that left out taken lines\n",
                name, static_cast<unsigned long long>(stats.second_line_reads),
                static_cast<unsigned long long>(load_second), static_cast<unsigned long long>(stats.skip_reads));
  play_require(misses > 0, "no playmiss before the load, playback never fell behind");
  play_require(load_misses > 0, "no playmiss during the load");
  if (contig)
    play_require(stats.second_line_reads > 0,
                 "no request was shown for the second line of a group only, the case was not exercised");
}

// Reset with playback reads outstanding, a register access in the first
// cycle after it, then playback again
void Bench::test_play_reset() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  PlaySetup setup = play_contig_setup(kPlayResetBase, 36, 2);
  play_store(setup);
  load(good_load());
  set_run(true);
  start_stream();
  play_enable(setup);
  play_until([&] { return play_->source() && play_->taken() >= 60; }, 1000, "60 lines played");
  wait_until([&] { return play_->outstanding() >= 2; }, kPlayWaitLimit, "reads outstanding");

  ReadHandle first_read;
  WriteHandle first_write;
  reset(6, [&] {
    first_read = axil_.read(ETN_PLAY_FRAME);
    first_write = axil_.write(ETN_PLAY_LINES, 5, 0xF, 0, 0);
  });
  tick();
  if (!first_read->ar_done || first_read->ar_cycle != cycle_ - 1)
    std::printf("note: the read presented in the first cycle after reset was not accepted in that cycle\n");
  if (!first_write->accepted || first_write->accept_cycle != cycle_ - 1)
    std::printf("note: the write presented in the first cycle after reset was not accepted in that cycle\n");
  wait_until([&] { return first_read->done && first_write->done; }, kAccessLimit, "access after reset");
  read(ETN_PLAY_LINES);
  check_all_registers();

  PlaySetup again = play_contig_setup(kPlayResetBase + 0x00100000u, 36, 2);
  play_store(again);
  load(good_load());
  set_run(true);
  play_enable(again);
  start_stream();
  play_run(total - total / 3);
  play_require(play_->stats().enables == 2, std::to_string(play_->stats().enables) + " enables, expected 2");
  play_require(play_->stats().misses == 0, std::to_string(play_->stats().misses) + " playmiss crossings");
  finish();
}

// Playback interrupts on the irq pin, each bit enabled alone and then all
// three, with read errors for PLAY_ERR
void Bench::test_play_irq() {
  int64_t total = static_cast<int64_t>(options_.crossings);
  PlaySetup setup = play_contig_setup(kPlayContigBase, 20, 3);
  play_store(setup);
  load(good_load());
  set_run(true);
  start_stream();
  run_to(20);
  write(ETN_IRQ_ENABLE, 0);
  irq_check_ = true;
  irq_service_ = true;
  play_enable(setup);
  play_until([&] { return play_->source(); }, 400, "source switch");

  const uint32_t phases[] = {ETN_IRQ_PLAY_START, ETN_IRQ_PLAY_DONE, ETN_IRQ_PLAY_ERR,
                             ETN_IRQ_PLAY_START | ETN_IRQ_PLAY_DONE | ETN_IRQ_PLAY_ERR};
  int64_t step = total / 5;
  for (uint32_t enable : phases) {
    write(ETN_IRQ_ENABLE, enable);
    if (enable & ETN_IRQ_PLAY_ERR) {
      mem_.inject_read(kPlayReadId, 3, enable == ETN_IRQ_PLAY_ERR ? kRespSlverr : kRespDecerr, AxiMem::kEveryBeat);
      play_until([&] { return mem_.read_inject_sent(); }, step, "injected error beat");
    }
    play_run(crossing() + step);
  }
  play_disable();
  play_until([&] { return !play_->busy(); }, 400, "playback drain");

  // service off, then every playback bit cleared at once
  irq_service_ = false;
  wait_until([&] { return axil_.idle(); }, kAccessLimit, "register access");
  write(ETN_IRQ_STATUS, phases[3]);
  idle(20);
  if (irq_) fail("play_irq: irq high after every playback bit was cleared");
  read(ETN_IRQ_STATUS);
  finish();

  irq_report(options_.test);
  const etn::PlayStats& stats = play_->stats();
  play_require(stats.error_lines >= 2, std::to_string(stats.error_lines) + " error lines, expected 2 or more");
  const uint32_t first = 7;
  for (uint32_t bit = 0; bit < 3; ++bit)
    play_require(irq_cleared_[first + bit] >= 2,
                 "bit " + std::to_string(first + bit) + " cleared by the service fewer than twice");
  play_require(irq_checked_ >= 4 * irq_unsure_, "irq unsettled in more than a fifth of the compared cycles");
  play_require(stats.frames_done >= 10, std::to_string(stats.frames_done) + " frames done, expected 10 or more");
}

}  // namespace etna_tb
