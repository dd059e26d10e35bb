// =============================================================================
// etn_ref_model.cpp : Etna-BDT reference model, image, timebase and framer
// =============================================================================

#include "etn_ref_model.h"

#include <algorithm>
#include <stdexcept>

namespace etn {

namespace {

constexpr uint32_t kMagic      = 0x414E5445u;
constexpr uint32_t kVersion    = 1;
constexpr int32_t  kScoreMax   = 131071;
constexpr int32_t  kScoreMin   = -131072;
constexpr int      kLanes      = 8;
constexpr int      kGroupWidth = 8;
constexpr int      kCutSteps   = 7;

int ceil_log2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

int32_t sign18(uint64_t raw) {
  int32_t value = static_cast<int32_t>(raw & 0x3FFFF);
  return (value & 0x20000) ? value - 0x40000 : value;
}

int32_t saturate(int64_t value) {
  if (value > kScoreMax) return kScoreMax;
  if (value < kScoreMin) return kScoreMin;
  return static_cast<int32_t>(value);
}

uint64_t word_field(const uint8_t* word, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    if ((word[index / 8] >> (index % 8)) & 1) value |= uint64_t{1} << bit;
  }
  return value;
}

int16_t lane_value(const uint8_t* word, int lane) {
  return static_cast<int16_t>(word[2 * lane] | (word[2 * lane + 1] << 8));
}

// node word of the tables, bits 12:0 of the field and even parity in bit 13
uint16_t node_word(uint16_t field) {
  uint16_t value = field & 0x1FFF;
  uint16_t parity = 0;
  for (int bit = 0; bit < kNodeParity; bit++) parity ^= (value >> bit) & 1;
  return static_cast<uint16_t>(value | (parity << kNodeParity));
}

bool odd_parity(uint16_t word) {
  uint32_t value = word & ((1u << kNodeBits) - 1);
  value ^= value >> 8;
  value ^= value >> 4;
  value ^= value >> 2;
  value ^= value >> 1;
  return (value & 1) != 0;
}

}  // namespace

// ---------------------------------------------------------------------------
// Build helpers
// ---------------------------------------------------------------------------
int t_score(const Params& params) {
  return params.depth + ceil_log2(params.engines) + 41;
}

int image_words(const Params& params) {
  int beats = params.features / kLanes;
  int groups = (params.engines + kGroupWidth - 1) / kGroupWidth;
  int nodes = (1 << params.depth) - 1;
  int leaves = 1 << params.depth;
  return 3 + beats * kCuts + groups * kSlots * nodes + groups * kSlots * leaves + 1;
}

uint32_t crc32(const uint8_t* data, std::size_t size) {
  static const std::array<uint32_t, 256> table = [] {
    std::array<uint32_t, 256> entries{};
    for (uint32_t n = 0; n < 256; n++) {
      uint32_t value = n;
      for (int bit = 0; bit < 8; bit++) value = (value & 1) ? (value >> 1) ^ 0xEDB88320u : value >> 1;
      entries[n] = value;
    }
    return entries;
  }();
  uint32_t crc = 0xFFFFFFFFu;
  for (std::size_t i = 0; i < size; i++) crc = table[(crc ^ data[i]) & 0xFF] ^ (crc >> 8);
  return crc ^ 0xFFFFFFFFu;
}

// ---------------------------------------------------------------------------
// Register writes
// ---------------------------------------------------------------------------
uint32_t strobe_lanes(uint32_t strb) {
  uint32_t lanes = 0;
  for (int lane = 0; lane < 4; lane++)
    if (strb & (1u << lane)) lanes |= 0xFFu << (8 * lane);
  return lanes;
}

RegWrite write_register(const RegBits& reg, uint32_t old, uint32_t data, uint32_t strb) {
  uint32_t lanes = strobe_lanes(strb);
  RegWrite result;
  result.value = old;
  switch (reg.kind) {
    case RegKind::ReadOnly:
      break;
    case RegKind::ReadWrite:
      result.value = ((old & ~lanes) | (data & lanes)) & reg.fields;
      result.command = data & lanes & reg.commands;
      result.action = reg.action;
      break;
    case RegKind::W1c:
      result.cleared = data & lanes & reg.fields;
      result.value = old & ~result.cleared;
      break;
    case RegKind::Clear:
      result.value = 0;
      result.action = true;
      break;
  }
  return result;
}

// ---------------------------------------------------------------------------
// Word
// ---------------------------------------------------------------------------
uint64_t Word::field(int lsb, int width) const {
  return word_field(bytes.data(), lsb, width);
}

void Word::set_field(int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    uint8_t mask = static_cast<uint8_t>(1u << (index % 8));
    if ((value >> bit) & 1)
      bytes[index / 8] |= mask;
    else
      bytes[index / 8] &= static_cast<uint8_t>(~mask);
  }
}

// ---------------------------------------------------------------------------
// State
// ---------------------------------------------------------------------------
struct Tables {
  std::vector<std::array<int16_t, kCuts>> cuts;  // sorted list per feature
  std::vector<uint16_t> node_word;               // [tree][heap index], 14 bits
  std::vector<int16_t> leaves;                   // [tree][leaf]
  std::array<int32_t, kMaxClasses> base{};
  std::array<int32_t, kMaxClasses> threshold{};
  std::array<uint8_t, kSlots> slot_class{};
};

enum class Framer { Idle, Open, Drop };

struct Crossing {
  uint64_t seq = 0;
  uint64_t start = 0;  // cycle index of phase 0
  uint32_t bx = 0;
  uint32_t orbit = 0;
  int status = kStatusMissing;
  bool slot_taken = false;
  bool play = false;
  bool run = false;
  bool orbit_error = false;
  int bank = 0;
  bool valid = false;
  uint64_t generation = 0;  // of its bank's tables at cycle 0
  bool scrub = false;
  uint32_t step = 0;
  uint8_t perr = 0;
  bool parity_unsure = false;
  std::array<int16_t, kMaxFeatures> features{};
  Expected expected;
};

// Loader states. Closing ends at a known cycle, Drain at one the testbench
// reports through loader_idle().
enum class Load { Idle, Wait, Read, Closing, Drain };

struct Loader {
  Load state = Load::Idle;
  int target = -1;
  int cause = kCauseNone;
  uint64_t start = 0;       // s
  uint64_t idle_from = 0;   // Closing: first cycle with BUSY clear
  bool drain_known = true;  // Closing: DRAIN set up to idle_from
  uint64_t drain_from = 0;  // Drain: the one cycle DRAIN is known to read set
  int image_cause = kCauseOk;
  uint32_t trailer = 0;     // image word of the trailer
  bool commit_due = false;
  uint64_t commit_at = 0;   // t + 2
  Tables tables;            // the image it reads
  bool beat = false;        // beat at the pins in the last cycle, checked in this one
  uint32_t beat_word = 0;
  uint32_t beat_resp = 0;
};

// State at the start of a cycle, against which its commands are judged
struct Start {
  bool locked;
  int active;
  std::array<bool, 2> valid;
  bool pending;
  bool activating;
  Load load;
  bool busy;
  bool drain;
};

struct RefModel::Impl {
  Params params;
  int beats = 0;
  int t_decide = 0;
  int nodes_per_tree = 0;
  int leaves_per_tree = 0;

  // image given to the next LOAD
  Tables image;
  int image_cause = kCauseNone;
  LoadRegs image_regs;
  bool image_given = false;

  // banks
  std::array<Tables, 2> banks;
  std::array<bool, 2> valid{};
  std::array<uint64_t, 2> generation{};
  std::array<bool, 2> taken{};          // a crossing took the bank since reset
  std::array<uint64_t, 2> last_decide{};  // cycle T_SCORE of the last one
  int active = 0;
  bool model_ok = false;
  bool activating = false;
  int activate_bank = 0;
  bool pending = false;
  uint32_t pending_orbit = 0;
  int swap_cause = kSwapNone;
  Loader loader;
  std::deque<std::pair<uint64_t, uint32_t>> irq_due;  // end cycle, bits
  uint32_t irq_set = 0;
  bool load_taken = false;
  bool abort_acted = false;
  Milestones milestones;

  // timebase
  uint64_t now = 0;
  bool locked = false;
  int phase = 0;
  uint32_t bx = 0;
  uint32_t orbit = 0;
  uint64_t seq = 0;

  // framer
  Framer framer = Framer::Idle;
  int beat_count = 0;
  std::array<int16_t, kMaxFeatures> beat_buffer{};

  std::deque<Crossing> flight;  // oldest first
  std::deque<Expected> released;
  std::array<uint32_t, kMaxClasses> prescale_count{};
  Counters counters;

  // parity and scrubbing
  std::array<uint32_t, 2> step_count{};
  std::array<uint32_t, 2> pass_count{};
  bool alternation = false;
  bool perr_irq = false;
  std::array<bool, 2> sticky{};
  uint32_t perr_info = 0;
  uint32_t perr_orbit = 0;
  uint64_t last_failure = UINT64_MAX;
  uint64_t last_pass = UINT64_MAX;
  bool inject_taken = false;
  int scrub_bank = -1;

  explicit Impl(const Params& build);
  void reset();
  std::array<int32_t, kMaxClasses> evaluate(const Tables& tables, const int16_t* features, bool force = false,
                                            uint32_t step = 0, uint8_t* perr = nullptr) const;
  void inject(Tables& tables, uint32_t word, uint32_t lanes) const;
  std::size_t node_index(int engine, int level, int row) const;
  void parity_report(const CycleIn& in, const Crossing& crossing, bool irq_start);
  uint8_t class_bits(const Tables& tables, const std::array<int32_t, kMaxClasses>& scores) const;
  int load(const std::vector<uint8_t>& bytes, const LoadRegs& regs);
  void step(const CycleIn& in);
  Start start_state() const;
  void raise(uint64_t end_cycle, uint32_t bits);
  void check_beat();
  void take_swap();
  void abort_command(const Start& start);
  void load_command(const CycleIn& in, const Start& start);
  void swap_command(const CycleIn& in, const Start& start);
  void commit(const CycleIn& in, const Start& start);
  void close(uint64_t idle_from, bool drain_known, int cause);
  void drain(int cause, bool known);
  Control control() const;
  void start_crossing(const CycleIn& in, const Start& start);
  void flag_orbit_error(Crossing& crossing);
  void end_event(Crossing& window, int status);
  void frame_beat(const CycleIn& in, Crossing& window);
  void close_window(Crossing& window);
  void take_line(const CycleIn& in, Crossing& window);
  void decide(const CycleIn& in, Crossing& crossing);
};

RefModel::Impl::Impl(const Params& build) : params(build) {
  if (params.features < 16 || params.features > 64 || params.features % kLanes != 0 ||
      params.engines < 4 || params.engines > 16 || params.depth < 4 || params.depth > 8 ||
      params.classes < 1 || params.classes > 4)
    throw std::invalid_argument("build parameters out of range");
  beats = params.features / kLanes;
  t_decide = t_score(params);
  nodes_per_tree = (1 << params.depth) - 1;
  leaves_per_tree = 1 << params.depth;

  int trees = kSlots * params.engines;
  std::array<int16_t, kCuts> padding;
  padding.fill(32767);
  image.cuts.assign(params.features, padding);
  image.node_word.assign(trees * nodes_per_tree, 0);
  image.leaves.assign(trees * leaves_per_tree, 0);
  banks = {image, image};
}

// The bank tables are RAM and keep their contents, but neither bank is valid
void RefModel::Impl::reset() {
  locked = false;
  phase = 0;
  bx = 0;
  orbit = 0;
  seq = 0;
  framer = Framer::Idle;
  beat_count = 0;
  flight.clear();
  prescale_count.fill(0);
  counters = Counters{};

  valid = {false, false};
  taken = {false, false};
  active = 0;
  model_ok = false;
  activating = false;
  pending = false;
  swap_cause = kSwapNone;
  loader = Loader{};
  irq_due.clear();
  irq_set = 0;
  load_taken = false;
  abort_acted = false;
  milestones = Milestones{};

  step_count = {0, 0};
  pass_count = {0, 0};
  alternation = false;
  perr_irq = false;
  sticky = {false, false};
  perr_info = 0;
  perr_orbit = 0;
  last_failure = UINT64_MAX;
  last_pass = UINT64_MAX;
  inject_taken = false;
  scrub_bank = -1;
}

// ---------------------------------------------------------------------------
// Evaluation
// ---------------------------------------------------------------------------
// Every node read is checked, and a failure goes to the class of its slot. A
// scrub crossing branches by bit l of the step at level l.
std::array<int32_t, kMaxClasses> RefModel::Impl::evaluate(const Tables& tables, const int16_t* features, bool force,
                                                          uint32_t step, uint8_t* perr) const {
  // bins above FEATURES stay 0
  std::array<uint8_t, kMaxFeatures> bins{};
  for (int f = 0; f < params.features; f++) {
    const auto& cuts = tables.cuts[f];
    bins[f] = static_cast<uint8_t>(std::lower_bound(cuts.begin(), cuts.end(), features[f]) - cuts.begin());
  }

  std::array<int64_t, kMaxClasses> score{};
  for (int c = 0; c < kMaxClasses; c++) score[c] = tables.base[c];

  // engines of a slot walk side by side, level by level
  uint8_t failed = 0;
  for (int slot = 0; slot < kSlots; slot++) {
    const int first = slot * params.engines;
    const uint16_t* words = tables.node_word.data() + first * nodes_per_tree;
    std::array<int, 16> node{};
    bool slot_failed = false;
    for (int level = 0; level < params.depth; level++) {
      const int row = (1 << level) - 1;
      for (int engine = 0; engine < params.engines; engine++) {
        uint16_t word = words[engine * nodes_per_tree + row + node[engine]];
        if (odd_parity(word)) slot_failed = true;
        int branch = force ? static_cast<int>((step >> level) & 1)
                           : (bins[(word >> 7) & 0x3F] > (word & 0x7F) ? 1 : 0);
        node[engine] = 2 * node[engine] + branch;
      }
    }
    if (slot_failed && tables.slot_class[slot] < params.classes)
      failed |= static_cast<uint8_t>(1u << tables.slot_class[slot]);
    int64_t slot_sum = 0;
    for (int engine = 0; engine < params.engines; engine++)
      slot_sum += tables.leaves[(first + engine) * leaves_per_tree + node[engine]];
    int c = tables.slot_class[slot];
    score[c] = saturate(score[c] + slot_sum);
  }

  std::array<int32_t, kMaxClasses> result{};
  for (int c = 0; c < params.classes; c++) result[c] = static_cast<int32_t>(score[c]);
  if (perr) *perr = failed;
  return result;
}

std::size_t RefModel::Impl::node_index(int engine, int level, int row) const {
  int slot = row >> level;
  int node = row & ((1 << level) - 1);
  return static_cast<std::size_t>((slot * params.engines + engine) * nodes_per_tree + (1 << level) - 1 + node);
}

// PARITY_INJECT of a load, on the image word WORD when it is a node row
void RefModel::Impl::inject(Tables& tables, uint32_t word, uint32_t lanes) const {
  const uint32_t first_node_row = 3 + static_cast<uint32_t>(beats * kCuts);
  if (word < first_node_row) return;
  uint32_t offset = word - first_node_row;
  int groups = (params.engines + kGroupWidth - 1) / kGroupWidth;
  for (int level = 0; level < params.depth; level++) {
    uint32_t rows = static_cast<uint32_t>(kSlots << level);
    if (offset >= rows * groups) {
      offset -= rows * groups;
      continue;
    }
    int group = static_cast<int>(offset / rows);
    int row = static_cast<int>(offset % rows);
    for (int lane = 0; lane < kGroupWidth; lane++) {
      int engine = group * kGroupWidth + lane;
      if (!((lanes >> lane) & 1) || engine >= params.engines) continue;
      tables.node_word[node_index(engine, level, row)] ^= static_cast<uint16_t>(1u << kNodeParity);
    }
    return;
  }
}

uint8_t RefModel::Impl::class_bits(const Tables& tables, const std::array<int32_t, kMaxClasses>& scores) const {
  uint8_t bits = 0;
  for (int c = 0; c < params.classes; c++)
    if (scores[c] >= tables.threshold[c]) bits |= static_cast<uint8_t>(1u << c);
  return bits;
}

// ---------------------------------------------------------------------------
// Image
// ---------------------------------------------------------------------------
int RefModel::Impl::load(const std::vector<uint8_t>& bytes, const LoadRegs& regs) {
  // MODEL_BASE is taken as one of the load parameters that must be 16-byte
  // multiples, since the register is defined as 16-byte aligned.
  if (regs.length == 0 || regs.length % 16 != 0 || regs.line == 0 || regs.line % 16 != 0 ||
      regs.stride % 16 != 0 || regs.base % 16 != 0 || regs.stride < regs.line)
    return kCauseParam;
  if (bytes.size() < 16) throw std::invalid_argument("image shorter than its header word");

  // Header and length are both judged on word 0. A header fault is reported
  // first when both are wrong, following the order of the cause table.
  // Reserved bits and fields of classes at or above CLASSES are not checked.
  // The 10-cycle mode takes SLOTS 10, or 0 from images older than the field.
  const uint8_t* header = bytes.data();
  uint64_t build_length = static_cast<uint64_t>(image_words(params)) * 16;
  uint64_t slots = word_field(header, 112, 8);
  if (word_field(header, 0, 32) != kMagic || word_field(header, 32, 8) != kVersion ||
      word_field(header, 40, 8) != static_cast<uint64_t>(params.features) ||
      word_field(header, 48, 8) != static_cast<uint64_t>(params.engines) ||
      word_field(header, 56, 4) != static_cast<uint64_t>(params.depth) ||
      word_field(header, 60, 4) != static_cast<uint64_t>(params.classes) ||
      word_field(header, 64, 16) > static_cast<uint64_t>(kSlots * params.engines) ||
      (slots != 0 && slots != static_cast<uint64_t>(kSlots)))
    return kCauseHeader;
  uint64_t length = word_field(header, 80, 32);
  if (length != regs.length || length != build_length) return kCauseLength;
  if (bytes.size() < build_length) throw std::invalid_argument("image shorter than MODEL_LEN");

  // trailer, bits above the CRC unchecked
  const uint8_t* trailer = bytes.data() + build_length - 16;
  if (word_field(trailer, 0, 32) != crc32(bytes.data(), build_length - 16)) return kCauseCrc;

  // constants
  Tables next = image;
  const uint8_t* base_word = bytes.data() + 16;
  const uint8_t* const_word = bytes.data() + 32;
  for (int c = 0; c < kMaxClasses; c++) {
    next.base[c] = sign18(word_field(base_word, 18 * c, 18));
    next.threshold[c] = sign18(word_field(const_word, 18 * c, 18));
  }
  for (int slot = 0; slot < kSlots; slot++)
    next.slot_class[slot] = static_cast<uint8_t>(word_field(const_word, 72 + 2 * slot, 2));

  // cut rows, unfolded from search order back into the sorted list
  int row = 3;
  for (int step = 0; step < kCutSteps; step++) {
    for (int r = 0; r < beats << step; r++, row++) {
      int beat = r >> step;
      int prefix = r & ((1 << step) - 1);
      int index = prefix * (1 << (kCutSteps - step)) + (1 << (kCutSteps - 1 - step)) - 1;
      for (int lane = 0; lane < kLanes; lane++)
        next.cuts[beat * kLanes + lane][index] = lane_value(bytes.data() + 16 * row, lane);
    }
  }

  // node rows
  int groups = (params.engines + kGroupWidth - 1) / kGroupWidth;
  for (int level = 0; level < params.depth; level++) {
    for (int group = 0; group < groups; group++) {
      for (int r = 0; r < kSlots << level; r++, row++) {
        int slot = r >> level;
        int node = r & ((1 << level) - 1);
        for (int lane = 0; lane < kGroupWidth; lane++) {
          int engine = group * kGroupWidth + lane;
          if (engine >= params.engines) continue;
          uint16_t value = static_cast<uint16_t>(lane_value(bytes.data() + 16 * row, lane));
          int index = (slot * params.engines + engine) * nodes_per_tree + (1 << level) - 1 + node;
          next.node_word[index] = node_word(value);
        }
      }
    }
  }

  // leaf rows
  for (int group = 0; group < groups; group++) {
    for (int r = 0; r < kSlots * leaves_per_tree; r++, row++) {
      int slot = r / leaves_per_tree;
      int leaf = r % leaves_per_tree;
      for (int lane = 0; lane < kGroupWidth; lane++) {
        int engine = group * kGroupWidth + lane;
        if (engine >= params.engines) continue;
        next.leaves[(slot * params.engines + engine) * leaves_per_tree + leaf] =
            lane_value(bytes.data() + 16 * row, lane);
      }
    }
  }

  image = std::move(next);
  return kCauseOk;
}

// ---------------------------------------------------------------------------
// Timebase
// ---------------------------------------------------------------------------
// The crossing takes the active bank after a swap or activation in this
// cycle. A scrub crossing may take the shadow instead (section 13.4), which
// makes it a reader of that bank for the drain rule.
void RefModel::Impl::start_crossing(const CycleIn& in, const Start& start) {
  Crossing crossing;
  crossing.seq = seq;
  crossing.start = now;
  crossing.bx = bx;
  crossing.orbit = orbit;
  crossing.expected.cycle = now + kRelease;
  crossing.expected.seq = seq;
  crossing.bank = active;

  // window with wrap, stream only
  uint32_t first = (in.scrub >> kScrubFirst) & 0xFFF;
  uint32_t last = (in.scrub >> kScrubLast) & 0xFFF;
  bool inside = first <= last ? (bx >= first && bx <= last) : (bx >= first || bx <= last);
  if ((in.scrub & kScrubEnable) && inside && !in.play) {
    int shadow = 1 - active;
    if (valid[shadow] && start.load == Load::Drain)
      throw std::logic_error("scrub crossing while a failed load drains reads of unknown length");
    if (valid[shadow] && !start.busy) {
      if (alternation) crossing.bank = shadow;
      alternation = !alternation;
    }
    crossing.scrub = true;
    crossing.step = step_count[crossing.bank];
    step_count[crossing.bank] = (step_count[crossing.bank] + 1) & ((1u << params.depth) - 1);
    scrub_bank = crossing.bank;
  }

  crossing.valid = valid[crossing.bank];
  crossing.generation = generation[crossing.bank];
  taken[crossing.bank] = true;
  last_decide[crossing.bank] = now + t_decide;
  flight.push_back(crossing);
}

void RefModel::Impl::flag_orbit_error(Crossing& crossing) {
  if (!crossing.orbit_error) counters.orbit_errors++;
  crossing.orbit_error = true;
}

// ---------------------------------------------------------------------------
// Framer
// ---------------------------------------------------------------------------
void RefModel::Impl::end_event(Crossing& window, int status) {
  window.status = status;
  switch (status) {
    case kStatusValid:
      window.features = beat_buffer;
      break;
    case kStatusShort:
      counters.short_events++;
      break;
    case kStatusLong:
      counters.long_events++;
      break;
    case kStatusLate:
      counters.late_events++;
      break;
    default:
      break;
  }
}

void RefModel::Impl::frame_beat(const CycleIn& in, Crossing& window) {
  bool sof = in.tuser;

  // rules 1 to 4
  if (sof && framer == Framer::Open) {
    end_event(window, kStatusShort);
    framer = Framer::Idle;
  }
  if (sof) {
    if (!window.slot_taken && phase + beats - 1 <= kPhases - 1) {
      window.slot_taken = true;
      framer = Framer::Open;
      beat_count = 0;
    } else {
      counters.extra_events++;
      framer = Framer::Drop;
    }
  } else if (framer == Framer::Idle) {
    counters.stray_beats++;
    return;
  }

  // rule 5
  if (framer == Framer::Open) {
    for (int lane = 0; lane < kLanes; lane++) beat_buffer[beat_count * kLanes + lane] = lane_value(in.tdata.data(), lane);
    beat_count++;
  }

  // rules 6 and 7. Rules are applied in order to the same beat, so an extra
  // SOF that also has tlast leaves the framer IDLE and the next plain beat is
  // stray.
  if (in.tlast) {
    if (framer == Framer::Open) end_event(window, beat_count == beats ? kStatusValid : kStatusShort);
    framer = Framer::Idle;
  } else if (framer == Framer::Open && beat_count == beats) {
    end_event(window, kStatusLong);
    framer = Framer::Drop;
  }
}

void RefModel::Impl::close_window(Crossing& window) {
  if (framer == Framer::Open) {
    end_event(window, kStatusLate);
    framer = Framer::Drop;
  }
  if (!window.slot_taken) {
    window.status = kStatusMissing;
    counters.missing_events++;
  }
}

// ---------------------------------------------------------------------------
// Playback
// ---------------------------------------------------------------------------
// The framer state left by the stream is abandoned, so the stream restarts in
// IDLE at the first crossing that is not from playback.
void RefModel::Impl::take_line(const CycleIn& in, Crossing& window) {
  window.play = true;
  window.slot_taken = true;
  framer = Framer::Idle;
  beat_count = 0;
  if (in.play_ready) {
    window.status = kStatusValid;
    window.features.fill(0);
    std::copy(in.play_features.begin(), in.play_features.begin() + params.features, window.features.begin());
  } else {
    window.status = kStatusPlayMiss;
    counters.play_missed++;
  }
}

// ---------------------------------------------------------------------------
// Decision and trigger word
// ---------------------------------------------------------------------------
void RefModel::Impl::decide(const CycleIn& in, Crossing& crossing) {
  // The loader never writes a bank that a crossing with MODEL set still reads
  if (crossing.valid && generation[crossing.bank] != crossing.generation)
    throw std::logic_error("tables of bank " + std::to_string(crossing.bank) + " replaced under crossing " +
                           std::to_string(crossing.seq));
  const Tables& tables = banks[crossing.bank];
  static const std::array<int16_t, kMaxFeatures> zero_event{};
  const bool evaluated = crossing.status == kStatusValid && !crossing.scrub;
  const int16_t* features = evaluated ? crossing.features.data() : zero_event.data();
  uint8_t perr = 0;
  std::array<int32_t, kMaxClasses> scores = evaluate(tables, features, crossing.scrub, crossing.step, &perr);
  uint8_t classes = class_bits(tables, scores);
  std::copy(features, features + kMaxFeatures, crossing.expected.features.begin());

  // rows of a bank that is not valid are not checked
  if (!crossing.valid) perr = 0;
  crossing.perr = perr;
  if (perr) {
    counters.parity_failures++;
    last_failure = now;
  }

  // prescale, old value and count in a write cycle. A PRESCALE of 0 does not
  // advance the count, which is unobservable because any change clears it.
  bool unmasked = crossing.run && evaluated && crossing.valid;
  uint8_t trigger = 0;
  for (int c = 0; c < params.classes; c++) {
    if (!unmasked || !((classes >> c) & 1) || ((perr >> c) & 1)) continue;
    uint32_t prescale = in.prescale[c] & 0xFFFF;
    if (prescale == 0) continue;
    if (++prescale_count[c] == prescale) {
      trigger |= static_cast<uint8_t>(1u << c);
      prescale_count[c] = 0;
    }
  }

  Word& word = crossing.expected.word;
  for (int c = 0; c < kMaxClasses; c++) word.set_field(kFieldScore + 18 * c, 18, static_cast<uint32_t>(scores[c]) & 0x3FFFF);
  word.set_field(kFieldClass, 4, classes);
  word.set_field(kFieldTrig, 4, trigger);
  word.set_field(kFieldBx, 12, crossing.bx);
  word.set_field(kFieldOrbit, 16, crossing.orbit & 0xFFFF);
  word.set_field(kFieldStatus, 3, static_cast<uint64_t>(crossing.scrub ? kStatusScrub : crossing.status));
  word.set_field(kFieldPlay, 1, crossing.play);
  word.set_field(kFieldRun, 1, crossing.run);
  word.set_field(kFieldModel, 1, crossing.valid);
  word.set_field(kFieldOrbitErr, 1, crossing.orbit_error);
  word.set_field(kFieldBank, 1, static_cast<uint64_t>(crossing.bank));
  word.set_field(kFieldPerr, 4, perr);
  word.set_field(kFieldSeq, 8, crossing.seq & 0xFF);
  crossing.expected.bank = crossing.bank;
  crossing.expected.model_defined = crossing.valid;
  crossing.expected.scrub = crossing.scrub;
  crossing.expected.step = crossing.scrub ? crossing.step : 0;
  crossing.expected.perr = perr;
  crossing.expected.parity_unsure = crossing.parity_unsure;
}

// End of cycle T_SCORE + 1: IRQ bit, sticky bit and capture of a failure, and
// the pass count of the last crossing of a pass. The capture is made when
// the IRQ bit read clear in this cycle or a W1C of it is written in it.
void RefModel::Impl::parity_report(const CycleIn& in, const Crossing& crossing, bool irq_start) {
  if (crossing.perr) {
    raise(now, kIrqPerr);
    sticky[crossing.bank] = true;
    if (!irq_start || (in.irq_clear & kIrqPerr)) {
      perr_info = (crossing.bx & 0xFFF) | (static_cast<uint32_t>(crossing.perr) << 12) |
                  (static_cast<uint32_t>(crossing.bank) << 16) | (crossing.scrub ? 1u << 17 : 0) |
                  ((crossing.scrub ? crossing.step : 0) << 24);
      perr_orbit = crossing.orbit & 0xFFFF;
    }
  }
  const uint32_t pass_mask = (1u << (params.depth - 1)) - 1;
  if (crossing.scrub && crossing.valid && (crossing.step & pass_mask) == pass_mask) {
    pass_count[crossing.bank] = (pass_count[crossing.bank] + 1) & 0xFFFF;
    last_pass = now;
  }
}

// ---------------------------------------------------------------------------
// Bank and load control
// ---------------------------------------------------------------------------
Start RefModel::Impl::start_state() const {
  Start start;
  start.locked = locked;
  start.active = active;
  start.valid = valid;
  start.pending = pending;
  start.activating = activating;
  start.load = loader.state;
  start.busy = loader.state != Load::Idle;
  start.drain = loader.state == Load::Drain || (loader.state == Load::Closing && loader.drain_known);
  return start;
}

// IRQ_STATUS bits set at the end of a cycle, read set from the next one
void RefModel::Impl::raise(uint64_t end_cycle, uint32_t bits) { irq_due.emplace_back(end_cycle, bits); }

void RefModel::Impl::close(uint64_t idle_from, bool drain_known, int cause) {
  loader.state = Load::Closing;
  loader.idle_from = idle_from;
  loader.drain_known = drain_known;
  loader.cause = cause;
  loader.commit_due = false;
}

void RefModel::Impl::drain(int cause, bool known) {
  loader.state = Load::Drain;
  loader.drain_from = known ? now + 1 : UINT64_MAX;
  loader.cause = cause;
  loader.commit_due = false;
}

// A beat accepted at the pins in cycle c is checked in cycle c + 1, and a
// failure records its cause there, so DRAIN reads set from c + 2.
void RefModel::Impl::check_beat() {
  bool beat = loader.beat;
  loader.beat = false;
  if (!beat || loader.state != Load::Read) return;
  if (loader.beat_resp == 2 || loader.beat_resp == 3) {
    drain(loader.beat_resp == 2 ? kCauseSlverr : kCauseDecerr, true);
    return;
  }
  if (loader.beat_word == 0 && (loader.image_cause == kCauseHeader || loader.image_cause == kCauseLength)) {
    drain(loader.image_cause, true);
    return;
  }
  if (loader.beat_word != loader.trailer) return;
  if (loader.image_cause != kCauseOk) {
    drain(loader.image_cause, true);
    return;
  }
  loader.commit_due = true;
  loader.commit_at = now + 1;
}

// Orbit boundary with a swap due
void RefModel::Impl::take_swap() {
  pending = false;
  milestones.boundary = now;
  if (valid[1 - active]) {
    active = 1 - active;
    swap_cause = kSwapDone;
    raise(now + 1, kIrqSwapDone);
  } else {
    swap_cause = kSwapTarget;
    raise(now + 1, kIrqSwapErr);
  }
}

void RefModel::Impl::abort_command(const Start& start) {
  if (start.pending) {
    if (milestones.boundary == now) return;
    pending = false;
    swap_cause = kSwapAbort;
    raise(now + 1, kIrqSwapErr);
    milestones.cancel = now;
    abort_acted = true;
    return;
  }
  if (!start.busy || start.drain) return;

  // A beat that failed in the cycle before the ABORT was checked in this
  // cycle and recorded first
  if (start.load == Load::Wait) {
    close(now + 3, true, kCauseAbort);
  } else if (loader.state != Load::Read) {
    return;
  } else if (loader.commit_due && now == loader.commit_at - 1) {
    close(now + 3, false, kCauseAbort);
  } else if (loader.commit_due && now == loader.commit_at) {
    close(now + 1, false, kCauseAbort);
  } else {
    drain(kCauseAbort, false);
  }
  abort_acted = true;
}

void RefModel::Impl::load_command(const CycleIn& in, const Start& start) {
  if (start.load == Load::Drain)
    throw std::logic_error("LOAD while a failed load drains reads of unknown length");
  if (start.busy) return;
  load_taken = true;
  milestones.load_accept = now;
  milestones.load_start = now;
  model_ok = false;
  if (start.pending) {
    loader.target = -1;
    close(now + 3, true, kCauseSwap);
    return;
  }

  // target and its valid bit, also for invalid parameters. PARITY_INJECT is
  // taken by every load that is not refused, PARAM included.
  inject_taken = true;
  int target = start.activating ? start.active : 1 - start.active;
  loader.target = target;
  valid[target] = false;
  const LoadRegs& regs = in.load_regs;
  if (regs.length == 0 || regs.length % 16 != 0 || regs.line == 0 || regs.line % 16 != 0 || regs.stride % 16 != 0 ||
      regs.base % 16 != 0 || regs.stride < regs.line) {
    close(now + 3, true, kCauseParam);
    return;
  }
  if (!image_given || !(image_regs == regs))
    throw std::logic_error("LOAD with registers other than those of the image given to load_image()");

  uint64_t start_cycle = now;
  if (taken[target]) start_cycle = std::max(now, last_decide[target] + 1);
  loader.state = start_cycle == now ? Load::Read : Load::Wait;
  loader.start = start_cycle;
  loader.cause = kCauseNone;
  loader.image_cause = image_cause;
  loader.trailer = regs.length / 16 - 1;
  loader.commit_due = false;
  loader.tables = image;
  if (in.parity_inject & kInjectArm)
    inject(loader.tables, (in.parity_inject >> kInjectWord) & 0xFFFF, (in.parity_inject >> kInjectLanes) & 0xFF);
  milestones.load_start = start_cycle;
}

void RefModel::Impl::swap_command(const CycleIn& in, const Start& start) {
  int cause = kSwapNone;
  if (in.command & kCommandLoad) {
    cause = kSwapWithLoad;
  } else if (!start.locked) {
    cause = kSwapUnlocked;
  } else if (start.pending) {
    cause = kSwapPending;
  } else if (start.load == Load::Drain) {
    throw std::logic_error("SWAP while a failed load drains reads of unknown length");
  } else if (start.busy) {
    cause = kSwapLoadBusy;
  } else if (start.activating) {
    cause = kSwapActivating;
  } else if (!start.valid[1 - start.active]) {
    cause = kSwapNoShadow;
  }
  swap_cause = cause;
  if (cause != kSwapNone) {
    raise(now + 1, kIrqSwapErr);
    milestones.refusal = now;
    return;
  }
  pending = true;
  pending_orbit = in.swap_orbit;
  milestones.swap_accept = now;
}

// End of cycle t + 2. RUN and the active bank's valid bit are taken as they
// stand during the cycle, before a write in it.
void RefModel::Impl::commit(const CycleIn& in, const Start& start) {
  int target = loader.target;
  banks[target] = loader.tables;
  generation[target]++;
  valid[target] = true;
  step_count[target] = 0;
  pass_count[target] = 0;
  sticky[target] = false;
  model_ok = true;
  loader.state = Load::Idle;
  loader.cause = kCauseOk;
  loader.commit_due = false;
  raise(now, kIrqLoadDone);
  milestones.commit = now;
  milestones.load_end = now;
  if (!in.run || !start.valid[start.active]) {
    activating = true;
    activate_bank = target;
  }
}

Control RefModel::Impl::control() const {
  Control result;
  uint32_t& status = result.status;
  result.known = kStatModelOk | kStatBusy | kStatDrain | kStatLoadWait | kStatCause | kStatLocked | kStatActive |
                 kStatValid0 | kStatValid1 | kStatSwapPend | kStatSwapCause | kStatPerr0 | kStatPerr1;
  if (sticky[0]) status |= kStatPerr0;
  if (sticky[1]) status |= kStatPerr1;
  if (model_ok) status |= kStatModelOk;
  if (locked) status |= kStatLocked;
  if (active) status |= kStatActive;
  if (valid[0]) status |= kStatValid0;
  if (valid[1]) status |= kStatValid1;
  if (pending) status |= kStatSwapPend;
  status |= static_cast<uint32_t>(swap_cause) << 16;
  switch (loader.state) {
    case Load::Idle:
      status |= static_cast<uint32_t>(loader.cause) << 4;
      break;
    case Load::Wait:
      status |= kStatBusy | kStatLoadWait;
      result.known &= ~kStatCause;
      break;
    case Load::Read:
      status |= kStatBusy;
      result.known &= ~kStatCause;
      break;
    case Load::Closing:
      status |= kStatBusy | kStatDrain;
      result.known &= ~kStatCause;
      if (!loader.drain_known) result.known &= ~kStatDrain;
      break;
    case Load::Drain:
      // set in the first cycle, then open until loader_idle()
      status |= kStatBusy | kStatDrain;
      result.known &= ~kStatCause;
      if (now != loader.drain_from) result.known &= ~(kStatBusy | kStatDrain);
      result.irq_unsure = kIrqLoadErr;
      break;
  }
  result.irq_set = irq_set;
  return result;
}

// ---------------------------------------------------------------------------
// Cycle
// ---------------------------------------------------------------------------
// Order within a cycle: the loader checks the beat of the last cycle, a swap
// due or an activation waiting at the start of the cycle takes effect, a new
// crossing takes the active bank, the commands of a write in the
// cycle are judged against the state at its start, then the commit at t + 2
// and the end of a closing load. Everything set here reads from the next
// cycle.
void RefModel::Impl::step(const CycleIn& in) {
  irq_set = 0;
  load_taken = false;
  abort_acted = false;
  inject_taken = false;
  scrub_bank = -1;
  if (!in.rst_n) {
    reset();
    now++;
    return;
  }
  const Start start = start_state();
  const bool perr_irq_start = perr_irq;

  // Timebase and later markers. The wrap test uses ORBIT_LEN of the phase-0
  // cycle, and an ORBIT_LEN of 0 wraps every crossing, as 1 does.
  bool new_crossing = false;
  bool orbit_boundary = false;
  bool marker_error = false;
  if (!locked) {
    if (in.orbit) {
      locked = true;
      new_crossing = true;
    }
  } else if (++phase == kPhases) {
    phase = 0;
    bool wraps = bx + 1 >= (in.orbit_len & 0xFFF);
    if (wraps || in.orbit) {
      bx = 0;
      orbit++;
      orbit_boundary = true;
    } else {
      bx++;
    }
    seq++;
    new_crossing = true;
    marker_error = in.orbit != wraps;
  } else if (in.orbit) {
    flag_orbit_error(flight.back());
  }

  // loader pipeline, then the wait ends in cycle s
  check_beat();
  if (loader.state == Load::Wait && now == loader.start) loader.state = Load::Read;
  if (loader.state == Load::Read && in.load_beat) {
    loader.beat = true;
    loader.beat_word = in.load_word;
    loader.beat_resp = in.load_resp;
  }

  // swap or activation, then the crossing of a boundary takes its bank
  if (orbit_boundary && start.pending && orbit - pending_orbit < 0x80000000u) take_swap();
  if (start.activating && (new_crossing || !start.locked)) {
    active = activate_bank;
    activating = false;
    milestones.activation = now;
  }
  if (new_crossing) {
    start_crossing(in, start);
    if (marker_error) flag_orbit_error(flight.back());
  }

  // commands; ABORT wins over LOAD and SWAP in one write
  if (in.command & kCommandAbort) {
    abort_command(start);
  } else {
    if (in.command & kCommandLoad) load_command(in, start);
    if (in.command & kCommandSwap) swap_command(in, start);
  }

  // commit, and the end of a load that closes at a known cycle
  if (loader.state == Load::Read && loader.commit_due && now == loader.commit_at) commit(in, start);
  if (loader.state == Load::Closing && now + 1 >= loader.idle_from) {
    loader.state = Load::Idle;
    raise(now, kIrqLoadErr);
    milestones.load_end = now;
  }

  // window of the current crossing, then the crossing at its decision cycle
  if (locked) {
    Crossing& window = flight.back();
    if (phase == 0) {
      window.run = in.run;
      if (in.play) take_line(in, window);
    }
    if (in.tvalid && !window.play) frame_beat(in, window);
    if (phase == kPhases - 1 && !window.play) close_window(window);
    for (Crossing& crossing : flight) {
      if (crossing.start + t_decide == now) decide(in, crossing);
      if (crossing.start + t_decide + 1 == now) parity_report(in, crossing, perr_irq_start);
    }
  }
  if (in.irq_clear & kIrqPerr) perr_irq = false;
  if (last_failure != UINT64_MAX && last_failure + 1 == now) perr_irq = true;

  for (int c = 0; c < kMaxClasses; c++)
    if (in.prescale_write[c]) prescale_count[c] = 0;

  if (!flight.empty() && flight.front().start + kRelease == now) {
    released.push_back(flight.front().expected);
    flight.pop_front();
  }

  for (auto due = irq_due.begin(); due != irq_due.end();) {
    if (due->first == now) {
      irq_set |= due->second;
      due = irq_due.erase(due);
    } else {
      ++due;
    }
  }
  now++;
}

// ---------------------------------------------------------------------------
// Interface
// ---------------------------------------------------------------------------
RefModel::RefModel(const Params& params) : impl_(new Impl(params)) {}

RefModel::~RefModel() { delete impl_; }

int RefModel::load_image(const std::vector<uint8_t>& image, uint32_t model_len) {
  LoadRegs regs;
  regs.length = model_len;
  return load_image(image, regs);
}

int RefModel::load_image(const std::vector<uint8_t>& image, const LoadRegs& regs) {
  int cause = impl_->load(image, regs);
  impl_->image_cause = cause;
  impl_->image_regs = regs;
  impl_->image_given = true;
  return cause;
}

void RefModel::step(const CycleIn& in) { impl_->step(in); }

void RefModel::loader_idle() {
  Loader& loader = impl_->loader;
  if (loader.state != Load::Drain) return;
  loader.state = Load::Idle;
  impl_->milestones.load_end = UINT64_MAX;
}

bool RefModel::has_expected() const { return !impl_->released.empty(); }

Expected RefModel::pop_expected() {
  if (impl_->released.empty()) throw std::logic_error("no expected word");
  Expected expected = impl_->released.front();
  impl_->released.pop_front();
  return expected;
}

const Counters& RefModel::counters() const { return impl_->counters; }

bool RefModel::locked() const { return impl_->locked; }

uint64_t RefModel::cycle() const { return impl_->now; }

int RefModel::phase() const { return impl_->phase; }

uint32_t RefModel::bx() const { return impl_->bx; }

uint32_t RefModel::orbit_count() const { return impl_->orbit; }

Control RefModel::control() const { return impl_->control(); }

int RefModel::active_bank() const { return impl_->active; }

bool RefModel::bank_valid(int bank) const { return impl_->valid[bank & 1]; }

bool RefModel::swap_pending() const { return impl_->pending; }

uint32_t RefModel::swap_orbit() const { return impl_->pending_orbit; }

int RefModel::swap_cause() const { return impl_->swap_cause; }

bool RefModel::activating() const { return impl_->activating; }

bool RefModel::load_running() const { return impl_->loader.state != Load::Idle; }

bool RefModel::load_end_known() const { return impl_->loader.state != Load::Drain; }

int RefModel::load_target() const { return impl_->loader.target; }

int RefModel::load_cause() const { return impl_->loader.cause; }

bool RefModel::load_taken() const { return impl_->load_taken; }

bool RefModel::abort_acted() const { return impl_->abort_acted; }

const Milestones& RefModel::milestones() const { return impl_->milestones; }

std::array<int32_t, 4> RefModel::scores(const std::vector<int16_t>& features) const {
  if (static_cast<int>(features.size()) != impl_->params.features)
    throw std::invalid_argument("feature vector length differs from FEATURES");
  std::array<int16_t, kMaxFeatures> event{};
  std::copy(features.begin(), features.end(), event.begin());
  return impl_->evaluate(impl_->image, event.data());
}

std::array<int32_t, 4> RefModel::scores(const std::vector<int16_t>& features, int bank) const {
  if (static_cast<int>(features.size()) != impl_->params.features)
    throw std::invalid_argument("feature vector length differs from FEATURES");
  std::array<int16_t, kMaxFeatures> event{};
  std::copy(features.begin(), features.end(), event.begin());
  return impl_->evaluate(impl_->banks[bank & 1], event.data());
}

uint8_t RefModel::class_bits(const std::array<int32_t, 4>& scores) const {
  return impl_->class_bits(impl_->image, scores);
}

uint8_t RefModel::class_bits(const std::array<int32_t, 4>& scores, int bank) const {
  return impl_->class_bits(impl_->banks[bank & 1], scores);
}

ParityState RefModel::parity() const {
  ParityState state;
  state.scrub_step = impl_->step_count[0] | (impl_->step_count[1] << 8);
  state.scrub_pass = impl_->pass_count[0] | (impl_->pass_count[1] << 16);
  state.perr_info = impl_->perr_info;
  state.perr_orbit = impl_->perr_orbit;
  state.irq = impl_->perr_irq;
  state.sticky = impl_->sticky;
  state.alternation = impl_->alternation;
  state.last_failure = impl_->last_failure;
  state.last_pass = impl_->last_pass;
  return state;
}

bool RefModel::inject_taken() const { return impl_->inject_taken; }

bool RefModel::scrub_taken() const { return impl_->scrub_bank >= 0; }

int RefModel::scrub_bank() const { return impl_->scrub_bank; }

namespace {

void check_node(const Params& params, int bank, int engine, int level, int row) {
  if (bank < 0 || bank > 1 || engine < 0 || engine >= params.engines || level < 0 || level >= params.depth || row < 0 ||
      row >= (kSlots << level))
    throw std::out_of_range("node outside the tables of this build");
}

}  // namespace

uint16_t RefModel::read_node(int bank, int engine, int level, int row) const {
  check_node(impl_->params, bank, engine, level, row);
  return impl_->banks[bank].node_word[impl_->node_index(engine, level, row)];
}

void RefModel::flip_node(int bank, int engine, int level, int row, int bit) {
  check_node(impl_->params, bank, engine, level, row);
  if (bit < 0 || bit >= kNodeBits) throw std::out_of_range("node word bit outside 0 to 13");
  if (impl_->loader.state != Load::Idle && impl_->loader.target == bank)
    throw std::logic_error("node flip in the bank that a running load writes");
  impl_->banks[bank].node_word[impl_->node_index(engine, level, row)] ^= static_cast<uint16_t>(1u << bit);
  for (Crossing& crossing : impl_->flight)
    if (crossing.bank == bank && crossing.start + impl_->t_decide >= impl_->now) crossing.parity_unsure = true;
}

bool RefModel::bank_in_flight(int bank) const {
  for (const Crossing& crossing : impl_->flight)
    if (crossing.bank == bank && crossing.start + impl_->t_decide >= impl_->now) return true;
  return false;
}

std::array<int32_t, 4> RefModel::scores(const std::vector<int16_t>& features, int bank, uint8_t* perr) const {
  if (static_cast<int>(features.size()) != impl_->params.features)
    throw std::invalid_argument("feature vector length differs from FEATURES");
  std::array<int16_t, kMaxFeatures> event{};
  std::copy(features.begin(), features.end(), event.begin());
  return impl_->evaluate(impl_->banks[bank & 1], event.data(), false, 0, perr);
}

std::array<int32_t, 4> RefModel::scrub_scores(int bank, uint32_t step, uint8_t* perr) const {
  static const std::array<int16_t, kMaxFeatures> zero_event{};
  return impl_->evaluate(impl_->banks[bank & 1], zero_event.data(), true, step, perr);
}

}  // namespace etn
