// =============================================================================
// bank_tests.cpp : model bank load, activation and swap scenarios
// =============================================================================

#include "bench.h"

namespace etna_tb {

namespace {

constexpr uint32_t kBankOrbit     = 30;           // crossings per orbit
constexpr uint32_t kThirdBase     = 0x38000000u;
constexpr uint32_t kFourthBase    = 0x3C000000u;
constexpr uint32_t kFarAhead      = 1000;         // orbits
constexpr uint32_t kHalfRange     = 0x80000000u;  // 2^31 orbits
constexpr uint64_t kPlanLead      = 16;           // cycles from planning to the first access
constexpr uint64_t kPlanOverrun   = 60;
constexpr uint64_t kWordReports   = 12;
constexpr uint64_t kHoldAhead     = 12;           // cycles from the held trailer to its release
constexpr int64_t  kSwapMargin    = 3;            // crossings between the SWAP write and its boundary
constexpr int      kSpyLatency    = 160;
constexpr int      kPlayLatency   = 100;
constexpr uint32_t kPlayBase      = 0x50000050u;
constexpr uint32_t kSpyBase       = 0x48000F50u;
constexpr uint32_t kSpyStat       = 0x4F000000u;
constexpr int64_t  kReleaseCrossings = 10;  // a word leaves 9 crossings after its own
constexpr uint64_t kPollSpread  = 40;   // cycles between reads in a random wait, at most

// STATUS fields of the banks and of the load
constexpr uint32_t kCauseField   = 0xFu << 4;
constexpr uint32_t kSwapField    = 0xFu << 16;
constexpr uint32_t kBankFields   = ETN_STATUS_ACTIVE | ETN_STATUS_VALID(0) | ETN_STATUS_VALID(1) |
                                 ETN_STATUS_SWAP_PEND | kSwapField;
constexpr uint32_t kLoadFields   = ETN_STATUS_MODEL_OK | ETN_STATUS_BUSY | ETN_STATUS_DRAIN | ETN_STATUS_LOAD_WAIT;
constexpr uint32_t kIrqSwap      = ETN_IRQ_SWAP_DONE | ETN_IRQ_SWAP_ERR;
constexpr uint32_t kIrqLoad      = ETN_IRQ_LOAD_DONE | ETN_IRQ_LOAD_ERR;

constexpr int beats() { return ETN_FEATURES / 8; }

// Kinds of action of the random run
enum RandomKind {
  kLoads, kLoadsRefused, kAbortedLoads, kSwapsTaken, kSwapsRefused, kFarSwaps, kSwapAborts, kRunChanges,
  kSwapsInLoad, kResets, kWaitAfterSwap, kSwapActivating, kAbortInWait, kAbortAtCommit, kBoundaryInLoad,
  kLoadWithSwap, kMaskedBeforeLoad, kMaskedInLoad, kLoadActivating, kRunAtCommit, kBoundaryCommand, kResetInAction,
  kOrbitInSwap, kRandomKinds
};

const char* const kRandomKindNames[kRandomKinds] = {
    "loads",                "loads refused",          "loads aborted in their reads", "swaps taken",
    "SWAPs refused",        "far swaps",              "swap aborts",                  "RUN changes",
    "SWAPs in a load",      "resets",                 "LOADs waiting after a swap",   "SWAPs before an activation",
    "ABORTs in a load wait", "ABORTs at a commit",    "boundaries in a refused LOAD", "LOADs with SWAP",
    "masked words before the first load", "masked words during a load", "LOADs before an activation",
    "RUN writes at a commit", "commands in a boundary cycle", "resets in a load or a pending swap",
    "SWAP_ORBIT writes with a swap pending",
};

}  // namespace

// =============================================================================
// Registration
// =============================================================================
void Bench::add_bank_tests(std::map<std::string, void (Bench::*)()>& tests) {
  for (const char* name : {"swap", "shadow_load", "load_after_swap", "first_load", "reload_run_clear", "refusals",
                           "shadow_slverr", "meetings", "play_swap", "bank_random", "swap_stages", "refusal_cycles",
                           "reset_boundary", "load_slots", "reset_one_cycle"})
    tests[name] = &Bench::test_bank;
}

// The scenarios are a class local to test_bank, which gives them the
// testbench's access to its own state.
void Bench::test_bank() {
  // The scenarios keep the bank state by hand from the rules of the interface
  // specification: which bank each crossing takes, whether it is valid and
  // which image it holds. Every released word is compared with that account,
  // and its scores with a separate model loaded with the image of its bank.
  struct BankScenario {
    struct Mark {
      int64_t from;  // first crossing it applies to
      int kind;      // 0 active bank, 1 image committed, 2 bank invalid
      int bank;
      int image;
    };
    struct View {
      int bank = 0;
      std::array<bool, 2> valid{};
      std::array<int, 2> image{{-1, -1}};
    };
    struct Access {
      uint64_t at = 0;
      bool is_write = false;
      uint32_t addr = 0;
      uint32_t data = 0;
      uint32_t expect = 0;
      uint32_t mask = 0;
      std::string what;
      ReadHandle read;
      WriteHandle written;
    };

    explicit BankScenario(Bench& bench) : b(bench), t_score(etn::t_score(bench.params_)) {}

    Bench& b;
    const int t_score;

    // hand account of the banks
    int active = 0;
    std::array<bool, 2> valid{};
    std::array<int, 2> image_in{{-1, -1}};
    bool pending = false;
    uint32_t swap_cause = ETN_SWAP_NONE;
    bool run = false;
    bool locked = false;
    uint64_t lock = 0;

    // words
    std::vector<Mark> marks;
    std::vector<std::pair<int64_t, int64_t>> unsure;  // crossings left out of the word check
    std::map<int64_t, std::array<int16_t, etn::kMaxFeatures>> played;
    std::map<int64_t, std::pair<int, bool>> modelled;  // bank and MODEL of the reference model
    std::vector<std::vector<uint8_t>> images;
    std::vector<std::unique_ptr<etn::RefModel>> scorers;
    uint64_t words_checked = 0;
    uint64_t words_scored = 0;
    uint64_t words_disagree = 0;
    uint64_t words_unscored = 0;
    uint64_t word_faults = 0;
    std::array<uint64_t, 2> words_of_bank{};

    // accesses
    int64_t lag = -1;
    uint64_t probes_done = 0;

    // ---------------------------------------------------------------------------
    // Cycles and crossings
    // ---------------------------------------------------------------------------
    uint64_t cycle0(int64_t n) const { return lock + static_cast<uint64_t>(n) * kPhases; }
    int64_t crossing_at(uint64_t cycle) const {
      return cycle < lock ? -1 : static_cast<int64_t>((cycle - lock) / kPhases);
    }

    // first crossing whose cycle 0 is at or after the cycle
    int64_t first_from(uint64_t cycle) const {
      if (!locked || cycle <= lock) return 0;
      return static_cast<int64_t>((cycle - lock + kPhases - 1) / kPhases);
    }

    // cycle 0 of the crossing that opens orbit o, markers on time
    uint64_t boundary(uint32_t orbit) const { return cycle0(static_cast<int64_t>(orbit) * kBankOrbit); }
    uint32_t orbit_now() const {
      int64_t n = std::max<int64_t>(b.crossing(), 0);
      return static_cast<uint32_t>(n / kBankOrbit);
    }

    // first cycle at or after t + 3 that is a crossing boundary, for a
    // trailer beat accepted in cycle t
    uint64_t activation_cycle(uint64_t t) const {
      uint64_t first = t + 3;
      if (!locked || first <= lock) return first;
      return cycle0(first_from(first));
    }

    // cycle t at which a trailer released now lands so that t + 3 has the phase
    uint64_t trailer_for_phase(uint64_t earliest, int phase) const {
      uint64_t t = earliest;
      while ((t + 3 - lock) % kPhases != static_cast<uint64_t>(phase)) ++t;
      return t;
    }

    // ---------------------------------------------------------------------------
    // Account of the banks
    // ---------------------------------------------------------------------------
    void mark_active(int64_t from, int bank) { marks.push_back({from, 0, bank, -1}); }
    void mark_image(int64_t from, int bank, int image) { marks.push_back({from, 1, bank, image}); }
    void mark_invalid(int64_t from, int bank) { marks.push_back({from, 2, bank, -1}); }

    View view(int64_t n) const {
      View seen;
      std::vector<Mark> order = marks;
      std::stable_sort(order.begin(), order.end(), [](const Mark& x, const Mark& y) { return x.from < y.from; });
      for (const Mark& mark : order) {
        if (mark.from > n) break;
        if (mark.kind == 0) {
          seen.bank = mark.bank;
        } else if (mark.kind == 1) {
          seen.valid[static_cast<size_t>(mark.bank)] = true;
          seen.image[static_cast<size_t>(mark.bank)] = mark.image;
        } else {
          seen.valid[static_cast<size_t>(mark.bank)] = false;
        }
      }
      return seen;
    }

    // a LOAD written in cycle w clears the valid bit of its target
    void loaded(int bank, uint64_t w) {
      valid[static_cast<size_t>(bank)] = false;
      mark_invalid(first_from(w + 1), bank);
    }

    // commit at the end of t + 2, with or without an activation
    void committed(int bank, int image, uint64_t t, bool activates) {
      valid[static_cast<size_t>(bank)] = true;
      image_in[static_cast<size_t>(bank)] = image;
      mark_image(first_from(t + 3), bank, image);
      if (activates) {
        active = bank;
        mark_active(first_from(activation_cycle(t)), bank);
      }
    }

    // swap at the boundary cycle of crossing n
    void swapped(int64_t n) {
      active = 1 - active;
      pending = false;
      swap_cause = ETN_SWAP_DONE;
      mark_active(n, active);
    }

    void after_reset() {
      active = 0;
      valid = {};
      image_in = {{-1, -1}};
      pending = false;
      swap_cause = ETN_SWAP_NONE;
      run = false;
      locked = false;
      marks.clear();
      unsure.clear();
      played.clear();
      modelled.clear();
    }

    uint32_t bank_bits() const {
      return (active ? ETN_STATUS_ACTIVE : 0) | (valid[0] ? ETN_STATUS_VALID(0) : 0) |
             (valid[1] ? ETN_STATUS_VALID(1) : 0) | (pending ? ETN_STATUS_SWAP_PEND : 0) | (swap_cause << 16);
    }

    // ---------------------------------------------------------------------------
    // Images and their separate models
    // ---------------------------------------------------------------------------
    int image_id(const std::vector<uint8_t>& bytes) {
      for (size_t i = 0; i < images.size(); ++i)
        if (images[i] == bytes) return static_cast<int>(i);
      images.push_back(bytes);
      auto scorer = std::make_unique<etn::RefModel>(b.params_);
      int cause = scorer->load_image(bytes, static_cast<uint32_t>(bytes.size()));
      if (cause != ETN_CAUSE_OK) b.fail("bank: image " + std::to_string(images.size() - 1) + " gives cause " +
                                        std::to_string(cause) + " in its own model");
      scorers.push_back(std::move(scorer));
      return static_cast<int>(images.size() - 1);
    }

    std::vector<uint8_t> extra_image(uint64_t salt) { return b.make_image("gen:random", b.options_.seed * 131 + salt); }

    // ---------------------------------------------------------------------------
    // Cycle, stream, RUN and reset
    // ---------------------------------------------------------------------------
    // Playback crossings take their features from the reference model as
    // their words are released, so the word check can score them.
    void step() {
      b.tick();
      const etn::Expected* released = b.checker_.released(b.cycle_ - 1);
      if (!released) return;
      int64_t n = static_cast<int64_t>(released->seq);
      if (released->word.field(kPlayBit, 1)) played[n] = released->features;
      modelled[n] = {released->bank, released->model_defined};
    }

    void run_to(int64_t n) {
      while (b.crossing() < n) step();
    }

    void start_stream() {
      b.start_stream();
      b.checker_.capture(UINT64_MAX / 2);
      lock = b.stream_.lock_cycle();
      locked = true;
    }

    void set_run(bool on) {
      b.set_run(on);
      run = on;
    }

    void reset_now(int cycles, const std::function<void()>& before_release = nullptr) {
      check_words("before reset");
      b.reset(cycles, before_release);
      after_reset();
    }

    void idle_port() { b.wait_until([&] { return b.axil_.idle(); }, kAccessLimit, "register access"); }

    // acceptance lag of a write presented at once on an idle port
    void measure_lag() {
      for (int probe = 0; probe < 3; ++probe) {
        idle_port();
        WriteHandle handle = b.axil_.write(ETN_IRQ_ENABLE, b.rw_[ETN_IRQ_ENABLE], 0xF, 0, 0);
        b.wait_until([&] { return handle->done; }, kAccessLimit, "probe write");
        int64_t seen = static_cast<int64_t>(handle->accept_cycle - handle->start_cycle);
        if (lag >= 0 && seen != lag)
          b.fail("bank: write acceptance lag " + std::to_string(seen) + " after " + std::to_string(lag) +
                 ", accesses cannot be placed");
        lag = seen;
      }
      if (lag > 4) throw std::runtime_error("bank: write acceptance lag " + std::to_string(lag) + " cycles");
    }

    uint32_t ctrl(uint32_t command) const { return (b.rw_[ETN_CTRL] & kCtrlRw) | command; }
    uint64_t cycle_after(uint64_t cycles) const { return b.cycle_ + cycles; }
    uint64_t write_gap() const { return static_cast<uint64_t>(lag) + 2 + kWriteDelay; }

    // ---------------------------------------------------------------------------
    // Accesses placed at exact cycles
    // ---------------------------------------------------------------------------
    static Access read_at(uint64_t at, uint32_t addr, uint32_t expect, uint32_t mask, const std::string& what) {
      Access access;
      access.at = at;
      access.addr = addr;
      access.expect = expect;
      access.mask = mask;
      access.what = what;
      return access;
    }

    static Access write_at(uint64_t at, uint32_t addr, uint32_t data, const std::string& what) {
      Access access;
      access.at = at;
      access.is_write = true;
      access.addr = addr;
      access.data = data;
      access.what = what;
      return access;
    }

    // A write is planned by its write cycle. Reads are one every two cycles
    // and writes one every write_gap() cycles at best, so a plan that asks
    // for less fails before it runs.
    void run_plan(std::vector<Access>& plan, const std::string& label,
                  const std::function<void()>& each_cycle = nullptr) {
      if (lag < 0) measure_lag();
      idle_port();
      std::stable_sort(plan.begin(), plan.end(), [](const Access& x, const Access& y) { return x.at < y.at; });
      uint64_t last = 0;
      uint64_t last_read = 0;
      uint64_t last_write = 0;
      bool any_read = false;
      bool any_write = false;
      for (const Access& access : plan) {
        uint64_t lead = static_cast<uint64_t>(lag) + 2 + (access.is_write ? kWriteDelay : 0);
        if (access.at < b.cycle_ + lead)
          throw std::logic_error(label + ": " + access.what + " planned for cycle " + std::to_string(access.at) +
                                 ", now " + std::to_string(b.cycle_));
        if (access.is_write) {
          if (any_write && access.at < last_write + write_gap())
            throw std::logic_error(label + ": writes " + std::to_string(last_write) + " and " +
                                   std::to_string(access.at) + " too close");
          last_write = access.at;
          any_write = true;
        } else {
          if (any_read && access.at < last_read + 2)
            throw std::logic_error(label + ": reads " + std::to_string(last_read) + " and " +
                                   std::to_string(access.at) + " too close");
          last_read = access.at;
          any_read = true;
        }
        last = std::max(last, access.at);
      }

      auto finished = [&] {
        for (const Access& access : plan)
          if (access.is_write ? !(access.written && access.written->done) : !(access.read && access.read->done))
            return false;
        return b.cycle_ > last + 2;
      };
      while (!finished()) {
        for (Access& access : plan) {
          if (access.is_write && !access.written && b.cycle_ + static_cast<uint64_t>(lag) + kWriteDelay == access.at) {
            access.written = b.axil_.write(access.addr, access.data, 0xF, 0, 0);
            access.written->b_hold = 0;
          }
          if (!access.is_write && !access.read && b.cycle_ == access.at) {
            access.read = b.axil_.read(access.addr, 0);
            access.read->r_hold = 0;
          }
        }
        if (each_cycle) each_cycle();
        if (b.cycle_ > last + kPlanOverrun) {
          b.fail(label + ": planned accesses not done " + std::to_string(kPlanOverrun) + " cycles after the last");
          throw RunAbort("watchdog");
        }
        step();
      }

      for (const Access& access : plan) {
        std::string where = label + ": " + access.what;
        if (access.is_write) {
          if (access.written->write_cycle != access.at)
            b.fail(where + " written in cycle " + std::to_string(access.written->write_cycle) + ", planned " +
                   std::to_string(access.at) + ", the case was not exercised");
          continue;
        }
        if (access.read->ar_cycle != access.at) {
          b.fail(where + " read in cycle " + std::to_string(access.read->ar_cycle) + ", planned " +
                 std::to_string(access.at) + ", the case was not exercised");
          continue;
        }
        ++probes_done;
        uint32_t seen = access.read->rdata;
        uint32_t common = access.mask & access.read->mask;
        if ((access.expect ^ access.read->expected) & common)
          b.fail(where + ": the bank account gives " + hex(access.expect & common) + " and the reference model " +
                 hex(access.read->expected & common) + " in cycle " + std::to_string(access.at));
        if ((seen & access.mask) != (access.expect & access.mask))
          b.fail(where + " (" + (access.addr == ETN_STATUS ? "STATUS" : "IRQ_STATUS") + " in cycle " +
                 std::to_string(access.at) + "): " + hex(seen) + ", expected " + hex(access.expect) + " under mask " +
                 hex(access.mask));
        if (b.options_.trace)
          std::printf("trace %llu: %s: %s\n", static_cast<unsigned long long>(access.at), where.c_str(),
                      hex(seen).c_str());
      }
    }

    // blocking reads compared under a mask
    void expect_status(uint32_t expect, uint32_t mask, const std::string& what) {
      idle_port();
      uint32_t seen = b.read(ETN_STATUS);
      if ((seen & mask) != (expect & mask))
        b.fail(what + ": STATUS " + hex(seen) + ", expected " + hex(expect) + " under mask " + hex(mask));
    }

    void expect_irq(uint32_t expect, uint32_t mask, const std::string& what) {
      idle_port();
      uint32_t seen = b.read(ETN_IRQ_STATUS);
      if ((seen & mask) != (expect & mask))
        b.fail(what + ": IRQ_STATUS " + hex(seen) + ", expected " + hex(expect) + " under mask " + hex(mask));
    }

    void clear_swap_irq() { b.write(ETN_IRQ_STATUS, kIrqSwap); }

    // ---------------------------------------------------------------------------
    // Loads
    // ---------------------------------------------------------------------------
    static uint32_t trailer_addr(const LoadSpec& spec) {
      uint32_t length = spec.length ? spec.length : static_cast<uint32_t>(spec.image.size());
      uint32_t trailer = length - 16;
      return spec.base + (trailer / spec.line) * spec.stride + trailer % spec.line;
    }

    // begin_load up to, and not including, the LOAD write, so that the write
    // can be placed at an exact cycle
    void stage_load(const LoadSpec& spec) {
      b.prepare_load(spec);
      b.write(ETN_IRQ_STATUS, kIrqLoad);
      b.write(ETN_IRQ_ENABLE, ETN_IRQ_LOAD_DONE);
      b.tick();
      b.write_model_regs(spec);
    }

    // A good load of the shadow through the testbench's own load sequence
    int load_shadow(const LoadSpec& spec) {
      int image = image_id(spec.image);
      int target = 1 - active;
      bool activates = !run || !valid[static_cast<size_t>(active)];
      b.load(spec);
      if (!b.committed_) {
        b.fail(spec.label + ": no commit");
        return image;
      }
      loaded(target, b.load_cycle_);
      committed(target, image, b.mem_.watch_cycle(), activates);
      return image;
    }

    // The trailer beat of a load that has begun is held until released
    void hold_trailer(const LoadSpec& spec) {
      b.mem_.hold_beat(trailer_addr(spec));
      b.wait_until([&] { return b.mem_.beat_waiting(); }, b.load_limit_, spec.label + ": trailer beat held");
      idle_port();
    }

    void check_trailer(uint64_t t, const std::string& label) {
      if (!b.mem_.watch_seen() || b.mem_.watch_cycle() != t)
        b.fail(label + ": trailer beat accepted in cycle " + std::to_string(b.mem_.watch_cycle()) + ", planned " +
               std::to_string(t) + ", the case was not exercised");
    }

    // loader ARVALID first shown, against the start cycle s of the load
    void check_first_read(uint64_t s, const std::string& label) {
      const std::vector<uint64_t>& starts = b.mem_.loader_request_starts();
      if (starts.empty()) {
        b.fail(label + ": no loader read issued");
        return;
      }
      uint64_t first = starts.front();
      if (first < s + 1)
        b.fail(label + ": first loader AR in cycle " + std::to_string(first) + ", before s + 1 = " + std::to_string(s + 1) +
               ", while a crossing of the target bank may still read it");
      else if (first > s + 1)
        b.fail(label + ": first loader AR in cycle " + std::to_string(first) + ", reads must begin in s + 1 = " +
               std::to_string(s + 1));
    }

    // ---------------------------------------------------------------------------
    // Swaps
    // ---------------------------------------------------------------------------
    // SWAP_ORBIT and a SWAP write that is taken, for the boundary of orbit
    uint64_t request_swap(uint32_t orbit, uint32_t swap_orbit) {
      uint64_t due = boundary(orbit);
      b.write(ETN_SWAP_ORBIT, swap_orbit);
      AxilWrite taken = b.write(ETN_CTRL, ctrl(ETN_CTRL_SWAP));
      if (taken.write_cycle + kSwapMargin * kPhases > due)
        b.fail("bank: SWAP written in cycle " + std::to_string(taken.write_cycle) + ", too close to boundary " +
               std::to_string(due));
      pending = true;
      swap_cause = ETN_SWAP_NONE;
      return due;
    }

    // next orbit whose boundary leaves room for the writes before it
    uint32_t orbit_ahead(int64_t room = 4 * kSwapMargin) const {
      int64_t n = b.crossing() + room;
      return static_cast<uint32_t>(n / kBankOrbit + 1);
    }

    // ---------------------------------------------------------------------------
    // Word check
    // ---------------------------------------------------------------------------
    void leave_out(int64_t from, int64_t to) { unsure.push_back({from, to}); }

    void word_fault(int64_t n, const std::string& text) {
      ++word_faults;
      if (word_faults <= kWordReports) b.fail("bank words: crossing " + std::to_string(n) + ": " + text);
    }

    void check_words(const std::string& segment) {
      const auto& observed = b.checker_.observed();
      uint64_t before = words_checked;
      uint64_t scored_before = words_scored;
      uint64_t disagree_before = words_disagree;
      for (size_t index = 0; index < observed.size(); ++index) {
        if (!observed[index].first) continue;
        int64_t n = static_cast<int64_t>(index);
        bool skip = false;
        for (const auto& range : unsure) skip = skip || (n >= range.first && n <= range.second);
        if (skip) continue;
        const auto& word = observed[index].second;
        View expected = view(n);
        int bank = static_cast<int>(Checker::field(word, kBankBit, 1));
        bool model = Checker::field(word, kModelBit, 1) != 0;
        bool defined = expected.valid[static_cast<size_t>(expected.bank)];
        auto reference = modelled.find(n);
        if (reference != modelled.end() && reference->second != std::make_pair(expected.bank, defined))
          word_fault(n, "the bank account gives bank " + std::to_string(expected.bank) + " with MODEL " +
                            std::to_string(defined) + ", the reference model bank " +
                            std::to_string(reference->second.first) + " with MODEL " +
                            std::to_string(reference->second.second));
        ++words_checked;
        ++words_of_bank[static_cast<size_t>(bank)];
        if (bank != expected.bank)
          word_fault(n, "BANK " + std::to_string(bank) + ", expected " + std::to_string(expected.bank));
        if (model != defined)
          word_fault(n, "MODEL " + std::to_string(model) + ", expected " + std::to_string(defined) + " for bank " +
                            std::to_string(expected.bank));
        if (!defined || bank != expected.bank) continue;

        // features as evaluated
        std::vector<int16_t> features(ETN_FEATURES, 0);
        uint64_t status = Checker::field(word, kStatusLsb, 3);
        if (Checker::field(word, kPlayBit, 1)) {
          auto found = played.find(n);
          if (found == played.end()) {
            ++words_unscored;
            continue;
          }
          std::copy(found->second.begin(), found->second.begin() + ETN_FEATURES, features.begin());
        } else if (status == etn::kStatusValid) {
          features = b.events_.lines()[b.stream_.line_of(n)].features;
        }

        int image = expected.image[static_cast<size_t>(bank)];
        std::array<int32_t, 4> scores = scorers[static_cast<size_t>(image)]->scores(features);
        uint8_t classes = scorers[static_cast<size_t>(image)]->class_bits(scores);
        ++words_scored;
        for (int c = 0; c < 4; ++c) {
          uint64_t seen = Checker::field(word, kScoreLsb + 18 * c, 18);
          uint64_t want = static_cast<uint32_t>(scores[static_cast<size_t>(c)]) & 0x3FFFFu;
          if (seen != want)
            word_fault(n, "SCORE" + std::to_string(c) + " " + hex(seen) + ", image " + std::to_string(image) +
                              " of bank " + std::to_string(bank) + " gives " + hex(want));
        }
        if (Checker::field(word, kClassLsb, 4) != classes)
          word_fault(n, "CLASS " + hex(Checker::field(word, kClassLsb, 4)) + ", image " + std::to_string(image) +
                            " gives " + hex(classes));

        // the same event on the other bank, when that bank holds another model
        int other = expected.image[static_cast<size_t>(1 - bank)];
        if (expected.valid[static_cast<size_t>(1 - bank)] && other >= 0 && other != image) {
          std::array<int32_t, 4> alt = scorers[static_cast<size_t>(other)]->scores(features);
          if (alt != scores) ++words_disagree;
        }
      }
      std::printf("note: %s: %s: %llu words compared with the bank account, %llu scored on the image of their bank, "
                  "%llu of them score otherwise on the other bank, %llu playback words without features\n",
                  b.options_.test.c_str(), segment.c_str(), static_cast<unsigned long long>(words_checked - before),
                  static_cast<unsigned long long>(words_scored - scored_before),
                  static_cast<unsigned long long>(words_disagree - disagree_before),
                  static_cast<unsigned long long>(words_unscored));
    }

    // the words on both sides of a boundary, by name
    void expect_word_bank(int64_t n, int bank, const std::string& what) {
      if (b.crossing() < n + kReleaseCrossings) run_to(n + kReleaseCrossings);
      const auto& observed = b.checker_.observed();
      if (n < 0 || static_cast<size_t>(n) >= observed.size() || !observed[static_cast<size_t>(n)].first) {
        b.fail(what + ": no word of crossing " + std::to_string(n));
        return;
      }
      int seen = static_cast<int>(Checker::field(observed[static_cast<size_t>(n)].second, kBankBit, 1));
      if (seen != bank)
        b.fail(what + ": crossing " + std::to_string(n) + " took bank " + std::to_string(seen) + ", expected " +
               std::to_string(bank));
    }

    void end_run(const std::string& name, int64_t last = 0) {
      run_to(std::max<int64_t>(b.crossing() + 20, last ? last : static_cast<int64_t>(b.options_.crossings)));
      b.finish();
      check_words("run");
      std::printf("note: %s: %llu words of bank 0 and %llu of bank 1, %llu placed register reads compared\n",
                  name.c_str(), static_cast<unsigned long long>(words_of_bank[0]),
                  static_cast<unsigned long long>(words_of_bank[1]), static_cast<unsigned long long>(probes_done));
      if (word_faults > kWordReports)
        b.fail("bank words: " + std::to_string(word_faults) + " faults in all");
    }

    // ===========================================================================
    // Common start
    // ===========================================================================
    // The first load after reset goes to bank 1, the shadow of bank 0, and is
    // activated at once because neither bank is valid. The stream then locks
    // with RUN set, so every crossing takes bank 1.
    void begin_with_model() {
      b.write(ETN_ORBIT_LEN, kBankOrbit);
      load_shadow(b.good_load());
      set_run(true);
      start_stream();
    }

    // ===========================================================================
    // Swap under traffic
    // ===========================================================================
    // Two models that score differently are swapped at orbit boundaries, back
    // and forth, with the shadow reloaded between swaps on the reduced builds.
    // STATUS and IRQ_STATUS are read on both sides of each boundary.
    uint64_t timed_swap(uint64_t due, int pass, int64_t n, const std::string& what) {
      clear_swap_irq();
      int before = active;
      uint32_t status_before = bank_bits();
      swapped(n);
      uint32_t status_after = bank_bits();
      std::vector<Access> plan;
      switch (pass % 3) {
        case 0:
          plan.push_back(read_at(due, ETN_STATUS, status_before, kBankFields, "still pending in the boundary cycle"));
          plan.push_back(read_at(due + 2, ETN_IRQ_STATUS, ETN_IRQ_SWAP_DONE, kIrqSwap, "SWAP_DONE two cycles on"));
          break;
        case 1:
          plan.push_back(read_at(due + 1, ETN_STATUS, status_after, kBankFields, "swapped one cycle on"));
          plan.push_back(read_at(due + 3, ETN_IRQ_STATUS, ETN_IRQ_SWAP_DONE, kIrqSwap, "SWAP_DONE three cycles on"));
          break;
        default:
          plan.push_back(read_at(due - 1, ETN_STATUS, status_before, kBankFields, "pending before the boundary"));
          plan.push_back(read_at(due + 1, ETN_IRQ_STATUS, 0, kIrqSwap, "SWAP_DONE still clear one cycle on"));
          plan.push_back(read_at(due + 3, ETN_STATUS, status_after, kBankFields, "swapped three cycles on"));
          break;
      }
      run_plan(plan, what);
      std::printf("note: %s: bank %d to bank %d at cycle %llu, crossing %lld, STATUS and IRQ_STATUS read at offsets "
                  "of pass %d\n",
                  what.c_str(), before, active, static_cast<unsigned long long>(due), static_cast<long long>(n), pass % 3);
      return due;
    }

    void test_swap() {
      bool reduced = ETN_FEATURES < 64 || ETN_DEPTH != 6;
      int swaps = reduced ? 6 : 2;
      begin_with_model();
      run_to(12);
      load_shadow(b.second_load("second model in the shadow"));
      std::vector<std::vector<uint8_t>> reloads = {extra_image(1), extra_image(2), b.image_, b.second_image_};

      for (int i = 0; i < swaps; ++i) {
        uint32_t orbit = orbit_ahead();
        uint64_t due = request_swap(orbit, orbit);
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        int old = active;
        timed_swap(due, i, n, "swap " + std::to_string(i));
        run_to(n + 10);
        expect_word_bank(n - 1, old, "swap " + std::to_string(i) + ", last crossing of the old orbit");
        expect_word_bank(n, active, "swap " + std::to_string(i) + ", first crossing of the new orbit");
        clear_swap_irq();

        // a new model in the shadow before the next swap, on the reduced builds
        if (reduced && i + 1 < swaps && i % 2 == 1) {
          LoadSpec spec = b.spec_of(reloads[static_cast<size_t>(i / 2) % reloads.size()],
                                    i % 4 == 1 ? kThirdBase : kFourthBase, "reload of the shadow after swap " +
                                    std::to_string(i));
          load_shadow(spec);
        }
      }
      end_run("swap");
      if (words_disagree < 20)
        b.fail("swap: " + std::to_string(words_disagree) + " words score otherwise on the other bank, the two models "
               "do not disagree enough to show a wrong bank");
    }

    // ===========================================================================
    // Shadow load beside full-rate triggers and a full-mode spy
    // ===========================================================================
    void test_shadow_load() {
      // Class 0 of both models has the lowest threshold, so every unmasked valid
      // crossing sets trigger bit 0 at prescale 1.
      auto full_rate = [&](std::vector<uint8_t> image) {
        set_bits(image.data(), 2 * 128, 18, 0x20000u);
        refresh_crc(image);
        return image;
      };
      std::vector<uint8_t> first = full_rate(b.image_);
      std::vector<uint8_t> second = full_rate(b.second_image_);

      b.mem_.set_write_latency(kSpyLatency);
      b.mem_.set_write_backpressure(0, 0, 0);
      b.write(ETN_ORBIT_LEN, kBankOrbit);
      load_shadow(b.spec_of(first, kImageBase, "first model"));
      set_run(true);
      start_stream();
      etn::SpyRegs regs;
      regs.enable = true;
      regs.base = kSpyBase;
      regs.stride = 16u * static_cast<uint32_t>(beats() + 1);
      regs.lines = 16;
      regs.frames = 8;
      regs.stat_base = kSpyStat;
      b.spy_program(regs);
      b.spy_control(regs);
      run_to(b.crossing() + 20);

      int64_t from = b.crossing() + 1;
      load_shadow(b.spec_of(second, kSecondBase, "shadow load at full rate"));
      int64_t to = b.crossing();
      uint64_t load_time = b.commit_cycle_ - b.load_cycle_;
      run_to(to + 20);
      b.spy_drain();

      // every word of the load: valid, unmasked, bank 1 and trigger bit 0
      const auto& observed = b.checker_.observed();
      uint64_t during = 0;
      for (int64_t n = from; n <= to; ++n) {
        if (static_cast<size_t>(n) >= observed.size() || !observed[static_cast<size_t>(n)].first) {
          b.fail("shadow_load: no word of crossing " + std::to_string(n));
          continue;
        }
        const auto& word = observed[static_cast<size_t>(n)].second;
        bool good = Checker::field(word, kStatusLsb, 3) == 0 && Checker::field(word, kRunBit, 1) &&
                    Checker::field(word, kModelBit, 1) && Checker::field(word, kBankBit, 1) == 1 &&
                    (Checker::field(word, kTrigLsb, 4) & 1);
        if (!good) b.fail("shadow_load: crossing " + std::to_string(n) + " during the load is masked, invalid or "
                          "without trigger bit 0");
        ++during;
      }
      const etn::SpyStats& stats = b.spy_.stats();
      std::printf("note: shadow_load: load time %llu cycles, %llu crossings during the load all triggered on bank 1, "
                  "spy %llu frames, %llu lines compared, %llu truncated, %llu skipped\n",
                  static_cast<unsigned long long>(load_time), static_cast<unsigned long long>(during),
                  static_cast<unsigned long long>(stats.done), static_cast<unsigned long long>(stats.lines_compared),
                  static_cast<unsigned long long>(stats.truncated), static_cast<unsigned long long>(stats.skipped));
      if (stats.truncated || stats.skipped || stats.lines_compared != stats.admitted)
        b.fail("shadow_load: spy frames truncated or skipped, or lines left uncompared");
      if (during < 30) b.fail("shadow_load: fewer than 30 crossings during the load");

      // the loaded model is then swapped in
      uint32_t orbit = orbit_ahead();
      uint64_t due = request_swap(orbit, orbit);
      timed_swap(due, 1, static_cast<int64_t>(orbit) * kBankOrbit, "swap after the shadow load");
      end_run("shadow_load");
    }

    // ===========================================================================
    // LOAD in the cycle after a swap
    // ===========================================================================
    // The load targets the bank that the last crossing of the old orbit still
    // reads, so it waits until cycle T_SCORE of that crossing has passed. STATUS
    // is read every other cycle, at even offsets in one round and odd in the
    // next, so each cycle from the LOAD to s + 3 is read once. A third round
    // has a SWAP during the wait, and a fourth an ABORT during the wait.
    void test_load_after_swap() {
      begin_with_model();
      run_to(12);
      load_shadow(b.second_load("second model in the shadow"));
      measure_lag();
      std::vector<std::vector<uint8_t>> next = {extra_image(3), b.image_, extra_image(4), b.second_image_};

      for (int round = 0; round < 4; ++round) {
        std::string label = "load_after_swap round " + std::to_string(round);
        uint32_t orbit = orbit_ahead(30);
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        uint64_t due = request_swap(orbit, orbit);
        bool aborted = round == 3;
        LoadSpec spec = b.spec_of(next[static_cast<size_t>(round)], round % 2 ? kThirdBase : kFourthBase, label);
        if (aborted) spec.forced_cause = ETN_CAUSE_ABORT;
        stage_load(spec);
        int image = image_id(spec.image);

        // bank account after the swap and the LOAD
        uint32_t before_swap = bank_bits();
        swapped(n);
        int target = 1 - active;
        uint64_t w = due + 1;
        uint64_t d = due - kPhases + static_cast<uint64_t>(t_score);
        uint64_t s = std::max(w, d + 1);
        uint32_t after_swap = bank_bits();
        loaded(target, w);
        uint32_t after_load = bank_bits();
        uint32_t load_busy_cause = ETN_SWAP_LOAD_BUSY << 16;

        std::vector<Access> plan;
        plan.push_back(write_at(w, ETN_CTRL, ctrl(ETN_CTRL_LOAD), "LOAD one cycle after the swap"));
        uint64_t abort_at = w + 10;
        uint64_t swap_at = w + 6;
        if (aborted) plan.push_back(write_at(abort_at, ETN_CTRL, ctrl(ETN_CTRL_ABORT), "ABORT in the wait"));
        if (round == 2) plan.push_back(write_at(swap_at, ETN_CTRL, ctrl(ETN_CTRL_SWAP), "SWAP in the wait"));
        plan.push_back(read_at(due - 1 - static_cast<uint64_t>(round % 2), ETN_STATUS, before_swap, kBankFields,
                               "before the swap"));
        uint64_t last = aborted ? abort_at + 6 : s + 3;
        for (uint64_t r = w + static_cast<uint64_t>(round % 2); r <= last; r += 2) {
          uint32_t expect = r <= w ? after_swap | ETN_STATUS_MODEL_OK : after_load | ETN_STATUS_BUSY;
          uint32_t mask = kBankFields | kLoadFields;
          if (r > w && r <= s) expect |= ETN_STATUS_LOAD_WAIT;
          if (round == 2 && r > swap_at) expect = (expect & ~kSwapField) | load_busy_cause;
          if (aborted && r > abort_at) {
            bool draining = r <= abort_at + 2;
            expect = (after_load & ~kLoadFields) | (draining ? ETN_STATUS_BUSY | ETN_STATUS_DRAIN : 0) |
                     (draining ? 0 : ETN_CAUSE_ABORT << 4);
            mask = kBankFields | ETN_STATUS_MODEL_OK | ETN_STATUS_BUSY | ETN_STATUS_DRAIN | (draining ? 0 : kCauseField);
          }
          plan.push_back(read_at(r, ETN_STATUS, expect, mask, "STATUS " + std::to_string(r - w) + " cycles after LOAD"));
        }
        if (aborted) plan.push_back(read_at(last + 2, ETN_IRQ_STATUS, ETN_IRQ_LOAD_ERR, kIrqLoad, "LOAD_ERR after ABORT"));
        run_plan(plan, label);
        if (round == 2) swap_cause = ETN_SWAP_LOAD_BUSY;

        b.finish_load();
        std::printf("note: %s: swap in cycle %llu, LOAD in %llu, T_SCORE of the last crossing of bank %d in %llu, "
                    "start s = %llu, wait %llu cycles (T_SCORE - 10 = %d)\n",
                    label.c_str(), static_cast<unsigned long long>(due), static_cast<unsigned long long>(w), target,
                    static_cast<unsigned long long>(d), static_cast<unsigned long long>(s),
                    static_cast<unsigned long long>(s - w), t_score - kPhases);
        if (aborted) {
          if (b.mem_.loader_requests())
            b.fail(label + ": " + std::to_string(b.mem_.loader_requests()) + " reads issued by a load aborted in its wait");
        } else {
          check_first_read(s, label);
          if (!b.mem_.loader_request_starts().empty())
            std::printf("note: %s: first loader AR in cycle %llu, s + %lld\n", label.c_str(),
                        static_cast<unsigned long long>(b.mem_.loader_request_starts().front()),
                        static_cast<long long>(b.mem_.loader_request_starts().front() - s));
          committed(target, image, b.mem_.watch_cycle(), false);
        }
        clear_swap_irq();
        run_to(b.crossing() + 3);
      }

      // the aborted round leaves the shadow invalid, so a SWAP is refused
      expect_status(bank_bits(), kBankFields, "after the aborted load");
      end_run("load_after_swap");
    }

    // ===========================================================================
    // First load after reset
    // ===========================================================================
    // Neither bank is valid after reset, so the first commit activates its bank
    // without a SWAP: before the lock at once (every cycle is a boundary), and
    // after it at the next crossing boundary, with RUN clear or set.
    void test_first_load() {
      measure_lag();
      struct Case {
        bool before_lock;
        bool run_set;
        int phase;  // phase of t + 3 once locked
        int pass;
      };
      const Case cases[] = {{true, false, 0, 0}, {true, false, 0, 1}, {false, false, 3, 0},
                            {false, false, 9, 1}, {false, true, 0, 0}, {false, true, 6, 1}};
      int index = 0;
      for (const Case& item : cases) {
        std::string label = "first_load case " + std::to_string(index++);
        if (index > 1) {
          reset_now(6);
          measure_lag();
        }
        b.write(ETN_ORBIT_LEN, kBankOrbit);
        if (item.run_set) set_run(true);
        if (!item.before_lock) {
          start_stream();
          run_to(5);
        }
        LoadSpec spec = b.good_load();
        spec.label = label;
        int image = image_id(spec.image);
        b.begin_load(spec);
        hold_trailer(spec);
        uint64_t t = cycle_after(kHoldAhead);
        if (!item.before_lock) t = trailer_for_phase(t, item.phase);
        uint64_t a = activation_cycle(t);
        b.mem_.release_beat(t);

        // before, at and after the activation
        uint32_t idle = (ETN_CAUSE_OK << 4) | ETN_STATUS_MODEL_OK | ETN_STATUS_VALID(1);
        uint32_t mask = kBankFields | kLoadFields | kCauseField;
        uint32_t busy_mask = kBankFields | kLoadFields;
        std::vector<Access> plan;
        if (item.pass == 0) {
          plan.push_back(read_at(t + 1, ETN_STATUS, ETN_STATUS_BUSY, busy_mask, "t + 1"));
          plan.push_back(read_at(a, ETN_STATUS, idle, mask, "activation cycle a"));
          plan.push_back(read_at(a + 2, ETN_STATUS, idle | ETN_STATUS_ACTIVE, mask, "a + 2"));
        } else if (a - 1 == t + 2) {
          plan.push_back(read_at(a - 1, ETN_STATUS, ETN_STATUS_BUSY, busy_mask, "commit cycle t + 2, a - 1"));
          plan.push_back(read_at(a + 1, ETN_STATUS, idle | ETN_STATUS_ACTIVE, mask, "a + 1"));
        } else {
          plan.push_back(read_at(a - 1, ETN_STATUS, idle, mask, "a - 1"));
          plan.push_back(read_at(a + 1, ETN_STATUS, idle | ETN_STATUS_ACTIVE, mask, "a + 1"));
        }
        run_plan(plan, label);
        check_trailer(t, label);
        b.finish_load();
        loaded(1, b.load_cycle_);
        committed(1, image, t, true);
        std::printf("note: %s: trailer in cycle %llu, activation in cycle %llu (t + %llu)%s\n", label.c_str(),
                    static_cast<unsigned long long>(t), static_cast<unsigned long long>(a),
                    static_cast<unsigned long long>(a - t), item.before_lock ? ", before the lock" : "");

        if (item.before_lock) {
          set_run(true);
          start_stream();
        }
        run_to(b.crossing() + 6);
        if (!item.before_lock) {
          int64_t n = crossing_at(a);
          expect_word_bank(n - 1, 0, label + ", crossing before the activation");
          expect_word_bank(n, 1, label + ", crossing of the activation");
        }
        if (!run) set_run(true);
        run_to(b.crossing() + 30);
      }
      end_run("first_load");
    }

    // ===========================================================================
    // Reload with RUN cleared
    // ===========================================================================
    // The load sequence run with RUN clear: the commit activates the loaded bank
    // at the next crossing boundary, and every crossing after the RUN write
    // that follows MODEL_OK takes it.
    void test_reload_run_clear() {
      begin_with_model();
      run_to(12);
      load_shadow(b.second_load("second model in the shadow"));
      measure_lag();
      std::vector<std::vector<uint8_t>> next = {extra_image(5), extra_image(6), b.image_};
      for (int round = 0; round < 3; ++round) {
        std::string label = "reload with RUN clear, round " + std::to_string(round);
        run_to(b.crossing() + 8);
        set_run(false);
        LoadSpec spec = b.spec_of(next[static_cast<size_t>(round)], round % 2 ? kThirdBase : kFourthBase, label);
        int image = image_id(spec.image);
        int target = 1 - active;
        b.begin_load(spec);
        loaded(target, b.load_cycle_);
        hold_trailer(spec);
        uint64_t t = trailer_for_phase(cycle_after(kHoldAhead), round * 4 % kPhases);
        uint64_t a = activation_cycle(t);
        b.mem_.release_beat(t);
        uint32_t before = bank_bits();
        committed(target, image, t, true);
        uint32_t after = bank_bits();
        uint32_t old_active = before | ETN_STATUS_VALID(target);
        uint64_t early = static_cast<uint64_t>(round % 2);
        std::vector<Access> plan;
        plan.push_back(read_at(a - early, ETN_STATUS, old_active, kBankFields, "old bank active up to a"));
        plan.push_back(read_at(a + 2 - early, ETN_STATUS, after, kBankFields, "loaded bank active after a"));
        run_plan(plan, label);
        check_trailer(t, label);
        b.finish_load();

        // poll MODEL_OK, then RUN
        b.wait_until([&] { return (b.read(ETN_STATUS) & ETN_STATUS_MODEL_OK) != 0; }, kAccessLimit, "MODEL_OK");
        AxilWrite run_write = b.write(ETN_CTRL, ctrl(ETN_CTRL_RUN));
        run = true;
        int64_t n = crossing_at(a);
        run_to(b.crossing() + 4);
        expect_word_bank(n - 1, 1 - target, label + ", crossing before the activation");
        expect_word_bank(n, target, label + ", crossing of the activation");
        int64_t first_run = first_from(run_write.write_cycle + 1);
        expect_word_bank(first_run, target, label + ", first crossing with RUN set");
        std::printf("note: %s: trailer in cycle %llu, bank %d active from crossing %lld, RUN set from crossing %lld\n",
                    label.c_str(), static_cast<unsigned long long>(t), target, static_cast<long long>(n),
                    static_cast<long long>(first_run));
      }
      end_run("reload_run_clear");
    }

    // ===========================================================================
    // Refusals and cancellation
    // ===========================================================================
    // A CTRL write at a planned cycle w, with STATUS and IRQ_STATUS read in one
    // of three patterns: w and w + 2, w + 1 and w + 3, or w + 1 (IRQ_STATUS)
    // and w + 3, so that the cycle of the change is seen on both sides.
    void refuse(uint32_t command, uint32_t cause, int pass, const std::string& what) {
      clear_swap_irq();
      uint32_t before = bank_bits();
      if (pass == 0 && ((before >> 16) & 0xFu) == cause)
        throw std::logic_error(what + ": SWAP_CAUSE already reads the cause, pass 0 shows nothing");
      swap_cause = cause;
      if (cause == ETN_SWAP_ABORT) pending = false;
      uint32_t after = bank_bits();
      uint64_t w = cycle_after(kPlanLead);
      std::vector<Access> plan;
      plan.push_back(write_at(w, ETN_CTRL, ctrl(command), what));
      if (pass == 0) {
        plan.push_back(read_at(w, ETN_STATUS, before, kBankFields, "STATUS in the write cycle"));
        plan.push_back(read_at(w + 2, ETN_IRQ_STATUS, ETN_IRQ_SWAP_ERR, kIrqSwap, "SWAP_ERR at w + 2"));
      } else if (pass == 1) {
        plan.push_back(read_at(w + 1, ETN_STATUS, after, kBankFields, "STATUS at w + 1"));
        plan.push_back(read_at(w + 3, ETN_IRQ_STATUS, ETN_IRQ_SWAP_ERR, kIrqSwap, "SWAP_ERR at w + 3"));
      } else {
        plan.push_back(read_at(w + 1, ETN_IRQ_STATUS, 0, kIrqSwap, "SWAP_ERR still clear at w + 1"));
        plan.push_back(read_at(w + 3, ETN_STATUS, after, kBankFields, "STATUS at w + 3"));
      }
      run_plan(plan, what);
    }

    void test_refusals() {
      b.write(ETN_ORBIT_LEN, kBankOrbit);
      measure_lag();

      // before the lock: UNLOCKED, and WITH_LOAD on the first load
      refuse(ETN_CTRL_SWAP, ETN_SWAP_UNLOCKED, 0, "SWAP before the lock");
      LoadSpec first = b.good_load();
      first.label = "first load with SWAP in its write";
      int first_image = image_id(first.image);
      stage_load(first);
      loaded(1, cycle_after(kPlanLead));
      refuse(ETN_CTRL_LOAD | ETN_CTRL_SWAP, ETN_SWAP_WITH_LOAD, 0, first.label);
      b.finish_load();
      committed(1, first_image, b.mem_.watch_cycle(), true);
      refuse(ETN_CTRL_SWAP, ETN_SWAP_UNLOCKED, 1, "SWAP before the lock, pass 1");
      refuse(ETN_CTRL_SWAP, ETN_SWAP_UNLOCKED, 2, "SWAP before the lock, pass 2");
      expect_status(bank_bits(), kBankFields, "after the first load");

      // locked, no valid shadow
      set_run(true);
      start_stream();
      run_to(4);
      for (int pass = 0; pass < 3; ++pass)
        refuse(ETN_CTRL_SWAP, ETN_SWAP_NO_SHADOW, pass, "SWAP with no valid shadow, pass " + std::to_string(pass));

      // WITH_LOAD on a load of the shadow, then LOAD_BUSY while its trailer is held
      LoadSpec second = b.second_load("shadow load with SWAP in its write");
      int second_image = image_id(second.image);
      stage_load(second);
      loaded(0, cycle_after(kPlanLead));
      refuse(ETN_CTRL_LOAD | ETN_CTRL_SWAP, ETN_SWAP_WITH_LOAD, 1, second.label);
      hold_trailer(second);
      refuse(ETN_CTRL_SWAP, ETN_SWAP_LOAD_BUSY, 0, "SWAP during a load");
      refuse(ETN_CTRL_LOAD | ETN_CTRL_SWAP, ETN_SWAP_WITH_LOAD, 2, "LOAD and SWAP during a load");
      refuse(ETN_CTRL_SWAP, ETN_SWAP_LOAD_BUSY, 1, "SWAP during a load, pass 1");
      refuse(ETN_CTRL_SWAP, ETN_SWAP_LOAD_BUSY, 2, "SWAP during a load, pass 2");

      // SWAP in the commit cycle t + 2 is refused, and one after it is taken
      {
        b.write(ETN_SWAP_ORBIT, orbit_now() + kFarAhead);
        clear_swap_irq();
        uint64_t t = cycle_after(kHoldAhead + 4);
        b.mem_.release_beat(t);
        uint64_t taken = t + 2 + write_gap();
        swap_cause = ETN_SWAP_LOAD_BUSY;
        valid[0] = true;
        uint32_t refused = bank_bits();
        pending = true;
        swap_cause = ETN_SWAP_NONE;
        uint32_t accepted = bank_bits();
        std::vector<Access> plan;
        plan.push_back(write_at(t + 2, ETN_CTRL, ctrl(ETN_CTRL_SWAP), "SWAP in the commit cycle"));
        plan.push_back(write_at(taken, ETN_CTRL, ctrl(ETN_CTRL_SWAP), "SWAP after the commit"));
        plan.push_back(read_at(t + 3, ETN_STATUS, refused | ETN_STATUS_MODEL_OK, kBankFields | kLoadFields,
                               "commit made, SWAP refused"));
        plan.push_back(read_at(taken + 2, ETN_STATUS, accepted, kBankFields, "swap pending"));
        plan.push_back(read_at(taken + 4, ETN_IRQ_STATUS, ETN_IRQ_SWAP_ERR, kIrqSwap, "SWAP_ERR of the refusal"));
        run_plan(plan, "SWAP around the commit");
        check_trailer(t, "SWAP around the commit");
        b.finish_load();
        committed(0, second_image, t, false);
      }

      // a pending swap far ahead: SWAP refused, a boundary passes, LOAD refused
      for (int pass = 0; pass < 3; ++pass)
        refuse(ETN_CTRL_SWAP, ETN_SWAP_PENDING, pass, "SWAP while a swap is pending, pass " + std::to_string(pass));
      run_to(static_cast<int64_t>(orbit_now() + 1) * kBankOrbit + 2);
      expect_status(bank_bits(), kBankFields, "far swap still pending after a boundary");
      {
        LoadSpec refused = b.spec_of(extra_image(7), kThirdBase, "LOAD while a swap is pending");
        refused.forced_cause = ETN_CAUSE_SWAP;
        stage_load(refused);
        uint64_t w = cycle_after(kPlanLead);
        uint32_t bank = bank_bits();
        uint32_t mask = kBankFields | kLoadFields | kCauseField;
        std::vector<Access> plan;
        plan.push_back(write_at(w, ETN_CTRL, ctrl(ETN_CTRL_LOAD), refused.label));
        plan.push_back(read_at(w + 1, ETN_STATUS, bank | ETN_STATUS_BUSY | ETN_STATUS_DRAIN,
                               kBankFields | kLoadFields, "BUSY and DRAIN at w + 1"));
        plan.push_back(read_at(w + 3, ETN_STATUS, bank | (ETN_CAUSE_SWAP << 4), mask, "cause SWAP at w + 3"));
        plan.push_back(read_at(w + 5, ETN_IRQ_STATUS, ETN_IRQ_LOAD_ERR, kIrqLoad, "LOAD_ERR"));
        run_plan(plan, refused.label);
        b.finish_load();
        if (b.mem_.loader_requests()) b.fail(refused.label + ": reads issued");
      }

      // ABORT with SWAP cancels the pending swap, and alone with nothing pending
      // does nothing
      refuse(ETN_CTRL_ABORT | ETN_CTRL_SWAP, ETN_SWAP_ABORT, 0, "ABORT and SWAP with a swap pending");
      {
        clear_swap_irq();
        uint64_t w = cycle_after(kPlanLead);
        std::vector<Access> plan;
        plan.push_back(write_at(w, ETN_CTRL, ctrl(ETN_CTRL_ABORT | ETN_CTRL_SWAP), "ABORT and SWAP with nothing pending"));
        plan.push_back(read_at(w + 1, ETN_STATUS, bank_bits(), kBankFields | kLoadFields, "nothing changed"));
        plan.push_back(read_at(w + 3, ETN_IRQ_STATUS, 0, kIrqSwap, "no SWAP_ERR"));
        run_plan(plan, "ABORT and SWAP with nothing pending");
      }

      // SWAP_ORBIT more than 2^31 orbits behind is ahead: pending until ABORT
      for (int pass = 1; pass < 3; ++pass) {
        uint32_t behind = orbit_now() - kHalfRange - 5;
        b.write(ETN_SWAP_ORBIT, pass == 1 ? behind : orbit_now() + kFarAhead);
        clear_swap_irq();
        uint64_t w = cycle_after(kPlanLead);
        uint32_t was = bank_bits();
        pending = true;
        swap_cause = ETN_SWAP_NONE;
        std::vector<Access> plan;
        plan.push_back(write_at(w, ETN_CTRL, ctrl(ETN_CTRL_SWAP), "SWAP far ahead"));
        plan.push_back(read_at(w, ETN_STATUS, was, kBankFields, "not pending in the write cycle"));
        plan.push_back(read_at(w + 2, ETN_STATUS, bank_bits(), kBankFields, "pending from w + 1"));
        run_plan(plan, "SWAP_ORBIT far ahead, pass " + std::to_string(pass));
        run_to(static_cast<int64_t>(orbit_now() + 1) * kBankOrbit + 2);
        expect_status(bank_bits(), kBankFields, "far swap still pending after a boundary");
        refuse(ETN_CTRL_ABORT, ETN_SWAP_ABORT, pass, "ABORT of a far swap, pass " + std::to_string(pass));
      }

      // SWAP_ORBIT at or behind the count swaps at the next boundary
      for (int pass = 0; pass < 2; ++pass) {
        if (b.crossing() % kBankOrbit > static_cast<int64_t>(kBankOrbit) - 2 * kSwapMargin)
          run_to((b.crossing() / kBankOrbit + 1) * kBankOrbit + 1);
        uint32_t orbit = orbit_now() + 1;
        uint32_t value = pass == 0 ? 0 : orbit - kHalfRange + 1;
        uint64_t due = request_swap(orbit, value);
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        timed_swap(due, pass, n, "SWAP_ORBIT " + hex(value) + " behind orbit " + std::to_string(orbit));
        run_to(n + 10);
        expect_word_bank(n - 1, 1 - active, "swap at the next boundary, last crossing before it");
        expect_word_bank(n, active, "swap at the next boundary, first crossing");
      }

      // a commit waiting for its activation: ACTIVATING up to a, taken after it
      {
        set_run(false);
        LoadSpec spec = b.spec_of(extra_image(8), kFourthBase, "load with RUN clear");
        int image = image_id(spec.image);
        int target = 1 - active;
        b.begin_load(spec);
        loaded(target, b.load_cycle_);
        hold_trailer(spec);
        b.write(ETN_SWAP_ORBIT, orbit_now() + kFarAhead);
        clear_swap_irq();
        uint64_t t = trailer_for_phase(cycle_after(kHoldAhead + 4), 1);
        uint64_t a = activation_cycle(t);
        b.mem_.release_beat(t);
        uint32_t start = bank_bits();
        valid[static_cast<size_t>(target)] = true;
        swap_cause = ETN_SWAP_ACTIVATING;
        uint32_t waiting = bank_bits();
        committed(target, image, t, true);
        uint32_t activated = bank_bits();
        pending = true;
        swap_cause = ETN_SWAP_NONE;
        uint32_t taken = bank_bits();
        uint64_t after = a + write_gap();
        std::vector<Access> plan;
        plan.push_back(write_at(t + 3, ETN_CTRL, ctrl(ETN_CTRL_SWAP), "SWAP at t + 3"));
        plan.push_back(write_at(a, ETN_CTRL, ctrl(ETN_CTRL_SWAP), "SWAP in the activation cycle"));
        plan.push_back(write_at(after, ETN_CTRL, ctrl(ETN_CTRL_SWAP), "SWAP after the activation"));
        plan.push_back(read_at(t + 3, ETN_STATUS, (start | ETN_STATUS_VALID(target)), kBankFields, "commit made"));
        plan.push_back(read_at(t + 5, ETN_STATUS, waiting, kBankFields, "ACTIVATING"));
        plan.push_back(read_at(a + 1, ETN_STATUS, activated, kBankFields, "activated, ACTIVATING again"));
        plan.push_back(read_at(after + 1, ETN_STATUS, taken, kBankFields, "SWAP taken after a"));
        run_plan(plan, "SWAP around an activation");
        check_trailer(t, "SWAP around an activation");
        b.finish_load();
        std::printf("note: refusals: trailer in cycle %llu, activation in cycle %llu\n",
                    static_cast<unsigned long long>(t), static_cast<unsigned long long>(a));
        refuse(ETN_CTRL_ABORT, ETN_SWAP_ABORT, 0, "ABORT of the swap taken after the activation");
        set_run(true);
      }

      // a marker reload at phase 0 is a boundary: the swap is made there. The
      // markers on the orbit grid are then out of step, so this comes last.
      {
        int64_t n = b.crossing() + 12;
        if (n % kBankOrbit == 0 || n % kBankOrbit > static_cast<int64_t>(kBankOrbit) - 4) n = (n / kBankOrbit + 1) * kBankOrbit + 6;
        uint32_t orbit = static_cast<uint32_t>(n / kBankOrbit) + 1;
        b.write(ETN_SWAP_ORBIT, orbit);
        b.write(ETN_CTRL, ctrl(ETN_CTRL_SWAP));
        pending = true;
        swap_cause = ETN_SWAP_NONE;
        b.stream_.extra_marker(n, 0);
        timed_swap(cycle0(n), 2, n, "swap at a marker reload");
        run_to(n + 10);
        expect_word_bank(n - 1, 1 - active, "marker reload, crossing before it");
        expect_word_bank(n, active, "marker reload, crossing of the marker");
      }
      end_run("refusals");
    }

    // ===========================================================================
    // SLVERR in a shadow load
    // ===========================================================================
    void test_shadow_slverr() {
      begin_with_model();
      run_to(12);
      LoadSpec spec = b.second_load("shadow load with SLVERR");
      uint32_t size = static_cast<uint32_t>(spec.image.size());
      spec.inject_offset = (size / 2) & ~15u;
      spec.inject_resp = kRespSlverr;
      spec.need_outstanding = true;
      int target = 1 - active;
      b.begin_load(spec);
      loaded(target, b.load_cycle_);
      b.finish_load();
      expect_status(bank_bits() | (ETN_CAUSE_SLVERR << 4), kBankFields | kLoadFields | kCauseField,
                    "after SLVERR in the shadow load");
      refuse(ETN_CTRL_SWAP, ETN_SWAP_NO_SHADOW, 1, "SWAP after the failed load");
      run_to(b.crossing() + 20);

      // a good load then swaps in
      load_shadow(b.second_load("shadow load after SLVERR"));
      uint32_t orbit = orbit_ahead();
      uint64_t due = request_swap(orbit, orbit);
      timed_swap(due, 1, static_cast<int64_t>(orbit) * kBankOrbit, "swap after the failed load");
      end_run("shadow_slverr");
    }

    // ===========================================================================
    // Meeting points
    // ===========================================================================
    void test_meetings() {
      begin_with_model();
      run_to(12);
      load_shadow(b.second_load("second model in the shadow"));
      measure_lag();

      // SWAP, ABORT and LOAD in the boundary cycle, and ABORT one cycle before
      const char* const names[] = {"SWAP in the boundary cycle", "SWAP in the boundary cycle, IRQ_STATUS first",
                                   "ABORT in the boundary cycle", "ABORT one cycle before the boundary",
                                   "LOAD in the boundary cycle"};
      for (int item = 0; item < 5; ++item) {
        std::string what = names[item];
        if (item == 4) {
          LoadSpec refused = b.spec_of(extra_image(9), kThirdBase, what);
          refused.forced_cause = ETN_CAUSE_SWAP;
          stage_load(refused);
        }
        clear_swap_irq();
        uint32_t orbit = orbit_ahead(12);
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        uint64_t due = request_swap(orbit, orbit);
        int old = active;
        std::vector<Access> plan;
        if (item <= 1) {
          swapped(n);
          swap_cause = ETN_SWAP_PENDING;
          plan.push_back(write_at(due, ETN_CTRL, ctrl(ETN_CTRL_SWAP), what));
          uint64_t status_at = item == 0 ? due + 1 : due + 4;
          uint64_t irq_at = item == 0 ? due + 3 : due + 2;
          plan.push_back(read_at(status_at, ETN_STATUS, bank_bits(), kBankFields, "swapped, cause PENDING"));
          plan.push_back(read_at(irq_at, ETN_IRQ_STATUS, kIrqSwap, kIrqSwap, "SWAP_DONE and SWAP_ERR"));
        } else if (item == 2) {
          swapped(n);
          plan.push_back(write_at(due, ETN_CTRL, ctrl(ETN_CTRL_ABORT), what));
          plan.push_back(read_at(due + 1, ETN_STATUS, bank_bits(), kBankFields, "swapped, cause DONE"));
          plan.push_back(read_at(due + 3, ETN_IRQ_STATUS, ETN_IRQ_SWAP_DONE, kIrqSwap, "SWAP_DONE alone"));
        } else if (item == 3) {
          pending = false;
          swap_cause = ETN_SWAP_ABORT;
          plan.push_back(write_at(due - 1, ETN_CTRL, ctrl(ETN_CTRL_ABORT), what));
          plan.push_back(read_at(due + 1, ETN_STATUS, bank_bits(), kBankFields, "cancelled, no swap"));
          plan.push_back(read_at(due + 3, ETN_IRQ_STATUS, ETN_IRQ_SWAP_ERR, kIrqSwap, "SWAP_ERR alone"));
        } else {
          swapped(n);
          uint32_t bank = bank_bits();
          plan.push_back(write_at(due, ETN_CTRL, ctrl(ETN_CTRL_LOAD), what));
          plan.push_back(read_at(due + 1, ETN_STATUS, bank | ETN_STATUS_BUSY | ETN_STATUS_DRAIN, kBankFields | kLoadFields,
                                 "swapped, LOAD refused"));
          plan.push_back(read_at(due + 3, ETN_STATUS, bank | (ETN_CAUSE_SWAP << 4),
                                 kBankFields | kLoadFields | kCauseField, "cause SWAP"));
          plan.push_back(read_at(due + 5, ETN_IRQ_STATUS, ETN_IRQ_LOAD_ERR | ETN_IRQ_SWAP_DONE, kIrqSwap | kIrqLoad,
                                 "LOAD_ERR and SWAP_DONE"));
        }
        run_plan(plan, what);
        if (item == 4) {
          b.finish_load();
          if (b.mem_.loader_requests()) b.fail(what + ": reads issued");
        }
        run_to(n + 10);
        expect_word_bank(n - 1, old, what + ", last crossing before the boundary");
        expect_word_bank(n, active, what + ", crossing of the boundary");
      }

      // an activation that falls on an orbit boundary
      {
        std::string what = "activation in a boundary cycle";
        set_run(false);
        LoadSpec spec = b.spec_of(extra_image(10), kThirdBase, what);
        int image = image_id(spec.image);
        int target = 1 - active;
        b.begin_load(spec);
        loaded(target, b.load_cycle_);
        hold_trailer(spec);
        clear_swap_irq();
        uint32_t orbit = orbit_ahead(4);
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        uint64_t due = boundary(orbit);
        uint64_t t = due - 5;
        if (activation_cycle(t) != due) throw std::logic_error(what + ": activation off the boundary");
        b.mem_.release_beat(t);
        int old = active;
        valid[static_cast<size_t>(target)] = true;
        uint32_t waiting = bank_bits();
        committed(target, image, t, true);
        std::vector<Access> plan;
        plan.push_back(read_at(due, ETN_STATUS, waiting, kBankFields, "old bank in the boundary cycle"));
        plan.push_back(read_at(due + 2, ETN_STATUS, bank_bits(), kBankFields, "activated"));
        plan.push_back(read_at(due + 4, ETN_IRQ_STATUS, 0, kIrqSwap, "no swap interrupt"));
        run_plan(plan, what);
        check_trailer(t, what);
        b.finish_load();
        run_to(n + 10);
        expect_word_bank(n - 1, old, what + ", crossing before it");
        expect_word_bank(n, target, what + ", crossing of the boundary");
      }

      // RUN written in the commit cycle: the commit takes RUN as it was before
      for (int variant = 0; variant < 2; ++variant) {
        bool run_before = variant == 1;
        std::string what = std::string("RUN ") + (run_before ? "cleared" : "set") + " in the commit cycle";
        set_run(run_before);
        LoadSpec spec = b.spec_of(extra_image(12 + static_cast<uint64_t>(variant)), kFourthBase, what);
        int image = image_id(spec.image);
        int target = 1 - active;
        b.begin_load(spec);
        loaded(target, b.load_cycle_);
        hold_trailer(spec);
        uint64_t t = trailer_for_phase(cycle_after(kHoldAhead + 4), 5);
        uint64_t a = activation_cycle(t);
        b.mem_.release_beat(t);
        committed(target, image, t, !run_before);
        uint32_t data = (b.rw_[ETN_CTRL] & kCtrlRw & ~ETN_CTRL_RUN) | (run_before ? 0 : ETN_CTRL_RUN);
        std::vector<Access> plan;
        plan.push_back(write_at(t + 2, ETN_CTRL, data, what));
        plan.push_back(read_at(a + 1, ETN_STATUS, bank_bits(), kBankFields, run_before ? "no activation" : "activated"));
        run_plan(plan, what);
        run = !run_before;
        check_trailer(t, what);
        b.finish_load();
        run_to(b.crossing() + 12);
      }

      // LOAD from t + 3 to a: the bank active until a is the target, and the
      // load waits for the last crossing that took it. Both loads carry one
      // image at one base, so the testbench sees a second load of the same lines.
      for (int instance = 0; instance < 2; ++instance) {
        std::string what = std::string("LOAD ") + (instance ? "in the activation cycle" : "at t + 3");
        set_run(false);
        LoadSpec spec = b.spec_of(extra_image(14 + static_cast<uint64_t>(instance)), kThirdBase, what);
        int image = image_id(spec.image);
        int old = active;
        int first_target = 1 - active;
        b.begin_load(spec);
        loaded(first_target, b.load_cycle_);
        hold_trailer(spec);
        uint64_t t = trailer_for_phase(cycle_after(kHoldAhead + 4), 1);
        uint64_t a = activation_cycle(t);
        uint64_t w = instance ? a : t + 3;
        uint64_t d = a - kPhases + static_cast<uint64_t>(t_score);
        uint64_t s = std::max(w, d + 1);
        b.mem_.release_beat(t);
        committed(first_target, image, t, true);
        loaded(old, w);
        uint32_t fields = bank_bits();
        uint32_t before_a = (fields & ~ETN_STATUS_ACTIVE) | (old ? ETN_STATUS_ACTIVE : 0);
        uint32_t waiting = ETN_STATUS_BUSY | ETN_STATUS_LOAD_WAIT;
        uint32_t mask = kBankFields | kLoadFields;

        std::vector<Access> plan;
        plan.push_back(write_at(w, ETN_CTRL, ctrl(ETN_CTRL_LOAD), what));
        plan.push_back(write_at(w + write_gap(), ETN_IRQ_STATUS, ETN_IRQ_LOAD_DONE, "LOAD_DONE cleared"));
        plan.push_back(read_at(w + 1, ETN_STATUS, (w + 1 <= a ? before_a : fields) | waiting, mask, "waiting at w + 1"));
        if (a + 1 >= w + 3) plan.push_back(read_at(a + 1, ETN_STATUS, fields | waiting, mask, "waiting at a + 1"));
        plan.push_back(read_at(s, ETN_STATUS, fields | waiting, mask, "waiting at s"));
        plan.push_back(read_at(s + 2, ETN_STATUS, fields | ETN_STATUS_BUSY, mask, "reading at s + 2"));
        uint32_t trailer = trailer_addr(spec);
        b.model_.load_image(b.pending_bytes_, etn::LoadRegs{spec.base, static_cast<uint32_t>(spec.image.size()),
                                                            spec.line, spec.stride});
        run_plan(plan, what, [&] {
          if (b.cycle_ == t + 4) {
            check_trailer(t, what);
            b.mem_.clear_stats();
            b.mem_.watch(trailer);
          }
        });
        b.finish_load();
        check_first_read(s, what);
        committed(old, image, b.mem_.watch_cycle(), true);
        std::printf("note: %s: trailer in cycle %llu, activation in %llu, LOAD in %llu, start s = %llu (a - 9 + "
                    "T_SCORE), first loader AR in cycle %llu\n",
                    what.c_str(), static_cast<unsigned long long>(t), static_cast<unsigned long long>(a),
                    static_cast<unsigned long long>(w), static_cast<unsigned long long>(s),
                    static_cast<unsigned long long>(b.mem_.loader_request_starts().empty()
                                                        ? 0
                                                        : b.mem_.loader_request_starts().front()));
        run_to(crossing_at(a) + 10);
        expect_word_bank(crossing_at(a) - 1, old, what + ", last crossing of the bank it reloads");
      }
      set_run(true);

      // reset in the boundary cycle, then SWAP and reads in the first cycle after
      {
        clear_swap_irq();
        uint32_t orbit = orbit_ahead();
        uint64_t due = request_swap(orbit, orbit);
        idle_port();
        while (b.cycle_ < due) step();
        std::array<ReadHandle, 3> reads;
        WriteHandle swap;
        uint64_t released = 0;
        reset_now(6, [&] {
          released = b.cycle_;
          for (size_t i = 0; i < reads.size(); ++i) {
            reads[i] = b.axil_.read(i == 2 ? ETN_IRQ_STATUS : ETN_STATUS, 0);
            reads[i]->r_hold = 0;
          }
          swap = b.axil_.write(ETN_CTRL, ETN_CTRL_SWAP, 0xF, 0, 0);
          swap->b_hold = 0;
        });
        b.wait_until([&] { return reads[2]->done && swap->done; }, kAccessLimit, "accesses after reset");
        const uint32_t wants[3] = {0, ETN_SWAP_UNLOCKED << 16, ETN_IRQ_SWAP_ERR};
        for (size_t i = 0; i < reads.size(); ++i) {
          if (reads[i]->ar_cycle != released + 2 * i)
            b.fail("reset in the boundary cycle: read " + std::to_string(i) + " in cycle " +
                   std::to_string(reads[i]->ar_cycle) + ", planned " + std::to_string(released + 2 * i));
          if (reads[i]->rdata != wants[i])
            b.fail("reset in the boundary cycle: read " + std::to_string(i) + " gives " + hex(reads[i]->rdata) +
                   ", expected " + hex(wants[i]));
        }
        if (swap->accept_cycle != released + static_cast<uint64_t>(lag))
          b.fail("reset in the boundary cycle: SWAP accepted in cycle " + std::to_string(swap->accept_cycle) +
                 ", presented in the first cycle " + std::to_string(released));
        swap_cause = ETN_SWAP_UNLOCKED;
      }

      // LOAD in the first cycle after a reset starts at once, with the reset
      // parameters, which give cause PARAM
      {
        b.write(ETN_ORBIT_LEN, kBankOrbit);
        set_run(true);
        start_stream();
        run_to(20);
        std::array<ReadHandle, 3> reads;
        WriteHandle load;
        uint64_t released = 0;
        b.pending_ = LoadSpec{};
        b.pending_.label = "LOAD in the first cycle after reset";
        b.expected_cause_ = ETN_CAUSE_PARAM;
        b.expect_commit_ = false;
        b.mem_.clear_stats();
        b.mem_.watch(0xFFFFFFFFu);
        reset_now(6, [&] {
          released = b.cycle_;
          for (size_t i = 0; i < reads.size(); ++i) {
            reads[i] = b.axil_.read(ETN_STATUS, 0);
            reads[i]->r_hold = 0;
          }
          load = b.axil_.write(ETN_CTRL, ETN_CTRL_LOAD, 0xF, 0, 0);
          load->b_hold = 0;
        });
        b.wait_until([&] { return reads[2]->done && load->done; }, kAccessLimit, "accesses after reset");
        uint64_t w = load->write_cycle;
        for (size_t i = 0; i < reads.size(); ++i) {
          uint64_t r = reads[i]->ar_cycle;
          uint32_t want = r <= w ? 0 : r <= w + 2 ? ETN_STATUS_BUSY | ETN_STATUS_DRAIN : ETN_CAUSE_PARAM << 4;
          if (reads[i]->rdata != want)
            b.fail("LOAD after reset: STATUS in cycle " + std::to_string(r) + " (LOAD in " + std::to_string(w) + ") " +
                   hex(reads[i]->rdata) + ", expected " + hex(want));
        }
        if (load->accept_cycle != released + static_cast<uint64_t>(lag))
          b.fail("LOAD after reset: accepted in cycle " + std::to_string(load->accept_cycle) +
                 ", presented in the first cycle " + std::to_string(released));
        b.finish_load();
      }

      begin_with_model();
      end_run("meetings");
    }

    // ===========================================================================
    // Swap during playback
    // ===========================================================================
    void test_play_swap() {
      begin_with_model();
      run_to(12);
      load_shadow(b.second_load("second model in the shadow"));
      Bench::PlaySetup setup = b.play_contig_setup(kPlayBase, 40, 3);
      b.play_store(setup);
      b.play_enable(setup);
      uint64_t start = b.cycle_;
      while (!b.play_->source()) {
        if (b.cycle_ - start > 40000) {
          b.fail("play_swap: playback never became the source");
          throw RunAbort("watchdog");
        }
        step();
      }
      std::vector<int64_t> swaps;
      for (int i = 0; i < 3; ++i) {
        uint32_t orbit = orbit_ahead();
        uint64_t due = request_swap(orbit, orbit);
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        timed_swap(due, i, n, "swap during playback " + std::to_string(i));
        run_to(n + 12);
        expect_word_bank(n - 1, 1 - active, "playback swap, last crossing before it");
        expect_word_bank(n, active, "playback swap, first crossing");
        swaps.push_back(n);
        clear_swap_irq();
      }
      run_to(b.crossing() + 20);
      b.play_disable();
      start = b.cycle_;
      while (b.play_->busy()) {
        if (b.cycle_ - start > 40000) {
          b.fail("play_swap: playback reads never drained");
          throw RunAbort("watchdog");
        }
        step();
      }
      const auto& observed = b.checker_.observed();
      for (int64_t n : swaps)
        for (int64_t m = n - 2; m <= n + 2; ++m) {
          bool play = static_cast<size_t>(m) < observed.size() && observed[static_cast<size_t>(m)].first &&
                      Checker::field(observed[static_cast<size_t>(m)].second, kPlayBit, 1);
          if (!play || !played.count(m))
            b.fail("play_swap: crossing " + std::to_string(m) + " at a swap did not come from playback or has no features");
        }
      end_run("play_swap");
    }

    // ===========================================================================
    // Swap with a crossing in every stage
    // ===========================================================================
    // Every crossing is a valid event, so at each boundary the nine crossings
    // before it are in flight between the event buffer and the release, and
    // the first crossings after it read the new bank while older ones still
    // read theirs. Each offset from the boundary needs a word, at some swap,
    // that scores otherwise on the other bank. Otherwise a wrong bank at that
    // stage would pass unseen.
    void test_swap_stages() {
      const int swaps = 6;
      const int64_t before = kReleaseCrossings - 1;
      const int64_t after = (t_score + kPhases - 1) / kPhases;
      begin_with_model();
      run_to(12);
      load_shadow(b.second_load("second model in the shadow"));
      std::vector<int64_t> boundaries;
      for (int i = 0; i < swaps; ++i) {
        uint32_t orbit = orbit_ahead();
        uint64_t due = request_swap(orbit, orbit);
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        timed_swap(due, i, n, "swap " + std::to_string(i));
        run_to(n + after + kReleaseCrossings);
        boundaries.push_back(n);
        clear_swap_irq();
      }
      end_run("swap_stages");

      const auto& observed = b.checker_.observed();
      std::vector<uint64_t> shown(static_cast<size_t>(before + after), 0);
      for (int64_t n : boundaries) {
        for (int64_t k = -before; k < after; ++k) {
          int64_t m = n + k;
          std::string where = "swap_stages: crossing " + std::to_string(m) + ", offset " + std::to_string(k) +
                              " from the boundary";
          if (m < 0 || static_cast<size_t>(m) >= observed.size() || !observed[static_cast<size_t>(m)].first) {
            b.fail(where + ": no word");
            continue;
          }
          const auto& word = observed[static_cast<size_t>(m)].second;
          View expected = view(m);
          size_t bank = static_cast<size_t>(expected.bank);
          if (Checker::field(word, kStatusLsb, 3) != etn::kStatusValid || !Checker::field(word, kModelBit, 1) ||
              Checker::field(word, kBankBit, 1) != bank) {
            b.fail(where + ": not a valid word with MODEL set on bank " + std::to_string(bank) +
                   ", the case was not exercised");
            continue;
          }
          int own = expected.image[bank];
          int other = expected.image[1 - bank];
          if (own < 0 || other < 0 || own == other || !expected.valid[1 - bank]) {
            b.fail(where + ": the other bank holds no other model, the case was not exercised");
            continue;
          }
          const auto& features = b.events_.lines()[b.stream_.line_of(m)].features;
          std::array<int32_t, 4> mine = scorers[static_cast<size_t>(own)]->scores(features);
          std::array<int32_t, 4> theirs = scorers[static_cast<size_t>(other)]->scores(features);
          if (mine != theirs) ++shown[static_cast<size_t>(k + before)];
        }
      }

      std::string counts;
      bool missing = false;
      for (int64_t k = -before; k < after; ++k) {
        uint64_t count = shown[static_cast<size_t>(k + before)];
        counts += std::string(k == -before ? "" : ", ") + std::to_string(k) + ": " + std::to_string(count);
        missing = missing || count == 0;
      }
      std::printf("note: swap_stages: %zu swaps, words that score otherwise on the other bank by offset from the "
                  "first crossing of the new orbit: %s\n",
                  boundaries.size(), counts.c_str());
      if (missing)
        b.fail("swap_stages: an offset from the boundary has no word that scores otherwise on the other bank, so a "
               "wrong bank there would not be seen");
    }

    // ===========================================================================
    // Refusals at their cycle, second set
    // ===========================================================================
    // Reads around a command written in cycle w, one pattern per pass: the
    // old value in w and SWAP_ERR in w + 2, the new value in w + 1 and SWAP_ERR
    // in w + 3, or SWAP_ERR still clear in w + 1 and the new value in w + 3.
    void pass_reads(std::vector<Access>& plan, uint64_t w, int pass, uint32_t before, uint32_t after,
                    uint32_t status_mask, uint32_t irq_mask, const std::string& what) {
      if (pass == 0) {
        plan.push_back(read_at(w, ETN_STATUS, before, status_mask, what + ", STATUS in the write cycle"));
        plan.push_back(read_at(w + 2, ETN_IRQ_STATUS, ETN_IRQ_SWAP_ERR, irq_mask, what + ", SWAP_ERR at w + 2"));
      } else if (pass == 1) {
        plan.push_back(read_at(w + 1, ETN_STATUS, after, status_mask, what + ", STATUS at w + 1"));
        plan.push_back(read_at(w + 3, ETN_IRQ_STATUS, ETN_IRQ_SWAP_ERR, irq_mask, what + ", SWAP_ERR at w + 3"));
      } else {
        plan.push_back(read_at(w + 1, ETN_IRQ_STATUS, 0, irq_mask, what + ", SWAP_ERR still clear at w + 1"));
        plan.push_back(read_at(w + 3, ETN_STATUS, after, status_mask, what + ", STATUS at w + 3"));
      }
    }

    // A refusal read in its write cycle needs another cause in SWAP_CAUSE
    // first. A far swap made pending and cancelled leaves ABORT, and a SWAP
    // with no valid shadow leaves NO_SHADOW.
    void change_cause(uint32_t avoid, const std::string& what) {
      if (swap_cause != avoid) return;
      b.write(ETN_SWAP_ORBIT, orbit_now() + kFarAhead);
      b.write(ETN_CTRL, ctrl(ETN_CTRL_SWAP));
      if (valid[static_cast<size_t>(1 - active)]) {
        b.write(ETN_CTRL, ctrl(ETN_CTRL_ABORT));
        swap_cause = ETN_SWAP_ABORT;
      } else {
        swap_cause = ETN_SWAP_NO_SHADOW;
      }
      expect_status(bank_bits(), kBankFields, what + ", SWAP_CAUSE changed first");
      clear_swap_irq();
    }

    void test_refusal_cycles() {
      begin_with_model();
      run_to(12);
      measure_lag();

      // SWAP while a commit waits for its activation, at t + 3 and in cycle a
      set_run(false);
      for (int item = 0; item < 6; ++item) {
        bool in_a = item >= 3;
        int pass = item % 3;
        std::string what = std::string("SWAP ") + (in_a ? "in the activation cycle" : "at t + 3") + ", pass " +
                           std::to_string(pass);
        change_cause(ETN_SWAP_ACTIVATING, what);
        uint32_t base = item % 2 ? kThirdBase : kFourthBase;
        LoadSpec spec = b.spec_of(extra_image(40 + static_cast<uint64_t>(item)), base, what);
        int image = image_id(spec.image);
        int old = active;
        int target = 1 - active;
        b.begin_load(spec);
        loaded(target, b.load_cycle_);
        hold_trailer(spec);
        clear_swap_irq();
        uint64_t t = trailer_for_phase(cycle_after(kHoldAhead + 4), 1);
        uint64_t a = activation_cycle(t);
        if (a < t + 7) throw std::logic_error(what + ": activation too close to the commit for the reads");
        uint64_t w = in_a ? a : t + 3;
        b.mem_.release_beat(t);
        valid[static_cast<size_t>(target)] = true;
        uint32_t before = bank_bits();
        swap_cause = ETN_SWAP_ACTIVATING;
        uint32_t waiting = bank_bits();
        committed(target, image, t, true);
        uint32_t after = in_a ? bank_bits() : waiting;
        std::vector<Access> plan;
        plan.push_back(write_at(w, ETN_CTRL, ctrl(ETN_CTRL_SWAP), what));
        pass_reads(plan, w, pass, before, after, kBankFields, kIrqSwap, what);
        run_plan(plan, what);
        check_trailer(t, what);
        b.finish_load();
        std::printf("note: %s: trailer in cycle %llu, activation in cycle %llu, SWAP in cycle %llu\n", what.c_str(),
                    static_cast<unsigned long long>(t), static_cast<unsigned long long>(a),
                    static_cast<unsigned long long>(w));
        expect_word_bank(crossing_at(a) - 1, old, what + ", crossing before the activation");
        expect_word_bank(crossing_at(a), target, what + ", crossing of the activation");
      }
      set_run(true);

      // SWAP while a load waits for the bank that the old orbit still reads
      for (int pass = 0; pass < 3; ++pass) {
        std::string what = "SWAP while a load waits for its bank, pass " + std::to_string(pass);
        uint32_t orbit = orbit_ahead(30);
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        uint64_t due = request_swap(orbit, orbit);
        uint32_t base = pass % 2 ? kThirdBase : kFourthBase;
        LoadSpec spec = b.spec_of(extra_image(50 + static_cast<uint64_t>(pass)), base, what);
        stage_load(spec);
        int image = image_id(spec.image);
        clear_swap_irq();
        swapped(n);
        int target = 1 - active;
        uint64_t w = due + 1;
        uint64_t d = due - kPhases + static_cast<uint64_t>(t_score);
        uint64_t s = std::max(w, d + 1);
        uint64_t ws = w + write_gap();
        if (ws + 3 >= s) throw std::logic_error(what + ": the wait is too short for the reads");
        loaded(target, w);
        uint32_t waiting = bank_bits() | ETN_STATUS_BUSY | ETN_STATUS_LOAD_WAIT;
        uint32_t refused = (waiting & ~kSwapField) | (ETN_SWAP_LOAD_BUSY << 16);
        std::vector<Access> plan;
        plan.push_back(write_at(w, ETN_CTRL, ctrl(ETN_CTRL_LOAD), what + ", LOAD one cycle after the swap"));
        plan.push_back(write_at(ws, ETN_CTRL, ctrl(ETN_CTRL_SWAP), what));
        pass_reads(plan, ws, pass, waiting, refused, kBankFields | kLoadFields, ETN_IRQ_SWAP_ERR, what);
        run_plan(plan, what);
        swap_cause = ETN_SWAP_LOAD_BUSY;
        b.finish_load();
        check_first_read(s, what);
        committed(target, image, b.mem_.watch_cycle(), false);
        expect_word_bank(n - 1, 1 - active, what + ", last crossing of the old orbit");
        expect_word_bank(n, active, what + ", first crossing of the new orbit");
        clear_swap_irq();
      }

      // LOAD with invalid parameters while a swap is pending is refused with
      // cause SWAP, not PARAM. The shadow stays valid, so the swap is made at
      // its boundary and not cancelled with cause TARGET. The first refusal
      // leaves MODEL_OK clear and CAUSE SWAP for the second.
      for (int variant = 0; variant < 2; ++variant) {
        std::string what = std::string("LOAD with ") + (variant ? "MODEL_STRIDE below MODEL_LINE" : "MODEL_LEN 0") +
                           " while a swap is pending";
        uint32_t orbit = orbit_ahead(30);
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        uint64_t due = request_swap(orbit, orbit);
        if (variant) {
          b.write(ETN_MODEL_LEN, static_cast<uint32_t>(b.image_.size()));
          b.write(ETN_MODEL_STRIDE, 16);
        } else {
          b.write(ETN_MODEL_LEN, 0);
        }
        b.write(ETN_IRQ_STATUS, kIrqLoad);
        b.pending_ = LoadSpec{};
        b.pending_.label = what;
        b.expected_cause_ = ETN_CAUSE_SWAP;
        b.expect_commit_ = false;
        b.mem_.clear_stats();
        b.mem_.watch(0xFFFFFFFFu);
        uint64_t w = cycle_after(kPlanLead);
        uint32_t bank = bank_bits();
        uint32_t mask = kBankFields | kLoadFields | kCauseField;
        std::vector<Access> plan;
        plan.push_back(write_at(w, ETN_CTRL, ctrl(ETN_CTRL_LOAD), what));
        uint32_t prior = variant ? ETN_CAUSE_SWAP << 4 : ETN_STATUS_MODEL_OK | (ETN_CAUSE_OK << 4);
        plan.push_back(read_at(w - 1, ETN_STATUS, bank | prior, mask, "before the LOAD"));
        plan.push_back(read_at(w + 1, ETN_STATUS, bank | ETN_STATUS_BUSY | ETN_STATUS_DRAIN, kBankFields | kLoadFields,
                               "MODEL_OK clear, BUSY and DRAIN at w + 1"));
        plan.push_back(read_at(w + 3, ETN_STATUS, bank | (ETN_CAUSE_SWAP << 4), mask, "cause SWAP at w + 3"));
        plan.push_back(read_at(w + 5, ETN_IRQ_STATUS, ETN_IRQ_LOAD_ERR, kIrqLoad, "LOAD_ERR"));
        run_plan(plan, what);
        b.finish_load();
        timed_swap(due, variant + 1, n, what + ", swap at its boundary");
        expect_word_bank(n - 1, 1 - active, what + ", last crossing of the old orbit");
        expect_word_bank(n, active, what + ", first crossing of the new orbit");
        clear_swap_irq();
      }

      // SWAP_ORBIT exactly 2^31 orbits behind the next boundary is not due
      // there or later, so the swap stays pending until an ABORT
      {
        if (b.crossing() % kBankOrbit > static_cast<int64_t>(kBankOrbit) - 2 * kSwapMargin)
          run_to((b.crossing() / kBankOrbit + 1) * kBankOrbit + 1);
        uint32_t next = orbit_now() + 1;
        b.write(ETN_SWAP_ORBIT, next - kHalfRange);
        b.write(ETN_CTRL, ctrl(ETN_CTRL_SWAP));
        pending = true;
        swap_cause = ETN_SWAP_NONE;
        uint64_t due = boundary(next);
        std::vector<Access> plan;
        plan.push_back(read_at(due + 1, ETN_STATUS, bank_bits(), kBankFields, "pending after the boundary"));
        plan.push_back(read_at(due + 3, ETN_IRQ_STATUS, 0, kIrqSwap, "no swap interrupt"));
        run_plan(plan, "SWAP_ORBIT 2^31 orbits behind");
        run_to(static_cast<int64_t>(next + 1) * kBankOrbit + 2);
        expect_status(bank_bits(), kBankFields, "SWAP_ORBIT 2^31 orbits behind, pending after a second boundary");
        refuse(ETN_CTRL_ABORT, ETN_SWAP_ABORT, 1, "ABORT of the swap 2^31 orbits behind");
      }

      // SWAP_ORBIT two orbits past the next boundary passes two boundaries
      {
        uint32_t orbit = orbit_ahead() + 2;
        int64_t n = static_cast<int64_t>(orbit) * kBankOrbit;
        uint64_t due = request_swap(orbit, orbit);
        for (uint32_t early = orbit - 2; early < orbit; ++early) {
          std::vector<Access> plan;
          plan.push_back(read_at(boundary(early) + 1, ETN_STATUS, bank_bits(), kBankFields,
                                 "pending after the boundary of orbit " + std::to_string(early)));
          run_plan(plan, "SWAP_ORBIT two orbits past the next");
        }
        timed_swap(due, 1, n, "SWAP_ORBIT two orbits past the next");
        expect_word_bank(n - 1, 1 - active, "swap two orbits on, last crossing of the old orbit");
        expect_word_bank(n, active, "swap two orbits on, first crossing of the new orbit");
        clear_swap_irq();
      }
      end_run("refusal_cycles");
    }

    // ===========================================================================
    // Reset in a boundary cycle, then loads at once
    // ===========================================================================
    // The reset cuts the boundary of a due swap while crossings on bank 1 are
    // in flight. A LOAD in the first cycle after it ends with PARAM on the
    // reset parameters. A good LOAD written as soon as the port allows then
    // targets bank 1, which the last crossing before the reset took less than
    // T_SCORE cycles earlier. It must start at once, because no crossing has
    // taken bank 1 since the reset.
    void test_reset_boundary() {
      begin_with_model();
      run_to(12);
      load_shadow(b.second_load("second model in the shadow"));
      measure_lag();
      clear_swap_irq();
      if (active != 1) throw std::logic_error("reset_boundary: bank 1 is not active before the reset");
      uint32_t orbit = orbit_ahead();
      uint64_t due = request_swap(orbit, orbit);
      uint64_t last_score = due - kPhases + static_cast<uint64_t>(t_score);
      idle_port();
      while (b.cycle_ < due) step();

      std::array<ReadHandle, 3> reads;
      WriteHandle first;
      uint64_t released = 0;
      b.pending_ = LoadSpec{};
      b.pending_.label = "LOAD in the first cycle after a reset in the boundary cycle";
      b.expected_cause_ = ETN_CAUSE_PARAM;
      b.expect_commit_ = false;
      b.mem_.clear_stats();
      b.mem_.watch(0xFFFFFFFFu);
      reset_now(6, [&] {
        released = b.cycle_;
        for (ReadHandle& read : reads) {
          read = b.axil_.read(ETN_STATUS, 0);
          read->r_hold = 0;
        }
        first = b.axil_.write(ETN_CTRL, ETN_CTRL_LOAD, 0xF, 0, 0);
        first->b_hold = 0;
      });
      b.wait_until(
          [&] { return reads[2]->done && first->done && b.cycle_ > first->write_cycle + 3 && !b.load_running_; },
          kAccessLimit, "accesses after reset");
      uint64_t w0 = first->write_cycle;
      if (first->accept_cycle != released + static_cast<uint64_t>(lag))
        b.fail("reset_boundary: LOAD accepted in cycle " + std::to_string(first->accept_cycle) +
               ", presented in the first cycle " + std::to_string(released));
      for (const ReadHandle& read : reads) {
        uint64_t r = read->ar_cycle;
        uint32_t want = r <= w0 ? 0 : r <= w0 + 2 ? ETN_STATUS_BUSY | ETN_STATUS_DRAIN : ETN_CAUSE_PARAM << 4;
        if (read->rdata != want)
          b.fail("reset_boundary: STATUS in cycle " + std::to_string(r) + " (LOAD in " + std::to_string(w0) + ") " +
                 hex(read->rdata) + ", expected " + hex(want));
      }
      if (b.mem_.loader_requests()) b.fail("reset_boundary: reads issued for the LOAD in the first cycle");
      std::printf("note: reset_boundary: reset in cycles %llu to %llu, LOAD presented in cycle %llu and written in "
                  "cycle %llu\n",
                  static_cast<unsigned long long>(due), static_cast<unsigned long long>(released - 1),
                  static_cast<unsigned long long>(released), static_cast<unsigned long long>(w0));

      // MODEL_BASE, MODEL_LEN and LOAD at the pace of the port
      LoadSpec spec = b.good_load();
      spec.label = "LOAD soon after the reset";
      int image = image_id(spec.image);
      b.prepare_load(spec);
      const std::pair<uint32_t, uint32_t> settings[] = {{ETN_MODEL_BASE, spec.base},
                                                        {ETN_MODEL_LEN, static_cast<uint32_t>(spec.image.size())}};
      for (const auto& setting : settings) {
        WriteHandle handle = b.axil_.write(setting.first, setting.second, 0xF, 0, 0);
        handle->b_hold = 0;
        b.wait_until([&] { return handle->done; }, kAccessLimit, "register write after reset");
      }
      uint64_t w = b.cycle_ + static_cast<uint64_t>(lag) + kWriteDelay;
      const uint64_t at[2] = {w + 1, w + 3};
      std::array<ReadHandle, 2> polls;
      WriteHandle load = b.axil_.write(ETN_CTRL, ETN_CTRL_LOAD, 0xF, 0, 0);
      load->b_hold = 0;
      b.wait_until(
          [&] {
            for (size_t i = 0; i < polls.size(); ++i)
              if (!polls[i] && b.cycle_ == at[i]) {
                polls[i] = b.axil_.read(ETN_STATUS, 0);
                polls[i]->r_hold = 0;
              }
            return load->done && polls[1] && polls[1]->done;
          },
          kAccessLimit, "LOAD after the reset");
      b.write(ETN_IRQ_STATUS, ETN_IRQ_LOAD_ERR);
      if (load->write_cycle != w)
        b.fail("reset_boundary: LOAD written in cycle " + std::to_string(load->write_cycle) + ", planned " +
               std::to_string(w) + ", the case was not exercised");
      if (w > last_score)
        b.fail("reset_boundary: LOAD in cycle " + std::to_string(w) + ", after T_SCORE of the last crossing before the "
               "reset in cycle " + std::to_string(last_score) + ", the case was not exercised");
      for (size_t i = 0; i < polls.size(); ++i) {
        uint32_t mask = kBankFields | kLoadFields;
        if (polls[i]->ar_cycle != at[i])
          b.fail("reset_boundary: STATUS read in cycle " + std::to_string(polls[i]->ar_cycle) + ", planned " +
                 std::to_string(at[i]) + ", the case was not exercised");
        else if ((polls[i]->rdata & mask) != ETN_STATUS_BUSY)
          b.fail("reset_boundary: STATUS in cycle " + std::to_string(at[i]) + " (LOAD in " + std::to_string(w) +
                 ") " + hex(polls[i]->rdata) + ", expected BUSY alone under mask " + hex(mask) +
                 ", no LOAD_WAIT because no crossing took bank 1 since the reset");
      }
      loaded(1, w);
      b.finish_load();
      check_first_read(w, spec.label);
      committed(1, image, b.mem_.watch_cycle(), true);
      std::printf("note: reset_boundary: reset in boundary cycle %llu, LOAD in cycle %llu, T_SCORE of the last "
                  "crossing on bank 1 before the reset in cycle %llu, first loader AR in cycle %llu\n",
                  static_cast<unsigned long long>(due), static_cast<unsigned long long>(w),
                  static_cast<unsigned long long>(last_score),
                  static_cast<unsigned long long>(b.mem_.loader_request_starts().empty()
                                                      ? 0
                                                      : b.mem_.loader_request_starts().front()));

      // the new model triggers after the lock
      b.write(ETN_ORBIT_LEN, kBankOrbit);
      set_run(true);
      start_stream();
      end_run("reset_boundary");
    }

    // ===========================================================================
    // SLOTS field of the image header
    // ===========================================================================
    // The 10-cycle mode takes SLOTS 10 and 0, and a load of any other value
    // ends with cause HEADER on word 0. Every image here has the length of
    // the build and a CRC computed after the edit, so only SLOTS can fail it.
    // The refused values are loaded first with RUN clear and no bank valid,
    // and then into the valid shadow of a running model.
    LoadSpec slots_spec(const std::vector<uint8_t>& image, uint32_t slots, uint32_t base, const std::string& label) {
      LoadSpec spec = b.spec_of(image, base, label);
      set_bits(spec.image.data(), 112, 8, slots);
      refresh_crc(spec.image);
      return spec;
    }

    void refused_slots(const std::vector<uint8_t>& image, uint32_t slots, const std::string& where) {
      std::string label = "SLOTS " + std::to_string(slots) + " " + where;
      LoadSpec spec = slots_spec(image, slots, kFourthBase, label);
      int target = 1 - active;
      b.load(spec);
      if (b.expected_cause_ != static_cast<int>(ETN_CAUSE_HEADER))
        b.fail(label + ": the reference model gives cause " + std::to_string(b.expected_cause_) + ", expected HEADER");
      loaded(target, b.load_cycle_);

      // cause HEADER, LOAD_ERR alone, MODEL_OK and the target's valid bit clear
      uint32_t mask = kBankFields | kLoadFields | kCauseField;
      expect_status(bank_bits() | (ETN_CAUSE_HEADER << 4), mask, label);
      expect_irq(ETN_IRQ_LOAD_ERR, kIrqLoad, label);
      std::printf("note: load_slots: %s: bank %d left invalid, %llu beats read, the first in cycle %llu\n",
                  label.c_str(), target, static_cast<unsigned long long>(b.mem_.loader_beats()),
                  static_cast<unsigned long long>(b.mem_.first_beat_cycle()));
    }

    int accepted_slots(const std::vector<uint8_t>& image, uint32_t slots, uint32_t base, const std::string& where) {
      std::string label = "SLOTS " + std::to_string(slots) + " " + where;
      LoadSpec spec = slots_spec(image, slots, base, label);
      int loaded_image = load_shadow(spec);
      b.wait_until([&] { return !b.model_.activating(); }, kSwapLimit, label + ": activation");
      if (b.expected_cause_ != static_cast<int>(ETN_CAUSE_OK))
        b.fail(label + ": the reference model gives cause " + std::to_string(b.expected_cause_) + ", expected OK");
      expect_status(bank_bits() | ETN_STATUS_MODEL_OK | (ETN_CAUSE_OK << 4), kBankFields | kLoadFields | kCauseField,
                    label);
      expect_irq(ETN_IRQ_LOAD_DONE, kIrqLoad, label);
      return loaded_image;
    }

    void test_load_slots() {
      const uint32_t refused_first[] = {9, 1, 11, 20, 255};
      const uint32_t refused_shadow[] = {9, 20, 255};
      measure_lag();
      b.write(ETN_ORBIT_LEN, kBankOrbit);
      start_stream();
      run_to(5);

      // no bank valid and RUN clear
      for (uint32_t slots : refused_first) refused_slots(b.image_, slots, "with no bank valid");
      run_to(b.crossing() + 10);
      accepted_slots(b.image_, 10, kImageBase, "with no bank valid");
      set_run(true);
      run_to(b.crossing() + 20);

      // the shadow of a running model, valid before each refused load
      accepted_slots(b.second_image_, 0, kSecondBase, "into the shadow");
      for (uint32_t slots : refused_shadow) {
        refused_slots(b.second_image_, slots, "into the valid shadow");
        run_to(b.crossing() + 5);
        refuse(ETN_CTRL_SWAP, ETN_SWAP_NO_SHADOW, 1, "SWAP after SLOTS " + std::to_string(slots));
        accepted_slots(b.second_image_, slots == 20 ? 10 : 0, kThirdBase, "into the shadow again");
      }

      // the last shadow model is swapped in and triggers
      uint32_t orbit = orbit_ahead();
      uint64_t due = request_swap(orbit, orbit);
      timed_swap(due, 1, static_cast<int64_t>(orbit) * kBankOrbit, "swap after the SLOTS loads");
      end_run("load_slots");
    }

    // ===========================================================================
    // One-cycle resets
    // ===========================================================================
    // A reset is the cycles in which rst_n is sampled low, so one cycle is a
    // whole reset. It is placed in mid-traffic at a random phase, with both
    // banks valid, with the first load after a reset reading and no bank valid,
    // and with a shadow load reading beside a valid active bank. STATUS is read
    // twice and ORBIT_LEN written from the first cycle with rst_n high, and
    // STATUS must read its reset value 0 in both reads.
    void one_cycle_reset(const std::string& label, bool reading, int valid_banks) {
      idle_port();
      b.idle(b.pick(kPhases));
      bool busy = b.model_.load_running();
      std::array<bool, 2> valid_before = {b.model_.bank_valid(0), b.model_.bank_valid(1)};
      int count = (valid_before[0] ? 1 : 0) + (valid_before[1] ? 1 : 0);
      if (busy != reading || count != valid_banks || !b.model_.locked() || !b.stream_.running())
        b.fail(label + ": before the reset the load is " + (busy ? "running" : "idle") + " with " +
               std::to_string(count) + " banks valid, the case was not exercised");
      std::array<ReadHandle, 2> reads;
      WriteHandle first;
      uint64_t low = b.cycle_;
      uint64_t released = 0;
      reset_now(1, [&] {
        released = b.cycle_;
        for (ReadHandle& read : reads) {
          read = b.axil_.read(ETN_STATUS, 0);
          read->r_hold = 0;
        }
        first = b.axil_.write(ETN_ORBIT_LEN, kBankOrbit, 0xF, 0, 0);
        first->b_hold = 0;
      });
      b.wait_until([&] { return reads[1]->done && first->done; }, kAccessLimit, "accesses after the reset");
      if (released != low + 1) throw std::logic_error(label + ": reset of " + std::to_string(released - low) + " cycles");
      if (reads[0]->ar_cycle != released)
        b.fail(label + ": STATUS read presented in the first cycle " + std::to_string(released) +
               " after the reset was accepted in cycle " + std::to_string(reads[0]->ar_cycle));
      if (first->accept_cycle != released + static_cast<uint64_t>(lag))
        b.fail(label + ": ORBIT_LEN write presented in the first cycle " + std::to_string(released) +
               " was accepted in cycle " + std::to_string(first->accept_cycle) + ", expected " +
               std::to_string(released + static_cast<uint64_t>(lag)));
      for (const ReadHandle& read : reads)
        if (read->rdata != 0)
          b.fail(label + ": STATUS in cycle " + std::to_string(read->ar_cycle) + " after the reset in cycle " +
                 std::to_string(low) + " reads " + hex(read->rdata) + ", expected its reset value 0");
      if (b.read(ETN_ORBIT_LEN) != kBankOrbit) b.fail(label + ": ORBIT_LEN written in the first cycle was lost");
      std::printf("note: reset_one_cycle: %s: rst_n low in cycle %llu only, load %s, valid banks before %d%d, STATUS "
                  "read in cycles %llu and %llu, ORBIT_LEN written in cycle %llu\n",
                  label.c_str(), static_cast<unsigned long long>(low), busy ? "reading" : "idle",
                  valid_before[0] ? 1 : 0, valid_before[1] ? 1 : 0,
                  static_cast<unsigned long long>(reads[0]->ar_cycle),
                  static_cast<unsigned long long>(reads[1]->ar_cycle),
                  static_cast<unsigned long long>(first->write_cycle));
    }

    // a load begun and left while its reads are outstanding
    void load_reading(const LoadSpec& spec) {
      int target = 1 - active;
      b.begin_load(spec);
      loaded(target, b.load_cycle_);
      uint64_t beats = spec.image.size() / 16 / 3;
      b.wait_until([&] { return b.mem_.loader_beats() >= beats && b.mem_.outstanding() > 0; }, kLoadLimit,
                   spec.label + ": reads outstanding");
      if (!b.model_.load_running()) throw std::logic_error(spec.label + ": the load is not running");
    }

    void test_reset_one_cycle() {
      measure_lag();

      // both banks valid, no load
      begin_with_model();
      run_to(12);
      load_shadow(b.second_load("second model in the shadow"));
      run_to(b.crossing() + 8);
      if (!valid[0] || !valid[1]) throw std::logic_error("reset_one_cycle: both banks must be valid");
      one_cycle_reset("both banks valid", false, 2);

      // the first load after the reset, reading, no bank valid
      set_run(true);
      start_stream();
      run_to(6);
      LoadSpec first = b.good_load();
      first.label = "first load, cut by a one-cycle reset";
      load_reading(first);
      one_cycle_reset("first load reading", true, 0);

      // a shadow load reading beside the active bank
      load_shadow(b.good_load());
      set_run(true);
      start_stream();
      run_to(12);
      load_reading(b.second_load("shadow load, cut by a one-cycle reset"));
      one_cycle_reset("shadow load reading", true, 1);

      // the block loads, swaps and triggers again
      load_shadow(b.good_load());
      set_run(true);
      start_stream();
      run_to(12);
      load_shadow(b.second_load("second model after the resets"));
      uint32_t orbit = orbit_ahead();
      uint64_t due = request_swap(orbit, orbit);
      timed_swap(due, 1, static_cast<int64_t>(orbit) * kBankOrbit, "swap after the resets");
      end_run("reset_one_cycle");
    }

    // ===========================================================================
    // Long random run
    // ===========================================================================
    // Loads, aborts, SWAP_ORBIT writes, swaps, RUN changes and resets are placed
    // at random cycles where they meet: a LOAD while the crossings of the bank
    // a swap left are still in flight, a SWAP or a LOAD before an activation,
    // an ABORT in the wait, the reads or the commit of a load and before or at
    // the boundary of a pending swap, a LOAD in the last cycles before a
    // boundary, RUN written around a commit, and resets in a load or with a
    // swap pending. After a reset the stream may lock before the first load,
    // so crossings take an invalid bank.
    //
    // The reference model gives every outcome. The bench compares every
    // STATUS and IRQ_STATUS read, the irq pin and every word with it, and the
    // words are scored again on the image their bank holds. Every kind of
    // action must occur, so the choices favour the kinds not yet seen, and the
    // run goes on past its length until all have occurred or three times that
    // length has passed.
    struct Commit {
      uint64_t cycle;  // t + 2
      int bank;
      int image;
    };
    struct Command {
      uint64_t at;
      uint32_t bits;
      bool toggle_run;
      std::string what;
    };
    struct RandomPlan {
      std::vector<Command> commands;  // CTRL writes
      std::vector<Access> others;     // reads and other writes
    };

    std::vector<std::vector<uint8_t>> pool;
    std::vector<Commit> commits;
    std::map<int64_t, int> contexts;  // crossings that took an invalid bank, with their kind
    std::array<uint64_t, kRandomKinds> done{};
    std::array<int64_t, kRandomKinds> first_done{};
    uint64_t random_begin = 0;
    int armed_image = -1;
    int running_image = -1;
    int last_active = 0;
    bool last_run = false;
    bool last_pending = false;
    uint64_t last_abort = UINT64_MAX;  // ABORT that ended a load
    uint64_t words_masked = 0;
    uint64_t words_unmodelled = 0;
    uint64_t segments = 0;
    size_t base_turn = 0;

    // ---------------------------------------------------------------------------
    // Choices
    // ---------------------------------------------------------------------------
    bool missing(int kind) const { return done[static_cast<size_t>(kind)] == 0; }

    uint64_t weight(uint64_t base, std::initializer_list<int> kinds) const {
      for (int kind : kinds)
        if (missing(kind)) return base * 8 + 8;
      return base;
    }

    size_t choose(const std::vector<uint64_t>& weights) {
      uint64_t sum = 0;
      for (uint64_t item : weights) sum += item;
      uint64_t roll = b.pick(sum);
      for (size_t i = 0; i < weights.size(); ++i) {
        if (roll < weights[i]) return i;
        roll -= weights[i];
      }
      return 0;
    }

    void note(int kind) {
      size_t index = static_cast<size_t>(kind);
      if (done[index]++ == 0) first_done[index] = static_cast<int64_t>((b.cycle_ - random_begin) / kPhases);
    }

    bool run_now() const { return (b.rw_[ETN_CTRL] & ETN_CTRL_RUN) != 0; }
    uint64_t gap() const { return write_gap(); }

    // ABORT alone or with SWAP or LOAD, which it overrides
    uint32_t abort_bits() {
      uint64_t roll = b.pick(5);
      return ETN_CTRL_ABORT | (roll == 0 ? ETN_CTRL_SWAP : roll == 1 ? ETN_CTRL_LOAD : 0u);
    }

    // ---------------------------------------------------------------------------
    // Per cycle, after the model has stepped it
    // ---------------------------------------------------------------------------
    void observe() {
      uint64_t c = b.cycle_ - 1;
      const etn::RefModel& model = b.model_;
      const etn::Milestones& marks = model.milestones();

      const etn::Expected* released = b.checker_.released(c);
      if (released) {
        int64_t n = static_cast<int64_t>(released->seq);
        modelled[n] = {released->bank, released->model_defined};
        auto context = contexts.find(n);
        if (context != contexts.end() && !released->model_defined) note(context->second);
        contexts.erase(contexts.begin(), contexts.upper_bound(n));
      }
      if (!b.rst_n_) {
        last_active = 0;
        last_run = false;
        last_pending = false;
        return;
      }

      // crossings on an invalid bank
      if (model.locked() && model.phase() == 0 && !model.bank_valid(model.active_bank())) {
        if (marks.load_accept == UINT64_MAX)
          contexts[crossing_at(c)] = kMaskedBeforeLoad;
        else if (model.load_running())
          contexts[crossing_at(c)] = kMaskedInLoad;
      }

      // loads
      if (model.load_taken()) {
        running_image = armed_image;
        if (model.load_cause() == static_cast<int>(ETN_CAUSE_SWAP)) {
          note(kLoadsRefused);
        } else {
          if (marks.load_start > c && marks.boundary != UINT64_MAX && c < marks.boundary + t_score) note(kWaitAfterSwap);
          if (model.activating() || marks.activation == c) note(kLoadActivating);
        }
      }
      if (marks.commit == c) {
        commits.push_back({c, model.load_target(), running_image});
        note(kLoads);
      }
      if (model.abort_acted() && marks.cancel != c) {
        last_abort = c;
        if (c > marks.load_accept && c <= marks.load_start) note(kAbortInWait);
      }

      // swaps
      if (marks.cancel == c) note(kSwapAborts);
      if (marks.refusal == c) {
        switch (model.swap_cause()) {
          case ETN_SWAP_LOAD_BUSY: note(kSwapsInLoad); break;
          case ETN_SWAP_ACTIVATING: note(kSwapActivating); break;
          case ETN_SWAP_WITH_LOAD: note(kLoadWithSwap); break;
          default: note(kSwapsRefused); break;
        }
      }
      if (marks.boundary == c) {
        if (model.active_bank() != last_active) note(kSwapsTaken);
        for (const AxilWrite& write : b.acting_)
          if (write.addr == ETN_CTRL && (write_effect(write, 0).command & (ETN_CTRL_SWAP | ETN_CTRL_ABORT)))
            note(kBoundaryCommand);
      }
      for (const AxilWrite& write : b.acting_)
        if (write.addr == ETN_SWAP_ORBIT && last_pending) note(kOrbitInSwap);
      last_pending = model.swap_pending();

      bool running = run_now();
      if (running != last_run) note(kRunChanges);
      last_run = running;
      last_active = model.active_bank();
    }

    // ---------------------------------------------------------------------------
    // Plans of random accesses
    // ---------------------------------------------------------------------------
    bool fits(const RandomPlan& plan, uint64_t at) const {
      for (const Command& command : plan.commands)
        if (at + gap() > command.at && command.at + gap() > at) return false;
      for (const Access& access : plan.others)
        if (access.is_write && at + gap() > access.at && access.at + gap() > at) return false;
      return true;
    }

    void add_command(RandomPlan& plan, uint64_t at, uint32_t bits, const std::string& what) {
      plan.commands.push_back({at, bits, false, what});
    }

    void add_run_change(RandomPlan& plan, uint64_t from, uint64_t to) {
      for (int attempt = 0; attempt < 4; ++attempt) {
        uint64_t at = from + b.pick(to - from + 1);
        if (!fits(plan, at)) continue;
        plan.commands.push_back({at, 0, true, "RUN change"});
        return;
      }
    }

    void add_reads(RandomPlan& plan, uint64_t from, uint64_t to, int count) {
      for (int i = 0; i < count; ++i) {
        bool status = b.chance(70);
        plan.others.push_back(read_at(from + b.pick(to - from + 1), status ? ETN_STATUS : ETN_IRQ_STATUS, 0, 0,
                                      status ? "STATUS read" : "IRQ_STATUS read"));
      }
    }

    // SWAP_ORBIT written while a swap is pending, which must not move it
    void add_orbit_write(RandomPlan& plan, uint64_t from, uint64_t to) {
      uint32_t orbit = orbit_now();
      const uint32_t values[] = {orbit, orbit + 1, orbit + kFarAhead, 0};
      for (int attempt = 0; attempt < 4; ++attempt) {
        uint64_t at = from + b.pick(to - from + 1);
        if (!fits(plan, at)) continue;
        plan.others.push_back(write_at(at, ETN_SWAP_ORBIT, values[b.pick(4)], "SWAP_ORBIT with a swap pending"));
        return;
      }
    }

    uint64_t last_write(const RandomPlan& plan) const {
      uint64_t last = 0;
      for (const Command& command : plan.commands) last = std::max(last, command.at);
      for (const Access& access : plan.others)
        if (access.is_write) last = std::max(last, access.at);
      return last;
    }

    // CTRL data follows the RUN changes in time order. Reads closer than two
    // cycles to an earlier one are dropped, because the port takes one read
    // at a time.
    void execute(RandomPlan& plan, const std::string& label, const std::function<void()>& each_cycle = nullptr) {
      std::stable_sort(plan.commands.begin(), plan.commands.end(),
                       [](const Command& x, const Command& y) { return x.at < y.at; });
      std::stable_sort(plan.others.begin(), plan.others.end(),
                       [](const Access& x, const Access& y) { return x.at < y.at; });
      std::vector<Access> accesses;
      bool running = run_now();
      for (const Command& command : plan.commands) {
        if (command.toggle_run) running = !running;
        uint32_t data = (b.rw_[ETN_CTRL] & kCtrlRw & ~ETN_CTRL_RUN) | (running ? ETN_CTRL_RUN : 0u) | command.bits;
        accesses.push_back(write_at(command.at, ETN_CTRL, data, command.what));
      }
      uint64_t next_read = 0;
      for (const Access& access : plan.others) {
        if (!access.is_write && access.at < next_read) continue;
        if (!access.is_write) next_read = access.at + 2;
        accesses.push_back(access);
      }
      plan = RandomPlan{};
      run_plan(accesses, label, each_cycle);
    }

    // ---------------------------------------------------------------------------
    // Loads
    // ---------------------------------------------------------------------------
    // Image of the next LOAD in memory, in the model and in the load tracking,
    // at a base other than that of the last load. The trailer beat of a load
    // that is to run is held, so that its commit can be placed.
    LoadSpec arm(bool refused, const std::string& label) {
      const uint32_t bases[] = {kImageBase, kSecondBase, kThirdBase, kFourthBase};
      LoadSpec spec = b.spec_of(pool[b.pick(pool.size())], bases[base_turn++ % 4], label);
      if (refused) spec.forced_cause = ETN_CAUSE_SWAP;
      b.prepare_load(spec);
      armed_image = image_id(spec.image);
      if (!refused) b.mem_.hold_beat(trailer_addr(spec));
      return spec;
    }

    void write_load_regs(const LoadSpec& spec) {
      b.write(ETN_MODEL_BASE, spec.base);
      b.write(ETN_MODEL_LEN, static_cast<uint32_t>(spec.image.size()));
    }

    void end_load() {
      b.finish_load();
      b.mem_.clear_hold();
    }

    // a wait with STATUS and IRQ_STATUS read now and then, each compared with the model
    void wait_reading(const std::function<bool()>& finished, const std::string& what) {
      uint64_t start = b.cycle_;
      uint64_t next = b.cycle_ + b.pick(kPollSpread);
      while (!finished()) {
        if (b.cycle_ - start > b.load_limit_) {
          b.fail("watchdog: " + what + " not done in " + std::to_string(b.load_limit_) + " cycles");
          throw RunAbort("watchdog");
        }
        if (b.cycle_ >= next && b.axil_.idle()) {
          b.axil_.read(b.chance(70) ? ETN_STATUS : ETN_IRQ_STATUS);
          next = b.cycle_ + 8 + b.pick(kPollSpread);
        }
        step();
      }
      idle_port();
    }

    // A load of the shadow from a LOAD at a random cycle, with SWAP in its
    // write at times. RUN is cleared before it at times, so that its commit
    // activates the bank.
    void random_load() {
      if (run_now() && b.chance(missing(kSwapActivating) || missing(kLoadActivating) ? 60 : 25)) set_run(false);
      LoadSpec next = arm(false, "random load");
      write_load_regs(next);
      b.write(ETN_IRQ_STATUS, kIrqLoad);
      RandomPlan plan;
      uint64_t w = cycle_after(kPlanLead) + b.pick(kPhases);
      bool with_swap = b.chance(missing(kLoadWithSwap) ? 60 : 20);
      add_command(plan, w, ETN_CTRL_LOAD | (with_swap ? ETN_CTRL_SWAP : 0u), with_swap ? "LOAD with SWAP" : "LOAD");
      add_reads(plan, w - 1, w + 6, 3);
      if (b.chance(15)) add_run_change(plan, w + gap(), w + 40);
      execute(plan, next.label);
      load_body(next);
    }

    // From a LOAD taken: actions at random beats of the reads, then the
    // trailer released at a planned cycle t with an action around the commit
    void load_body(const LoadSpec& spec) {
      uint64_t words = spec.image.size() / 16;
      uint64_t beats = 0;
      for (uint64_t action = b.pick(3); action > 0; --action) {
        beats += 1 + b.pick((words - beats) / 2);
        if (beats + 2 >= words) break;
        wait_reading([&] { return b.mem_.loader_beats() >= beats || !b.load_running_; }, spec.label + ": loader beats");
        if (!b.load_running_) break;
        enum { kSwapIn, kRunIn, kLoadIn, kAbortIn, kResetIn };
        size_t choice = choose({weight(6, {kSwapsInLoad}), weight(4, {kRunChanges}), 2, weight(4, {kAbortedLoads}),
                                weight(1, {kResetInAction})});
        if (choice == kSwapIn) b.write(ETN_SWAP_ORBIT, orbit_now() + 1);
        if (choice == kResetIn) {
          random_reset();
          return;
        }
        RandomPlan plan;
        uint64_t w = cycle_after(kPlanLead) + b.pick(kPhases);
        switch (choice) {
          case kSwapIn: add_command(plan, w, ETN_CTRL_SWAP, "SWAP in a load"); break;
          case kRunIn: plan.commands.push_back({w, 0, true, "RUN change in a load"}); break;
          case kLoadIn: add_command(plan, w, ETN_CTRL_LOAD, "LOAD in a load"); break;
          default: add_command(plan, w, abort_bits(), "ABORT in the reads"); break;
        }
        add_reads(plan, w - 1, w + 6, 3);
        execute(plan, spec.label);
        if (choice == kAbortIn) {
          b.mem_.clear_hold();
          if (last_abort == w) note(kAbortedLoads);
          end_load();
          return;
        }
      }
      commit_phase(spec);
    }

    // Trailer beat at the pins in cycle t, commit at the end of t + 2 and
    // activation in cycle a when RUN or the active bank's valid bit allows it
    void commit_phase(const LoadSpec& spec) {
      wait_reading([&] { return b.mem_.beat_waiting() || !b.load_running_; }, spec.label + ": trailer beat held");
      if (!b.load_running_) {
        end_load();
        return;
      }
      bool activates = !run_now() || !b.model_.bank_valid(b.model_.active_bank());
      enum { kQuiet, kAbortAt, kRunAt, kSwapAt, kSwapBefore, kLoadBefore };
      size_t option = choose({2, weight(2, {kAbortAtCommit}), weight(2, {kRunAtCommit}), weight(1, {kSwapsInLoad}),
                              activates ? weight(2, {kSwapActivating}) : 0,
                              activates ? weight(2, {kLoadActivating}) : 0});
      LoadSpec next;
      if (option == kLoadBefore) {
        const uint32_t bases[] = {kImageBase, kSecondBase, kThirdBase, kFourthBase};
        next = b.spec_of(pool[b.pick(pool.size())], bases[base_turn++ % 4], "LOAD before an activation");
        write_load_regs(next);
      }

      uint64_t t = cycle_after(kHoldAhead) + b.pick(kPhases);
      uint64_t a = activation_cycle(t);
      b.mem_.release_beat(t);
      RandomPlan plan;
      add_reads(plan, t, a + 4, 4);
      uint64_t at = 0;
      bool abort_wait = false;
      switch (option) {
        case kAbortAt:
          at = t + b.pick(4);
          add_command(plan, at, abort_bits(), "ABORT at the commit");
          break;
        case kRunAt:
          at = t + 1 + b.pick(3);
          plan.commands.push_back({at, 0, true, "RUN at the commit"});
          break;
        case kSwapAt:
          at = t + 2;
          add_command(plan, at, ETN_CTRL_SWAP, "SWAP in the commit cycle");
          break;
        case kSwapBefore:
          at = t + 3 + b.pick(a - t - 2);
          add_command(plan, at, ETN_CTRL_SWAP, "SWAP before the activation");
          break;
        case kLoadBefore:
          at = t + 3 + b.pick(a - t - 2);
          add_command(plan, at, ETN_CTRL_LOAD, "LOAD before the activation");
          plan.others.push_back(write_at(at + gap(), ETN_IRQ_STATUS, kIrqLoad, "LOAD bits cleared"));
          add_reads(plan, at + 1, at + 8, 2);
          if (locked && b.chance(missing(kAbortInWait) ? 60 : 20)) {
            // the bank active until a was last taken by the crossing of cycle a - 10
            uint64_t s = a - kPhases + static_cast<uint64_t>(t_score) + 1;
            uint64_t from = at + 2 * gap();
            if (from <= s) {
              abort_wait = true;
              add_command(plan, from + b.pick(s - from + 1), abort_bits(), "ABORT in the wait");
            }
          }
          break;
        default:
          break;
      }

      // The next image is given when the commit has been made and before its
      // LOAD, because the load tracking holds one load at a time.
      std::function<void()> each_cycle;
      if (option == kLoadBefore)
        each_cycle = [&] {
          if (b.cycle_ != t + 3) return;
          check_trailer(t, spec.label);
          b.prepare_load(next);
          armed_image = image_id(next.image);
          b.mem_.hold_beat(trailer_addr(next));
        };
      execute(plan, spec.label, each_cycle);
      if (option != kLoadBefore) check_trailer(t, spec.label);
      if (option == kAbortAt) note(kAbortAtCommit);
      if (option == kRunAt && b.model_.milestones().commit == t + 2) note(kRunAtCommit);
      if (option == kLoadBefore && !abort_wait && b.load_running_) {
        load_body(next);
        return;
      }
      end_load();
    }

    // ---------------------------------------------------------------------------
    // Swaps
    // ---------------------------------------------------------------------------
    // SWAP_ORBIT next, behind, far ahead or more than 2^31 behind, and a SWAP
    // at a random cycle of the orbit. A swap due at the next boundary meets an
    // ABORT, a SWAP, a LOAD or a reset before or at its boundary, and may be
    // followed by a LOAD while crossings of the old bank are in flight.
    void random_swap() {
      bool shadow = b.model_.bank_valid(1 - b.model_.active_bank());
      enum { kNext, kBehind, kFar, kHalf };
      size_t form = choose({weight(6, {kSwapsTaken, kBoundaryCommand, kBoundaryInLoad, kWaitAfterSwap, kAbortInWait,
                                       kSwapAborts, kOrbitInSwap}),
                            1, weight(2, {kFarSwaps}), weight(1, {kFarSwaps})});
      enum { kQuiet, kAbortBefore, kAbortAt, kSwapAt, kSwapBefore, kLoadBefore, kResetBefore };
      size_t option = kQuiet;
      if (shadow && form < kFar)
        option = choose({2, weight(2, {kSwapAborts}), weight(1, {kBoundaryCommand}), weight(1, {kBoundaryCommand}),
                         weight(1, {kSwapsRefused}), weight(2, {kBoundaryInLoad}), weight(1, {kResetInAction})});
      bool follow = shadow && form < kFar && (option == kQuiet || option == kAbortAt || option == kSwapAt || option == kSwapBefore) &&
                    b.chance(missing(kWaitAfterSwap) || missing(kAbortInWait) ? 80 : 30);
      bool far_load = shadow && form >= kFar && b.chance(missing(kLoadsRefused) ? 60 : 25);

      // registers and images first, because the plan starts from the cycle after them
      uint32_t orbit = orbit_now();
      const uint32_t values[] = {orbit + 1, orbit - static_cast<uint32_t>(b.pick(3)), orbit + kFarAhead,
                                 orbit - kHalfRange - 5};
      b.write(ETN_SWAP_ORBIT, values[form]);
      b.write(ETN_IRQ_STATUS, kIrqLoad);
      LoadSpec refused;
      LoadSpec spec;
      if (option == kLoadBefore || far_load) refused = arm(true, "LOAD with a swap pending");
      if (follow) {
        spec = arm(false, "LOAD after a swap");
        write_load_regs(spec);
      }

      uint64_t w = cycle_after(kPlanLead) + b.pick(kBankOrbit * kPhases);
      uint64_t due = boundary(static_cast<uint32_t>(crossing_at(w) / kBankOrbit) + 1);
      RandomPlan plan;
      add_command(plan, w, ETN_CTRL_SWAP, "SWAP");
      add_reads(plan, w - 1, w + 4, 2);
      if (!shadow) {
        if (b.chance(20)) add_run_change(plan, w + gap(), w + 40);
        execute(plan, "SWAP with no valid shadow");
        return;
      }
      if (form >= kFar) {
        far_swap(plan, w, far_load ? refused.label : std::string());
        return;
      }

      uint64_t first = w + gap();
      if ((option == kAbortBefore || option == kSwapBefore) && first >= due) option = kQuiet;
      if ((option == kAbortAt || option == kSwapAt) && first > due) option = kQuiet;
      if (option == kLoadBefore && first + 2 > due) option = kQuiet;
      if (option == kResetBefore && w + 8 > due) option = kQuiet;
      uint64_t at = 0;
      switch (option) {
        case kAbortBefore:
          at = first + b.pick(due - first);
          add_command(plan, at, abort_bits(), "ABORT of the pending swap");
          break;
        case kAbortAt:
          at = due;
          add_command(plan, at, abort_bits(), "ABORT in the boundary cycle");
          break;
        case kSwapAt:
          at = due;
          add_command(plan, at, ETN_CTRL_SWAP, "SWAP in the boundary cycle");
          break;
        case kSwapBefore:
          at = first + b.pick(due - first);
          add_command(plan, at, ETN_CTRL_SWAP, "SWAP with a swap pending");
          break;
        case kLoadBefore:
          at = due - b.pick(3);
          add_command(plan, at, ETN_CTRL_LOAD, "LOAD before the boundary");
          break;
        default:
          break;
      }
      if (option != kResetBefore) add_reads(plan, due - 2, due + 4, 3);

      // LOAD in the wait after the swap, and at times an ABORT in that wait.
      // The bank the swap left was last taken by the crossing of cycle
      // due - 10, so the load starts in s = due - 10 + T_SCORE + 1.
      uint64_t s = due - kPhases + static_cast<uint64_t>(t_score) + 1;
      uint64_t from = std::max(due + 1, last_write(plan) + gap());
      bool abort_wait = false;
      if (follow && from < s) {
        uint64_t y = from + b.pick(std::min<uint64_t>(s - from, 2 * kPhases));
        add_command(plan, y, ETN_CTRL_LOAD, spec.label);
        add_reads(plan, y + 1, s + 4, 4);
        if (y + gap() <= s && b.chance(missing(kAbortInWait) ? 70 : 30)) {
          abort_wait = true;
          add_command(plan, y + gap() + b.pick(s - y - gap() + 1), abort_bits(), "ABORT in the wait");
        }
      } else if (follow) {
        follow = false;
        b.mem_.clear_hold();
      }
      if (option != kResetBefore && b.chance(20)) add_run_change(plan, w + gap(), due + 20);
      if (option != kResetBefore && option != kAbortBefore && b.chance(missing(kOrbitInSwap) ? 60 : 20) &&
          w + gap() <= due)
        add_orbit_write(plan, w + gap(), due);

      execute(plan, "swap due at cycle " + std::to_string(due));
      if (option == kLoadBefore) {
        if (b.model_.milestones().boundary == due && b.model_.milestones().load_accept == at) note(kBoundaryInLoad);
        end_load();
      }
      if (option == kResetBefore) {
        uint64_t reset_at = w + 6 + b.pick(due - w - 5);
        while (b.cycle_ < reset_at) step();
        random_reset();
        return;
      }
      if (!follow) return;
      if (abort_wait || !b.load_running_) {
        end_load();
        return;
      }
      load_body(spec);
    }

    // A swap far ahead stays pending over boundaries until an ABORT, and
    // meets a SWAP, a refused LOAD, an ABORT in a boundary cycle or a reset.
    // A LOAD is written when the label of its armed image is given.
    void far_swap(RandomPlan& plan, uint64_t w, const std::string& load) {
      uint64_t end = w + gap() + kPhases + b.pick(2 * kBankOrbit * kPhases);
      bool with_load = !load.empty();
      if (b.chance(30)) {
        uint64_t at = w + gap() + b.pick(end - w - gap());
        if (fits(plan, at)) add_command(plan, at, ETN_CTRL_SWAP, "SWAP with a far swap pending");
      }
      if (with_load) {
        uint64_t at = w + gap() + b.pick(end - w - gap());
        with_load = fits(plan, at);
        if (with_load) {
          add_command(plan, at, ETN_CTRL_LOAD, load);
          add_reads(plan, at + 1, at + 5, 2);
        }
      }
      if (b.chance(20)) add_run_change(plan, w + gap(), end);
      if (b.chance(missing(kOrbitInSwap) ? 70 : 30)) add_orbit_write(plan, w + gap(), end);
      bool reset = b.chance(missing(kResetInAction) ? 30 : 5);
      uint64_t abort_at = std::max(end, last_write(plan) + gap());
      uint64_t boundary_at = boundary(static_cast<uint32_t>(crossing_at(w) / kBankOrbit) + 1);
      if (!reset && b.chance(30) && boundary_at > last_write(plan) + gap()) abort_at = boundary_at;
      if (!reset) {
        add_command(plan, abort_at, abort_bits(), "ABORT of a far swap");
        add_reads(plan, abort_at - 1, abort_at + 4, 2);
      }
      add_reads(plan, w + 1, abort_at, 4);
      execute(plan, "far swap");
      if (b.model_.milestones().swap_accept == w) note(kFarSwaps);
      if (with_load) end_load();
      if (reset) random_reset();
    }

    // ---------------------------------------------------------------------------
    // RUN, resets and the start after a reset
    // ---------------------------------------------------------------------------
    void random_run_change() {
      RandomPlan plan;
      uint64_t w = cycle_after(kPlanLead) + b.pick(kBankOrbit * kPhases);
      plan.commands.push_back({w, 0, true, "RUN change"});
      add_reads(plan, w - 1, w + 4, 2);
      execute(plan, "RUN change");
    }

    void random_reset() {
      idle_port();
      bool busy = b.model_.load_running() || b.model_.swap_pending() || b.model_.activating();
      check_random_words("before reset");
      b.reset(2 + static_cast<int>(b.pick(8)));
      b.checker_.capture(0);
      after_reset();
      commits.clear();
      contexts.clear();
      b.mem_.clear_hold();
      note(kResets);
      if (busy) note(kResetInAction);
      restart();
    }

    // The stream locks before the first load at times, so that its crossings
    // and those of the load take invalid bank 0 and their words are masked.
    // The first commit activates its bank.
    void restart() {
      b.write(ETN_ORBIT_LEN, kBankOrbit);
      b.write(ETN_IRQ_ENABLE, kIrqSwap | kIrqLoad);
      bool lock_first = segments++ == 0 || b.chance(missing(kMaskedBeforeLoad) || missing(kMaskedInLoad) ? 90 : 50);
      if (b.chance(50)) set_run(true);
      if (lock_first) {
        start_stream();
        run_to(1 + static_cast<int64_t>(b.pick(30)));
      }
      random_load();
      if (!locked) {
        if (!run_now() && b.chance(70)) set_run(true);
        start_stream();
      }
    }

    // ---------------------------------------------------------------------------
    // Words
    // ---------------------------------------------------------------------------
    int image_at(int bank, uint64_t cycle) const {
      int image = -1;
      for (const Commit& commit : commits)
        if (commit.bank == bank && commit.cycle < cycle) image = commit.image;
      return image;
    }

    // Every word against the bank and MODEL of the reference model, and the
    // words with MODEL set scored on the image last committed into their bank
    void check_random_words(const std::string& segment) {
      const auto& observed = b.checker_.observed();
      uint64_t before = words_checked;
      uint64_t scored_before = words_scored;
      uint64_t masked_before = words_masked;
      for (size_t index = 0; index < observed.size(); ++index) {
        if (!observed[index].first) continue;
        int64_t n = static_cast<int64_t>(index);
        const auto& word = observed[index].second;
        auto reference = modelled.find(n);
        if (reference == modelled.end()) {
          ++words_unmodelled;
          continue;
        }
        int bank = static_cast<int>(Checker::field(word, kBankBit, 1));
        bool model = Checker::field(word, kModelBit, 1) != 0;
        ++words_checked;
        ++words_of_bank[static_cast<size_t>(bank)];
        if (bank != reference->second.first || model != reference->second.second)
          word_fault(n, "BANK " + std::to_string(bank) + " MODEL " + std::to_string(model) + ", the reference model " +
                            "gives bank " + std::to_string(reference->second.first) + " MODEL " +
                            std::to_string(reference->second.second));
        if (!reference->second.second) {
          ++words_masked;
          continue;
        }
        int image = image_at(reference->second.first, cycle0(n));
        if (image < 0) {
          word_fault(n, "MODEL set, but no commit into bank " + std::to_string(reference->second.first));
          continue;
        }
        std::vector<int16_t> features(ETN_FEATURES, 0);
        if (Checker::field(word, kStatusLsb, 3) == etn::kStatusValid)
          features = b.events_.lines()[b.stream_.line_of(n)].features;
        const etn::RefModel& scorer = *scorers[static_cast<size_t>(image)];
        std::array<int32_t, 4> scores = scorer.scores(features);
        ++words_scored;
        for (int c = 0; c < 4; ++c) {
          uint64_t seen = Checker::field(word, kScoreLsb + 18 * c, 18);
          uint64_t want = static_cast<uint32_t>(scores[static_cast<size_t>(c)]) & 0x3FFFFu;
          if (seen != want)
            word_fault(n, "SCORE" + std::to_string(c) + " " + hex(seen) + ", image " + std::to_string(image) +
                              " of bank " + std::to_string(bank) + " gives " + hex(want));
        }
        if (Checker::field(word, kClassLsb, 4) != scorer.class_bits(scores))
          word_fault(n, "CLASS " + hex(Checker::field(word, kClassLsb, 4)) + ", image " + std::to_string(image) +
                            " gives " + hex(scorer.class_bits(scores)));
      }
      std::printf("note: bank_random: %s: %llu words against the reference model's bank and MODEL, %llu scored on "
                  "the image of their bank, %llu masked by an invalid bank\n",
                  segment.c_str(), static_cast<unsigned long long>(words_checked - before),
                  static_cast<unsigned long long>(words_scored - scored_before),
                  static_cast<unsigned long long>(words_masked - masked_before));
    }

    // ---------------------------------------------------------------------------
    // Run
    // ---------------------------------------------------------------------------
    void test_random() {
      Bench::CycleHook hook{b};
      b.after_cycle_ = [this] { observe(); };
      b.irq_check_ = true;
      pool = {b.image_, b.second_image_, extra_image(30), extra_image(31)};
      first_done.fill(-1);
      random_begin = b.cycle_;
      uint64_t length = b.options_.crossings * kPhases;
      measure_lag();
      restart();

      while (true) {
        uint64_t elapsed = b.cycle_ - random_begin;
        bool all = std::none_of(done.begin(), done.end(), [](uint64_t count) { return count == 0; });
        if (elapsed >= length && (all || elapsed >= 3 * length)) break;
        run_to(b.crossing() + 1 + static_cast<int64_t>(b.pick(12)));
        for (uint64_t i = b.pick(kPhases); i > 0; --i) step();
        idle_port();
        b.write(ETN_IRQ_STATUS, kIrqSwap | kIrqLoad);
        b.read(ETN_STATUS);

        bool shadow = b.model_.bank_valid(1 - b.model_.active_bank());
        enum { kLoad, kSwap, kRun, kReset };
        size_t episode = choose({weight(30, {kLoads, kAbortedLoads, kSwapsInLoad, kAbortAtCommit, kLoadWithSwap,
                                             kRunAtCommit, kSwapActivating, kLoadActivating}) +
                                     (shadow ? 0 : 60),
                                 shadow ? weight(50, {kSwapsTaken, kFarSwaps, kSwapAborts, kBoundaryCommand,
                                                      kBoundaryInLoad, kWaitAfterSwap, kAbortInWait, kOrbitInSwap})
                                        : weight(3, {kSwapsRefused}),
                                 weight(10, {kRunChanges}), weight(2, {kResets, kMaskedBeforeLoad, kMaskedInLoad})});
        switch (episode) {
          case kLoad: random_load(); break;
          case kSwap: random_swap(); break;
          case kRun: random_run_change(); break;
          default:
            for (uint64_t i = b.pick(kBankOrbit * kPhases); i > 0; --i) step();
            random_reset();
            break;
        }
      }

      uint64_t elapsed = (b.cycle_ - random_begin) / kPhases;
      run_to(b.crossing() + 20);
      b.finish();
      check_random_words("run");

      std::string counts;
      std::string firsts;
      std::string missed;
      int64_t all_by = 0;
      size_t kinds = 0;
      for (size_t i = 0; i < done.size(); ++i) {
        counts += std::string(i ? ", " : "") + std::to_string(done[i]) + " " + kRandomKindNames[i];
        firsts += std::string(i ? ", " : "") + kRandomKindNames[i] + " " +
                  (first_done[i] < 0 ? "none" : std::to_string(first_done[i]));
        all_by = first_done[i] < 0 || all_by < 0 ? -1 : std::max(all_by, first_done[i]);
        if (done[i]) ++kinds;
        else missed += std::string(missed.empty() ? "" : ", ") + kRandomKindNames[i];
      }
      std::printf("note: bank_random: %llu crossings of run time (length %llu) with %s\n",
                  static_cast<unsigned long long>(elapsed), static_cast<unsigned long long>(b.options_.crossings),
                  counts.c_str());
      std::printf("note: bank_random: first done at crossing: %s; every kind by %s\n", firsts.c_str(),
                  all_by < 0 ? "none" : std::to_string(all_by).c_str());
      std::printf("note: bank_random: %zu of %d kinds occurred, %llu words against the reference model (%llu of bank "
                  "0, %llu of bank 1), %llu scored, %llu masked, %llu without a model word, %llu placed reads, %llu "
                  "words compared by the checker\n",
                  kinds, static_cast<int>(kRandomKinds), static_cast<unsigned long long>(words_checked),
                  static_cast<unsigned long long>(words_of_bank[0]), static_cast<unsigned long long>(words_of_bank[1]),
                  static_cast<unsigned long long>(words_scored), static_cast<unsigned long long>(words_masked),
                  static_cast<unsigned long long>(words_unmodelled), static_cast<unsigned long long>(probes_done),
                  static_cast<unsigned long long>(b.checker_.checked()));
      b.irq_report("bank_random");
      if (word_faults > kWordReports) b.fail("bank words: " + std::to_string(word_faults) + " faults in all");
      if (words_unmodelled) b.fail("bank_random: " + std::to_string(words_unmodelled) + " words without a model word");
      if (!missed.empty())
        b.fail("bank_random: no " + missed + " in " + std::to_string(elapsed) + " crossings, the case was not exercised");
    }
  };

  BankScenario scenario(*this);
  const std::string& name = options_.test;
  if (name == "swap") scenario.test_swap();
  else if (name == "shadow_load") scenario.test_shadow_load();
  else if (name == "load_after_swap") scenario.test_load_after_swap();
  else if (name == "first_load") scenario.test_first_load();
  else if (name == "reload_run_clear") scenario.test_reload_run_clear();
  else if (name == "refusals") scenario.test_refusals();
  else if (name == "shadow_slverr") scenario.test_shadow_slverr();
  else if (name == "meetings") scenario.test_meetings();
  else if (name == "play_swap") scenario.test_play_swap();
  else if (name == "bank_random") scenario.test_random();
  else if (name == "swap_stages") scenario.test_swap_stages();
  else if (name == "refusal_cycles") scenario.test_refusal_cycles();
  else if (name == "reset_boundary") scenario.test_reset_boundary();
  else if (name == "load_slots") scenario.test_load_slots();
  else if (name == "reset_one_cycle") scenario.test_reset_one_cycle();
  else throw std::invalid_argument("no bank scenario '" + name + "'");
}

}  // namespace etna_tb
