// =============================================================================
// parity_tests.cpp : node parity, injection and scrub scenarios
// =============================================================================

#include "parity_common.h"

namespace etna_tb {

namespace {

constexpr uint32_t kParityOrbit     = 40;  // crossings per orbit
constexpr uint32_t kShadowBase      = 0x30000000u;
constexpr uint32_t kReloadBase      = 0x38000000u;
constexpr uint32_t kParityPlayBase  = 0x58000000u;
constexpr uint32_t kFarOrbits       = 1000;
constexpr int64_t  kReleaseCrossings = 10;
constexpr uint64_t kFlipWait        = 2000;  // cycles until no crossing of a bank is in flight
constexpr uint64_t kWordReports     = 12;
constexpr int      kNodeStates      = 14;    // bits of a node word with its parity bit
constexpr uint64_t kFirstRead       = 11;    // cycle of a crossing's first cut read, where its bank reads begin
constexpr size_t   kLiveNodes       = 3;     // node words flipped at once under traffic
constexpr uint64_t kLiveSpread      = 150;   // cycles added at random to T_SCORE between two flips
constexpr uint64_t kAccessSpread    = 40;

// registers that follow the PERR fields of the words
constexpr uint32_t kPerrRegs[5] = {ETN_ERR_PARITY, ETN_PERR_INFO, ETN_PERR_ORBIT, ETN_STATUS, ETN_IRQ_STATUS};

constexpr uint32_t kClassMask = (1u << ETN_CLASSES) - 1;

int parity_of(uint32_t value) { return __builtin_popcount(value) & 1; }

// Node word as the loader writes it: bits 12:0 of the image field and their
// even parity in bit 13
uint16_t stored_word(uint16_t field) {
  uint16_t low = field & 0x1FFFu;
  return static_cast<uint16_t>(low | (parity_of(low) << 13));
}

size_t node_key(int slot, int engine, int level, int index) {
  size_t tree = static_cast<size_t>(slot * ETN_ENGINES + engine);
  return tree * (static_cast<size_t>(kSteps) - 1) + (static_cast<size_t>(1) << level) - 1 + static_cast<size_t>(index);
}

// Node j of level l read by a scrub crossing of the step, level 0 bit first
int scrub_index(uint32_t step, int level) {
  int index = 0;
  for (int l = 0; l < level; ++l) index = 2 * index + static_cast<int>((step >> l) & 1u);
  return index;
}

int32_t saturate(int64_t value) { return static_cast<int32_t>(std::max<int64_t>(-131072, std::min<int64_t>(131071, value))); }

// =============================================================================
// Independent evaluation on the image tables
// =============================================================================
using Flips = std::map<size_t, uint16_t>;  // node key to the XOR on its 14-bit word

struct Outcome {
  std::array<int32_t, 4> scores{};
  uint8_t classes = 0;
  uint8_t perr = 0;
  std::vector<size_t> path;  // every node read
};

std::array<int, 64> bins_of(const ModelTables& tables, const std::vector<int16_t>& features) {
  std::array<int, 64> bins{};
  for (int f = 0; f < ETN_FEATURES; ++f) {
    int count = 0;
    for (int k = 0; k < kCutPad; ++k)
      if (tables.cuts[static_cast<size_t>(f)][static_cast<size_t>(k)] < features[static_cast<size_t>(f)]) ++count;
    bins[static_cast<size_t>(f)] = count;
  }
  return bins;
}

// The branch follows the word as read, so a flip of the feature or cut bits
// moves the path below it, as the specification requires
Outcome evaluate(const ModelTables& tables, const Flips& flips, const std::vector<int16_t>& features, bool scrub,
                 uint32_t step, bool with_path) {
  Outcome out;
  std::array<int, 64> bins{};
  if (!scrub) bins = bins_of(tables, features);
  std::array<int64_t, 4> score{};
  for (int c = 0; c < ETN_CLASSES; ++c) score[static_cast<size_t>(c)] = tables.base[static_cast<size_t>(c)];
  for (int slot = 0; slot < kSlotsPerCrossing; ++slot) {
    int64_t sum = 0;
    bool failed = false;
    for (int engine = 0; engine < ETN_ENGINES; ++engine) {
      int index = 0;
      for (int level = 0; level < kDepth; ++level) {
        size_t key = node_key(slot, engine, level, index);
        uint16_t word = stored_word(tables.nodes[key]);
        auto flip = flips.find(key);
        if (flip != flips.end()) word ^= flip->second;
        if (parity_of(word)) failed = true;
        if (with_path) out.path.push_back(key);
        bool right;
        if (scrub) {
          right = (step >> level) & 1u;
        } else {
          int feature = (word >> 7) & 0x3F;
          int cut = word & 0x7F;
          right = bins[static_cast<size_t>(feature)] > cut;
        }
        index = 2 * index + (right ? 1 : 0);
      }
      sum += tables.leaves[tables.leaf_at(slot, engine, index)];
    }
    int c = tables.slot_class[static_cast<size_t>(slot)];
    if (c >= ETN_CLASSES) continue;
    score[static_cast<size_t>(c)] = saturate(score[static_cast<size_t>(c)] + sum);
    if (failed) out.perr |= static_cast<uint8_t>(1u << c);
  }
  for (int c = 0; c < ETN_CLASSES; ++c) {
    out.scores[static_cast<size_t>(c)] = static_cast<int32_t>(score[static_cast<size_t>(c)]);
    if (out.scores[static_cast<size_t>(c)] >= tables.threshold[static_cast<size_t>(c)]) out.classes |= static_cast<uint8_t>(1u << c);
  }
  return out;
}

// Nodes a PARITY_INJECT value writes with the parity bit inverted
Flips injected(uint32_t value) {
  Flips flips;
  if (!(value & ETN_INJECT_ARM)) return flips;
  uint32_t word = value & 0xFFFFu;
  uint32_t lanes = (value >> 16) & 0xFFu;
  uint32_t row = static_cast<uint32_t>(3 + kBeats * kCutPad);
  if (word < row) return flips;
  uint32_t offset = word - row;
  for (int level = 0; level < kDepth; ++level) {
    uint32_t size = static_cast<uint32_t>(kGroups * kSlotsPerCrossing) << level;
    if (offset >= size) {
      offset -= size;
      continue;
    }
    int group = static_cast<int>(offset / (static_cast<uint32_t>(kSlotsPerCrossing) << level));
    int r = static_cast<int>(offset % (static_cast<uint32_t>(kSlotsPerCrossing) << level));
    for (int lane = 0; lane < 8; ++lane) {
      int engine = 8 * group + lane;
      if ((lanes >> lane) & 1u && engine < ETN_ENGINES)
        flips[node_key(r >> level, engine, level, r & ((1 << level) - 1))] ^= static_cast<uint16_t>(1u << 13);
    }
    break;
  }
  return flips;
}

// Bits 15:13 of every node field set at random. The loader writes its own
// parity bit in their place, so the image must load as clean as before.
std::vector<uint8_t> noisy_nodes(std::vector<uint8_t> image, uint64_t seed) {
  std::mt19937_64 rng(seed);
  uint32_t first = node_row_word(0, 0, 0, 0);
  uint32_t rows = static_cast<uint32_t>(kGroups * kSlotsPerCrossing * (kSteps - 1));
  for (uint32_t row = first; row < first + rows; ++row)
    for (int lane = 0; lane < 8; ++lane) set_bits(&image[static_cast<size_t>(row) * 16], 16 * lane + 13, 3, rng() & 7u);
  refresh_crc(image);
  return image;
}

const char* const kParityNames[] = {"parity_flip", "parity_scrub", "parity_shadow", "parity_play", "parity_swap_pass",
                                    "parity_reset", "parity_inject", "parity_invalid", "parity_window", "parity_random",
                                    "parity_live"};

}  // namespace

// =============================================================================
// Registration and the RAM backdoor
// =============================================================================
void Bench::add_parity_tests(std::map<std::string, void (Bench::*)()>& tests) {
  for (const char* name : kParityNames) tests[name] = &Bench::test_parity;
}

void Bench::flip_node(int bank, int engine, int level, int row, int bit) {
#ifdef ETN_NODE_BACKDOOR
  etn::NodeBackdoor nodes;
  int before = nodes.read(engine, level, bank, row);
  if (!nodes.flip(engine, level, bank, row, bit))
    throw std::runtime_error("node backdoor: no node word at engine " + std::to_string(engine) + ", level " +
                             std::to_string(level) + ", bank " + std::to_string(bank) + ", row " + std::to_string(row));
  int after = nodes.read(engine, level, bank, row);
  if (after != (before ^ (1 << bit)))
    fail("node backdoor: word " + hex(static_cast<uint32_t>(before)) + " reads " + hex(static_cast<uint32_t>(after)) +
         " after a flip of bit " + std::to_string(bit));
  model_.flip_node(bank, engine, level, row, bit);
  checker_.allow_parity_faults();
#else
  (void)bank;
  (void)engine;
  (void)level;
  (void)row;
  (void)bit;
  throw std::runtime_error("no node RAM backdoor in this build (node_backdoor.h), a node word cannot be flipped");
#endif
}

void Bench::test_parity() {
  struct ParityScenario {
    struct Version {
      uint64_t cycle;  // in force for crossings whose cycle 0 is after it
      int image;
      Flips flips;
    };
    struct Record {
      uint64_t cycle0 = 0;
      int bank = 0;
      bool defined = false;
      bool scrub = false;
      uint32_t step = 0;
      uint8_t perr = 0;
      bool unsure = false;
      bool prescale_one = false;
      std::vector<int16_t> features;
      std::array<uint8_t, 16> model_word{};
      std::array<uint8_t, 16> word{};
      bool have_word = false;
      uint8_t shown_perr = 0;  // PERR as the registers must count it
    };
    struct Event {
      uint64_t cycle;
      int bank;  // commit into the bank, -1 for a reset
    };
    struct Watch {
      int bank;
      size_t key;
      int slot;
      std::string what;
      uint64_t by_event = 0;
      uint64_t by_scrub = 0;
      int64_t first_step = -1;
    };

    explicit ParityScenario(Bench& bench) : b(bench), t_score(etn::t_score(bench.params_)) {}

    Bench& b;
    const int t_score;

    std::vector<std::vector<uint8_t>> images;
    std::vector<ModelTables> tables;
    std::array<std::vector<Version>, 2> versions;
    std::vector<Record> records;
    std::vector<Event> events;
    std::vector<Watch> watches;
    size_t next_record = 0;
    size_t next_event = 0;
    int loading_image = -1;
    uint32_t loading_inject = 0;
    bool in_reset = false;
    bool check_trig = true;
    std::array<uint32_t, 2> step_account{};
    std::array<uint32_t, 2> pass_account{};
    std::array<uint64_t, 2> scrubs_taken{};  // scrub crossings by bank since the start, from the model

    // outcome counts
    uint64_t words_checked = 0;
    uint64_t words_failing = 0;
    uint64_t words_scrub = 0;
    uint64_t words_masked = 0;
    uint64_t words_unsure = 0;
    uint64_t trig_checked = 0;
    uint64_t faults = 0;
    uint64_t ram_words = 0;

    // ---------------------------------------------------------------------------
    // Waits
    // ---------------------------------------------------------------------------
    void step() { b.tick(); }
    void run_to(int64_t n) {
      while (b.crossing() < n) step();
    }
    void run_for(int64_t crossings) { run_to(b.crossing() + crossings); }
    void idle_port() { b.wait_until([&] { return b.axil_.idle(); }, kAccessLimit, "register access"); }

    uint64_t cycle0(int64_t n) const { return b.stream_.lock_cycle() + static_cast<uint64_t>(n) * kPhases; }

    void fault(const std::string& text) {
      ++faults;
      if (faults <= kWordReports) b.fail(b.options_.test + ": " + text);
    }

    // A write with its write cycle at the cycle given
    AxilWrite write_at(uint64_t cycle, uint32_t addr, uint32_t data) {
      WriteHandle handle = b.write_in(cycle, addr, data);
      b.wait_until([&] { return handle->done; }, kAccessLimit, "placed write");
      if (handle->write_cycle != cycle)
        b.fail(b.options_.test + ": write of " + hex(addr) + " in cycle " + std::to_string(handle->write_cycle) +
               ", planned " + std::to_string(cycle) + ", the case was not exercised");
      return *handle;
    }

    // A read accepted in the cycle given, compared with the model as any read
    ReadHandle read_at(uint64_t cycle, uint32_t addr) {
      idle_port();
      ReadHandle handle = b.read_in(cycle, addr);
      if (handle->ar_cycle != cycle) b.fail(b.options_.test + ": " + Bench::missed(*handle, cycle));
      return handle;
    }

    // ---------------------------------------------------------------------------
    // Images, loads and the account of the banks
    // ---------------------------------------------------------------------------
    int image_id(const std::vector<uint8_t>& bytes) {
      if (bytes.size() != static_cast<size_t>(b.shape_.words()) * 16) return -1;
      for (size_t i = 0; i < images.size(); ++i)
        if (images[i] == bytes) return static_cast<int>(i);
      images.push_back(bytes);
      tables.push_back(unpack_image(bytes, b.shape_));
      return static_cast<int>(images.size() - 1);
    }

    void arm(uint32_t word, uint32_t lanes) { b.write(ETN_PARITY_INJECT, ETN_INJECT_ARM | ETN_INJECT(word, lanes)); }
    void scrub_on(uint32_t first, uint32_t last) { b.write(ETN_SCRUB, ETN_SCRUB_EN | ETN_SCRUB_WINDOW(first, last)); }
    void scrub_off() { b.write(ETN_SCRUB, 0); }

    const Version* version_at(int bank, uint64_t cycle) const {
      const Version* found = nullptr;
      for (const Version& version : versions[static_cast<size_t>(bank)])
        if (version.cycle < cycle) found = &version;
      return found;
    }

    // One bit of a node word in the RAM, the model and the account, in a gap
    // in which no crossing of the bank is in flight
    void flip(int bank, int engine, int level, int slot, int index, int bit, const std::string& what = "") {
      b.wait_until([&] { return !b.model_.bank_in_flight(bank); }, kFlipWait,
                   "a gap with no crossing of bank " + std::to_string(bank) + " in flight");
      flip_now(bank, engine, level, slot, index, bit, what);
    }

    // The same before the next cycle, with crossings of the bank in flight or not
    void flip_now(int bank, int engine, int level, int slot, int index, int bit, const std::string& what = "") {
      std::vector<Version>& list = versions[static_cast<size_t>(bank)];
      size_t key = node_key(slot, engine, level, index);
      if (!list.empty() && list.back().image >= 0) ram_word(bank, engine, level, slot, index, list.back());
      b.flip_node(bank, engine, level, (slot << level) | index, bit);
      Version next = list.empty() ? Version{0, -1, {}} : list.back();
      next.cycle = b.cycle_ - 1;
      next.flips[key] ^= static_cast<uint16_t>(1u << bit);
      if (next.flips[key] == 0) next.flips.erase(key);
      list.push_back(next);
      if (!what.empty()) watches.push_back({bank, key, slot, what});
      if (b.options_.trace)
        std::printf("trace %llu: flip bank %d engine %d level %d slot %d node %d bit %d\n",
                    static_cast<unsigned long long>(b.cycle_), bank, engine, level, slot, index, bit);
    }

    // The word in the RAM against the image, the loader's parity bit and the
    // flips made since the commit
    void ram_word(int bank, int engine, int level, int slot, int index, const Version& version) {
#ifdef ETN_NODE_BACKDOOR
      size_t key = node_key(slot, engine, level, index);
      uint16_t want = stored_word(tables[static_cast<size_t>(version.image)].nodes[key]);
      auto flip = version.flips.find(key);
      if (flip != version.flips.end()) want ^= flip->second;
      int seen = etn::NodeBackdoor().read(engine, level, bank, (slot << level) | index);
      ++ram_words;
      if (seen != want)
        fault("node RAM of bank " + std::to_string(bank) + ", engine " + std::to_string(engine) + ", level " +
              std::to_string(level) + ", slot " + std::to_string(slot) + ", node " + std::to_string(index) + " holds " +
              hex(static_cast<uint32_t>(seen)) + ", the image and its parity give " + hex(want));
#else
      (void)bank, (void)engine, (void)level, (void)slot, (void)index, (void)version;
#endif
    }

    // Every node word of a bank against its last commit and flips
    void check_ram(int bank, const std::string& label) {
#ifdef ETN_NODE_BACKDOOR
      const auto& list = versions[static_cast<size_t>(bank)];
      if (list.empty() || list.back().image < 0) return;
      uint64_t before = faults;
      for (int slot = 0; slot < kSlotsPerCrossing; ++slot)
        for (int engine = 0; engine < ETN_ENGINES; ++engine)
          for (int level = 0; level < kDepth; ++level)
            for (int index = 0; index < (1 << level); ++index) ram_word(bank, engine, level, slot, index, list.back());
      std::printf("note: %s: %s: node RAM of bank %d against the image, %zu injected words, %llu faults\n",
                  b.options_.test.c_str(), label.c_str(), bank, list.back().flips.size(),
                  static_cast<unsigned long long>(faults - before));
#else
      (void)bank;
      (void)label;
#endif
    }

    // Visits of the nodes of a level in one tree by the first event lines,
    // on the tables of a bank with the flips made so far
    std::vector<int> visits_of(int bank, int slot, int engine, int level, int& lines) const {
      const Version& version = versions[static_cast<size_t>(bank)].back();
      const ModelTables& t = tables[static_cast<size_t>(version.image)];
      std::vector<int> visits(static_cast<size_t>(1) << level, 0);
      lines = 0;
      for (size_t line = 0; line < std::min<size_t>(b.events_.size(), 1000); ++line) {
        const std::vector<int16_t>& features = b.events_.lines()[line].features;
        if (features.size() < static_cast<size_t>(ETN_FEATURES)) continue;
        ++lines;
        std::array<int, 64> bins = bins_of(t, features);
        int index = 0;
        for (int l = 0; l < level; ++l) {
          size_t key = node_key(slot, engine, l, index);
          uint16_t word = stored_word(t.nodes[key]);
          auto flip = version.flips.find(key);
          if (flip != version.flips.end()) word ^= flip->second;
          index = 2 * index + (bins[static_cast<size_t>((word >> 7) & 0x3F)] > (word & 0x7F) ? 1 : 0);
        }
        ++visits[static_cast<size_t>(index)];
      }
      return visits;
    }

    // A node that between one event line in 25 and two in five read, in
    // the tree given or the next ones, so that event crossings read each
    // flip and some read none. The most visited node is the fall-back.
    int pick_node(int bank, int& slot, int& engine, int level) const {
      for (int tries = 0; tries < kSlotsPerCrossing * ETN_ENGINES; ++tries) {
        int s = (slot + tries / ETN_ENGINES) % kSlotsPerCrossing;
        int e = (engine + tries) % ETN_ENGINES;
        int lines = 0;
        std::vector<int> visits = visits_of(bank, s, e, level, lines);
        int best = -1;
        for (size_t j = 0; j < visits.size(); ++j) {
          bool fits = visits[j] * 25 >= lines && visits[j] * 5 <= 2 * lines && visits[j] >= 4;
          if (fits && (best < 0 || visits[j] > visits[static_cast<size_t>(best)])) best = static_cast<int>(j);
        }
        if (best >= 0) {
          slot = s;
          engine = e;
          return best;
        }
      }
      int lines = 0;
      std::vector<int> visits = visits_of(bank, slot, engine, level, lines);
      return static_cast<int>(std::max_element(visits.begin(), visits.end()) - visits.begin());
    }

    int active_image() const {
      const auto& list = versions[static_cast<size_t>(b.model_.active_bank())];
      return list.empty() ? -1 : list.back().image;
    }

    // ---------------------------------------------------------------------------
    // Per cycle, after the model has stepped it
    // ---------------------------------------------------------------------------
    void observe() {
      uint64_t c = b.cycle_ - 1;
      const etn::RefModel& model = b.model_;
      if (!b.rst_n_) {
        if (!in_reset) events.push_back({c, -1});
        in_reset = true;
        return;
      }
      in_reset = false;
      if (model.load_taken() && model.load_cause() != static_cast<int>(ETN_CAUSE_SWAP)) {
        loading_image = image_id(b.pending_bytes_);
        loading_inject = model.inject_taken() ? b.inject_value_ : 0;
      }
      if (model.milestones().commit == c) {
        int bank = model.load_target();
        versions[static_cast<size_t>(bank)].push_back({c, loading_image, injected(loading_inject)});
        events.push_back({c, bank});
        check_ram(bank, "commit in cycle " + std::to_string(c));
      }
      if (model.scrub_taken() && model.scrub_bank() >= 0) ++scrubs_taken[static_cast<size_t>(model.scrub_bank())];

      const etn::Expected* released = b.checker_.released(c);
      if (!released) return;
      Record record;
      record.cycle0 = released->cycle - static_cast<uint64_t>(etn::kRelease);
      record.bank = released->bank;
      record.defined = released->model_defined;
      record.scrub = released->scrub;
      record.step = released->step;
      record.perr = released->perr;
      record.unsure = released->parity_unsure;
      record.features.assign(released->features.begin(), released->features.begin() + ETN_FEATURES);
      record.model_word = released->word.bytes;
      bool ones = true;
      for (int cls = 0; cls < 4; ++cls) ones = ones && b.rw_[ETN_PRESCALE(cls)] == 1;
      record.prescale_one = ones;
      const std::array<uint8_t, 16>* seen = b.checker_.seen(c);
      if (seen) {
        record.word = *seen;
        record.have_word = true;
      }
      records.push_back(record);
    }

    // ---------------------------------------------------------------------------
    // Word check on the image tables and the flips made
    // ---------------------------------------------------------------------------
    void apply_events(uint64_t before) {
      while (next_event < events.size() && events[next_event].cycle < before) {
        const Event& event = events[next_event++];
        if (event.bank < 0) {
          step_account = {};
          pass_account = {};
        } else {
          step_account[static_cast<size_t>(event.bank)] = 0;
          pass_account[static_cast<size_t>(event.bank)] = 0;
        }
      }
    }

    void check_records(const std::string& segment) {
      uint64_t before = words_checked;
      for (; next_record < records.size(); ++next_record) {
        Record& r = records[next_record];
        r.shown_perr = r.perr;
        apply_events(r.cycle0);
        size_t bank = static_cast<size_t>(r.bank & 1);
        std::string where = "word of cycle 0 " + std::to_string(r.cycle0) + " (bank " + std::to_string(r.bank) +
                            (r.scrub ? ", scrub step " + std::to_string(r.step) : std::string()) + ")";

        // steps and passes from the scrub crossings of each bank
        if (r.scrub) {
          if (r.step != step_account[bank])
            fault(where + ": the model gives step " + std::to_string(r.step) + ", the scrub crossings of the bank " +
                  "since its last commit or reset give " + std::to_string(step_account[bank]));
          uint32_t step = step_account[bank];
          step_account[bank] = (step + 1) % kSteps;
          if (r.defined && (step & (kPass - 1)) == kPass - 1) pass_account[bank] = (pass_account[bank] + 1) & 0xFFFFu;
        }
        if (!r.have_word) {
          fault(where + ": no word on the pins");
          continue;
        }
        ++words_checked;
        uint64_t status = Checker::field(r.word, kStatusLsb, 3);
        uint64_t perr = Checker::field(r.word, kPerrLsb, 4);
        if (r.scrub != (status == etn::kStatusScrub))
          fault(where + ": STATUS " + std::to_string(status) + " against the model's scrub flag " +
                std::to_string(r.scrub));
        if (r.scrub && (Checker::field(r.word, kTrigLsb, 4) || Checker::field(r.word, kPlayBit, 1)))
          fault(where + ": scrub word with TRIG or PLAY set");
        if (r.scrub) ++words_scrub;
        if (!r.defined) {
          ++words_masked;
          if (perr) fault(where + ": PERR " + hex(perr) + " with MODEL clear");
          continue;
        }
        if (r.unsure && live) {
          check_live(r, where);
          continue;
        }
        if (r.unsure) {
          ++words_unsure;
          continue;
        }
        const Version* version = version_at(r.bank, r.cycle0);
        if (!version || version->image < 0) {
          fault(where + ": MODEL set with no commit into the bank");
          continue;
        }
        const ModelTables& t = tables[static_cast<size_t>(version->image)];
        std::vector<int16_t> features = r.scrub ? std::vector<int16_t>(ETN_FEATURES, 0) : r.features;
        Outcome out = evaluate(t, version->flips, features, r.scrub, r.step, !watches.empty());
        if (out.perr) ++words_failing;
        if (perr != out.perr)
          fault(where + ": PERR " + hex(perr) + ", the tables and flips give " + hex(out.perr));
        if (r.perr != out.perr)
          fault(where + ": the model gives PERR " + hex(r.perr) + ", the tables and flips give " + hex(out.perr));
        for (int c = 0; c < 4; ++c) {
          uint64_t seen = Checker::field(r.word, kScoreLsb + 18 * c, 18);
          uint64_t want = static_cast<uint32_t>(out.scores[static_cast<size_t>(c)]) & 0x3FFFFu;
          if (seen != want)
            fault(where + ": SCORE" + std::to_string(c) + " " + hex(seen) + ", the path read gives " + hex(want));
        }
        uint64_t classes = Checker::field(r.word, kClassLsb, 4);
        if (classes != out.classes) fault(where + ": CLASS " + hex(classes) + ", the path read gives " + hex(out.classes));
        bool unmasked = Checker::field(r.word, kRunBit, 1) && status == etn::kStatusValid;
        if (check_trig && r.prescale_one && unmasked) {
          ++trig_checked;
          uint64_t want = out.classes & ~out.perr & kClassMask;
          uint64_t trig = Checker::field(r.word, kTrigLsb, 4);
          if (trig != want) fault(where + ": TRIG " + hex(trig) + ", CLASS less PERR at prescale 1 gives " + hex(want));
        }
        for (Watch& watch : watches) {
          if (watch.bank != r.bank || std::find(out.path.begin(), out.path.end(), watch.key) == out.path.end()) continue;
          if (r.scrub) {
            ++watch.by_scrub;
            if (watch.first_step < 0) watch.first_step = r.step;
          } else {
            ++watch.by_event;
          }
        }
      }
      std::printf("note: %s: %s: %llu words against the image tables and flips (%llu with PERR, %llu scrub, %llu "
                  "MODEL clear, %llu left open), %llu trigger fields, %llu faults\n",
                  b.options_.test.c_str(), segment.c_str(), static_cast<unsigned long long>(words_checked - before),
                  static_cast<unsigned long long>(words_failing), static_cast<unsigned long long>(words_scrub),
                  static_cast<unsigned long long>(words_masked), static_cast<unsigned long long>(words_unsure),
                  static_cast<unsigned long long>(trig_checked), static_cast<unsigned long long>(faults));
    }

    // Words released, so the account has every crossing up to now
    void settle() {
      run_for(kReleaseCrossings + 1);
      check_records("settled");
    }

    void report_watches(bool events_visit, bool scrub_visits) {
      for (const Watch& watch : watches) {
        std::printf("note: %s: %s: read by %llu event and %llu scrub crossings, first scrub step %lld\n",
                    b.options_.test.c_str(), watch.what.c_str(), static_cast<unsigned long long>(watch.by_event),
                    static_cast<unsigned long long>(watch.by_scrub), static_cast<long long>(watch.first_step));
        if (events_visit && watch.by_event == 0)
          b.fail(b.options_.test + ": " + watch.what + " read by no event crossing, the case was not exercised");
        if (scrub_visits && watch.by_scrub == 0)
          b.fail(b.options_.test + ": " + watch.what + " read by no scrub crossing");
      }
    }

    // STATUS, IRQ_STATUS and the parity registers, each compared with the
    // model, and the step and pass counts with the account once settled
    void read_parity(bool settled) {
      idle_port();
      b.read(ETN_STATUS);
      b.read(ETN_IRQ_STATUS);
      b.read(ETN_ERR_PARITY);
      b.read(ETN_PERR_INFO);
      b.read(ETN_PERR_ORBIT);
      uint32_t steps = b.read(ETN_SCRUB_STEP);
      uint32_t passes = b.read(ETN_SCRUB_PASS);
      if (!settled) return;
      apply_events(b.cycle_);
      for (int bank = 0; bank < 2; ++bank) {
        if (ETN_SCRUB_STEP_OF(steps, bank) != step_account[static_cast<size_t>(bank)])
          b.fail(b.options_.test + ": SCRUB_STEP of bank " + std::to_string(bank) + " reads " +
                 std::to_string(ETN_SCRUB_STEP_OF(steps, bank)) + ", the scrub words give " +
                 std::to_string(step_account[static_cast<size_t>(bank)]));
        if (ETN_SCRUB_PASS_OF(passes, bank) != pass_account[static_cast<size_t>(bank)])
          b.fail(b.options_.test + ": SCRUB_PASS of bank " + std::to_string(bank) + " reads " +
                 std::to_string(ETN_SCRUB_PASS_OF(passes, bank)) + ", the scrub words give " +
                 std::to_string(pass_account[static_cast<size_t>(bank)]));
      }
    }

    // A quiet point: scrubbing off until every scrub crossing is released,
    // then the step and pass counts against the account
    void quiet_counts(uint32_t restore) {
      scrub_off();
      settle();
      read_parity(true);
      if (restore) b.write(ETN_SCRUB, restore);
    }

    void begin() {
      b.after_cycle_ = [this] { observe(); };
      b.write(ETN_ORBIT_LEN, kParityOrbit);
    }

    void end_run(int64_t last = 0) {
      run_to(std::max<int64_t>(b.crossing() + 20, last));
      b.finish();
      check_records("run");
      read_parity(false);
      if (words_checked == 0) b.fail(b.options_.test + ": no word checked against the image tables");
    }

    // ===========================================================================
    // Flips at every level in each bank
    // ===========================================================================
    // Flips of one bank, levels from low to high, two trees a level, or one
    // with a single class, where every flip masks the one class
    void flip_levels(int bank, int low, int high, int salt) {
      for (int level = low; level <= high; ++level)
        for (int k = 0; k < (ETN_CLASSES > 1 || level == 0 ? 2 : 1); ++k) {
          int slot = (3 * level + 4 * k + salt) % kSlotsPerCrossing;
          int engine = (level + k * (ETN_ENGINES / 2 + 1) + salt) % ETN_ENGINES;
          if (level == kDepth - 1 && k == 1) engine = ETN_ENGINES - 1;
          int index = level == 0 ? 0 : pick_node(bank, slot, engine, level);
          int bit = static_cast<int>(b.pick(kNodeStates));
          flip(bank, engine, level, slot, index, bit,
               "bank " + std::to_string(bank) + " level " + std::to_string(level) + " engine " + std::to_string(engine) +
                   " slot " + std::to_string(slot) + " node " + std::to_string(index) + " bit " + std::to_string(bit));
        }
    }

    void swap_next() {
      b.swap_at(b.next_orbit());
      b.wait_swap();
    }

    // Classes of event words with and without a failure since the mark
    void expect_mixed(size_t from, const std::string& what) {
      uint64_t failing = 0;
      uint64_t clean = 0;
      for (size_t i = from; i < records.size(); ++i)
        if (records[i].defined && !records[i].scrub)
          for (int c = 0; c < ETN_CLASSES; ++c) ((records[i].perr >> c) & 1 ? failing : clean) += 1;
      std::printf("note: %s: %s: %llu classes of event words with PERR and %llu without\n", b.options_.test.c_str(),
                  what.c_str(), static_cast<unsigned long long>(failing), static_cast<unsigned long long>(clean));
      if (!failing || !clean)
        b.fail(b.options_.test + ": " + what + ": " + std::to_string(failing) + " classes with PERR and " +
               std::to_string(clean) + " without, the case was not exercised");
    }

    void test_flip() {
      int64_t round = std::max<int64_t>(static_cast<int64_t>(b.options_.crossings) / 4, 60);
      begin();
      b.load_image(noisy_nodes(b.image_, b.options_.seed * 3 + 1), kImageBase,
                   "first model, node bits 15:13 set at random");
      b.idle(4);
      int first = b.model_.active_bank();
      flip_levels(first, 1, kDepth - 1, 0);
      b.set_run(true);
      b.start_stream();
      size_t mark = records.size();
      run_for(round);
      check_records("first bank, levels 1 and up");
      expect_mixed(mark, "first bank, levels 1 and up");

      // the other bank in the shadow, a double flip that parity misses, swap
      int second = 1 - first;
      b.load_image(noisy_nodes(b.partner_image_, b.options_.seed * 3 + 2), kPartnerBase, "partner model in the shadow");
      flip_levels(second, 1, kDepth - 1, 5);
      int slot = 7 % kSlotsPerCrossing;
      int engine = 1 % ETN_ENGINES;
      int index = pick_node(second, slot, engine, kDepth - 1);
      flip(second, engine, kDepth - 1, slot, index, 0);
      flip(second, engine, kDepth - 1, slot, index, 13);
      swap_next();
      mark = records.size();
      run_for(round);
      check_records("second bank, levels 1 and up");
      expect_mixed(mark, "second bank, levels 1 and up");

      // level 0 in each bank, made while it is the shadow
      flip_levels(first, 0, 0, 2);
      swap_next();
      run_for(round);
      check_records("first bank with level 0");
      flip_levels(second, 0, 0, 8);
      swap_next();
      run_for(round);
      end_run();
      report_watches(true, false);
      if (words_failing == 0) b.fail("parity_flip: no word with a parity failure");
    }

    // ===========================================================================
    // Scrubbing finds flips that no event visits
    // ===========================================================================
    // Level 0 of two trees always goes left, so no event reads their right
    // halves, and the flips are made there
    void test_scrub() {
      begin();
      ModelTables t = unpack_image(b.image_, b.shape_);
      const int trees[2][2] = {{1, ETN_ENGINES - 1}, {6, 0}};
      for (const auto& tree : trees) t.nodes[t.node_at(tree[0], tree[1], 0, 0)] = kCutPad;
      b.load_image(pack_image(t), kImageBase, "model with two trees left at level 0");
      b.idle(4);
      int bank = b.model_.active_bank();
      int deep = kDepth - 1;
      flip(bank, trees[0][1], 1, trees[0][0], 1, static_cast<int>(b.pick(kNodeStates)), "level 1 right node");
      flip(bank, trees[0][1], deep, trees[0][0], kPass - 1, static_cast<int>(b.pick(kNodeStates)),
           "rightmost node of the last level");
      flip(bank, trees[1][1], deep - 1, trees[1][0], (1 << (deep - 1)) - 1, static_cast<int>(b.pick(kNodeStates)),
           "rightmost node of level " + std::to_string(deep - 1));

      b.set_run(true);
      b.start_stream();
      run_for(20);
      uint64_t from = scrubs_taken[static_cast<size_t>(bank)];
      scrub_on(kParityOrbit / 2, kParityOrbit - 1);
      b.wait_until([&] { return scrubs_taken[static_cast<size_t>(bank)] >= from + kPass; },
                   static_cast<uint64_t>(kPass) * 4 * kParityOrbit * kPhases, "one pass of scrub crossings");
      quiet_counts(0);

      // every flip found within the first pass, and the capture is the first
      for (const Watch& watch : watches) {
        if (watch.by_event) b.fail("parity_scrub: " + watch.what + " read by an event crossing");
        if (watch.first_step < 0 || watch.first_step >= kPass)
          b.fail("parity_scrub: " + watch.what + " first read at scrub step " + std::to_string(watch.first_step) +
                 ", not within the first pass");
      }
      const Record* found = nullptr;
      for (const Record& r : records)
        if (r.scrub && r.perr && !found) found = &r;
      if (!found) {
        b.fail("parity_scrub: no scrub word with a parity failure");
      } else {
        uint32_t info = b.read(ETN_PERR_INFO);
        uint32_t want = (Checker::field(found->word, kBxLsb, 12)) | (static_cast<uint32_t>(found->perr) << 12) |
                        (static_cast<uint32_t>(bank) << 16) | (1u << 17) | (found->step << 24);
        if (info != want) b.fail("parity_scrub: PERR_INFO " + hex(info) + ", the first failing scrub word gives " + hex(want));
        uint32_t orbit = b.read(ETN_PERR_ORBIT);
        if (orbit != Checker::field(found->word, kOrbitLsb, 16))
          b.fail("parity_scrub: PERR_ORBIT " + hex(orbit) + ", the first failing scrub word gives " +
                 hex(Checker::field(found->word, kOrbitLsb, 16)));
        if (!(b.read(ETN_STATUS) & ETN_STATUS_PERR(bank))) b.fail("parity_scrub: STATUS.PERR of the bank clear");
        if (!(b.read(ETN_IRQ_STATUS) & ETN_IRQ_PERR)) b.fail("parity_scrub: IRQ_STATUS.PERR clear");
        if (b.read(ETN_ERR_PARITY) == 0) b.fail("parity_scrub: ERR_PARITY 0");
        if (ETN_SCRUB_PASS_OF(b.read(ETN_SCRUB_PASS), bank) == 0) b.fail("parity_scrub: no pass counted");
      }
      end_run();
      report_watches(false, true);
    }

    // ===========================================================================
    // A flip in a valid shadow bank found before its swap
    // ===========================================================================
    void test_shadow() {
      begin();
      b.load_with_shadow(kPartnerBase);
      int active = b.model_.active_bank();
      int shadow = 1 - active;
      b.swap_at(b.model_.orbit_count() + kFarOrbits);
      flip(shadow, ETN_ENGINES - 1, 1, 3, 1, static_cast<int>(b.pick(kNodeStates)), "level 1 row of the shadow");
      flip(shadow, 0, kDepth - 1, 8, kPass / 2, static_cast<int>(b.pick(kNodeStates)), "last level row of the shadow");
      scrub_on(4, kParityOrbit - 5);
      b.wait_until([&] { return scrubs_taken[static_cast<size_t>(shadow)] >= 2 * kPass; },
                   static_cast<uint64_t>(kPass) * 8 * kParityOrbit * kPhases, "two passes of the shadow");
      quiet_counts(ETN_SCRUB_EN | ETN_SCRUB_WINDOW(4, kParityOrbit - 5));
      uint32_t status = b.read(ETN_STATUS);
      if (!(status & ETN_STATUS_SWAP_PEND)) b.fail("parity_shadow: the swap is no longer pending");
      if (!(status & ETN_STATUS_PERR(shadow)) || (status & ETN_STATUS_PERR(active)))
        b.fail("parity_shadow: STATUS " + hex(status) + ", expected PERR of the shadow bank only");
      if (ETN_PERR_INFO_BANK(b.read(ETN_PERR_INFO)) != static_cast<uint32_t>(shadow) ||
          !ETN_PERR_INFO_SCRUB(b.read(ETN_PERR_INFO)))
        b.fail("parity_shadow: PERR_INFO does not name a scrub crossing of the shadow");
      for (const Record& r : records)
        if (r.perr && (r.bank != shadow || !r.scrub)) {
          b.fail("parity_shadow: a word of bank " + std::to_string(r.bank) + " with PERR, scrub " + std::to_string(r.scrub));
          break;
        }

      // LOAD into the shadow in cycle 0 of a scrub crossing that takes it,
      // and one while such a crossing is in flight, each waiting for its
      // cycle T_SCORE. Scrub crossings during the loads take the active bank.
      b.command(ETN_CTRL_ABORT);
      for (int round = 0; round < 2; ++round) {
        LoadSpec spec = b.spec_of(round ? b.image_ : b.partner_image_, round ? kReloadBase : kShadowBase,
                                  round ? "LOAD with a scrub crossing of the shadow in flight"
                                        : "LOAD in cycle 0 of a scrub crossing of the shadow");
        b.stage_load(spec);
        uint64_t c0 = b.next_shadow_scrub(kParityOrbit, 4, kParityOrbit - 5, b.write_lag() + kWriteDelay + 4, false);
        uint64_t w = c0 + (round ? 5 + b.pick(5) : 0);
        AxilWrite written = write_at(w, ETN_CTRL, (b.rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_LOAD);
        uint64_t start = b.model_.milestones().load_start;
        uint64_t want = c0 + static_cast<uint64_t>(t_score) + 1;
        if (start != want)
          b.fail(spec.label + ": the model starts the load in cycle " + std::to_string(start) + ", T_SCORE of the " +
                 "crossing of cycle 0 " + std::to_string(c0) + " gives " + std::to_string(want));
        read_at(want - 1, ETN_STATUS);
        read_at(want + 1, ETN_STATUS);
        uint64_t from = written.write_cycle;
        b.finish_load();
        settle();
        for (const Record& r : records)
          if (r.scrub && r.cycle0 > from && r.cycle0 < b.commit_cycle_ && r.bank != active)
            b.fail(spec.label + ": scrub crossing of cycle 0 " + std::to_string(r.cycle0) + " took the shadow during the load");
      }
      end_run();
      report_watches(false, true);
    }

    // ===========================================================================
    // Playback over the window
    // ===========================================================================
    void test_play() {
      begin();
      b.load_image(b.image_, kImageBase, "model");
      b.set_run(true);
      b.start_stream();
      // The window wraps and leaves out BX 1 only, so that both source
      // switches fall in it
      uint32_t window = ETN_SCRUB_EN | ETN_SCRUB_WINDOW(2, 0);
      b.write(ETN_SCRUB, window);
      run_for(2 * kParityOrbit);
      quiet_counts(window);

      PlaySetup setup = b.play_contig_setup(kParityPlayBase, 3 * kParityOrbit + 7, 2);
      b.play_store(setup);
      b.play_enable(setup);
      b.play_until([&] { return b.play_->source() && b.play_->taken() > 2 * setup.lines; },
                   static_cast<int64_t>(8 * setup.lines), "two playback frames");
      b.play_disable();
      b.play_until([&] { return !b.play_->source() && !b.play_->busy(); }, 400, "playback drain");
      run_for(2 * kParityOrbit);
      quiet_counts(0);

      uint64_t played = 0;
      uint64_t scrub_before = 0;
      uint64_t scrub_after = 0;
      bool seen_play = false;
      bool last_play = false;
      for (const Record& r : records) {
        bool from_play = r.have_word && Checker::field(r.word, kPlayBit, 1);
        uint64_t bx = Checker::field(r.word, kBxLsb, 12);
        if (from_play != last_play && bx == 1)
          b.fail("parity_play: the source switch at cycle 0 " + std::to_string(r.cycle0) +
                 " is at BX 1, outside the window, the case was not exercised");
        last_play = from_play;
        if (from_play) {
          ++played;
          seen_play = true;
          if (r.scrub || Checker::field(r.word, kStatusLsb, 3) == etn::kStatusScrub)
            b.fail("parity_play: playback crossing of cycle 0 " + std::to_string(r.cycle0) + " is a scrub crossing");
        } else if (r.scrub) {
          (seen_play ? scrub_after : scrub_before) += 1;
        }
      }
      std::printf("note: parity_play: %llu playback words, %llu scrub words before playback and %llu after\n",
                  static_cast<unsigned long long>(played), static_cast<unsigned long long>(scrub_before),
                  static_cast<unsigned long long>(scrub_after));
      if (played < 2 * setup.lines) b.fail("parity_play: fewer playback words than two frames");
      if (!scrub_before || !scrub_after) b.fail("parity_play: no scrub words on both sides of the playback");
      end_run();
    }

    // ===========================================================================
    // Swap in the middle of a pass, and a LOAD in the drain
    // ===========================================================================
    void test_swap_pass() {
      begin();
      b.load_image(b.image_, kImageBase, "model A");
      b.set_run(true);
      b.start_stream();
      run_for(5);
      b.load_image(b.partner_image_, kPartnerBase, "model B in the shadow");
      uint32_t window = ETN_SCRUB_EN | ETN_SCRUB_WINDOW(0, kParityOrbit / 2);
      b.write(ETN_SCRUB, window);

      // swaps at boundaries where the step of the active bank is inside a pass
      for (int swap = 0; swap < 3; ++swap) {
        run_for(kParityOrbit / 2 + static_cast<int64_t>(b.pick(kParityOrbit)));
        b.wait_until(
            [&] {
              uint32_t step = ETN_SCRUB_STEP_OF(b.model_.parity().scrub_step, b.model_.active_bank());
              return b.model_.bx() + 12 < kParityOrbit && (step & (kPass - 1)) != 0;
            },
            4 * kParityOrbit * kPhases, "room before the boundary with a pass under way");
        uint32_t steps = b.read(ETN_SCRUB_STEP);
        int active = b.model_.active_bank();
        std::printf("note: parity_swap_pass: swap %d with STEP%d %u and STEP%d %u\n", swap, active,
                    ETN_SCRUB_STEP_OF(steps, active), 1 - active, ETN_SCRUB_STEP_OF(steps, 1 - active));
        uint32_t orbit = b.next_orbit();
        b.swap_at(orbit);
        uint64_t boundary = b.next_boundary();
        read_at(boundary - 1, ETN_SCRUB_STEP);
        read_at(boundary + 1, ETN_SCRUB_STEP);
        read_at(boundary + 3, ETN_SCRUB_PASS);
        b.wait_swap();
        run_for(kParityOrbit / 3);
        b.read(ETN_SCRUB_PASS);
      }
      quiet_counts(window);

      // bank A fails in every crossing after an injected reload, then B is
      // swapped in and A reloaded while its last crossings are in flight
      int failing = 1 - b.model_.active_bank();
      LoadSpec injected_spec = b.spec_of(b.second_image_, kShadowBase, "injected reload of the shadow");
      b.write(ETN_PARITY_INJECT, ETN_INJECT_ARM | ETN_INJECT(node_row_word(0, 0, 2, 0), 1u));
      b.load(injected_spec);
      swap_next();
      run_for(kParityOrbit / 2);
      if (b.model_.active_bank() != failing) b.fail("parity_swap_pass: the injected bank is not active");
      LoadSpec clean = b.spec_of(b.image_, kReloadBase, "LOAD into the failing bank 20 cycles after the swap");
      b.stage_load(clean);
      b.wait_until([&] { return b.model_.bx() + 12 < kParityOrbit; }, kParityOrbit * kPhases, "room before the boundary");
      b.swap_at(b.next_orbit());
      uint64_t boundary = b.next_boundary();
      b.wait_until([&] { return !b.model_.swap_pending(); }, kSwapLimit, "swap to the clean bank");
      if (b.model_.milestones().boundary != boundary) b.fail("parity_swap_pass: swap at cycle " +
                                                              std::to_string(b.model_.milestones().boundary) +
                                                              ", planned " + std::to_string(boundary));
      AxilWrite written = write_at(boundary + 20, ETN_CTRL, (b.rw_[ETN_CTRL] & kCtrlRw) | ETN_CTRL_LOAD);
      // The last crossing of the bank may be a scrub crossing after the
      // swap, so its decision is taken from the start of the load
      uint64_t last = b.model_.milestones().load_start - 1;
      write_at(last + 1, ETN_IRQ_STATUS, ETN_IRQ_PERR);
      read_at(last + 4, ETN_STATUS);
      read_at(last + 6, ETN_PERR_INFO);
      uint32_t status = b.read(ETN_STATUS);
      if (!(status & ETN_STATUS_PERR(failing)))
        b.fail("parity_swap_pass: STATUS.PERR of the bank being loaded clear before its commit (" + hex(status) + ")");
      if (!(b.read(ETN_IRQ_STATUS) & ETN_IRQ_PERR))
        b.fail("parity_swap_pass: IRQ_STATUS.PERR clear after a failure decided in the cycle before its W1C");
      uint32_t info = b.read(ETN_PERR_INFO);
      if (ETN_PERR_INFO_BANK(info) != static_cast<uint32_t>(failing))
        b.fail("parity_swap_pass: PERR_INFO " + hex(info) + " does not name the failing bank");
      std::printf("note: parity_swap_pass: swap at cycle %llu, LOAD in cycle %llu, last decision of the old bank in "
                  "cycle %llu, W1C of PERR in cycle %llu\n",
                  static_cast<unsigned long long>(boundary), static_cast<unsigned long long>(written.write_cycle),
                  static_cast<unsigned long long>(last), static_cast<unsigned long long>(last + 1));
      b.finish_load();
      b.idle(4);
      status = b.read(ETN_STATUS);
      if (status & ETN_STATUS_PERR(failing))
        b.fail("parity_swap_pass: STATUS.PERR of the reloaded bank still set after its commit (" + hex(status) + ")");
      quiet_counts(window);
      end_run();
    }

    // ===========================================================================
    // Counters in the first cycle after a reset in mid-traffic
    // ===========================================================================
    void test_reset() {
      const uint32_t addrs[] = {ETN_ERR_SHORT, ETN_ERR_LONG,     ETN_ERR_LATE,      ETN_ERR_MISSING,   ETN_ERR_EXTRA,
                                ETN_ERR_STRAY, ETN_ERR_ORBIT,    ETN_ERR_PLAY,      ETN_SPY_SKIPPED,   ETN_RATE_SEQ,
                                ETN_RATE_COUNT(0), ETN_RATE_COUNT(1), ETN_RATE_COUNT(2), ETN_RATE_COUNT(3),
                                ETN_ORBIT_COUNT, ETN_SPY_FRAME,  ETN_PLAY_FRAME,    ETN_BX_STATUS,     ETN_ERR_PARITY,
                                ETN_SCRUB_STEP, ETN_SCRUB_PASS,  ETN_PERR_INFO,     ETN_PERR_ORBIT,    ETN_SCRUB,
                                ETN_PARITY_INJECT, ETN_STATUS,   ETN_IRQ_STATUS};
      begin();
      b.start_stream();
      LoadSpec spec = b.good_load();
      for (int c = 0; c < ETN_CLASSES; ++c) set_bits(spec.image.data(), 2 * 128 + 18 * c, 18, 0x20000u);
      refresh_crc(spec.image);
      b.count_traffic(spec, kParityPlayBase, true);

      // failures of both kinds, a pass and the capture, then a reset in a window
      b.write(ETN_PARITY_INJECT, ETN_INJECT_ARM | ETN_INJECT(node_row_word(kDepth - 1, 0, 4, 3), 3u));
      b.load_image(b.second_image_, kShadowBase, "injected shadow");
      swap_next();
      uint32_t first = 10;
      uint32_t last = 30;
      scrub_on(first, last);
      b.wait_until([&] { return ETN_SCRUB_PASS_OF(b.model_.parity().scrub_pass, b.model_.active_bank()) > 0; },
                   static_cast<uint64_t>(kPass) * 4 * kParityOrbit * kPhases, "a pass");
      b.wait_until([&] { uint32_t bx = b.model_.bx(); return bx >= first + 3 && bx <= last - 3; }, 4 * kParityOrbit * kPhases,
                   "a crossing in the window");
      b.idle(b.pick(kPhases));
      if (b.model_.counters().parity_failures == 0) b.fail("parity_reset: no parity failure before the reset");
      std::printf("note: parity_reset: %u parity failures, SCRUB_PASS %s before the reset at BX %u\n",
                  b.model_.counters().parity_failures, hex(b.model_.parity().scrub_pass).c_str(), b.model_.bx());
      check_records("before reset");
      idle_port();
      uint64_t released = 0;
      std::vector<ReadHandle> reads;
      b.reset(kResetCycles, [&] {
        released = b.cycle_;
        for (uint32_t addr : addrs) {
          reads.push_back(b.axil_.read(addr, 0));
          reads.back()->r_hold = 0;
        }
      });
      b.wait_until([&] { return reads.back()->done; }, kAccessLimit, "reads after reset");
      if (!reads.front()->ar_done || reads.front()->ar_cycle != released)
        b.fail("parity_reset: the first read after reset was accepted at cycle " + std::to_string(reads.front()->ar_cycle) +
               ", not in the first cycle " + std::to_string(released));
      for (const ReadHandle& read : reads) {
        std::string name = find_reg(read->addr)->name;
        uint32_t expect = read->addr == ETN_STATUS || read->addr == ETN_IRQ_STATUS ? read->expected : 0;
        if (read->rdata != expect)
          b.fail("parity_reset: " + name + " reads " + hex(read->rdata) + " at cycle " + std::to_string(read->ar_cycle) +
                 " after reset, expected " + hex(expect));
      }
      std::printf("note: parity_reset: %zu registers read from cycle %llu, the first after the reset\n", reads.size(),
                  static_cast<unsigned long long>(reads.front()->ar_cycle));

      // after the reset the steps start again from 0
      begin();
      b.load_image(b.image_, kImageBase, "model after the reset");
      b.set_run(true);
      b.start_stream();
      scrub_on(first, last);
      run_for(2 * kParityOrbit);
      quiet_counts(0);
      end_run();
    }

    // ===========================================================================
    // PARITY_INJECT end to end
    // ===========================================================================
    void test_inject() {
      begin();
      b.irq_check_ = true;

      // ARM kept by a LOAD that is ignored, taken by a PARAM load
      b.load_image(b.image_, kImageBase, "clean model");
      LoadSpec spec = b.spec_of(b.second_image_, kShadowBase, "load with a second LOAD and an injection written in it");
      b.begin_load(spec);
      b.wait_until([&] { return b.mem_.loader_beats() >= 20; }, kLoadLimit, "first beats");
      uint32_t word = node_row_word(kDepth - 1, 0, 2, kPass / 2 + 1);
      arm(word, 0x5u);
      b.command(ETN_CTRL_LOAD);
      b.finish_load();
      if (!(b.read(ETN_PARITY_INJECT) & ETN_INJECT_ARM)) b.fail("parity_inject: ARM cleared by an ignored LOAD");
      b.command(ETN_CTRL_LOAD | ETN_CTRL_ABORT);
      b.idle(4);
      if (!(b.read(ETN_PARITY_INJECT) & ETN_INJECT_ARM)) b.fail("parity_inject: ARM cleared by a write of LOAD and ABORT");
      LoadSpec param = b.spec_of(b.image_, kImageBase + 8, "PARAM load with ARM set");
      b.load(param);
      if (b.read(ETN_PARITY_INJECT) & ETN_INJECT_ARM) b.fail("parity_inject: ARM still set after a PARAM load");

      // injection into a node row of the last level, found by scrubbing. The
      // lanes above ENGINES at the reduced builds must have no effect.
      arm(word, 0x5u | (ETN_ENGINES < 8 ? 0xFFu << ETN_ENGINES : 0u));
      b.set_run(false);
      b.load_image(b.image_, kReloadBase, "injected load");
      b.wait_activation();
      if (b.read(ETN_PARITY_INJECT) & ETN_INJECT_ARM) b.fail("parity_inject: ARM still set after the injected load");
      int bank = b.model_.active_bank();
      b.write(ETN_IRQ_ENABLE, ETN_IRQ_PERR);
      b.set_run(true);
      b.start_stream();
      scrub_on(0, kParityOrbit / 2);
      b.wait_until([&] { return b.model_.counters().parity_failures > 2; },
                   static_cast<uint64_t>(kPass) * 4 * kParityOrbit * kPhases, "failures of the injected row");
      quiet_counts(b.rw_[ETN_SCRUB]);
      if (!b.irq_) b.fail("parity_inject: irq low with PERR set and enabled");
      uint32_t info = b.read(ETN_PERR_INFO);
      if (ETN_PERR_INFO_BANK(info) != static_cast<uint32_t>(bank)) b.fail("parity_inject: PERR_INFO " + hex(info));

      // a level 0 row, so that every crossing fails: the W1C of PERR and the
      // clear of ERR_PARITY written at every phase, each read back
      arm(node_row_word(0, 0, 1, 0), 1u);
      b.set_run(false);
      b.load_image(b.second_image_, kShadowBase, "load with a level 0 row injected");
      b.wait_activation();
      b.write(ETN_IRQ_ENABLE, ETN_IRQ_PERR);
      b.set_run(true);
      run_for(8);
      for (int phase = 0; phase < kPhases; ++phase) {
        uint64_t at = b.next_phase0() + 4 * kPhases + static_cast<uint64_t>(phase);
        write_at(at, ETN_IRQ_STATUS, ETN_IRQ_PERR);
        read_at(at + 3, ETN_IRQ_STATUS);
        read_at(at + 5, ETN_PERR_INFO);
        at = b.next_phase0() + 4 * kPhases + static_cast<uint64_t>(phase);
        write_at(at, ETN_ERR_PARITY, 0);
        read_at(at + 2, ETN_ERR_PARITY);
        run_for(1 + static_cast<int64_t>(b.pick(3)));
      }

      // a word outside the node rows injects nothing, and two reloads clear
      // the sticky bits of both banks at their commits
      arm(static_cast<uint32_t>(leaf_row_word(b.shape_) + 3), 0xFFu);
      b.set_run(false);
      b.load_image(b.second_image_, kShadowBase, "load with a leaf row injected");
      b.wait_activation();
      b.set_run(true);
      run_for(kParityOrbit);
      read_parity(false);
      b.set_run(false);
      b.load_image(b.image_, kImageBase, "clean reload of the injected bank");
      b.wait_activation();
      b.set_run(true);
      b.idle(4);
      uint32_t status = b.read(ETN_STATUS);
      if (status & (ETN_STATUS_PERR0 | ETN_STATUS_PERR1))
        b.fail("parity_inject: STATUS " + hex(status) + " after reloading both banks, expected PERR0 and PERR1 clear");
      uint32_t count = b.read(ETN_ERR_PARITY);
      run_for(kParityOrbit);
      settle();
      if (b.read(ETN_ERR_PARITY) != count) b.fail("parity_inject: ERR_PARITY moved after the clean reloads");
      quiet_counts(0);
      end_run();
      b.irq_report("parity_inject");
    }

    // ===========================================================================
    // Crossings of an invalid bank
    // ===========================================================================
    void test_invalid() {
      begin();
      for (int bank = 0; bank < 2; ++bank)
        for (int level = 0; level < kDepth; ++level) flip(bank, level % ETN_ENGINES, level, level, 0, level % kNodeStates);
      scrub_on(0, kParityOrbit - 1);
      b.set_run(true);
      b.start_stream();
      run_for(3 * kParityOrbit);
      quiet_counts(b.rw_[ETN_SCRUB]);
      if (b.read(ETN_ERR_PARITY) != 0) b.fail("parity_invalid: ERR_PARITY counted before the first load");

      // the first load, injected, targets bank 1 while crossings take bank 0
      arm(node_row_word(0, 0, 5, 0), 1u);
      LoadSpec spec = b.spec_of(b.image_, kImageBase, "first load, injected");
      b.begin_load(spec);
      while (b.load_running_) {
        if (b.axil_.reads_idle()) b.axil_.read(ETN_ERR_PARITY);
        step();
      }
      b.wait_activation();
      settle();
      for (const Record& r : records)
        if (r.cycle0 < b.commit_cycle_ && r.defined) b.fail("parity_invalid: MODEL set before the first commit");
      run_for(kParityOrbit);
      settle();
      if (b.read(ETN_ERR_PARITY) == 0) b.fail("parity_invalid: no failure counted after the injected commit");

      // a load of the shadow: its bank is invalid and scrub crossings take A
      int active = b.model_.active_bank();
      LoadSpec shadow = b.spec_of(b.partner_image_, kPartnerBase, "load of the shadow");
      uint64_t from = b.cycle_;
      b.load(shadow);
      settle();
      for (const Record& r : records)
        if (r.cycle0 > from && r.cycle0 < b.commit_cycle_ && r.bank != active)
          b.fail("parity_invalid: crossing of cycle 0 " + std::to_string(r.cycle0) + " took the shadow during its load");
      end_run();
    }

    // ===========================================================================
    // Windows, writes at every phase and a reset in a window
    // ===========================================================================
    struct ScrubWrite {
      uint64_t cycle;
      uint32_t value;
    };
    std::vector<ScrubWrite> scrub_writes;

    AxilWrite scrub_at(uint64_t cycle, uint32_t value) {
      AxilWrite written = write_at(cycle, ETN_SCRUB, value);
      scrub_writes.push_back({written.write_cycle, value});
      return written;
    }

    uint32_t scrub_in_force(uint64_t c0) const {
      uint32_t value = 0;
      for (const ScrubWrite& write : scrub_writes)
        if (write.cycle < c0) value = write.value;
      return value;
    }

    void scrub_now(uint32_t value) { scrub_at(b.cycle_ + b.write_lag() + kWriteDelay + 2, value); }

    static bool inside(uint32_t value, uint32_t bx) {
      uint32_t first = value & 0xFFFu;
      uint32_t last = (value >> 16) & 0xFFFu;
      return (value & ETN_SCRUB_EN) && (first <= last ? bx >= first && bx <= last : bx >= first || bx <= last);
    }

    // Cycle 0 of the first crossing at least three ahead whose BX and the
    // next one's pass the test
    uint64_t crossing_ahead(const std::function<bool(uint32_t, uint32_t)>& wanted) const {
      uint64_t c0 = b.next_phase0() + 3 * kPhases;
      uint32_t bx = (b.model_.bx() + 4) % kParityOrbit;
      for (uint32_t n = 0; n < 2 * kParityOrbit; ++n, c0 += kPhases, bx = (bx + 1) % kParityOrbit)
        if (wanted(bx, (bx + 1) % kParityOrbit)) return c0;
      throw std::logic_error("no crossing of the kind ahead");
    }

    void check_windows(uint64_t after) {
      uint64_t compared = 0;
      for (const Record& r : records) {
        if (r.cycle0 <= after || !r.have_word) continue;
        uint32_t value = scrub_in_force(r.cycle0);
        uint32_t bx = static_cast<uint32_t>(Checker::field(r.word, kBxLsb, 12));
        bool want = inside(value, bx) && !Checker::field(r.word, kPlayBit, 1);
        bool seen = Checker::field(r.word, kStatusLsb, 3) == etn::kStatusScrub;
        ++compared;
        if (seen != want)
          fault("crossing of cycle 0 " + std::to_string(r.cycle0) + " at BX " + std::to_string(bx) + ": STATUS " +
                (seen ? "SCRUB" : "not SCRUB") + ", SCRUB " + hex(value) + " in force gives " + (want ? "SCRUB" : "not"));
      }
      std::printf("note: parity_window: %llu words against the SCRUB writes in force at their cycle 0\n",
                  static_cast<unsigned long long>(compared));
    }

    void test_window() {
      begin();
      b.load_image(b.image_, kImageBase, "model");
      b.set_run(true);
      b.start_stream();
      run_for(5);
      uint64_t checked_from = b.cycle_;
      scrub_at(b.next_phase0() + 3 * kPhases + 4, ETN_SCRUB_EN | ETN_SCRUB_WINDOW(kParityOrbit - 6, 4));
      run_for(2 * kParityOrbit);

      // EN, then the window, written at every phase of cycle 0 to 9 of a
      // crossing whose next one changes by it
      for (int phase = 0; phase < kPhases; ++phase) {
        uint32_t value = scrub_in_force(UINT64_MAX);
        uint64_t c0 = crossing_ahead([&](uint32_t, uint32_t next) { return inside(value, next); });
        scrub_at(c0 + static_cast<uint64_t>(phase), value ^ ETN_SCRUB_EN);
        run_for(2);
        scrub_now(value);
        run_for(1);
      }
      for (int phase = 0; phase < kPhases; ++phase) {
        uint32_t value = scrub_in_force(UINT64_MAX);
        uint32_t target = 0;
        uint64_t c0 = crossing_ahead([&](uint32_t, uint32_t next) {
          target = next;
          return !inside(value, next);
        });
        scrub_at(c0 + static_cast<uint64_t>(phase), ETN_SCRUB_EN | ETN_SCRUB_WINDOW(target, (target + 2) % kParityOrbit));
        run_for(4);
        scrub_now(value);
        run_for(1);
      }
      run_for(kParityOrbit);

      // windows of one BX, at BX 0 and inside the orbit
      for (uint32_t bx : {0u, static_cast<uint32_t>(kParityOrbit / 2)}) {
        scrub_now(ETN_SCRUB_EN | ETN_SCRUB_WINDOW(bx, bx));
        run_for(kParityOrbit + 4);
      }

      // swap at BX 0 inside the wrapping window
      b.load_image(b.partner_image_, kPartnerBase, "shadow model");
      scrub_now(ETN_SCRUB_EN | ETN_SCRUB_WINDOW(kParityOrbit - 3, 2));
      uint32_t orbit = b.next_orbit();
      b.swap_at(orbit);
      uint64_t boundary = b.next_boundary();
      b.wait_swap();
      settle();
      check_windows(checked_from);
      // The alternation bit toggles in the last crossing before the boundary
      // and A and S trade places at it, so the BX 0 crossing takes the same
      // bank as that one. With the old banks it would take the other.
      const Record* before = nullptr;
      const Record* after = nullptr;
      for (const Record& r : records) {
        if (r.cycle0 + kPhases == boundary) before = &r;
        if (r.cycle0 == boundary) after = &r;
      }
      auto shown_bank = [](const Record& r) { return r.have_word ? (r.word[kBankBit / 8] >> (kBankBit % 8)) & 1 : r.bank; };
      if (!before || !after || !before->have_word || !after->have_word)
        b.fail("parity_window: no words of the crossings around the swap boundary");
      else {
        if (!before->scrub || !after->scrub) b.fail("parity_window: a crossing around the swap boundary is not a scrub crossing");
        if (shown_bank(*after) != shown_bank(*before)) b.fail("parity_window: bank of the BX 0 crossing of the swap");
      }

      // reset in a crossing of the window, the scrub registers read in the
      // first cycle after it
      b.wait_until([&] { return b.model_.bx() == kParityOrbit - 2 && b.model_.phase() == 3; }, 2 * kParityOrbit * kPhases,
                   "a crossing in the window");
      check_records("before reset");
      idle_port();
      std::vector<ReadHandle> reads;
      uint64_t released = 0;
      b.reset(3, [&] {
        released = b.cycle_;
        for (uint32_t addr : {ETN_SCRUB, ETN_SCRUB_STEP, ETN_SCRUB_PASS, ETN_ERR_PARITY, ETN_PERR_INFO}) {
          reads.push_back(b.axil_.read(addr, 0));
          reads.back()->r_hold = 0;
        }
      });
      b.wait_until([&] { return reads.back()->done; }, kAccessLimit, "reads after reset");
      if (reads.front()->ar_cycle != released)
        b.fail("parity_window: the first read after reset was accepted at cycle " +
               std::to_string(reads.front()->ar_cycle) + ", not in the first cycle " + std::to_string(released));
      for (const ReadHandle& read : reads)
        if (read->rdata != 0)
          b.fail("parity_window: " + std::string(find_reg(read->addr)->name) + " reads " + hex(read->rdata) + " after reset");
      scrub_writes.push_back({b.cycle_ - 1, 0});
      begin();
      b.load_image(b.image_, kImageBase, "model after the reset");
      b.set_run(true);
      b.start_stream();
      uint64_t relocked = b.cycle_;
      run_for(kParityOrbit + 5);
      settle();
      check_windows(relocked);
      end_run();
    }

    // ===========================================================================
    // Random run
    // ===========================================================================
    enum Kind {
      kShadowFlips, kInjectedLoads, kCleanLoads, kSwaps, kWindows, kScrubOff, kPerrClears, kCounterClears, kResets,
      kRunChanges, kEventFailures, kScrubFailures, kPasses, kKinds
    };
    std::array<uint64_t, kKinds> done{};

    void random_flip() {
      int shadow = 1 - b.model_.active_bank();
      if (!b.model_.bank_valid(shadow) || b.model_.load_running()) return;
      // scrub crossings of the shadow stop first, so that one is never in flight
      uint32_t saved = b.rw_[ETN_SCRUB];
      if (saved & ETN_SCRUB_EN) scrub_off();
      int level = static_cast<int>(b.pick(kDepth));
      flip(shadow, static_cast<int>(b.pick(ETN_ENGINES)), level, static_cast<int>(b.pick(kSlotsPerCrossing)),
           static_cast<int>(b.pick(1u << level)), static_cast<int>(b.pick(kNodeStates)));
      if (saved & ETN_SCRUB_EN) b.write(ETN_SCRUB, saved);
      ++done[kShadowFlips];
    }

    void random_load() {
      const std::vector<uint8_t>* sources[] = {&b.image_, &b.second_image_, &b.partner_image_};
      const uint32_t bases[] = {kImageBase, kShadowBase, kPartnerBase, kReloadBase};
      bool injected = b.chance(50);
      if (injected) {
        int level = static_cast<int>(b.pick(kDepth));
        uint32_t word = b.chance(85) ? node_row_word(level, static_cast<int>(b.pick(kGroups)),
                                                   static_cast<int>(b.pick(kSlotsPerCrossing)),
                                                   static_cast<int>(b.pick(1u << level)))
                                   : static_cast<uint32_t>(b.pick(static_cast<uint64_t>(b.shape_.words())));
        arm(word, static_cast<uint32_t>(1 + b.pick(255)));
      }
      if (b.chance(30)) b.set_run(false);
      b.load(b.spec_of(*sources[b.pick(3)], bases[b.pick(4)], injected ? "random injected load" : "random load"));
      if (b.model_.activating()) b.wait_activation();
      ++done[injected ? kInjectedLoads : kCleanLoads];
      b.write(ETN_IRQ_ENABLE, ETN_IRQ_PERR | ETN_IRQ_LOAD_DONE);
      if (!(b.rw_[ETN_CTRL] & ETN_CTRL_RUN)) b.set_run(true);
    }

    void random_window() {
      uint32_t first = static_cast<uint32_t>(b.pick(kParityOrbit));
      uint32_t last = static_cast<uint32_t>(b.pick(kParityOrbit));
      b.write(ETN_SCRUB, ETN_SCRUB_EN | ETN_SCRUB_WINDOW(first, last));
      ++done[kWindows];
    }

    void test_random() {
      begin();
      b.irq_check_ = true;
      check_trig = false;
      b.load_image(b.image_, kImageBase, "first model");
      b.write(ETN_IRQ_ENABLE, ETN_IRQ_PERR | ETN_IRQ_LOAD_DONE);
      b.set_run(true);
      b.start_stream();
      uint64_t begin_cycle = b.cycle_;
      uint64_t length = b.options_.crossings * kPhases;

      // The run goes on past its length, up to three times it, until every
      // kind of action has occurred. A load at the default build takes about
      // a thousand crossings, so resets are rare there.
      auto actions_done = [&] {
        for (int kind = 0; kind < kEventFailures; ++kind)
          if (!done[static_cast<size_t>(kind)]) return false;
        return true;
      };
      while (b.cycle_ - begin_cycle < length || (!actions_done() && b.cycle_ - begin_cycle < 3 * length)) {
        run_for(1 + static_cast<int64_t>(b.pick(3 * kParityOrbit)));
        b.idle(b.pick(kPhases));
        idle_port();
        switch (b.pick(12)) {
          case 0:
          case 1: random_flip(); break;
          case 2:
          case 3: random_load(); break;
          case 4:
            if (b.model_.bank_valid(1 - b.model_.active_bank())) {
              swap_next();
              ++done[kSwaps];
            }
            break;
          case 5:
          case 6: random_window(); break;
          case 7:
            scrub_off();
            ++done[kScrubOff];
            break;
          case 8:
            b.write(ETN_IRQ_STATUS, ETN_IRQ_PERR);
            ++done[kPerrClears];
            break;
          case 9:
            b.write(ETN_ERR_PARITY, 0);
            ++done[kCounterClears];
            break;
          case 10:
            b.set_run(!(b.rw_[ETN_CTRL] & ETN_CTRL_RUN));
            ++done[kRunChanges];
            break;
          default:
            if (b.chance(25)) {
              check_records("before reset");
              b.reset(2 + static_cast<int>(b.pick(8)));
              ++done[kResets];
              begin();
              b.write(ETN_IRQ_ENABLE, ETN_IRQ_PERR | ETN_IRQ_LOAD_DONE);
              b.load_image(b.image_, kImageBase, "model after a reset");
              b.set_run(true);
              b.start_stream();
            } else {
              read_parity(false);
            }
            break;
        }
      }
      end_run();
      for (const Record& r : records) {
        if (r.perr && r.scrub) ++done[kScrubFailures];
        if (r.perr && !r.scrub) ++done[kEventFailures];
        if (r.scrub && r.defined && (r.step & (kPass - 1)) == kPass - 1) ++done[kPasses];
      }
      const char* const names[kKinds] = {"shadow flips", "injected loads", "clean loads", "swaps", "windows",
                                         "scrub stops", "PERR clears", "ERR_PARITY clears", "resets", "RUN changes",
                                         "event failures", "scrub failures", "passes"};
      std::string counts;
      std::string missed;
      for (int kind = 0; kind < kKinds; ++kind) {
        counts += std::string(kind ? ", " : "") + std::to_string(done[static_cast<size_t>(kind)]) + " " + names[kind];
        if (!done[static_cast<size_t>(kind)]) missed += std::string(missed.empty() ? "" : ", ") + names[kind];
      }
      std::printf("note: parity_random: %llu crossings of run time (length %llu) with %s\n",
                  static_cast<unsigned long long>((b.cycle_ - begin_cycle) / kPhases),
                  static_cast<unsigned long long>(b.options_.crossings), counts.c_str());
      b.irq_report("parity_random");
      if (!missed.empty()) b.fail("parity_random: no " + missed + ", the case was not exercised");
    }

    // ===========================================================================
    // Flips of the active bank under traffic
    // ===========================================================================
    // A crossing reads its bank from its cycle 11 to its cycle T_SCORE. A flip
    // or restore made between two of those cycles may be read or not, so each
    // class of such a crossing may show either outcome, and the PERR registers
    // must then follow the PERR that its word shows.
    struct LiveNode {
      int engine = 0;
      int level = 0;
      int slot = 0;
      int index = 0;
      int bit = 0;
    };
    struct Held {
      uint32_t addr;
      uint64_t cycle;  // AR handshake
      uint32_t expected;
      uint32_t mask;
      uint32_t resp;
      uint32_t rdata = 0;
      uint32_t rresp = 0;
      bool done = false;
    };
    struct Clear {
      uint64_t cycle;  // write cycle
      bool counter;    // ERR_PARITY, otherwise the PERR bit of IRQ_STATUS
    };
    struct Account {
      uint32_t counter = 0;
      bool irq = false;
      std::array<bool, 2> sticky{};
      uint32_t info = 0;
      uint32_t orbit = 0;
    };

    bool live = false;
    std::vector<Held> held;
    std::map<const AxilRead*, size_t> held_open;
    size_t next_held = 0;
    std::vector<Clear> clears;
    uint64_t live_flips = 0;
    uint64_t live_restores = 0;
    std::array<uint64_t, 2> bit_values{};  // flips of a stored 0 and of a stored 1
    uint32_t live_levels = 0;
    uint32_t live_engines = 0;
    uint32_t live_slots = 0;
    uint64_t words_straddling = 0;  // reads straddle a flip or restore
    uint64_t words_split = 0;       // of those, with a class that the node decides
    uint64_t took_with = 0;
    uint64_t took_without = 0;
    uint64_t words_early = 0;       // flip in cycles 0 to 10, compared exactly
    std::array<uint64_t, 5> held_checked{};
    uint64_t held_moved = 0;
    uint64_t perr_clears = 0;
    uint64_t counter_clears = 0;

    static int held_index(uint32_t addr) {
      for (int i = 0; i < 5; ++i)
        if (kPerrRegs[i] == addr) return i;
      return -1;
    }

    // Score, class bit, PERR bit and trigger bit of class c
    static std::array<uint64_t, 4> class_fields(const Outcome& out, int c, bool trig_known, bool unmasked) {
      uint64_t classes = (out.classes >> c) & 1u;
      uint64_t perr = (out.perr >> c) & 1u;
      uint64_t trig = trig_known && unmasked ? classes & ~perr & 1u : 0;
      return {static_cast<uint32_t>(out.scores[static_cast<size_t>(c)]) & 0x3FFFFu, classes, perr, trig};
    }

    static std::string fields_text(const std::array<uint64_t, 4>& fields) {
      return "SCORE " + hex(fields[0]) + " CLASS " + std::to_string(fields[1]) + " PERR " + std::to_string(fields[2]) +
             " TRIG " + std::to_string(fields[3]);
    }

    // A word that the model marks as read during a change of its bank
    void check_live(Record& r, const std::string& where) {
      const Version* before = nullptr;
      std::vector<const Version*> between;
      for (const Version& version : versions[static_cast<size_t>(r.bank)]) {
        if (version.cycle < r.cycle0 + kFirstRead) before = &version;
        else if (version.cycle < r.cycle0 + static_cast<uint64_t>(t_score)) between.push_back(&version);
      }
      if (!before || before->image < 0) {
        fault(where + ": MODEL set with no commit into the bank");
        return;
      }
      if (between.size() > 1) throw std::logic_error(where + ": two changes of the bank while the crossing reads it");
      const ModelTables& t = tables[static_cast<size_t>(before->image)];
      std::vector<int16_t> features = r.scrub ? std::vector<int16_t>(ETN_FEATURES, 0) : r.features;
      Outcome without = evaluate(t, before->flips, features, r.scrub, r.step, false);
      Outcome with = between.empty() ? without : evaluate(t, between.front()->flips, features, r.scrub, r.step, false);
      if (r.perr != with.perr)
        fault(where + ": the model gives PERR " + hex(r.perr) + ", the tables and flips give " + hex(with.perr));
      if (with.perr) ++words_failing;
      ++(between.empty() ? words_early : words_straddling);

      bool unmasked = Checker::field(r.word, kRunBit, 1) && Checker::field(r.word, kStatusLsb, 3) == etn::kStatusValid;
      bool trig_known = check_trig && r.prescale_one;
      if (trig_known) ++trig_checked;
      bool split = false;
      bool matched = true;
      for (int c = 0; c < 4; ++c) {
        std::array<uint64_t, 4> seen = {Checker::field(r.word, kScoreLsb + 18 * c, 18), Checker::field(r.word, kClassLsb + c, 1),
                                        Checker::field(r.word, kPerrLsb + c, 1),
                                        trig_known ? Checker::field(r.word, kTrigLsb + c, 1) : 0};
        std::array<uint64_t, 4> want = class_fields(with, c, trig_known, unmasked);
        std::array<uint64_t, 4> other = class_fields(without, c, trig_known, unmasked);
        if (want != other) split = true;
        if (seen == want) {
          if (want != other) ++took_with;
        } else if (seen == other) {
          ++took_without;
        } else {
          matched = false;
          fault(where + ": class " + std::to_string(c) + " shows " + fields_text(seen) + ", the path read gives " +
                fields_text(want) + (want != other ? " or, without the change in flight, " + fields_text(other) : ""));
        }
      }
      if (split) ++words_split;
      if (matched) r.shown_perr = static_cast<uint8_t>(Checker::field(r.word, kPerrLsb, 4));
    }

    // Reads of the PERR registers are compared once the words they count are
    // out, so their checks wait in held. The clears are logged for the account.
    void hold_reads() {
      b.axil_.on_read_accept([this](AxilRead& read, uint64_t cycle) {
        b.expect_read(read, cycle);
        if (held_index(read.addr) < 0 || !read.check) return;
        held_open[&read] = held.size();
        held.push_back({read.addr, cycle, read.expected, read.mask, read.expected_resp});
        read.check = false;
      });
      b.axil_.on_read_done([this](AxilRead& read, uint64_t cycle) {
        auto open = held_open.find(&read);
        if (open != held_open.end()) {
          Held& entry = held[open->second];
          entry.rdata = read.rdata;
          entry.rresp = read.rresp;
          entry.done = !read.aborted;
          held_open.erase(open);
        }
        b.check_read(read, cycle);
      });
      b.after_accept_ = [this](const AxilWrite& write, uint64_t) {
        if (write.addr == ETN_ERR_PARITY && write_effect(write, 0).action) clears.push_back({write.write_cycle, true});
        if (write.addr == ETN_IRQ_STATUS && (write_effect(write, 0).cleared & ETN_IRQ_PERR))
          clears.push_back({write.write_cycle, false});
      };
    }

    // The PERR registers as a read accepted in cycle r returns them, from the
    // words checked so far, each failure taken with the model's PERR or with
    // the PERR that its word showed
    Account account(uint64_t r, bool shown) const {
      Account a;
      uint64_t reset = 0;
      std::array<uint64_t, 2> commit{};
      for (const Event& event : events) {
        if (event.cycle >= r) break;
        if (event.bank < 0) reset = event.cycle + 1;
        else commit[static_cast<size_t>(event.bank)] = event.cycle + 1;
      }
      uint64_t counted_from = reset;
      for (const Clear& clear : clears)
        if (clear.counter && clear.cycle < r && clear.cycle >= reset) counted_from = std::max(counted_from, clear.cycle - 1);

      // A W1C in the cycle of a raise leaves the bit set and lets the failure be captured
      uint64_t count = 0;
      size_t next_clear = 0;
      for (size_t i = 0; i < next_record; ++i) {
        const Record& record = records[i];
        uint8_t perr = shown ? record.shown_perr : record.perr;
        uint64_t decided = record.cycle0 + static_cast<uint64_t>(t_score);
        if (decided + 2 > r) break;
        if (!record.defined || !perr || decided < reset) continue;
        uint64_t raise = decided + 1;
        for (; next_clear < clears.size() && clears[next_clear].cycle < raise; ++next_clear)
          if (!clears[next_clear].counter) a.irq = false;
        bool was_set = a.irq;
        bool cleared_now = false;
        for (; next_clear < clears.size() && clears[next_clear].cycle == raise; ++next_clear)
          if (!clears[next_clear].counter) cleared_now = true;
        if (!was_set || cleared_now) {
          bool scrub = record.scrub;
          a.info = static_cast<uint32_t>(Checker::field(record.model_word, kBxLsb, 12)) | (static_cast<uint32_t>(perr) << 12) |
                   (static_cast<uint32_t>(record.bank) << 16) | (scrub ? 1u << 17 : 0u) | ((scrub ? record.step : 0u) << 24);
          a.orbit = static_cast<uint32_t>(Checker::field(record.model_word, kOrbitLsb, 16));
        }
        a.irq = true;
        if (decided >= counted_from) ++count;
        if (raise >= commit[static_cast<size_t>(record.bank & 1)]) a.sticky[static_cast<size_t>(record.bank & 1)] = true;
      }
      for (; next_clear < clears.size() && clears[next_clear].cycle < r; ++next_clear)
        if (!clears[next_clear].counter && clears[next_clear].cycle >= reset) a.irq = false;
      a.counter = static_cast<uint32_t>(std::min<uint64_t>(count, kCounterMax));
      return a;
    }

    // Held reads against the account, those whose words are all out, or every one at the end
    void check_held(bool last) {
      for (; next_held < held.size(); ++next_held) {
        const Held& h = held[next_held];
        if (!last && (!h.done || h.cycle + etn::kRelease + kPhases >= b.cycle_)) break;
        std::string where = std::string("read of ") + find_reg(h.addr)->name + " accepted in cycle " + std::to_string(h.cycle);
        if (!h.done) {
          fault(where + ": no response");
          continue;
        }
        if (h.rresp != h.resp) fault(where + ": RRESP " + std::to_string(h.rresp) + ", expected " + std::to_string(h.resp));
        Account model = account(h.cycle, false);
        Account shown = account(h.cycle, true);
        uint32_t bits = 0xFFFFFFFFu;
        uint32_t from_model = 0;
        uint32_t want = 0;
        switch (h.addr) {
          case ETN_ERR_PARITY:
            from_model = model.counter;
            want = shown.counter;
            break;
          case ETN_PERR_INFO:
            from_model = model.info;
            want = shown.info;
            break;
          case ETN_PERR_ORBIT:
            from_model = model.orbit;
            want = shown.orbit;
            break;
          case ETN_STATUS:
            bits = ETN_STATUS_PERR0 | ETN_STATUS_PERR1;
            from_model = (model.sticky[0] ? ETN_STATUS_PERR0 : 0u) | (model.sticky[1] ? ETN_STATUS_PERR1 : 0u);
            want = (shown.sticky[0] ? ETN_STATUS_PERR0 : 0u) | (shown.sticky[1] ? ETN_STATUS_PERR1 : 0u);
            break;
          default:
            bits = ETN_IRQ_PERR;
            from_model = model.irq ? ETN_IRQ_PERR : 0u;
            want = shown.irq ? ETN_IRQ_PERR : 0u;
            break;
        }
        bits &= h.mask;
        if ((h.rdata ^ h.expected) & h.mask & ~bits)
          fault(where + ": " + hex(h.rdata) + ", expected " + hex(h.expected) + " under mask " + hex(h.mask & ~bits));
        if (!bits) continue;
        if ((from_model ^ h.expected) & bits)
          fault(where + ": the testbench account of the words gives " + hex(from_model & bits) + ", the model " +
                hex(h.expected & bits));
        if ((h.rdata ^ want) & bits)
          fault(where + ": " + hex(h.rdata & bits) + ", the PERR fields of the words give " + hex(want & bits) +
                ((want ^ from_model) & bits ? " (with every change in flight read, " + hex(from_model & bits) + ")" : ""));
        ++held_checked[static_cast<size_t>(held_index(h.addr))];
        if ((want ^ from_model) & bits) ++held_moved;
      }
    }

    // A node word of the active bank not flipped now, and a bit of it that
    // holds 0 and 1 in turn
    LiveNode choose_live(int bank, const std::vector<LiveNode>& flipped) {
      LiveNode node;
      bool taken = true;
      for (int tries = 0; tries < 32 && taken; ++tries) {
        node.level = static_cast<int>(b.pick(kDepth));
        node.engine = static_cast<int>(b.pick(ETN_ENGINES));
        node.slot = static_cast<int>(b.pick(kSlotsPerCrossing));
        if (node.level == 0) node.index = 0;
        else if (b.chance(75)) node.index = pick_node(bank, node.slot, node.engine, node.level);
        else node.index = static_cast<int>(b.pick(1u << node.level));
        taken = false;
        for (const LiveNode& other : flipped)
          taken = taken || (other.engine == node.engine && other.level == node.level && other.slot == node.slot &&
                            other.index == node.index);
      }
      if (taken) throw std::logic_error("no node word left to flip");
      const Version& version = versions[static_cast<size_t>(bank)].back();
      uint16_t word = stored_word(tables[static_cast<size_t>(version.image)].nodes[node_key(node.slot, node.engine, node.level, node.index)]);
      uint16_t want = static_cast<uint16_t>(live_flips & 1u);
      for (int tries = 0; tries < 64; ++tries) {
        node.bit = static_cast<int>(b.pick(kNodeStates));
        if (((word >> node.bit) & 1u) == want) break;
      }
      ++bit_values[(word >> node.bit) & 1u];
      return node;
    }

    void live_access() {
      uint64_t roll = b.pick(16);
      if (roll == 0) {
        b.axil_.write(ETN_IRQ_STATUS, ETN_IRQ_PERR);
        ++perr_clears;
      } else if (roll == 1) {
        b.axil_.write(ETN_ERR_PARITY, 0);
        ++counter_clears;
      } else {
        b.axil_.read(kPerrRegs[roll % 5]);
      }
    }

    void test_live() {
      begin();
      b.load_image(b.image_, kImageBase, "model");
      int bank = b.model_.active_bank();
      hold_reads();
      live = true;
      b.write(ETN_SCRUB, ETN_SCRUB_EN | ETN_SCRUB_WINDOW(kParityOrbit - 5, 2));
      b.set_run(true);
      b.start_stream();
      run_for(4);

      // Changes are T_SCORE or more cycles apart, so no crossing reads two of them
      std::vector<LiveNode> flipped;
      uint64_t end = b.cycle_ + b.options_.crossings * kPhases;
      uint64_t next_change = b.cycle_ + b.pick(static_cast<uint64_t>(t_score));
      uint64_t next_access = b.cycle_ + b.pick(kAccessSpread);
      while (b.cycle_ < end || !flipped.empty()) {
        if (b.cycle_ >= next_change) {
          if (!flipped.empty() && (b.cycle_ >= end || flipped.size() >= kLiveNodes || b.chance(45))) {
            size_t i = static_cast<size_t>(b.pick(flipped.size()));
            LiveNode node = flipped[i];
            flipped.erase(flipped.begin() + static_cast<std::ptrdiff_t>(i));
            flip_now(bank, node.engine, node.level, node.slot, node.index, node.bit);
            ++live_restores;
          } else {
            LiveNode node = choose_live(bank, flipped);
            flip_now(bank, node.engine, node.level, node.slot, node.index, node.bit);
            flipped.push_back(node);
            ++live_flips;
            live_levels |= 1u << node.level;
            live_engines |= 1u << node.engine;
            live_slots |= 1u << node.slot;
          }
          next_change = b.cycle_ + static_cast<uint64_t>(t_score) + b.pick(kLiveSpread);
        }
        if (b.cycle_ >= next_access && b.axil_.idle()) {
          live_access();
          next_access = b.cycle_ + 1 + b.pick(kAccessSpread);
        }
        step();
      }
      settle();
      check_ram(bank, "every flip restored");
      end_run();
      settle();
      check_held(true);

      std::printf("note: parity_live: %llu flips and %llu restores of the active bank, levels mask %s, %d engines, %d "
                  "slots, %llu flips of a 0 and %llu of a 1\n",
                  static_cast<unsigned long long>(live_flips), static_cast<unsigned long long>(live_restores),
                  hex(live_levels).c_str(), __builtin_popcount(live_engines), __builtin_popcount(live_slots),
                  static_cast<unsigned long long>(bit_values[0]), static_cast<unsigned long long>(bit_values[1]));
      std::printf("note: parity_live: %llu words read across a change, %llu of them with a class that the node "
                  "decides, showing the outcome with the change in %llu and without it in %llu; %llu words with a "
                  "change before their cycle 11 compared exactly\n",
                  static_cast<unsigned long long>(words_straddling), static_cast<unsigned long long>(words_split),
                  static_cast<unsigned long long>(took_with), static_cast<unsigned long long>(took_without),
                  static_cast<unsigned long long>(words_early));
      std::printf("note: parity_live: register reads against the PERR fields of the words: ERR_PARITY %llu, PERR_INFO "
                  "%llu, PERR_ORBIT %llu, STATUS %llu, IRQ_STATUS %llu, %llu of them apart from the model; %llu W1C "
                  "of PERR, %llu clears of ERR_PARITY\n",
                  static_cast<unsigned long long>(held_checked[0]), static_cast<unsigned long long>(held_checked[1]),
                  static_cast<unsigned long long>(held_checked[2]), static_cast<unsigned long long>(held_checked[3]),
                  static_cast<unsigned long long>(held_checked[4]), static_cast<unsigned long long>(held_moved),
                  static_cast<unsigned long long>(perr_clears), static_cast<unsigned long long>(counter_clears));
      std::string missed;
      auto need = [&](bool ok, const std::string& what) {
        if (!ok) missed += (missed.empty() ? "" : ", ") + what;
      };
      need(live_restores > 0, "restore");
      need(__builtin_popcount(live_levels) >= std::min(kDepth, 3), "three levels");
      need(bit_values[0] > 0 && bit_values[1] > 0, "flips of both bit values");
      need(words_split > 0, "word with a class that a change in flight decides");
      need(held_checked[0] > 0 && held_checked[1] > 0 && held_checked[2] > 0, "read of ERR_PARITY, PERR_INFO and PERR_ORBIT");
      need(perr_clears > 0 && counter_clears > 0, "W1C of PERR and clear of ERR_PARITY");
      if (!missed.empty()) b.fail("parity_live: no " + missed + ", the case was not exercised");
    }
  };

  struct Unhook {
    Bench& bench;
    ~Unhook() {
      bench.after_cycle_ = nullptr;
      bench.after_accept_ = nullptr;
      Bench* owner = &bench;
      bench.axil_.on_read_accept([owner](AxilRead& read, uint64_t cycle) { owner->expect_read(read, cycle); });
      bench.axil_.on_read_done([owner](AxilRead& read, uint64_t cycle) { owner->check_read(read, cycle); });
    }
  } unhook{*this};
  ParityScenario scenario(*this);
  const std::string& name = options_.test;
  if (name == "parity_flip") scenario.test_flip();
  else if (name == "parity_scrub") scenario.test_scrub();
  else if (name == "parity_shadow") scenario.test_shadow();
  else if (name == "parity_play") scenario.test_play();
  else if (name == "parity_swap_pass") scenario.test_swap_pass();
  else if (name == "parity_reset") scenario.test_reset();
  else if (name == "parity_inject") scenario.test_inject();
  else if (name == "parity_invalid") scenario.test_invalid();
  else if (name == "parity_window") scenario.test_window();
  else if (name == "parity_random") scenario.test_random();
  else if (name == "parity_live") scenario.test_live();
  else throw std::invalid_argument("no parity scenario '" + name + "'");
  if (scenario.faults > kWordReports) fail(name + ": " + std::to_string(scenario.faults) + " faults in all");
  if (checker_.unsure() && name != "parity_live") fail(name + ": " + std::to_string(checker_.unsure()) + " words with a flip in flight");
}

}  // namespace etna_tb
