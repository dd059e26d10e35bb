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
  std::vector<uint8_t> node_feature;             // [tree][heap index]
  std::vector<uint8_t> node_cut;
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
  std::array<int16_t, kMaxFeatures> features{};
  Expected expected;
};

struct RefModel::Impl {
  Params params;
  int beats = 0;
  int t_decide = 0;
  int nodes_per_tree = 0;
  int leaves_per_tree = 0;
  Tables tables;

  // timebase
  uint64_t now = 0;
  bool locked = false;
  int phase = 0;
  uint32_t bx = 0;
  uint32_t orbit = 0;
  uint64_t seq = 0;
  bool model_low_seen = false;
  uint64_t model_low_cycle = 0;

  // framer
  Framer framer = Framer::Idle;
  int beat_count = 0;
  std::array<int16_t, kMaxFeatures> beat_buffer{};

  std::deque<Crossing> flight;  // oldest first
  std::deque<Expected> released;
  std::array<uint32_t, kMaxClasses> prescale_count{};
  Counters counters;

  explicit Impl(const Params& build);
  void reset();
  std::array<int32_t, kMaxClasses> evaluate(const int16_t* features) const;
  uint8_t class_bits(const std::array<int32_t, kMaxClasses>& scores) const;
  int load(const std::vector<uint8_t>& image, const LoadRegs& regs);
  void step(const CycleIn& in);
  void start_crossing();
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
  tables.cuts.assign(params.features, padding);
  tables.node_feature.assign(trees * nodes_per_tree, 0);
  tables.node_cut.assign(trees * nodes_per_tree, 0);
  tables.leaves.assign(trees * leaves_per_tree, 0);
}

void RefModel::Impl::reset() {
  locked = false;
  phase = 0;
  bx = 0;
  orbit = 0;
  seq = 0;
  model_low_seen = false;
  framer = Framer::Idle;
  beat_count = 0;
  flight.clear();
  prescale_count.fill(0);
  counters = Counters{};
}

// ---------------------------------------------------------------------------
// Evaluation
// ---------------------------------------------------------------------------
std::array<int32_t, kMaxClasses> RefModel::Impl::evaluate(const int16_t* features) const {
  // bins above FEATURES stay 0
  std::array<uint8_t, kMaxFeatures> bins{};
  for (int f = 0; f < params.features; f++) {
    const auto& cuts = tables.cuts[f];
    bins[f] = static_cast<uint8_t>(std::lower_bound(cuts.begin(), cuts.end(), features[f]) - cuts.begin());
  }

  std::array<int64_t, kMaxClasses> score{};
  for (int c = 0; c < kMaxClasses; c++) score[c] = tables.base[c];

  // engines of a slot walk side by side, level by level
  for (int slot = 0; slot < kSlots; slot++) {
    const int first = slot * params.engines;
    const uint8_t* feature = tables.node_feature.data() + first * nodes_per_tree;
    const uint8_t* cut = tables.node_cut.data() + first * nodes_per_tree;
    std::array<int, 16> node{};
    for (int level = 0; level < params.depth; level++) {
      const int row = (1 << level) - 1;
      for (int engine = 0; engine < params.engines; engine++) {
        int heap = engine * nodes_per_tree + row + node[engine];
        node[engine] = 2 * node[engine] + (bins[feature[heap]] > cut[heap] ? 1 : 0);
      }
    }
    int64_t slot_sum = 0;
    for (int engine = 0; engine < params.engines; engine++)
      slot_sum += tables.leaves[(first + engine) * leaves_per_tree + node[engine]];
    int c = tables.slot_class[slot];
    score[c] = saturate(score[c] + slot_sum);
  }

  std::array<int32_t, kMaxClasses> result{};
  for (int c = 0; c < params.classes; c++) result[c] = static_cast<int32_t>(score[c]);
  return result;
}

uint8_t RefModel::Impl::class_bits(const std::array<int32_t, kMaxClasses>& scores) const {
  uint8_t bits = 0;
  for (int c = 0; c < params.classes; c++)
    if (scores[c] >= tables.threshold[c]) bits |= static_cast<uint8_t>(1u << c);
  return bits;
}

// ---------------------------------------------------------------------------
// Image
// ---------------------------------------------------------------------------
int RefModel::Impl::load(const std::vector<uint8_t>& image, const LoadRegs& regs) {
  // MODEL_BASE is taken as one of the load parameters that must be 16-byte
  // multiples, since the register is defined as 16-byte aligned.
  if (regs.length == 0 || regs.length % 16 != 0 || regs.line == 0 || regs.line % 16 != 0 ||
      regs.stride % 16 != 0 || regs.base % 16 != 0 || regs.stride < regs.line)
    return kCauseParam;
  if (image.size() < 16) throw std::invalid_argument("image shorter than its header word");

  // Header and length are both judged on word 0. A header fault is reported
  // first when both are wrong, following the order of the cause table.
  // Reserved bits and fields of classes at or above CLASSES are not checked.
  const uint8_t* header = image.data();
  uint64_t build_length = static_cast<uint64_t>(image_words(params)) * 16;
  if (word_field(header, 0, 32) != kMagic || word_field(header, 32, 8) != kVersion ||
      word_field(header, 40, 8) != static_cast<uint64_t>(params.features) ||
      word_field(header, 48, 8) != static_cast<uint64_t>(params.engines) ||
      word_field(header, 56, 4) != static_cast<uint64_t>(params.depth) ||
      word_field(header, 60, 4) != static_cast<uint64_t>(params.classes) ||
      word_field(header, 64, 16) > static_cast<uint64_t>(kSlots * params.engines))
    return kCauseHeader;
  uint64_t length = word_field(header, 80, 32);
  if (length != regs.length || length != build_length) return kCauseLength;
  if (image.size() < build_length) throw std::invalid_argument("image shorter than MODEL_LEN");

  // trailer, bits above the CRC unchecked
  const uint8_t* trailer = image.data() + build_length - 16;
  if (word_field(trailer, 0, 32) != crc32(image.data(), build_length - 16)) return kCauseCrc;

  // constants
  Tables next = tables;
  const uint8_t* base_word = image.data() + 16;
  const uint8_t* const_word = image.data() + 32;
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
        next.cuts[beat * kLanes + lane][index] = lane_value(image.data() + 16 * row, lane);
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
          uint16_t value = static_cast<uint16_t>(lane_value(image.data() + 16 * row, lane));
          int index = (slot * params.engines + engine) * nodes_per_tree + (1 << level) - 1 + node;
          next.node_feature[index] = static_cast<uint8_t>((value >> 7) & 0x3F);
          next.node_cut[index] = static_cast<uint8_t>(value & 0x7F);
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
            lane_value(image.data() + 16 * row, lane);
      }
    }
  }

  tables = std::move(next);
  return kCauseOk;
}

// ---------------------------------------------------------------------------
// Timebase
// ---------------------------------------------------------------------------
void RefModel::Impl::start_crossing() {
  Crossing crossing;
  crossing.seq = seq;
  crossing.start = now;
  crossing.bx = bx;
  crossing.orbit = orbit;
  crossing.expected.cycle = now + kRelease;
  crossing.expected.seq = seq;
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
  bool model = !(model_low_seen && model_low_cycle >= crossing.start);
  static const std::array<int16_t, kMaxFeatures> zero_event{};
  const int16_t* features = crossing.status == kStatusValid ? crossing.features.data() : zero_event.data();
  std::array<int32_t, kMaxClasses> scores = evaluate(features);
  uint8_t classes = class_bits(scores);
  std::copy(features, features + kMaxFeatures, crossing.expected.features.begin());

  // prescale, old value and count in a write cycle. A PRESCALE of 0 does not
  // advance the count, which is unobservable because any change clears it.
  bool unmasked = crossing.run && crossing.status == kStatusValid && model;
  uint8_t trigger = 0;
  for (int c = 0; c < params.classes; c++) {
    if (!unmasked || !((classes >> c) & 1)) continue;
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
  word.set_field(kFieldStatus, 3, static_cast<uint64_t>(crossing.status));
  word.set_field(kFieldPlay, 1, crossing.play);
  word.set_field(kFieldRun, 1, crossing.run);
  word.set_field(kFieldModel, 1, model);
  word.set_field(kFieldOrbitErr, 1, crossing.orbit_error);
  word.set_field(kFieldSeq, 8, crossing.seq & 0xFF);
  crossing.expected.model_defined = model;
}

// ---------------------------------------------------------------------------
// Cycle
// ---------------------------------------------------------------------------
void RefModel::Impl::step(const CycleIn& in) {
  if (!in.rst_n) {
    reset();
    now++;
    return;
  }

  // Timebase and later markers. The wrap test uses ORBIT_LEN of the phase-0
  // cycle, and an ORBIT_LEN of 0 wraps every crossing, as 1 does.
  if (!locked) {
    if (in.orbit) {
      locked = true;
      start_crossing();
    }
  } else if (++phase == kPhases) {
    phase = 0;
    bool wraps = bx + 1 >= (in.orbit_len & 0xFFF);
    if (wraps || in.orbit) {
      bx = 0;
      orbit++;
    } else {
      bx++;
    }
    seq++;
    start_crossing();
    if (in.orbit != wraps) flag_orbit_error(flight.back());
  } else if (in.orbit) {
    flag_orbit_error(flight.back());
  }

  if (!in.model_ok) {
    model_low_seen = true;
    model_low_cycle = now;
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
    for (Crossing& crossing : flight)
      if (crossing.start + t_decide == now) decide(in, crossing);
  }

  for (int c = 0; c < kMaxClasses; c++)
    if (in.prescale_write[c]) prescale_count[c] = 0;

  if (!flight.empty() && flight.front().start + kRelease == now) {
    released.push_back(flight.front().expected);
    flight.pop_front();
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
  return impl_->load(image, regs);
}

int RefModel::load_image(const std::vector<uint8_t>& image, const LoadRegs& regs) {
  return impl_->load(image, regs);
}

void RefModel::step(const CycleIn& in) { impl_->step(in); }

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

std::array<int32_t, 4> RefModel::scores(const std::vector<int16_t>& features) const {
  if (static_cast<int>(features.size()) != impl_->params.features)
    throw std::invalid_argument("feature vector length differs from FEATURES");
  std::array<int16_t, kMaxFeatures> event{};
  std::copy(features.begin(), features.end(), event.begin());
  return impl_->evaluate(event.data());
}

uint8_t RefModel::class_bits(const std::array<int32_t, 4>& scores) const {
  return impl_->class_bits(scores);
}

}  // namespace etn
