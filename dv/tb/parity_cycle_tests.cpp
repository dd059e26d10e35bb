// =============================================================================
// parity_cycle_tests.cpp : parity registers at reset and at one-cycle edges
// =============================================================================

#include <set>

#include "parity_common.h"

namespace etna_tb {

namespace {

constexpr uint32_t kCycleOrbit    = 40;  // crossings per orbit
constexpr uint32_t kShadowBase    = 0x30000000u;
constexpr uint32_t kReloadBase    = 0x38000000u;
constexpr uint32_t kLineBase      = 0x68000000u;
constexpr uint32_t kRecordBase    = 0x6F000000u;
constexpr uint32_t kWindowFirst   = 8;
constexpr uint32_t kWindowLast    = 31;
constexpr uint32_t kSpyFirst      = 10;
constexpr uint32_t kSpyLast       = 17;
constexpr int      kSpyWriteLag   = 40;
constexpr uint64_t kPlaceLimit    = 400;
constexpr uint64_t kEdgeLimit     = 200000;
constexpr int      kEdgeRounds    = 2;
constexpr int      kInjectSlot    = 3;

// Level 0 row of one slot with the parity bit of engine 0 inverted. Every
// crossing reads it, so every crossing of the bank with MODEL set fails.
constexpr uint32_t kInjectLanes = 1u;
uint32_t inject_value() { return ETN_INJECT_ARM | ETN_INJECT(node_row_word(0, 0, kInjectSlot, 0), kInjectLanes); }

const char* const kCycleNames[] = {"parity_cycle_reset", "parity_cycle_alternation", "parity_cycle_pass",
                                   "parity_cycle_commit", "parity_cycle_load",        "parity_cycle_spy_full",
                                   "parity_cycle_spy_scores"};

}  // namespace

// =============================================================================
// Registration
// =============================================================================
void Bench::add_parity_cycle_tests(std::map<std::string, void (Bench::*)()>& tests) {
  for (const char* name : kCycleNames) tests[name] = &Bench::test_parity_cycle;
}

void Bench::test_parity_cycle() {
  struct CycleScenario {
    using Record = ReleasedWord;

    explicit CycleScenario(Bench& bench) : b(bench), t_score(static_cast<uint64_t>(etn::t_score(bench.params_))) {}

    Bench& b;
    const uint64_t t_score;
    std::vector<Record> records;
    uint64_t checks = 0;
    uint64_t placed = 0;

    // ---------------------------------------------------------------------------
    // Waits and placed accesses
    // ---------------------------------------------------------------------------
    const std::string& name() const { return b.options_.test; }
    void run_for(int64_t crossings) { b.run_to(b.crossing() + crossings); }
    void idle_port() { b.wait_until([&] { return b.axil_.idle(); }, kAccessLimit, "register access"); }

    void expect(bool ok, const std::string& text) {
      ++checks;
      if (!ok) b.fail(name() + ": " + text);
    }

    // A read accepted in the cycle given. The bench compares it with the
    // model as every read, the caller with the specification.
    ReadHandle read_at(uint64_t cycle, uint32_t addr) {
      idle_port();
      ReadHandle handle = b.read_in(cycle, addr);
      if (handle->ar_cycle != cycle)
        b.fail(name() + ": " + Bench::missed(*handle, cycle));
      else
        ++placed;
      return handle;
    }

    // A write with its write cycle at w and a read accepted in cycle r,
    // presented side by side on the two channels
    std::pair<AxilWrite, ReadHandle> write_and_read(uint64_t w, uint32_t addr, uint32_t data, uint64_t r,
                                                    uint32_t read_addr) {
      uint64_t lag = b.write_lag() + kWriteDelay;
      idle_port();
      if (w < b.cycle_ + lag || r < b.cycle_)
        throw std::logic_error("write for cycle " + std::to_string(w) + " issued too late");
      uint64_t issue = w - lag;
      WriteHandle written;
      ReadHandle seen;
      uint64_t start = b.cycle_;
      while (!(written && written->done && seen && seen->done)) {
        if (b.cycle_ == issue) {
          written = b.axil_.write(addr, data, 0xF, 0, 0);
          written->b_hold = 0;
        }
        if (b.cycle_ == r) {
          seen = b.axil_.read(read_addr, 0);
          seen->r_hold = 0;
        }
        if (b.cycle_ - start > kPlaceLimit) {
          b.fail(name() + ": placed write and read not done in " + std::to_string(kPlaceLimit) + " cycles");
          throw RunAbort("watchdog");
        }
        b.tick();
      }
      if (written->write_cycle != w || seen->ar_cycle != r)
        b.fail(name() + ": write of " + hex(addr) + " in cycle " + std::to_string(written->write_cycle) +
               " and read accepted in cycle " + std::to_string(seen->ar_cycle) + ", planned " + std::to_string(w) +
               " and " + std::to_string(r) + ", the case was not exercised");
      else
        ++placed;
      return {*written, seen};
    }

    // ---------------------------------------------------------------------------
    // Loads
    // ---------------------------------------------------------------------------
    void load(const std::vector<uint8_t>& image, uint32_t base, const std::string& label) {
      b.load(b.spec_of(image, base, label));
      if (!b.committed_) b.fail(name() + ": " + label + ": no commit");
    }

    void scrub_on(uint32_t first, uint32_t last) { b.write(ETN_SCRUB, ETN_SCRUB_EN | ETN_SCRUB_WINDOW(first, last)); }

    void begin() {
      b.after_cycle_ = [this] { observe(); };
      b.write(ETN_ORBIT_LEN, kCycleOrbit);
    }

    // model A active under traffic, model B in the shadow, scrubbing on
    void begin_with_shadow() {
      begin();
      load(b.image_, kImageBase, "model A");
      b.set_run(true);
      b.start_stream();
      load(b.partner_image_, kPartnerBase, "model B in the shadow");
      scrub_on(kWindowFirst, kWindowLast);
    }

    void swap_next() {
      b.swap_at(b.next_orbit());
      b.wait_swap();
    }

    uint32_t step_of(int bank) const { return ETN_SCRUB_STEP_OF(b.model_.parity().scrub_step, bank); }
    uint32_t pass_of(int bank) const { return ETN_SCRUB_PASS_OF(b.model_.parity().scrub_pass, bank); }

    // ---------------------------------------------------------------------------
    // Released words
    // ---------------------------------------------------------------------------
    void observe() {
      Record record;
      if (b.rst_n_ && b.take_released(record)) records.push_back(record);
    }

    void end_run() {
      run_for(20);
      b.finish();
      std::printf("note: %s: %llu checks against the specification, %llu accesses placed at their cycle\n",
                  name().c_str(), static_cast<unsigned long long>(checks), static_cast<unsigned long long>(placed));
    }

    // ===========================================================================
    // Reads in the first cycle after a reset in a scrub crossing
    // ===========================================================================
    // Each register is made nonzero, then read in the first cycle with rst_n
    // high after a reset that falls while a scrub crossing is in flight
    void prime(uint32_t addr) {
      begin();
      b.write(ETN_PARITY_INJECT, inject_value());
      load(b.image_, kImageBase, "injected model");
      b.set_run(true);
      b.start_stream();
      scrub_on(kWindowFirst, kWindowLast);
      int bank = b.model_.active_bank();

      // capture of a failure outside orbit 0, so PERR_ORBIT is not 0
      b.wait_until([&] { return b.model_.orbit_count() >= 1 && b.model_.bx() >= 8; }, 4 * kCycleOrbit * kPhases,
                   "orbit 1");
      b.write(ETN_IRQ_STATUS, ETN_IRQ_PERR);
      run_for(static_cast<int64_t>(t_score / kPhases) + 2);
      b.write(ETN_PARITY_INJECT, inject_value());

      // a scrub crossing just started, with a pass counted and a step that
      // stays away from 0 until the reset
      b.wait_until(
          [&] {
            uint32_t step = step_of(bank);
            return b.model_.scrub_taken() && pass_of(bank) >= 1 && step >= 1 && step + 2 < kSteps;
          },
          8 * kCycleOrbit * kPhases, "a scrub crossing after a pass");
      uint64_t cycle0 = b.cycle_ - 1;
      uint32_t value = b.read(addr);
      bool armed = addr == ETN_STATUS ? (value & ETN_STATUS_PERR(bank)) != 0
                   : addr == ETN_PARITY_INJECT ? (value & ETN_INJECT_ARM) != 0
                                               : value != 0;
      expect(armed, std::string(find_reg(addr)->name) + " reads " + hex(value) +
                        " before the reset, the case was not exercised");
      uint64_t offset = b.cycle_ - cycle0 + b.pick(t_score - (b.cycle_ - cycle0));
      b.idle(cycle0 + offset - b.cycle_);
      std::printf("note: %s: %s reads %s, reset from cycle %llu of the scrub crossing of cycle 0 %llu\n",
                  name().c_str(), find_reg(addr)->name, hex(value).c_str(), static_cast<unsigned long long>(offset),
                  static_cast<unsigned long long>(cycle0));
    }

    void test_reset() {
      const uint32_t addrs[] = {ETN_SCRUB_STEP, ETN_SCRUB_PASS,    ETN_ERR_PARITY, ETN_PERR_INFO,
                                ETN_PERR_ORBIT, ETN_PARITY_INJECT, ETN_STATUS};
      for (uint32_t addr : addrs) {
        prime(addr);
        idle_port();
        ReadHandle first;
        uint64_t released = 0;
        b.reset(2 + static_cast<int>(b.pick(7)), [&] {
          released = b.cycle_;
          first = b.axil_.read(addr, 0);
          first->r_hold = 0;
        });
        b.wait_until([&] { return first->done; }, kAccessLimit, "read after reset");
        std::string label = find_reg(addr)->name;
        expect(first->ar_done && first->ar_cycle == released,
               label + " read accepted in cycle " + std::to_string(first->ar_cycle) + ", not in the first cycle " +
                   std::to_string(released) + " after the reset");
        expect(first->rdata == 0, label + " reads " + hex(first->rdata) + " in the first cycle after the reset, " +
                                      "its reset value is 0");
        ++placed;
        records.clear();
      }

      // the next lock starts from the reset values
      begin();
      load(b.image_, kImageBase, "model after the resets");
      b.set_run(true);
      b.start_stream();
      scrub_on(kWindowFirst, kWindowLast);
      run_for(2 * kCycleOrbit);
      end_run();
    }

    // ===========================================================================
    // Alternation bit cleared by reset
    // ===========================================================================
    void test_alternation() {
      begin_with_shadow();
      b.wait_until([&] { return b.model_.scrub_taken() && b.model_.parity().alternation; },
                   4 * kCycleOrbit * kPhases, "a scrub crossing that leaves the alternation bit at 1");
      b.idle(b.pick(t_score));
      std::printf("note: %s: reset with the alternation bit at 1, cycle %llu\n", name().c_str(),
                  static_cast<unsigned long long>(b.cycle_));
      idle_port();
      b.reset(2 + static_cast<int>(b.pick(7)));
      records.clear();

      // scrub crossings from the lock on, with no bank valid, then one
      begin();
      scrub_on(kWindowFirst, kWindowLast);
      b.start_stream();
      load(b.image_, kImageBase, "model A after the reset");
      b.wait_activation();
      uint64_t activation = b.model_.milestones().activation;
      int first_bank = b.model_.active_bank();
      b.set_run(true);
      load(b.partner_image_, kPartnerBase, "model B in the shadow after the reset");
      uint64_t both = b.commit_cycle_;  // t + 3, S valid and BUSY clear from here
      run_for(2 * kCycleOrbit);
      run_for(10);

      // Before both banks are valid every scrub crossing takes the active
      // bank. From then on they take A, S, A, ... as the bit starts at 0.
      int after = 0;
      int before = 0;
      for (const Record& r : records) {
        if (!r.scrub || !r.have_word) continue;
        int seen = static_cast<int>(Checker::field(r.word, kBankBit, 1));
        int want = 0;
        if (r.cycle0 < activation) {
          want = 1 - first_bank;
          ++before;
        } else if (r.cycle0 < both) {
          want = first_bank;
          ++before;
        } else {
          want = after % 2 ? 1 - first_bank : first_bank;
          ++after;
        }
        expect(seen == want, "scrub crossing of cycle 0 " + std::to_string(r.cycle0) + " took bank " +
                                 std::to_string(seen) + ", expected " + std::to_string(want) +
                                 (r.cycle0 >= both ? " (scrub crossing " + std::to_string(after - 1) +
                                                         " with both banks valid)"
                                                   : std::string(" (shadow not valid)")));
      }
      std::printf("note: %s: %d scrub words before both banks were valid and %d after, from cycle %llu\n",
                  name().c_str(), before, after, static_cast<unsigned long long>(both));
      expect(before > 0 && after >= 4, "too few scrub words on either side, the case was not exercised");
      end_run();
    }

    // ===========================================================================
    // SCRUB_PASS at T_SCORE + 1 and + 2 of a pass-ending crossing
    // ===========================================================================
    void test_pass() {
      begin_with_shadow();

      // each bank read kEdgeRounds times at each of the two cycles
      std::array<std::array<int, 2>, 2> done{};
      uint64_t start = b.cycle_;
      while (true) {
        bool all = true;
        for (const auto& bank : done)
          for (int count : bank) all = all && count >= kEdgeRounds;
        if (all) break;
        if (b.cycle_ - start > kEdgeLimit) {
          b.fail(name() + ": pass-ending scrub crossings of both banks not all read");
          throw RunAbort("watchdog");
        }
        b.tick();
        int bank = b.model_.scrub_bank();
        if (!b.model_.scrub_taken() || !b.model_.bank_valid(bank)) continue;
        uint32_t step = (step_of(bank) + kSteps - 1) % kSteps;
        if ((step & (kPass - 1)) != kPass - 1) continue;
        const std::array<int, 2>& counts = done[static_cast<size_t>(bank)];
        if (counts[0] >= kEdgeRounds && counts[1] >= kEdgeRounds) continue;
        int offset = counts[0] <= counts[1] ? 1 : 2;
        uint64_t cycle0 = b.cycle_ - 1;
        uint32_t old = ETN_SCRUB_PASS_OF(read_at(cycle0 + 3, ETN_SCRUB_PASS)->rdata, bank);
        ReadHandle edge = read_at(cycle0 + t_score + static_cast<uint64_t>(offset), ETN_SCRUB_PASS);
        uint32_t seen = ETN_SCRUB_PASS_OF(edge->rdata, bank);
        uint32_t want = offset == 1 ? old : (old + 1) & 0xFFFFu;
        expect(seen == want, "PASS" + std::to_string(bank) + " reads " + std::to_string(seen) + " at T_SCORE + " +
                                 std::to_string(offset) + " of the scrub crossing of cycle 0 " +
                                 std::to_string(cycle0) + " (step " + std::to_string(step) + "), expected " +
                                 std::to_string(want));
        ++done[static_cast<size_t>(bank)][static_cast<size_t>(offset - 1)];
        std::printf("note: %s: PASS%d read at T_SCORE + %d of cycle 0 %llu: %u, %u before\n", name().c_str(), bank,
                    offset, static_cast<unsigned long long>(cycle0), seen, old);
      }
      end_run();
    }

    // ===========================================================================
    // SCRUB_STEP and SCRUB_PASS at t + 2 and t + 3 of a commit
    // ===========================================================================
    void test_commit() {
      begin_with_shadow();

      struct Case {
        uint32_t addr;
        uint64_t offset;
      };
      const Case cases[] = {{ETN_SCRUB_STEP, 2}, {ETN_SCRUB_PASS, 3}, {ETN_SCRUB_STEP, 3}, {ETN_SCRUB_PASS, 2}};
      int index = 0;
      for (const Case& item : cases) {
        if (index == 2) swap_next();
        int shadow = 1 - b.model_.active_bank();
        b.wait_until(
            [&] {
              uint32_t step = step_of(shadow);
              return pass_of(shadow) >= 1 && step >= 1 && step + 8 < kSteps;
            },
            8 * kCycleOrbit * kPhases, "a pass of the shadow");
        LoadSpec spec = b.spec_of(index % 2 ? b.image_ : b.partner_image_, index % 2 ? kReloadBase : kShadowBase,
                                  std::string("reload of the shadow, ") + find_reg(item.addr)->name + " at t + " +
                                      std::to_string(item.offset));
        ++index;
        b.begin_load(spec);
        uint32_t length = static_cast<uint32_t>(spec.image.size());
        b.mem_.hold_beat(spec.base + length - 16);
        b.wait_until([&] { return b.mem_.beat_waiting(); }, b.load_limit_, spec.label + ": trailer beat held");
        int target = b.model_.load_target();
        uint32_t before = b.read(item.addr);
        uint32_t old = item.addr == ETN_SCRUB_STEP ? ETN_SCRUB_STEP_OF(before, target) : ETN_SCRUB_PASS_OF(before, target);
        expect(old != 0, spec.label + ": bank " + std::to_string(target) + " field reads 0 before the commit, the " +
                             "case was not exercised");

        uint64_t t = b.cycle_ + 6;
        b.mem_.release_beat(t);
        ReadHandle edge = read_at(t + item.offset, item.addr);
        uint32_t seen = item.addr == ETN_SCRUB_STEP ? ETN_SCRUB_STEP_OF(edge->rdata, target)
                                                    : ETN_SCRUB_PASS_OF(edge->rdata, target);
        uint32_t want = item.offset == 2 ? old : 0;
        expect(b.mem_.watch_seen() && b.mem_.watch_cycle() == t,
               spec.label + ": trailer beat at cycle " + std::to_string(b.mem_.watch_cycle()) + ", planned " +
                   std::to_string(t) + ", the case was not exercised");
        expect(seen == want, spec.label + ": bank " + std::to_string(target) + " field reads " +
                                 std::to_string(seen) + " at t + " + std::to_string(item.offset) + ", expected " +
                                 std::to_string(want));
        b.finish_load();
        b.mem_.clear_hold();
        expect(b.committed_ && b.model_.milestones().commit == t + 2,
               spec.label + ": no commit at the end of cycle t + 2");
        std::printf("note: %s: %s of bank %d reads %u at t + %llu, %u before\n", name().c_str(),
                    find_reg(item.addr)->name, target, seen, static_cast<unsigned long long>(item.offset), old);
      }
      end_run();
    }

    // ===========================================================================
    // ARM at the LOAD that takes it, PERRb at the first failure after a commit
    // ===========================================================================
    // RUN stays clear, so every commit activates its bank and the loads
    // alternate between the banks. The crossing of the activation cycle a is
    // the first of the bank with MODEL set, and it fails at d = a + T_SCORE.
    void test_load() {
      begin();
      b.start_stream();
      b.run_to(2);
      const uint64_t arm_offsets[] = {0, 1, 1, 0, 0, 1};
      const uint64_t perr_offsets[] = {2, 1, 1, 1, 2, 2};
      int round = 0;
      for (uint64_t arm_offset : arm_offsets) {
        int target = 1 - b.model_.active_bank();
        uint64_t perr_offset = perr_offsets[round];
        bool sticky_before = round >= 2;
        LoadSpec spec = b.spec_of(round % 2 ? b.image_ : b.second_image_, round % 2 ? kReloadBase : kShadowBase,
                                  "injected load " + std::to_string(round) + " into bank " + std::to_string(target));
        ++round;
        uint32_t status = b.read(ETN_STATUS);
        expect(((status & ETN_STATUS_PERR(target)) != 0) == sticky_before,
               spec.label + ": STATUS " + hex(status) + " before the LOAD, PERR" + std::to_string(target) +
                   (sticky_before ? " should be set" : " should be clear"));

        // LOAD in cycle w, PARITY_INJECT read in w or w + 1
        b.write(ETN_PARITY_INJECT, inject_value());
        b.stage_load(spec);
        uint64_t lag = b.write_lag();
        uint64_t w = b.cycle_ + lag + kWriteDelay + 4;
        auto accesses = write_and_read(w, ETN_CTRL, (b.rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_LOAD, w + arm_offset,
                                       ETN_PARITY_INJECT);
        uint32_t inject = accesses.second->rdata;
        uint32_t want = arm_offset == 0 ? inject_value() : inject_value() & ~ETN_INJECT_ARM;
        expect(inject == want, spec.label + ": PARITY_INJECT reads " + hex(inject) + " at w + " +
                                   std::to_string(arm_offset) + ", expected " + hex(want));
        expect(b.inject_cycle_ == w, spec.label + ": PARITY_INJECT taken in cycle " + std::to_string(b.inject_cycle_) +
                                         ", not in the LOAD's write cycle " + std::to_string(w));
        b.finish_load();

        // first failure of the bank after its commit
        b.wait_until([&] { return !b.model_.activating(); }, kSwapLimit, "activation");
        uint64_t activation = b.model_.milestones().activation;
        expect(b.model_.active_bank() == target, spec.label + ": bank " + std::to_string(target) + " not active");
        uint64_t decision = activation + t_score;
        ReadHandle edge = read_at(decision + perr_offset, ETN_STATUS);
        bool set = (edge->rdata & ETN_STATUS_PERR(target)) != 0;
        expect(set == (perr_offset == 2),
               spec.label + ": STATUS " + hex(edge->rdata) + " at d + " + std::to_string(perr_offset) +
                   " of the first failure (d = " + std::to_string(decision) + "), PERR" + std::to_string(target) +
                   (perr_offset == 2 ? " should be set" : " should be clear"));
        b.idle(4);
        expect(b.model_.parity().sticky[static_cast<size_t>(target)] &&
                   b.model_.counters().parity_failures > 0,
               spec.label + ": the model shows no failure of the bank after its commit");
        std::printf("note: %s: LOAD in cycle %llu, PARITY_INJECT %s at w + %llu; activation %llu, STATUS %s at d + "
                    "%llu\n",
                    name().c_str(), static_cast<unsigned long long>(w), hex(inject).c_str(),
                    static_cast<unsigned long long>(arm_offset), static_cast<unsigned long long>(activation),
                    hex(edge->rdata).c_str(), static_cast<unsigned long long>(perr_offset));
      }
      end_run();
    }

    // ===========================================================================
    // Spy lines of scrub crossings
    // ===========================================================================
    // Valid events fill every crossing, and the window covers several BX of
    // each orbit. The spy model compares every line with the released word
    // and the features as evaluated. Here each line of the last ring is read
    // back from memory against the specification.
    void test_spy(bool scores) {
      begin();
      b.mem_.set_write_latency(kSpyWriteLag);
      load(b.image_, kImageBase, "model");
      b.set_run(true);
      b.start_stream();
      run_for(5);
      scrub_on(kSpyFirst, kSpyLast);

      etn::SpyRegs regs;
      regs.enable = true;
      regs.scores = scores;
      regs.base = kLineBase;
      regs.stride = 16u * static_cast<uint32_t>(scores ? 1 : kBeats + 1);
      regs.lines = 20;
      regs.frames = 4;
      regs.stat_base = kRecordBase;
      b.spy_program(regs);
      b.spy_control(regs);
      b.spy_poll_on_ = true;
      b.spy_run_to(b.crossing() + 4 * kCycleOrbit);
      b.spy_drain();
      b.spy_poll_on_ = false;

      // every window, the scrub windows included, held a valid event
      for (uint32_t addr : {ETN_ERR_SHORT, ETN_ERR_LONG, ETN_ERR_LATE, ETN_ERR_MISSING}) {
        uint32_t count = b.read(addr);
        expect(count == 0, std::string(find_reg(addr)->name) + " reads " + std::to_string(count) +
                               ", the scrub crossings did not all carry a valid event");
      }

      std::map<uint64_t, const Record*> by_seq;
      for (const Record& r : records) by_seq[r.seq] = &r;
      std::set<uint32_t> stores;
      uint64_t scrub_lines = 0;
      uint64_t event_lines = 0;
      const std::vector<etn::SpyFrameInfo>& history = b.spy_.history();
      for (auto frame = history.rbegin(); frame != history.rend(); ++frame) {
        if (!frame->done || frame->truncated || !stores.insert(frame->store).second) continue;
        expect(frame->scores == scores, "frame " + std::to_string(frame->number) + " scores mode " +
                                            std::to_string(frame->scores));
        for (uint32_t line = 0; line < frame->lines; ++line) {
          uint64_t seq = frame->first_seq + line;
          auto found = by_seq.find(seq);
          if (found == by_seq.end() || !found->second->have_word) {
            b.fail(name() + ": no released word for crossing " + std::to_string(seq) + " of a spy line");
            continue;
          }
          const Record& r = *found->second;
          uint32_t addr = regs.base + (frame->store * regs.lines + line) * regs.stride;
          std::vector<uint8_t> bytes = b.mem_.read_bytes(addr, regs.stride);
          std::array<uint8_t, 16> word{};
          std::copy(bytes.end() - 16, bytes.end(), word.begin());
          std::string where = "spy line " + std::to_string(line) + " of frame " + std::to_string(frame->number) +
                              " (crossing " + std::to_string(seq) + ")";
          expect(word == r.word, where + ": word beat differs from the released word");
          bool features_zero = std::all_of(bytes.begin(), bytes.end() - 16, [](uint8_t v) { return v == 0; });
          if (Checker::field(r.word, kStatusLsb, 3) == etn::kStatusScrub) {
            ++scrub_lines;
            expect(r.scrub, where + ": STATUS SCRUB in a crossing the model does not scrub");
            expect(Checker::field(word, kTrigLsb, 4) == 0, where + ": TRIG set in a scrub line");
            expect(features_zero, where + ": feature beats of a scrub line not zero");
          } else {
            ++event_lines;
            expect(!r.scrub, where + ": the model scrubs a crossing whose word is not SCRUB");
          }
        }
      }
      std::printf("note: %s: last ring read back, %llu scrub lines and %llu event lines in %zu stores\n",
                  name().c_str(), static_cast<unsigned long long>(scrub_lines),
                  static_cast<unsigned long long>(event_lines), stores.size());
      expect(stores.size() == regs.frames, "only " + std::to_string(stores.size()) + " stores hold a finished frame");
      expect(scrub_lines >= 8 && event_lines >= 8, "too few scrub or event lines, the case was not exercised");
      end_run();
    }
  };

  CycleHook hook{*this};
  CycleScenario scenario(*this);
  const std::string& name = options_.test;
  if (name == "parity_cycle_reset") scenario.test_reset();
  else if (name == "parity_cycle_alternation") scenario.test_alternation();
  else if (name == "parity_cycle_pass") scenario.test_pass();
  else if (name == "parity_cycle_commit") scenario.test_commit();
  else if (name == "parity_cycle_load") scenario.test_load();
  else if (name == "parity_cycle_spy_full") scenario.test_spy(false);
  else if (name == "parity_cycle_spy_scores") scenario.test_spy(true);
  else throw std::invalid_argument("no parity cycle scenario '" + name + "'");
}

}  // namespace etna_tb
