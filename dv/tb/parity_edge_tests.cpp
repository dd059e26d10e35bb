// =============================================================================
// parity_edge_tests.cpp : parity edge cases of prescale, bank and slot map
// =============================================================================

#include <cmath>

#include "parity_common.h"

namespace etna_tb {

namespace {

constexpr uint32_t kEdgeOrbit     = 40;  // crossings per orbit
constexpr uint32_t kEdgeShadow    = 0x30000000u;
constexpr uint32_t kEdgeRefused   = 0x38000000u;
constexpr uint32_t kEdgeFar       = 1000;  // orbits to the pending swap
constexpr uint32_t kWindowFirst   = 4;
constexpr uint32_t kWindowLast    = kEdgeOrbit - 5;
constexpr int      kEdgePrescale  = 3;
constexpr int32_t  kScoreMin      = -131072;
constexpr int      kEdgeReports   = 12;
constexpr uint64_t kEdgeSettle    = 11;  // crossings until the words in flight are released

int bin_of(const std::array<int16_t, 127>& cuts, int16_t value) {
  int count = 0;
  for (int16_t cut : cuts)
    if (cut < value) ++count;
  return count;
}

const char* const kEdgeNames[] = {"parity_edge_prescale", "parity_edge_busy", "parity_edge_class"};

}  // namespace

// =============================================================================
// Registration
// =============================================================================
void Bench::add_parity_edge_tests(std::map<std::string, void (Bench::*)()>& tests) {
  for (const char* name : kEdgeNames) tests[name] = &Bench::test_parity_edge;
}

void Bench::test_parity_edge() {
  struct EdgeScenario {
    using Record = ReleasedWord;

    explicit EdgeScenario(Bench& bench) : b(bench) {}

    Bench& b;
    std::vector<Record> records;
    uint64_t faults = 0;

    // ---------------------------------------------------------------------------
    // Waits, placed accesses and word records
    // ---------------------------------------------------------------------------
    void fault(const std::string& text) {
      ++faults;
      if (faults <= kEdgeReports) b.fail(b.options_.test + ": " + text);
    }

    void run_for(int64_t crossings) {
      int64_t target = b.crossing() + crossings;
      while (b.crossing() < target) b.tick();
    }

    // A read accepted in the cycle given, compared with the model as any read
    ReadHandle place_read(uint64_t cycle, uint32_t addr) {
      ReadHandle handle = b.read_in(cycle, addr);
      if (handle->ar_cycle != cycle) fault(Bench::missed(*handle, cycle));
      return handle;
    }

    void observe() {
      Record record;
      if (b.take_released(record)) records.push_back(record);
    }

    const Record* record_at(uint64_t cycle0) const {
      for (const Record& r : records)
        if (r.cycle0 == cycle0) return &r;
      return nullptr;
    }

    static uint64_t field(const Record& r, int lsb, int width) { return Checker::field(r.word, lsb, width); }

    void begin() {
      b.after_cycle_ = [this] { observe(); };
      b.write(ETN_ORBIT_LEN, kEdgeOrbit);
    }

    void end_run() {
      run_for(kEdgeSettle);
      b.finish();
      size_t missing = 0;
      for (const Record& r : records)
        if (!r.have_word) ++missing;
      if (records.empty()) b.fail(b.options_.test + ": no word released");
      if (missing) b.fail(b.options_.test + ": " + std::to_string(missing) + " words missing on the pins");
    }

    // ===========================================================================
    // PERR class and the prescale count
    // ===========================================================================
    // Tree 0 of slot 0 is reshaped so that its root splits the events about
    // in half and every lower node but the last level goes left. The
    // last-level node under the all-left path is then read by the events
    // that go left at the root, and PARITY_INJECT inverts its parity bit.
    // Class 0 has the lowest threshold, so every unmasked crossing has its
    // class bit set and is a candidate exactly when PERR0 is clear.
    void test_prescale() {
      ModelTables t = unpack_image(b.image_, b.shape_);
      const auto& lines = b.events_.lines();
      int feature = 0;
      int cut = 0;
      double best = 2.0;
      double share = 0.0;
      for (int f = 0; f < ETN_FEATURES; ++f) {
        std::array<int, kCutPad + 1> histogram{};
        int total = 0;
        for (const EventLine& line : lines)
          if (line.features.size() >= static_cast<size_t>(ETN_FEATURES)) {
            ++histogram[static_cast<size_t>(bin_of(t.cuts[static_cast<size_t>(f)], line.features[static_cast<size_t>(f)]))];
            ++total;
          }
        int below = 0;
        for (int k = 0; k < kCutPad && total; ++k) {
          below += histogram[static_cast<size_t>(k)];
          double distance = std::abs(static_cast<double>(below) / total - 0.5);
          if (distance < best) {
            best = distance;
            share = static_cast<double>(below) / total;
            feature = f;
            cut = k;
          }
        }
      }
      t.nodes[t.node_at(0, 0, 0, 0)] = static_cast<uint16_t>((feature << 7) | cut);
      for (int level = 1; level < kDepth - 1; ++level)
        for (int index = 0; index < (1 << level); ++index) t.nodes[t.node_at(0, 0, level, index)] = kCutPad;
      t.threshold[0] = kScoreMin;
      std::printf("note: %s: root of slot 0 engine 0 on feature %d cut %d, %.1f %% of the event lines go left\n",
                  b.options_.test.c_str(), feature, cut, 100.0 * share);

      begin();
      b.write(ETN_PRESCALE(0), kEdgePrescale);
      b.write(ETN_PARITY_INJECT, ETN_INJECT_ARM | ETN_INJECT(node_row_word(kDepth - 1, 0, 0, 0), 1u));
      b.load_image(pack_image(t), kImageBase, "model with the last-level node 0 of tree 0 injected");
      b.wait_activation();
      b.set_run(true);
      b.start_stream();
      int64_t events = static_cast<int64_t>(b.options_.crossings);
      run_for(events);
      end_run();

      // candidates in crossing order against a prescale count from 0
      int count = 0;
      uint64_t candidates = 0;
      uint64_t triggers = 0;
      uint64_t perr_crossings = 0;
      uint64_t perr_predicted = 0;
      std::array<uint64_t, kEdgePrescale> perr_at{};
      const std::array<int16_t, 127>& cuts = t.cuts[static_cast<size_t>(feature)];
      for (const Record& r : records) {
        if (!r.have_word) continue;
        std::string where = "crossing " + std::to_string(r.seq);
        bool unmasked = field(r, kRunBit, 1) && field(r, kModelBit, 1) && field(r, kStatusLsb, 3) == etn::kStatusValid;
        bool perr = field(r, kPerrLsb, 4) & 1u;
        bool trig = field(r, kTrigLsb, 4) & 1u;
        if (unmasked && static_cast<int64_t>(r.seq) < events) {
          const EventLine& line = lines[b.stream_.line_of(static_cast<int64_t>(r.seq))];
          if ((line.op == EventOp::Ok || line.op == EventOp::Gap) && line.features.size() >= static_cast<size_t>(ETN_FEATURES)) {
            bool left = bin_of(cuts, line.features[static_cast<size_t>(feature)]) <= cut;
            ++perr_predicted;
            if (perr != left)
              fault(where + ": PERR0 " + std::to_string(perr) + ", the root branch of the event gives " +
                    std::to_string(left));
          }
        }
        if (!unmasked) {
          if (trig) fault(where + ": TRIG0 set in a masked crossing");
          continue;
        }
        if (perr) {
          ++perr_crossings;
          ++perr_at[static_cast<size_t>(count)];
          if (trig) fault(where + ": TRIG0 set with PERR0 set");
          continue;
        }
        ++candidates;
        bool want = ++count == kEdgePrescale;
        if (want) count = 0;
        if (want) ++triggers;
        if (trig != want)
          fault(where + ": TRIG0 " + std::to_string(trig) + ", candidate " + std::to_string(candidates) +
                " at PRESCALE0 " + std::to_string(kEdgePrescale) + " gives " + std::to_string(want));
      }
      std::printf("note: %s: %llu candidates, %llu triggers, %llu PERR0 crossings at counts 0, 1 and 2 of %llu, %llu "
                  "and %llu, %llu PERR bits against the root branch\n",
                  b.options_.test.c_str(), static_cast<unsigned long long>(candidates),
                  static_cast<unsigned long long>(triggers), static_cast<unsigned long long>(perr_crossings),
                  static_cast<unsigned long long>(perr_at[0]), static_cast<unsigned long long>(perr_at[1]),
                  static_cast<unsigned long long>(perr_at[2]), static_cast<unsigned long long>(perr_predicted));
      if (perr_at[1] == 0 || perr_at[2] == 0 || triggers < 10)
        b.fail(b.options_.test + ": PERR0 crossings at counts 1 and 2 of " + std::to_string(perr_at[1]) + " and " +
               std::to_string(perr_at[2]) + ", " + std::to_string(triggers) + " triggers, the case was not exercised");
    }

    // ===========================================================================
    // Scrub crossing with BUSY set by a refused LOAD
    // ===========================================================================
    void test_busy() {
      begin();
      b.load_with_shadow(kEdgeShadow);
      int active = b.model_.active_bank();
      int shadow = 1 - active;
      if (!b.model_.bank_valid(shadow)) b.fail("parity_edge_busy: the shadow bank is not valid");
      b.swap_at(b.model_.orbit_count() + kEdgeFar);
      uint32_t inject = ETN_INJECT_ARM | ETN_INJECT(node_row_word(0, 0, 2, 0), 1u);
      b.write(ETN_PARITY_INJECT, inject);
      b.write(ETN_SCRUB, ETN_SCRUB_EN | ETN_SCRUB_WINDOW(kWindowFirst, kWindowLast));
      run_for(kEdgeOrbit);

      // The LOAD is written d cycles before cycle 0. BUSY reads set in w + 1
      // and w + 2, so d = 1 and 2 meet BUSY set at the start of cycle 0 and
      // d = 3 meets it clear.
      struct Round {
        uint64_t c0;
        int lead;
      };
      std::vector<Round> rounds;
      for (int lead = 1; lead <= 3; ++lead) {
        b.write(ETN_IRQ_STATUS, ETN_IRQ_LOAD_DONE | ETN_IRQ_LOAD_ERR);
        LoadSpec refused = b.good_load();
        refused.base = kEdgeRefused;
        refused.label = "LOAD " + std::to_string(lead) + " cycles before cycle 0 of a scrub crossing";
        refused.forced_cause = ETN_CAUSE_SWAP;
        b.pending_ = refused;
        b.expected_cause_ = ETN_CAUSE_SWAP;
        b.expect_commit_ = false;
        b.mem_.clear_stats();

        uint64_t c0 = b.next_shadow_scrub(kEdgeOrbit, kWindowFirst, kWindowLast,
                                          b.write_lag() + kWriteDelay + static_cast<uint64_t>(lead) + 8, true);
        uint64_t w = c0 - static_cast<uint64_t>(lead);
        WriteHandle written = b.write_in(w, ETN_CTRL, (b.rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_LOAD);
        uint64_t first = w + (lead == 2 ? 2 : 1);
        ReadHandle busy = place_read(first, ETN_STATUS);
        ReadHandle ended = place_read(first + 2, ETN_STATUS);
        ReadHandle arm = place_read(first + 4, ETN_PARITY_INJECT);
        ReadHandle irq = place_read(first + 6, ETN_IRQ_STATUS);
        b.wait_until([&] { return written->done; }, kAccessLimit, "LOAD write");
        if (written->write_cycle != w)
          fault(refused.label + ": written in cycle " + std::to_string(written->write_cycle) + ", planned " +
                std::to_string(w) + ", the case was not exercised");
        b.finish_load();

        // values the refusal rule gives
        uint32_t both = ETN_STATUS_VALID0 | ETN_STATUS_VALID1;
        uint32_t status = busy->rdata;
        if (!(status & ETN_STATUS_BUSY) || !(status & ETN_STATUS_DRAIN) || (status & ETN_STATUS_MODEL_OK) ||
            !(status & ETN_STATUS_SWAP_PEND) || (status & both) != both)
          fault(refused.label + ": STATUS " + hex(status) + " at w + " + std::to_string(first - w) +
                ", expected BUSY, DRAIN, SWAP_PEND, VALID0 and VALID1 set and MODEL_OK clear");
        status = ended->rdata;
        if ((status & (ETN_STATUS_BUSY | ETN_STATUS_DRAIN | ETN_STATUS_MODEL_OK)) ||
            ETN_STATUS_CAUSE(status) != ETN_CAUSE_SWAP || !(status & ETN_STATUS_SWAP_PEND) || (status & both) != both)
          fault(refused.label + ": STATUS " + hex(status) + " at w + " + std::to_string(first + 2 - w) +
                ", expected CAUSE SWAP, SWAP_PEND, VALID0 and VALID1 set and BUSY, DRAIN and MODEL_OK clear");
        if (arm->rdata != inject)
          fault(refused.label + ": PARITY_INJECT " + hex(arm->rdata) + " after the refusal, expected " + hex(inject));
        if (!(irq->rdata & ETN_IRQ_LOAD_ERR) || (irq->rdata & ETN_IRQ_LOAD_DONE))
          fault(refused.label + ": IRQ_STATUS " + hex(irq->rdata) + ", expected LOAD_ERR set and LOAD_DONE clear");
        rounds.push_back({c0, lead});
        run_for(kEdgeOrbit / 2);
      }
      run_for(kEdgeSettle);

      // bank of the scrub crossings before, at and after each cycle 0
      for (const Round& round : rounds) {
        std::string label = "scrub crossing of cycle 0 " + std::to_string(round.c0) + " with the LOAD at cycle 0 - " +
                            std::to_string(round.lead);
        const Record* before = record_at(round.c0 - kPhases);
        const Record* at = record_at(round.c0);
        const Record* after = record_at(round.c0 + kPhases);
        if (!before || !at || !after || !before->have_word || !at->have_word || !after->have_word) {
          fault(label + ": words of the three crossings not all seen");
          continue;
        }
        int taken = round.lead < 3 ? active : shadow;
        int next = round.lead < 3 ? shadow : active;
        const std::pair<const Record*, int> checks[] = {{before, active}, {at, taken}, {after, next}};
        const char* const names[] = {"crossing before", "crossing", "crossing after"};
        std::printf("note: parity_edge_busy: LOAD at cycle 0 - %d, scrub crossings at BX %llu to %llu took banks %llu, "
                    "%llu and %llu\n",
                    round.lead, static_cast<unsigned long long>(field(*before, kBxLsb, 12)),
                    static_cast<unsigned long long>(field(*after, kBxLsb, 12)),
                    static_cast<unsigned long long>(field(*before, kBankBit, 1)),
                    static_cast<unsigned long long>(field(*at, kBankBit, 1)),
                    static_cast<unsigned long long>(field(*after, kBankBit, 1)));
        for (int i = 0; i < 3; ++i) {
          const Record& r = *checks[i].first;
          if (field(r, kStatusLsb, 3) != etn::kStatusScrub)
            fault(label + ": " + names[i] + " at BX " + std::to_string(field(r, kBxLsb, 12)) + " is not a scrub crossing");
          if (static_cast<int>(field(r, kBankBit, 1)) != checks[i].second)
            fault(label + ": " + names[i] + " took bank " + std::to_string(field(r, kBankBit, 1)) + ", expected " +
                  std::to_string(checks[i].second));
        }
      }
      uint32_t status = b.read(ETN_STATUS);
      if (!(status & ETN_STATUS_SWAP_PEND)) b.fail("parity_edge_busy: the swap is no longer pending");
      if (!(b.read(ETN_PARITY_INJECT) & ETN_INJECT_ARM)) b.fail("parity_edge_busy: ARM cleared");
      end_run();
      std::printf("note: parity_edge_busy: %zu refused LOADs placed before scrub crossings, active bank %d\n",
                  rounds.size(), active);
    }

    // ===========================================================================
    // Failure in a slot of a class at or above CLASSES
    // ===========================================================================
    // The last slot is mapped to class 3 and its level 0 row injected on
    // every lane, so every crossing reads a failing word in that slot only
    void test_class() {
      const int slot = kSlotsPerCrossing - 1;
      ModelTables t = unpack_image(b.image_, b.shape_);
      t.slot_class[static_cast<size_t>(slot)] = 3;
      std::vector<uint8_t> image = pack_image(t);

      begin();
      b.write(ETN_PARITY_INJECT, ETN_INJECT_ARM | ETN_INJECT(node_row_word(0, 0, slot, 0), 0xFFu));
      b.load_image(image, kImageBase,
                   "model with slot " + std::to_string(slot) + " in class 3, its level 0 row injected");
      b.wait_activation();
      int bank = b.model_.active_bank();
#ifdef ETN_NODE_BACKDOOR
      etn::NodeBackdoor nodes;
      for (int engine = 0; engine < std::min(ETN_ENGINES, 8); ++engine) {
        int word = nodes.read(engine, 0, bank, slot);
        if (word < 0 || !(__builtin_popcount(static_cast<unsigned>(word)) & 1))
          b.fail("parity_edge_class: level 0 word of slot " + std::to_string(slot) + " engine " + std::to_string(engine) +
                 " reads " + hex(static_cast<uint32_t>(word)) + ", expected odd parity, the case was not exercised");
      }
#else
      b.fail("parity_edge_class: no node RAM backdoor in this build, the injection cannot be confirmed");
#endif
      b.write(ETN_IRQ_STATUS, kIrqAll);
      b.write(ETN_IRQ_ENABLE, ETN_IRQ_PERR);
      b.set_run(true);
      b.start_stream();
      b.write(ETN_SCRUB, ETN_SCRUB_EN | ETN_SCRUB_WINDOW(kEdgeOrbit / 2, kEdgeOrbit - 1));

      int64_t target = b.crossing() + static_cast<int64_t>(b.options_.crossings);
      uint64_t irq_high = 0;
      uint64_t next_read = 0;
      while (b.crossing() < target) {
        b.tick();
        if (b.irq_) ++irq_high;
        if (b.crossing() >= static_cast<int64_t>(next_read) && b.axil_.idle()) {
          next_read = static_cast<uint64_t>(b.crossing()) + kEdgeOrbit / 2;
          for (uint32_t addr : {ETN_ERR_PARITY, ETN_PERR_INFO, ETN_PERR_ORBIT, ETN_STATUS, ETN_IRQ_STATUS}) {
            uint32_t value = b.read(addr);
            bool clear = addr == ETN_STATUS ? !(value & (ETN_STATUS_PERR0 | ETN_STATUS_PERR1))
                         : addr == ETN_IRQ_STATUS ? !(value & ETN_IRQ_PERR)
                                                  : value == 0;
            if (!clear) fault(std::string(find_reg(addr)->name) + " reads " + hex(value) + ", expected no parity failure");
          }
        }
      }
      end_run();
      if (irq_high) fault("irq high in " + std::to_string(irq_high) + " cycles with only PERR enabled");

      uint64_t event_words = 0;
      uint64_t scrub_words = 0;
      for (const Record& r : records) {
        if (!r.have_word) continue;
        if (field(r, kPerrLsb, 4))
          fault("crossing " + std::to_string(r.seq) + ": PERR " + hex(field(r, kPerrLsb, 4)) + ", expected 0");
        if (!field(r, kModelBit, 1) || static_cast<int>(field(r, kBankBit, 1)) != bank) continue;
        (field(r, kStatusLsb, 3) == etn::kStatusScrub ? scrub_words : event_words) += 1;
      }
      std::printf("note: parity_edge_class: %llu event and %llu scrub words of the injected bank, irq high in %llu "
                  "cycles\n",
                  static_cast<unsigned long long>(event_words), static_cast<unsigned long long>(scrub_words),
                  static_cast<unsigned long long>(irq_high));
      if (event_words < 20 || scrub_words < 20)
        b.fail("parity_edge_class: too few words of the injected bank, the case was not exercised");
    }
  };

  CycleHook hook{*this};
  EdgeScenario scenario(*this);
  const std::string& name = options_.test;
  if (name == "parity_edge_prescale") scenario.test_prescale();
  else if (name == "parity_edge_busy") scenario.test_busy();
  else if (name == "parity_edge_class") scenario.test_class();
  else throw std::invalid_argument("no parity edge scenario '" + name + "'");
  if (scenario.faults > static_cast<uint64_t>(kEdgeReports))
    fail(name + ": " + std::to_string(scenario.faults) + " faults in all");
}

}  // namespace etna_tb
