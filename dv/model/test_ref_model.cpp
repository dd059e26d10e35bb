// =============================================================================
// test_ref_model.cpp : self-test of the Etna-BDT reference model
// =============================================================================

#include "etn_ref_model.h"
#include "etn_play_model.h"

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

using etn::CycleIn;
using etn::Expected;
using etn::Params;
using etn::RefModel;

namespace {

// ---------------------------------------------------------------------------
// Checks
// ---------------------------------------------------------------------------
int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", name.c_str());
  }
}

void check_eq(long long actual, long long expected, const std::string& name) {
  if (actual == expected) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s: got %lld, expected %lld\n", name.c_str(), actual, expected);
  }
}

// ---------------------------------------------------------------------------
// Model description and image packer
// ---------------------------------------------------------------------------
struct Tree {
  std::vector<int> feature;  // heap order, level l node j at 2^l - 1 + j
  std::vector<int> cut;
  std::vector<int> leaf;
};

struct Model {
  Params params;
  std::vector<std::vector<int>> cuts;  // sorted, distinct, at most 127
  std::vector<Tree> trees;             // tree t = slot * ENGINES + engine
  std::array<int, 4> base{};
  std::array<int, 4> threshold{};
  std::array<int, 10> slot_class{};
  int trees_field = -1;                // -1 gives 10 x ENGINES
};

int beats_of(const Params& p) { return p.features / 8; }
int groups_of(const Params& p) { return (p.engines + 7) / 8; }

Model blank_model(const Params& p) {
  Model m;
  m.params = p;
  m.cuts.assign(p.features, {});
  Tree padding;
  padding.feature.assign((1 << p.depth) - 1, 0);
  padding.cut.assign((1 << p.depth) - 1, 127);
  padding.leaf.assign(1 << p.depth, 0);
  m.trees.assign(10 * p.engines, padding);
  return m;
}

void put(std::vector<uint8_t>& image, int word, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int index = word * 128 + lsb + bit;
    if ((value >> bit) & 1) image[index / 8] |= static_cast<uint8_t>(1u << (index % 8));
  }
}

uint32_t bitwise_crc(const uint8_t* data, size_t size) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < size; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1)));
  }
  return ~crc;
}

void reseal(std::vector<uint8_t>& image) {
  size_t trailer = image.size() - 16;
  std::memset(&image[trailer], 0, 16);
  uint32_t crc = bitwise_crc(image.data(), trailer);
  for (int i = 0; i < 4; i++) image[trailer + i] = static_cast<uint8_t>(crc >> (8 * i));
}

std::vector<int> padded_cuts(const std::vector<int>& cuts) {
  std::vector<int> list = cuts;
  list.resize(127, 32767);
  return list;
}

// search node of step k and prefix p covers bins lo to lo + size - 1
void place_cuts(std::vector<std::vector<int>>& step_rows, const std::vector<int>& list, int lo, int size, int step,
                int prefix) {
  if (step == 7) return;
  step_rows[step][prefix] = list[lo + size / 2 - 1];
  place_cuts(step_rows, list, lo, size / 2, step + 1, 2 * prefix);
  place_cuts(step_rows, list, lo + size / 2, size / 2, step + 1, 2 * prefix + 1);
}

std::vector<uint8_t> pack(const Model& m) {
  const Params& p = m.params;
  int beats = beats_of(p);
  int groups = groups_of(p);
  int words = 3 + beats * 127 + groups * 10 * ((1 << p.depth) - 1) + groups * 10 * (1 << p.depth) + 1;
  std::vector<uint8_t> image(16 * words, 0);

  put(image, 0, 0, 32, 0x414E5445u);
  put(image, 0, 32, 8, 1);
  put(image, 0, 40, 8, p.features);
  put(image, 0, 48, 8, p.engines);
  put(image, 0, 56, 4, p.depth);
  put(image, 0, 60, 4, p.classes);
  put(image, 0, 64, 16, m.trees_field < 0 ? 10 * p.engines : m.trees_field);
  put(image, 0, 80, 32, image.size());

  for (int c = 0; c < p.classes; c++) {
    put(image, 1, 18 * c, 18, static_cast<uint32_t>(m.base[c]) & 0x3FFFF);
    put(image, 2, 18 * c, 18, static_cast<uint32_t>(m.threshold[c]) & 0x3FFFF);
  }
  for (int s = 0; s < 10; s++) put(image, 2, 72 + 2 * s, 2, m.slot_class[s]);

  // cuts in search order
  int row = 3;
  std::vector<std::vector<std::vector<int>>> per_feature;
  for (int f = 0; f < p.features; f++) {
    std::vector<std::vector<int>> step_rows(7);
    for (int k = 0; k < 7; k++) step_rows[k].assign(1 << k, 0);
    place_cuts(step_rows, padded_cuts(m.cuts[f]), 0, 128, 0, 0);
    per_feature.push_back(step_rows);
  }
  for (int k = 0; k < 7; k++)
    for (int b = 0; b < beats; b++)
      for (int prefix = 0; prefix < (1 << k); prefix++, row++)
        for (int i = 0; i < 8; i++)
          put(image, row, 16 * i, 16, static_cast<uint16_t>(per_feature[8 * b + i][k][prefix]));

  // nodes
  for (int l = 0; l < p.depth; l++)
    for (int g = 0; g < groups; g++)
      for (int s = 0; s < 10; s++)
        for (int j = 0; j < (1 << l); j++, row++)
          for (int i = 0; i < 8; i++) {
            int e = 8 * g + i;
            if (e >= p.engines) continue;
            const Tree& t = m.trees[s * p.engines + e];
            int node = (1 << l) - 1 + j;
            put(image, row, 16 * i, 13, (t.feature[node] << 7) | t.cut[node]);
          }

  // leaves
  for (int g = 0; g < groups; g++)
    for (int s = 0; s < 10; s++)
      for (int j = 0; j < (1 << p.depth); j++, row++)
        for (int i = 0; i < 8; i++) {
          int e = 8 * g + i;
          if (e >= p.engines) continue;
          put(image, row, 16 * i, 16, static_cast<uint16_t>(m.trees[s * p.engines + e].leaf[j]));
        }

  reseal(image);
  return image;
}

// ---------------------------------------------------------------------------
// Direct evaluation from the description
// ---------------------------------------------------------------------------
int bin_of(const Model& m, int f, int x) {
  if (f >= m.params.features) return 0;
  int count = 0;
  for (int c : padded_cuts(m.cuts[f]))
    if (c < x) count++;
  return count;
}

std::array<int32_t, 4> reference_scores(const Model& m, const std::vector<int16_t>& x) {
  const Params& p = m.params;
  std::array<long long, 4> score{};
  for (int c = 0; c < 4; c++) score[c] = m.base[c];
  for (int s = 0; s < 10; s++) {
    long long sum = 0;
    for (int e = 0; e < p.engines; e++) {
      const Tree& t = m.trees[s * p.engines + e];
      int j = 0;
      for (int l = 0; l < p.depth; l++) {
        int node = (1 << l) - 1 + j;
        bool left = bin_of(m, t.feature[node], x[t.feature[node] < p.features ? t.feature[node] : 0]) <= t.cut[node];
        j = 2 * j + (left ? 0 : 1);
      }
      sum += t.leaf[j];
    }
    long long& target = score[m.slot_class[s]];
    target = std::min(131071LL, std::max(-131072LL, target + sum));
  }
  std::array<int32_t, 4> result{};
  for (int c = 0; c < p.classes; c++) result[c] = static_cast<int32_t>(score[c]);
  return result;
}

int reference_class_bits(const Model& m, const std::array<int32_t, 4>& scores) {
  int bits = 0;
  for (int c = 0; c < m.params.classes; c++)
    if (scores[c] >= m.threshold[c]) bits |= 1 << c;
  return bits;
}

Model random_model(const Params& p, uint32_t seed) {
  std::mt19937 rng(seed);
  Model m = blank_model(p);
  for (int f = 0; f < p.features; f++) {
    int count = (f % 5 == 0) ? 127 : static_cast<int>(rng() % 128);
    std::vector<int> pool;
    while (static_cast<int>(pool.size()) < count) {
      int value = static_cast<int>(rng() % 65535) - 32768;  // 32767 stays free for padding
      if (std::find(pool.begin(), pool.end(), value) == pool.end()) pool.push_back(value);
    }
    std::sort(pool.begin(), pool.end());
    m.cuts[f] = pool;
  }
  for (Tree& t : m.trees) {
    for (size_t n = 0; n < t.feature.size(); n++) {
      t.feature[n] = static_cast<int>(rng() % 64);
      t.cut[n] = static_cast<int>(rng() % 128);
    }
    for (int& leaf : t.leaf) leaf = static_cast<int>(rng() % 65536) - 32768;
  }
  for (int c = 0; c < p.classes; c++) {
    m.base[c] = static_cast<int>(rng() % 20001) - 10000;
    m.threshold[c] = static_cast<int>(rng() % 40001) - 20000;
  }
  static const int split[4][10] = {{0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
                                   {0, 0, 0, 0, 0, 1, 1, 1, 1, 1},
                                   {0, 0, 0, 0, 1, 1, 1, 2, 2, 2},
                                   {0, 0, 0, 1, 1, 1, 2, 2, 3, 3}};
  for (int s = 0; s < 10; s++) m.slot_class[s] = split[p.classes - 1][s];
  return m;
}

std::vector<int16_t> random_event(const Model& m, std::mt19937& rng) {
  std::vector<int16_t> x(m.params.features);
  for (int f = 0; f < m.params.features; f++) {
    int pick = static_cast<int>(rng() % 8);
    const std::vector<int>& cuts = m.cuts[f];
    if (pick < 3 && !cuts.empty()) {
      int c = cuts[rng() % cuts.size()];
      x[f] = static_cast<int16_t>(std::min(32767, std::max(-32768, c + pick - 1)));
    } else if (pick == 3) {
      x[f] = (rng() & 1) ? 32767 : -32768;
    } else {
      x[f] = static_cast<int16_t>(rng());
    }
  }
  return x;
}

// ---------------------------------------------------------------------------
// Testbench around the model
// ---------------------------------------------------------------------------
struct Fields {
  int score[4];
  int classes, trigger, bx, orbit, status, play, run, model, orbit_error, bank, seq, reserved;
};

Fields decode(const Expected& e) {
  Fields f{};
  for (int c = 0; c < 4; c++) {
    int raw = static_cast<int>(e.word.field(18 * c, 18));
    f.score[c] = (raw & 0x20000) ? raw - 0x40000 : raw;
  }
  f.classes = static_cast<int>(e.word.field(72, 4));
  f.trigger = static_cast<int>(e.word.field(76, 4));
  f.bx = static_cast<int>(e.word.field(80, 12));
  f.orbit = static_cast<int>(e.word.field(92, 16));
  f.status = static_cast<int>(e.word.field(108, 3));
  f.play = static_cast<int>(e.word.field(111, 1));
  f.run = static_cast<int>(e.word.field(112, 1));
  f.model = static_cast<int>(e.word.field(113, 1));
  f.orbit_error = static_cast<int>(e.word.field(114, 1));
  f.seq = static_cast<int>(e.word.field(120, 8));
  f.bank = static_cast<int>(e.word.field(115, 1));
  f.reserved = static_cast<int>(e.word.field(116, 4));
  return f;
}

struct BeatAt {
  int crossing;  // source of the data
  int beat;
  bool sof;
  bool last;
};

using Hook = std::function<void(int offset, CycleIn& in)>;

// LOAD of the image given to load_image() while the timebase is unlocked:
// word 0 and the trailer at the pins in the two cycles after the LOAD, the
// commit two cycles after the trailer and the activation in the next cycle.
void commit_unlocked(RefModel& model, CycleIn in) {
  in.command = etn::kCommandLoad;
  model.step(in);
  in.command = 0;
  in.load_beat = true;
  in.load_word = 0;
  model.step(in);
  in.load_word = in.load_regs.length / 16 - 1;
  model.step(in);
  in.load_beat = false;
  for (int i = 0; i < 3; i++) model.step(in);
}

struct Bench {
  Params params;
  Model model_spec;
  RefModel model;
  CycleIn base;
  std::map<int, BeatAt> beats;  // by cycle offset from the marker
  std::vector<Expected> words;
  uint64_t lock_cycle = 0;
  int late_pops = 0;
  int snapshot_offset = -1000;
  etn::Counters snapshot;

  explicit Bench(const Model& m) : params(m.params), model_spec(m), model(m.params) {
    base.rst_n = true;
    base.run = true;
    std::vector<uint8_t> image = pack(m);
    base.load_regs.length = static_cast<uint32_t>(image.size());
    check_eq(model.load_image(image, base.load_regs), 1, "bench image load");
  }

  static std::vector<int16_t> features_of(const Params& p, int crossing) {
    std::vector<int16_t> x(p.features);
    uint32_t state = 0x9E3779B9u * static_cast<uint32_t>(crossing + 1);
    for (int f = 0; f < p.features; f++) {
      state = state * 1664525u + 1013904223u;
      x[f] = static_cast<int16_t>(state >> 16);
    }
    return x;
  }

  // beats at the given phases of a crossing, phases past 9 spill into the next
  void event(int crossing, const std::vector<int>& phases, bool sof = true, bool last = true) {
    for (size_t k = 0; k < phases.size(); k++)
      beats[10 * crossing + phases[k]] =
          BeatAt{crossing, static_cast<int>(k), sof && k == 0, last && k + 1 == phases.size()};
  }

  void event_at(int crossing, int first_phase) {
    std::vector<int> phases;
    for (int k = 0; k < beats_of(params); k++) phases.push_back(first_phase + k);
    event(crossing, phases);
  }

  void step(const CycleIn& in) {
    model.step(in);
    while (model.has_expected()) {
      Expected e = model.pop_expected();
      if (e.cycle + 1 != model.cycle()) late_pops++;
      words.push_back(e);
    }
  }

  void run(int crossings, const Hook& hook = nullptr, int lead = 6) {
    CycleIn reset = base;
    reset.rst_n = false;
    step(reset);
    step(reset);
    commit_unlocked(model, base);
    lock_cycle = model.cycle() + lead;
    for (int offset = -lead; offset < 10 * crossings + 100; offset++) {
      CycleIn in = base;
      in.orbit = offset == 0;
      auto found = beats.find(offset);
      if (found != beats.end()) {
        const BeatAt& b = found->second;
        std::vector<int16_t> x = features_of(params, b.crossing);
        in.tvalid = true;
        in.tuser = b.sof;
        in.tlast = b.last;
        for (int i = 0; i < 8; i++) {
          uint16_t value = static_cast<uint16_t>(x[(8 * b.beat + i) % params.features]);
          in.tdata[2 * i] = static_cast<uint8_t>(value);
          in.tdata[2 * i + 1] = static_cast<uint8_t>(value >> 8);
        }
      }
      if (hook) hook(offset, in);
      step(in);
      if (offset == snapshot_offset) snapshot = model.counters();
    }
  }

  const Expected* word_of(int seq) const {
    for (const Expected& e : words)
      if (e.seq == static_cast<uint64_t>(seq)) return &e;
    return nullptr;
  }

  // status, scores and class bits of one crossing against the description
  void expect_crossing(int crossing, int status, const std::string& name) const {
    const Expected* e = word_of(crossing);
    check(e != nullptr, name + " word present");
    if (!e) return;
    Fields f = decode(*e);
    check_eq(f.status, status, name + " status");
    std::vector<int16_t> x(params.features, 0);
    if (status == 0) x = features_of(params, crossing);
    std::array<int32_t, 4> scores = reference_scores(model_spec, x);
    bool same = true;
    for (int c = 0; c < 4; c++) same = same && f.score[c] == scores[c];
    check(same, name + " scores");
    check_eq(f.classes, reference_class_bits(model_spec, scores), name + " class bits");
  }
};

void expect_counters(const etn::Counters& got, const etn::Counters& want, const std::string& name) {
  check_eq(got.short_events, want.short_events, name + " ERR_SHORT");
  check_eq(got.long_events, want.long_events, name + " ERR_LONG");
  check_eq(got.late_events, want.late_events, name + " ERR_LATE");
  check_eq(got.missing_events, want.missing_events, name + " ERR_MISSING");
  check_eq(got.extra_events, want.extra_events, name + " ERR_EXTRA");
  check_eq(got.stray_beats, want.stray_beats, name + " ERR_STRAY");
  check_eq(got.orbit_errors, want.orbit_errors, name + " ERR_ORBIT");
  check_eq(got.play_missed, want.play_missed, name + " ERR_PLAY");
}

// ---------------------------------------------------------------------------
// Image and load causes
// ---------------------------------------------------------------------------
void test_crc() {
  const char* text = "123456789";
  check_eq(etn::crc32(reinterpret_cast<const uint8_t*>(text), 9), 0xCBF43926u, "crc check value");
  std::mt19937 rng(7);
  std::vector<uint8_t> data(4099);
  for (uint8_t& byte : data) byte = static_cast<uint8_t>(rng());
  check_eq(etn::crc32(data.data(), data.size()), bitwise_crc(data.data(), data.size()), "crc random buffer");
}

void test_sizes() {
  Params p;
  check_eq(etn::image_words(p), 3560, "default image words");
  check_eq(static_cast<long long>(pack(blank_model(p)).size()), 56960, "default image bytes");
  check_eq(etn::t_score(p), 51, "default T_SCORE");
  Params small{16, 4, 4, 1};
  check_eq(etn::t_score(small), 47, "T_SCORE 4 engines depth 4");
  Params odd{24, 9, 8, 3};
  check_eq(etn::t_score(odd), 53, "T_SCORE 9 engines depth 8");
  check_eq(etn::image_words(odd), static_cast<long long>(pack(blank_model(odd)).size() / 16), "image words 24/9/8");
}

void test_load_causes() {
  Params p;
  Model m = random_model(p, 11);
  std::vector<uint8_t> good = pack(m);
  uint32_t length = static_cast<uint32_t>(good.size());
  std::mt19937 rng(5);
  std::vector<int16_t> probe = random_event(m, rng);

  {
    RefModel model(p);
    check_eq(model.load_image(good, length), 1, "load ok");
    check(model.scores(probe) == reference_scores(m, probe), "load ok scores");
  }

  struct Case {
    const char* name;
    int word, lsb, width;
    uint64_t value;
    int cause;
  };
  const Case cases[] = {
      {"magic", 0, 0, 32, 0x414E5446u, 5},
      {"version", 0, 32, 8, 2, 5},
      {"features", 0, 40, 8, 56, 5},
      {"engines", 0, 48, 8, 15, 5},
      {"depth", 0, 56, 4, 7, 5},
      {"classes", 0, 60, 4, 3, 5},
      {"trees above 160", 0, 64, 16, 161, 5},
      {"trees at 160", 0, 64, 16, 160, 1},
      {"trees 0", 0, 64, 16, 0, 1},
      {"length field", 0, 80, 32, length + 16, 6},
      {"length field short", 0, 80, 32, length - 16, 6},
      {"header and length", 0, 32, 8, 3, 5},
      {"slots 0", 0, 112, 8, 0, 1},
      {"slots 10", 0, 112, 8, 10, 1},
      {"slots 1", 0, 112, 8, 1, 5},
      {"slots 9", 0, 112, 8, 9, 5},
      {"slots 11", 0, 112, 8, 11, 5},
      {"slots 20", 0, 112, 8, 20, 5},
      {"slots 255", 0, 112, 8, 255, 5},
  };
  for (const Case& c : cases) {
    std::vector<uint8_t> image = good;
    for (int bit = 0; bit < c.width; bit++) {
      int index = c.lsb + bit;
      image[16 * c.word + index / 8] &= static_cast<uint8_t>(~(1u << (index % 8)));
    }
    put(image, c.word, c.lsb, c.width, c.value);
    if (std::string(c.name) == "header and length") put(image, 0, 80, 32, 0);
    reseal(image);
    RefModel model(p);
    check_eq(model.load_image(image, length), c.cause, std::string("load cause ") + c.name);
  }

  // MODEL_LEN against the header and the build
  {
    std::vector<uint8_t> image = good;
    image.resize(good.size() + 16, 0);
    for (int i = 10; i < 14; i++) image[i] = 0;
    put(image, 0, 80, 32, length + 16);
    RefModel model(p);
    check_eq(model.load_image(image, length + 16), 6, "load cause MODEL_LEN above build");
    RefModel other(p);
    check_eq(other.load_image(good, length - 16), 6, "load cause MODEL_LEN below header");
  }

  // CRC over every byte before the trailer
  for (size_t offset : {size_t{0} + 20, size_t{100}, good.size() - 17, good.size() - 16, good.size() - 13}) {
    std::vector<uint8_t> image = good;
    image[offset] ^= 0x10;
    RefModel model(p);
    check_eq(model.load_image(image, length), 4, "load cause crc byte " + std::to_string(offset));
  }
  {
    std::vector<uint8_t> image = good;
    image[good.size() - 1] ^= 0x80;  // trailer bits above the CRC are not checked
    RefModel model(p);
    check_eq(model.load_image(image, length), 1, "trailer upper bits ignored");
  }

  // load parameters
  const etn::LoadRegs bad_regs[] = {
      {0, 0, 4096, 4096},          {0, length + 8, 4096, 4096}, {8, length, 4096, 4096},
      {0, length, 0, 4096},        {0, length, 4100, 8192},     {0, length, 4096, 4104},
      {0, length, 8192, 4096},
  };
  int index = 0;
  for (const etn::LoadRegs& regs : bad_regs) {
    RefModel model(p);
    check_eq(model.load_image(good, regs), 8, "load cause param " + std::to_string(index++));
  }
  {
    RefModel model(p);
    etn::LoadRegs strided{0x1000, length, 1024, 2048};
    check_eq(model.load_image(good, strided), 1, "strided load regs accepted");
  }

  // a refused image keeps the tables
  {
    RefModel model(p);
    model.load_image(good, length);
    Model other = random_model(p, 12);
    std::vector<uint8_t> image = pack(other);
    image[500] ^= 1;
    check_eq(model.load_image(image, length), 4, "second image crc");
    check(model.scores(probe) == reference_scores(m, probe), "refused image keeps tables");
    check_eq(model.load_image(pack(other), length), 1, "third image ok");
    check(model.scores(probe) == reference_scores(other, probe), "third image replaces tables");
  }

  // a truncated buffer cannot be checked
  {
    RefModel model(p);
    std::vector<uint8_t> image(good.begin(), good.end() - 16);
    bool thrown = false;
    try {
      model.load_image(image, length);
    } catch (const std::invalid_argument&) {
      thrown = true;
    }
    check(thrown, "short buffer throws");
  }
}

void test_random_builds() {
  const Params builds[] = {{64, 16, 6, 4}, {16, 4, 4, 1}, {24, 9, 8, 3}, {64, 8, 5, 2}, {40, 12, 7, 4}};
  uint32_t seed = 100;
  for (const Params& p : builds) {
    Model m = random_model(p, seed++);
    RefModel model(p);
    std::string name = "build " + std::to_string(p.features) + "/" + std::to_string(p.engines) + "/" +
                       std::to_string(p.depth) + "/" + std::to_string(p.classes);
    check_eq(model.load_image(pack(m), static_cast<uint32_t>(etn::image_words(p) * 16)), 1, name + " load");
    std::mt19937 rng(seed);
    int mismatches = 0;
    for (int n = 0; n < 300; n++) {
      std::vector<int16_t> x = random_event(m, rng);
      std::array<int32_t, 4> want = reference_scores(m, x);
      std::array<int32_t, 4> got = model.scores(x);
      if (got != want || model.class_bits(got) != reference_class_bits(m, want)) mismatches++;
    }
    check_eq(mismatches, 0, name + " random events");
  }
}

// ---------------------------------------------------------------------------
// Trees and sums
// ---------------------------------------------------------------------------
void test_tree_rules() {
  Params p;
  Model m = blank_model(p);
  m.cuts[5] = {-100, 0, 250, 1000};
  Tree& t = m.trees[0];
  t.feature[0] = 5;
  t.cut[0] = 2;
  for (int j = 0; j < 64; j++) t.leaf[j] = j < 32 ? 111 : -222;
  RefModel model(p);
  check_eq(model.load_image(pack(m), 56960), 1, "tree rules load");

  auto score_at = [&](int value) {
    std::vector<int16_t> x(64, 0);
    x[5] = static_cast<int16_t>(value);
    return model.scores(x)[0];
  };
  check_eq(score_at(250), 111, "feature equal to cut goes left");
  check_eq(score_at(249), 111, "feature below cut goes left");
  check_eq(score_at(251), -222, "feature above cut goes right");
  check_eq(score_at(-32768), 111, "feature at minimum goes left");
  check_eq(score_at(32767), -222, "feature at maximum goes right");

  // cut 127 pads, bin 127 still goes left
  Model full = blank_model(p);
  for (int i = 0; i < 127; i++) full.cuts[9].push_back(-20000 + 100 * i);
  Tree& u = full.trees[3 * p.engines + 7];
  u.feature[0] = 9;
  u.cut[0] = 126;
  u.feature[2] = 9;  // right child, padding
  for (int j = 0; j < 64; j++) u.leaf[j] = j < 32 ? 5 : 9;
  RefModel padded(p);
  check_eq(padded.load_image(pack(full), 56960), 1, "padding load");
  std::vector<int16_t> x(64, 0);
  x[9] = 32767;
  check_eq(padded.scores(x)[0], 9, "bin 127 goes right of cut 126, then left on padding");
  x[9] = static_cast<int16_t>(-20000 + 100 * 126);
  check_eq(padded.scores(x)[0], 5, "last real cut goes left");

  // a feature index at or above FEATURES reads bin 0
  Params narrow{16, 4, 4, 1};
  Model n = blank_model(narrow);
  n.cuts[3] = {-5};
  Tree& v = n.trees[0];
  v.feature[0] = 40;
  v.cut[0] = 0;
  v.feature[1] = 3;
  v.cut[1] = 0;
  for (int j = 0; j < 16; j++) v.leaf[j] = j;
  RefModel small(narrow);
  check_eq(small.load_image(pack(n), static_cast<uint32_t>(etn::image_words(narrow) * 16)), 1, "narrow load");
  std::vector<int16_t> y(16, 32767);
  check_eq(small.scores(y)[0], 4, "feature index 40 reads bin 0");
  y[3] = -5;
  check_eq(small.scores(y)[0], 0, "feature index 40 then bin 0 of feature 3");
}

void test_saturation() {
  Params p;
  auto run = [&](int leaf_value, int base) {
    Model m = blank_model(p);
    for (Tree& t : m.trees) t.leaf.assign(64, leaf_value);
    m.base[0] = base;
    RefModel model(p);
    check_eq(model.load_image(pack(m), 56960), 1, "saturation load");
    return model.scores(std::vector<int16_t>(64, 0))[0];
  };
  check_eq(run(32767, 0), 131071, "all leaves +32767 saturate");
  check_eq(run(-32768, 0), -131072, "all leaves -32768 saturate");
  check_eq(run(32767, 131071), 131071, "saturated base stays");
  check_eq(run(-32768, -131072), -131072, "negative saturated base stays");

  // order matters, each slot saturates on its own
  Model m = blank_model(p);
  for (int s = 0; s < 6; s++)
    for (int e = 0; e < p.engines; e++) m.trees[s * p.engines + e].leaf.assign(64, s < 5 ? 32767 : -32768);
  m.base[0] = -131072;
  RefModel model(p);
  check_eq(model.load_image(pack(m), 56960), 1, "slot order load");
  check_eq(model.scores(std::vector<int16_t>(64, 0))[0], -131072, "saturation in slot order");

  // raw 18-bit fields in the word
  Model high = blank_model(p);
  for (int s = 0; s < 10; s++) high.slot_class[s] = s % 4;
  for (int s = 0; s < 10; s++)
    for (int e = 0; e < p.engines; e++) high.trees[s * p.engines + e].leaf.assign(64, s % 2 ? 32767 : -32768);
  Bench b(high);
  b.run(1);
  const Expected* saturated = b.word_of(0);
  check(saturated != nullptr, "saturated word present");
  if (saturated) {
    const etn::Word& w = saturated->word;
    check_eq(static_cast<long long>(w.field(0, 18)), 0x20000, "SCORE0 field at -131072");
    check_eq(static_cast<long long>(w.field(18, 18)), 0x1FFFF, "SCORE1 field at 131071");
    check_eq(static_cast<long long>(w.field(36, 18)), 0x20000, "SCORE2 field at -131072");
    check_eq(static_cast<long long>(w.field(54, 18)), 0x1FFFF, "SCORE3 field at 131071");
  }

  // classes with no slot keep the base, classes above CLASSES report 0
  Params two{64, 16, 6, 2};
  Model c = blank_model(two);
  c.base = {100, -200, 0, 0};
  c.threshold = {100, -199, 0, 0};
  for (int s = 0; s < 10; s++) c.slot_class[s] = s == 9 ? 3 : 0;
  for (int e = 0; e < two.engines; e++) c.trees[9 * two.engines + e].leaf.assign(64, 1000);
  RefModel classes(two);
  check_eq(classes.load_image(pack(c), 56960), 1, "two class load");
  std::array<int32_t, 4> s = classes.scores(std::vector<int16_t>(64, 0));
  check(s == std::array<int32_t, 4>{{100, -200, 0, 0}}, "unowned class keeps base, class 3 reports 0");
  check_eq(classes.class_bits(s), 1, "class bit at equal threshold, clear below");
}

// ---------------------------------------------------------------------------
// Timebase, lock and release
// ---------------------------------------------------------------------------
void test_lock_and_release() {
  Params p;
  Model m = random_model(p, 21);
  Bench b(m);
  for (int n = 0; n < 30; n++) b.event_at(n, n % 3);
  b.beats[-4] = BeatAt{0, 0, false, false};  // before lock, neither framed nor counted
  b.beats[-3] = BeatAt{0, 0, true, true};
  b.run(30);
  check_eq(static_cast<long long>(b.words.size()), 31, "one word per crossing up to the end");
  check_eq(b.late_pops, 0, "words available exactly in their cycle");
  check_eq(static_cast<long long>(b.words.front().cycle), static_cast<long long>(b.lock_cycle + 90),
           "first word 90 cycles after the marker");
  bool spacing = true;
  bool fields = true;
  for (size_t i = 0; i < b.words.size(); i++) {
    Fields f = decode(b.words[i]);
    spacing = spacing && b.words[i].cycle == b.lock_cycle + 90 + 10 * i && b.words[i].seq == i;
    fields = fields && f.seq == static_cast<int>(i & 0xFF) && f.bx == static_cast<int>(i) && f.orbit == 0 &&
             f.play == 0 && f.run == 1 && f.model == 1 && f.orbit_error == 0 && f.bank == 1 && f.reserved == 0 &&
             b.words[i].model_defined;
  }
  check(spacing, "one word every ten cycles in crossing order");
  check(fields, "sequence, BX and flags of the lock run");
  for (int n = 0; n < 30; n++) b.expect_crossing(n, 0, "lock run crossing " + std::to_string(n));
  etn::Counters want;
  want.missing_events = 10;
  expect_counters(b.model.counters(), want, "lock run");

  // reset cancels words in flight and the lock
  Bench r(m);
  r.run(10, [&](int offset, CycleIn& in) {
    if (offset == 55) in.rst_n = false;
    if (offset == 77) in.orbit = true;
  });
  check(!r.words.empty(), "relocked run releases words");
  if (!r.words.empty()) {
    check_eq(static_cast<long long>(r.words.front().cycle), static_cast<long long>(r.lock_cycle + 77 + 90),
             "first word after reset follows the new marker");
    check_eq(static_cast<long long>(r.words.front().seq), 0, "sequence restarts at the new lock");
  }
  etn::Counters after;
  after.missing_events = 12;
  expect_counters(r.model.counters(), after, "reset clears counters");

  // a marker during reset does not lock
  Bench q(m);
  q.run(1, [&](int offset, CycleIn& in) {
    if (offset < 3) in.rst_n = false;
  });
  check(q.words.empty() && !q.model.locked(), "marker in reset ignored");
}

// ---------------------------------------------------------------------------
// Framing
// ---------------------------------------------------------------------------
struct FrameCase {
  std::string name;
  std::function<void(Bench&)> setup;
  std::vector<int> status;  // crossings 0 to 2
  etn::Counters counters;
};

etn::Counters counts(uint32_t short_events, uint32_t long_events, uint32_t late, uint32_t missing, uint32_t extra,
                     uint32_t stray) {
  etn::Counters c;
  c.short_events = short_events;
  c.long_events = long_events;
  c.late_events = late;
  c.missing_events = missing;
  c.extra_events = extra;
  c.stray_beats = stray;
  return c;
}

void test_framing() {
  Params p;
  Model m = random_model(p, 31);

  // crossings 3 onwards run empty and add missing counts
  const uint32_t tail = 10;
  std::vector<FrameCase> cases = {
      {"ok", [](Bench& b) { b.event_at(0, 0); b.event_at(1, 2); b.event_at(2, 1); }, {0, 0, 0},
       counts(0, 0, 0, 0, 0, 0)},
      {"gap", [](Bench& b) { b.event(0, {0, 1, 2, 4, 5, 6, 8, 9}); b.event(1, {0, 3, 4, 5, 6, 7, 8, 9}); b.event_at(2, 0); },
       {0, 0, 0}, counts(0, 0, 0, 0, 0, 0)},
      {"short", [](Bench& b) { b.event(0, {0, 1, 2, 3}); b.event_at(1, 0); b.event_at(2, 0); }, {1, 0, 0},
       counts(1, 0, 0, 0, 0, 0)},
      {"sof and tlast", [](Bench& b) { b.event(0, {0}); b.event_at(1, 0); b.event_at(2, 0); }, {1, 0, 0},
       counts(1, 0, 0, 0, 0, 0)},
      {"sof and tlast too late", [](Bench& b) { b.event(0, {4}); b.event_at(1, 0); b.event_at(2, 0); }, {4, 0, 0},
       counts(0, 0, 0, 1, 1, 0)},
      {"long", [](Bench& b) { b.event(0, {0, 1, 2, 3, 4, 5, 6, 7, 8}); b.event_at(1, 0); b.event_at(2, 0); },
       {2, 0, 0}, counts(0, 1, 0, 0, 0, 0)},
      {"long without tlast",
       [](Bench& b) { b.event(0, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9}, true, false); b.event_at(1, 0); b.event_at(2, 0); },
       {2, 0, 0}, counts(0, 1, 0, 0, 0, 0)},
      {"late", [](Bench& b) { b.event(0, {2, 3, 4, 6, 7, 8, 9, 10}); b.event_at(1, 1); b.event_at(2, 0); },
       {3, 0, 0}, counts(0, 0, 1, 0, 0, 0)},
      {"miss", [](Bench& b) { b.event_at(1, 0); b.event_at(2, 0); }, {4, 0, 0}, counts(0, 0, 0, 1, 0, 0)},
      {"sof too late", [](Bench& b) { b.event(0, {3, 4, 5, 6, 7, 8, 9, 10}); b.event_at(1, 1); b.event_at(2, 0); },
       {4, 0, 0}, counts(0, 0, 0, 1, 1, 0)},
      {"sof while open",
       [](Bench& b) {
         b.event(0, {0, 1, 2}, true, false);
         b.event(0, {3, 4, 5, 6, 7, 8, 9, 10});
         b.event_at(1, 1);
         b.event_at(2, 0);
       },
       {1, 0, 0}, counts(1, 0, 0, 0, 1, 0)},
      {"extra",
       [](Bench& b) {
         b.event_at(0, 0);
         b.event(0, {8, 9, 10});
         b.event_at(1, 1);
         b.event_at(2, 0);
       },
       {0, 0, 0}, counts(0, 0, 0, 0, 1, 0)},
      {"extra with tlast then stray",
       [](Bench& b) {
         b.event_at(0, 0);
         b.event(0, {8});
         b.beats[9] = BeatAt{0, 1, false, false};
         b.event_at(1, 0);
         b.event_at(2, 0);
       },
       {0, 0, 0}, counts(0, 0, 0, 0, 1, 1)},
      {"stray",
       [](Bench& b) {
         b.beats[0] = BeatAt{0, 5, false, false};
         b.beats[1] = BeatAt{0, 6, false, true};
         b.event_at(0, 2);
         b.event_at(1, 0);
         b.event_at(2, 0);
       },
       {0, 0, 0}, counts(0, 0, 0, 0, 0, 2)},
      {"one-beat event then sof",
       [](Bench& b) { b.event(0, {0}); b.event(0, {1, 2, 3, 4, 5, 6, 7, 8}); b.event_at(1, 0); b.event_at(2, 0); },
       {1, 0, 0}, counts(1, 0, 0, 0, 1, 0)},
      {"event running at lock",
       [](Bench& b) {
         b.event(0, {-5, -4, -3, -2, -1, 0, 1, 2});
         b.event_at(1, 0);
         b.event_at(2, 0);
       },
       {4, 0, 0}, counts(0, 0, 0, 1, 0, 3)},
      {"sof in drop starts the next event",
       [](Bench& b) {
         b.event(0, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9}, true, false);
         b.event_at(1, 0);
         b.event_at(2, 0);
       },
       {2, 0, 0}, counts(0, 1, 0, 0, 0, 0)},
      {"short late and missing in a row",
       [](Bench& b) {
         b.event(0, {0, 1}, true, true);
         b.event(1, {2, 3, 4, 5, 6, 7, 8}, true, false);
       },
       {1, 3, 4}, counts(1, 0, 1, 1, 0, 0)},
  };

  for (const FrameCase& c : cases) {
    Bench b(m);
    c.setup(b);
    b.run(3, nullptr, 8);
    for (int n = 0; n < 3; n++) b.expect_crossing(n, c.status[n], "framing " + c.name + " crossing " + std::to_string(n));
    etn::Counters want = c.counters;
    want.missing_events += tail;
    expect_counters(b.model.counters(), want, "framing " + c.name);
  }
}

// ---------------------------------------------------------------------------
// Later markers and ORBIT_LEN
// ---------------------------------------------------------------------------
struct MarkerRow {
  int bx, orbit, flag;
};

void run_markers(const std::string& name, uint32_t orbit_len, const std::vector<int>& marker_offsets,
                 const std::vector<MarkerRow>& rows, uint32_t errors, const Hook& extra = nullptr) {
  Params p;
  Bench b(random_model(p, 41));
  b.base.orbit_len = orbit_len;
  b.snapshot_offset = 10 * static_cast<int>(rows.size()) - 1;
  b.run(static_cast<int>(rows.size()), [&](int offset, CycleIn& in) {
    in.orbit = std::find(marker_offsets.begin(), marker_offsets.end(), offset) != marker_offsets.end();
    if (extra) extra(offset, in);
  });
  bool match = true;
  for (size_t n = 0; n < rows.size(); n++) {
    const Expected* e = b.word_of(static_cast<int>(n));
    if (!e) {
      match = false;
      break;
    }
    Fields f = decode(*e);
    if (f.bx != rows[n].bx || f.orbit != rows[n].orbit || f.orbit_error != rows[n].flag) {
      std::printf("  %s crossing %zu: BX %d orbit %d flag %d\n", name.c_str(), n, f.bx, f.orbit, f.orbit_error);
      match = false;
    }
  }
  check(match, "markers " + name + " BX, orbit and flag");
  check_eq(b.snapshot.orbit_errors, errors, "markers " + name + " ERR_ORBIT");
}

void test_markers() {
  run_markers("on time", 4, {0, 40, 80}, {{0, 0, 0}, {1, 0, 0}, {2, 0, 0}, {3, 0, 0}, {0, 1, 0}, {1, 1, 0},
                                          {2, 1, 0}, {3, 1, 0}, {0, 2, 0}, {1, 2, 0}}, 0);
  run_markers("phase 0 at BX 2", 4, {0, 40, 60, 100},
              {{0, 0, 0}, {1, 0, 0}, {2, 0, 0}, {3, 0, 0}, {0, 1, 0}, {1, 1, 0}, {0, 2, 1}, {1, 2, 0}, {2, 2, 0},
               {3, 2, 0}, {0, 3, 0}},
              1);
  run_markers("off phase", 4, {0, 40, 53, 80},
              {{0, 0, 0}, {1, 0, 0}, {2, 0, 0}, {3, 0, 0}, {0, 1, 0}, {1, 1, 1}, {2, 1, 0}, {3, 1, 0}, {0, 2, 0}},
              1);
  run_markers("phase 9", 4, {0, 40, 79, 80},
              {{0, 0, 0}, {1, 0, 0}, {2, 0, 0}, {3, 0, 0}, {0, 1, 0}, {1, 1, 0}, {2, 1, 0}, {3, 1, 1}, {0, 2, 0}},
              1);
  run_markers("missing at wrap", 4, {0, 80},
              {{0, 0, 0}, {1, 0, 0}, {2, 0, 0}, {3, 0, 0}, {0, 1, 1}, {1, 1, 0}, {2, 1, 0}, {3, 1, 0}, {0, 2, 0}},
              1);
  run_markers("missing and off phase once", 4, {0, 45, 46, 80},
              {{0, 0, 0}, {1, 0, 0}, {2, 0, 0}, {3, 0, 0}, {0, 1, 1}, {1, 1, 0}, {2, 1, 0}, {3, 1, 0}, {0, 2, 0}},
              1);
  run_markers("orbit length 1", 1, {0, 10, 20, 30, 40}, {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}, {0, 3, 0}, {0, 4, 0}}, 0);
  run_markers("orbit length 1 unmarked", 1, {0, 20}, {{0, 0, 0}, {0, 1, 1}, {0, 2, 0}, {0, 3, 1}, {0, 4, 1}}, 3);
  run_markers("orbit length 0", 0, {0, 10, 20, 30}, {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}, {0, 3, 0}}, 0);
  run_markers("orbit length 2", 2, {0, 20, 40}, {{0, 0, 0}, {1, 0, 0}, {0, 1, 0}, {1, 1, 0}, {0, 2, 0}, {1, 2, 0}},
              0);

  // ORBIT_LEN taken at phase 0
  run_markers("orbit length write before phase 0", 4, {0, 30, 60},
              {{0, 0, 0}, {1, 0, 0}, {2, 0, 0}, {0, 1, 0}, {1, 1, 0}, {2, 1, 0}, {0, 2, 0}}, 0,
              [](int offset, CycleIn& in) {
                if (offset >= 30) in.orbit_len = 3;
              });
  run_markers("orbit length write after phase 0", 4, {0, 40, 70},
              {{0, 0, 0}, {1, 0, 0}, {2, 0, 0}, {3, 0, 0}, {0, 1, 0}, {1, 1, 0}, {2, 1, 0}, {0, 2, 0}},
              0,
              [](int offset, CycleIn& in) {
                if (offset >= 31) in.orbit_len = 3;
              });
}

// ---------------------------------------------------------------------------
// Masks and prescale
// ---------------------------------------------------------------------------
Model always_candidate(const Params& p) {
  Model m = random_model(p, 51);
  m.threshold = {-131072, -131072, -131072, -131072};
  return m;
}

void test_run_and_status_mask() {
  Params p;
  Bench b(always_candidate(p));
  for (int n = 0; n < 8; n++)
    if (n != 6) b.event_at(n, 0);
  b.run(8, [](int offset, CycleIn& in) {
    if (offset == 30 || (offset >= 41 && offset <= 49)) in.run = false;
  });
  const int want_run[8] = {1, 1, 1, 0, 1, 1, 1, 1};
  bool match = true;
  for (int n = 0; n < 8; n++) {
    const Expected* e = b.word_of(n);
    if (!e) {
      match = false;
      continue;
    }
    Fields f = decode(*e);
    int trigger = (want_run[n] && n != 6) ? 15 : 0;
    if (f.run != want_run[n] || f.trigger != trigger || f.classes != 15) match = false;
  }
  check(match, "RUN sampled in cycle 0, invalid status masks");
}

std::vector<int> trigger_pattern(uint32_t prescale, const Hook& hook, const std::vector<int>& missing = {}) {
  Params p{64, 16, 6, 1};
  Bench b(always_candidate(p));
  for (int n = 0; n < 12; n++)
    if (std::find(missing.begin(), missing.end(), n) == missing.end()) b.event_at(n, 0);
  b.base.prescale[0] = prescale;
  b.run(12, hook);
  std::vector<int> fired;
  for (int n = 0; n < 12; n++) {
    const Expected* e = b.word_of(n);
    if (e && decode(*e).trigger & 1) fired.push_back(n);
  }
  return fired;
}

void test_prescale() {
  check(trigger_pattern(0, nullptr).empty(), "prescale 0 never triggers");
  check(trigger_pattern(1, nullptr) == std::vector<int>({0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11}), "prescale 1");
  check(trigger_pattern(3, nullptr) == std::vector<int>({2, 5, 8, 11}), "prescale 3");
  check(trigger_pattern(3, nullptr, {1, 4}) == std::vector<int>({3, 7, 10}), "prescale 3 skips masked crossings");
  check(trigger_pattern(0x10003, nullptr) == std::vector<int>({2, 5, 8, 11}), "prescale uses 16 bits");

  int t = etn::t_score(Params{64, 16, 6, 1});
  auto write_at = [](int cycle) {
    return [cycle](int offset, CycleIn& in) { in.prescale_write[0] = offset == cycle; };
  };
  check(trigger_pattern(3, write_at(10 + t)) == std::vector<int>({4, 7, 10}),
        "write in the decision cycle uses the old count");
  check(trigger_pattern(3, write_at(10 + t - 1)) == std::vector<int>({3, 6, 9}), "write before the decision cycle");
  check(trigger_pattern(3, write_at(-3)) == std::vector<int>({2, 5, 8, 11}), "write before lock");

  // new value from the cycle after the write
  auto change_at = [](int cycle) {
    return [cycle](int offset, CycleIn& in) {
      in.prescale_write[0] = offset == cycle;
      if (offset > cycle) in.prescale[0] = 2;
    };
  };
  check(trigger_pattern(3, change_at(20 + t)) == std::vector<int>({2, 4, 6, 8, 10}),
        "value change in the decision cycle");
  check(trigger_pattern(3, change_at(10 + t)) == std::vector<int>({3, 5, 7, 9, 11}),
        "value change clears the count");

  // classes count apart
  Params p;
  Bench b(always_candidate(p));
  for (int n = 0; n < 12; n++) b.event_at(n, 0);
  b.base.prescale = {1, 2, 3, 0};
  b.run(12);
  bool match = true;
  for (int n = 0; n < 12; n++) {
    const Expected* e = b.word_of(n);
    int want = 1 | ((n % 2 == 1) ? 2 : 0) | ((n % 3 == 2) ? 4 : 0);
    if (!e || decode(*e).trigger != want) match = false;
  }
  check(match, "prescale per class");
}

// ---------------------------------------------------------------------------
// Model banks
// ---------------------------------------------------------------------------
constexpr uint32_t kLoad  = etn::kCommandLoad;
constexpr uint32_t kAbort = etn::kCommandAbort;
constexpr uint32_t kSwap  = etn::kCommandSwap;

// Two images that disagree, the model around them and its words. Cycles are
// model cycles, so now() is the cycle the next tick() carries, and status()
// after tick() of cycle c is what a read accepted in c + 1 returns.
struct BankRig {
  Params params;
  std::array<Model, 2> models;
  std::array<std::vector<uint8_t>, 2> images;
  std::array<int, 2> holds{{-1, -1}};  // image committed to each bank
  RefModel model;
  CycleIn base;
  std::vector<Expected> words;
  uint64_t lock_cycle = 0;

  explicit BankRig(const Params& p, uint32_t orbit_len = 3564) : params(p), model(p) {
    for (int i = 0; i < 2; i++) {
      models[i] = random_model(p, 900 + static_cast<uint32_t>(i));
      images[i] = pack(models[i]);
    }
    base.rst_n = true;
    base.orbit_len = orbit_len;
    base.load_regs.length = static_cast<uint32_t>(images[0].size());
    reset(2);
  }

  uint64_t now() const { return model.cycle(); }
  void step(const CycleIn& in) {
    model.step(in);
    while (model.has_expected()) words.push_back(model.pop_expected());
  }
  void tick(uint32_t command = 0) {
    CycleIn in = base;
    in.command = command;
    step(in);
  }
  void idle(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) tick();
  }
  void run_to(uint64_t cycle) {
    while (now() < cycle) tick();
  }
  void reset(int cycles) {
    CycleIn in = base;
    in.rst_n = false;
    for (int i = 0; i < cycles; i++) step(in);
  }
  uint64_t lock() {
    lock_cycle = now();
    CycleIn in = base;
    in.orbit = true;
    step(in);
    return lock_cycle;
  }
  // first cycle 0 of a crossing at or after cycle, once locked
  uint64_t phase0_from(uint64_t cycle) const { return cycle + (10 - (cycle - lock_cycle) % 10) % 10; }
  // next orbit boundary, with a wrap at every ORBIT_LEN crossings
  uint64_t boundary_from(uint64_t cycle) const {
    uint64_t len = base.orbit_len ? base.orbit_len : 1;
    uint64_t crossing = (phase0_from(cycle) - lock_cycle) / 10;
    uint64_t next = (crossing + len - 1) / len * len;
    if (next == 0) next = len;
    return lock_cycle + 10 * next;
  }

  uint32_t status() const { return model.control().status; }
  uint32_t known() const { return model.control().known; }
  uint32_t irq() const { return model.control().irq_set; }
  int cause() const { return static_cast<int>((status() >> 4) & 0xF); }
  int swap_cause() const { return static_cast<int>((status() >> 16) & 0xF); }
  bool bit(uint32_t mask) const { return (status() & mask) != 0; }
  uint32_t trailer() const { return base.load_regs.length / 16 - 1; }

  // LOAD of an image, accepted in the returned cycle w
  uint64_t load(int image, uint32_t extra = 0) {
    model.load_image(images[image], base.load_regs);
    uint64_t w = now();
    tick(kLoad | extra);
    return w;
  }
  // word 0 at s + 1 when it comes before t, the trailer at t
  void read(uint64_t t, uint32_t command = 0) {
    uint64_t s = model.milestones().load_start;
    while (now() < t) {
      CycleIn in = base;
      if (now() == s + 1) {
        in.load_beat = true;
        in.load_word = 0;
      }
      step(in);
    }
    CycleIn in = base;
    in.load_beat = true;
    in.load_word = trailer();
    in.command = command;
    step(in);
  }
  // trailer at the earliest cycle, through the commit at t + 2; returns t
  uint64_t finish(int image) {
    uint64_t t = std::max(now(), model.milestones().load_start + 1) + 1;
    int target = model.load_target();
    read(t);
    idle(2);
    if (model.bank_valid(target)) holds[target] = image;
    return t;
  }
  const Expected* crossing_at(uint64_t cycle) const {
    for (const Expected& e : words)
      if (e.cycle == cycle + 90) return &e;
    return nullptr;
  }
};

// Locked, RUN set, image 0 active in bank 1 and image 1 valid in the shadow
// bank 0
void make_ready(BankRig& r) {
  r.base.run = true;
  r.lock();
  r.idle(3);
  r.load(0);
  r.finish(0);
  while (r.model.activating()) r.tick();
  r.load(1);
  r.finish(1);
  check(r.model.active_bank() == 1 && r.model.bank_valid(0) && r.model.bank_valid(1) && !r.model.activating(),
        "ready: image 0 active in bank 1, image 1 in the shadow bank 0");
}

// SWAP made pending for the next orbit boundary, whose orbit number is one
// above the count; returns that boundary
uint64_t swap_next(BankRig& r) {
  uint64_t b = r.boundary_from(r.now() + 1);
  r.base.swap_orbit = r.model.orbit_count() + 1;
  r.tick(kSwap);
  return b;
}

void test_bank_first_load() {
  BankRig r(Params{});
  check_eq(r.status(), 0, "STATUS reset value");
  check_eq(r.known() & 0xFFFFFu, 0xFF1FFu, "STATUS fields known after reset");

  uint64_t w = r.load(0);
  check_eq(r.status() & (etn::kStatBusy | etn::kStatLoadWait | etn::kStatModelOk | etn::kStatDrain), etn::kStatBusy,
           "first load: BUSY from w + 1, no wait");
  check_eq(r.model.load_target(), 1, "first load after reset targets bank 1");
  check_eq(static_cast<long long>(r.model.milestones().load_start), static_cast<long long>(w),
           "no crossing took bank 1, so s = w");
  uint64_t t = w + 2;
  r.read(t);
  r.tick();
  check(r.bit(etn::kStatBusy) && !r.bit(etn::kStatValid1) && !r.bit(etn::kStatModelOk), "t + 1 still busy");
  r.tick();
  check_eq(r.status() & 0x7FFFu, etn::kStatModelOk | etn::kStatValid1 | (1u << 4),
           "commit at the end of t + 2: MODEL_OK, VALID1, CAUSE OK, bank 0 still active");
  check_eq(r.irq(), etn::kIrqLoadDone, "LOAD_DONE set at the end of t + 2");
  check(r.model.activating(), "commit with no valid active bank waits for its activation");
  r.tick();
  check(r.bit(etn::kStatActive) && !r.model.activating(), "unlocked: activation in t + 3, ACTIVE from t + 4");
  check_eq(static_cast<long long>(r.model.milestones().activation), static_cast<long long>(t + 3), "activation cycle");
  check_eq(r.irq(), 0, "activation raises no interrupt of its own");
}

// Activation at the first cycle 0 at or after t + 3, SWAP refused while it
// waits, and the words on both sides
void test_bank_activation() {
  for (int phase : {5, 0}) {
    BankRig r(Params{});
    r.lock();
    r.idle(3);
    r.load(0);
    uint64_t t = r.model.milestones().load_start + 2;
    while ((t + 3 - r.lock_cycle) % 10 != static_cast<uint64_t>(phase)) t++;
    r.read(t);
    r.idle(2);
    uint64_t a = r.phase0_from(t + 3);
    std::string name = "activation, t + 3 at phase " + std::to_string(phase);
    check(r.model.activating() && !r.bit(etn::kStatActive), name + ": waits after the commit");
    r.tick(kSwap);
    check_eq(r.swap_cause(), etn::kSwapActivating, name + ": SWAP at t + 3 refused ACTIVATING");
    check_eq(r.irq() & etn::kIrqSwapErr, 0, name + ": SWAP_ERR not yet at the end of t + 3");
    r.tick();
    check_eq(r.irq() & etn::kIrqSwapErr, etn::kIrqSwapErr, name + ": SWAP_ERR at the end of t + 4");
    if (a > r.now()) {
      r.run_to(a);
      check(!r.bit(etn::kStatActive), name + ": ACTIVE clear before a");
    }
    r.tick(a >= t + 5 ? kSwap : 0);
    check(r.bit(etn::kStatActive) && !r.model.activating(), name + ": ACTIVE reads 1 from a + 1");
    if (a >= t + 5) check_eq(r.swap_cause(), etn::kSwapActivating, name + ": SWAP in cycle a refused ACTIVATING");
    check_eq(static_cast<long long>(r.model.milestones().activation), static_cast<long long>(a), name + ": cycle a");
    r.idle(100);
    const Expected* before = r.crossing_at(a - 10);
    const Expected* after = r.crossing_at(a);
    check(before && after, name + ": words around a");
    if (before && after) {
      Fields f = decode(*before);
      Fields g = decode(*after);
      check(f.bank == 0 && f.model == 0 && !before->model_defined, name + ": crossing before a takes invalid bank 0");
      check(g.bank == 1 && g.model == 1 && after->model_defined, name + ": crossing at a takes bank 1, valid");
      std::vector<int16_t> zero(r.params.features, 0);
      std::array<int32_t, 4> want = reference_scores(r.models[0], zero);
      check(std::array<int32_t, 4>{g.score[0], g.score[1], g.score[2], g.score[3]} == want,
            name + ": scores of image 0");
    }
  }
}

void test_bank_refusals() {
  Params p;
  auto refused = [](BankRig& r, uint32_t command, int cause, const std::string& name) {
    uint64_t w = r.now();
    bool pending = r.model.swap_pending();
    r.tick(command);
    check_eq(r.swap_cause(), cause, name + ": SWAP_CAUSE from w + 1");
    check_eq(static_cast<long long>(r.model.milestones().refusal), static_cast<long long>(w), name + ": refusal cycle");
    check_eq(r.irq() & etn::kIrqSwapErr, 0, name + ": SWAP_ERR clear at w + 1");
    check_eq(r.model.swap_pending(), pending, name + ": pending swap unchanged");
    r.tick();
    check_eq(r.irq() & etn::kIrqSwapErr, etn::kIrqSwapErr, name + ": SWAP_ERR from w + 2");
  };

  // unlocked, with a valid shadow that would take the swap
  {
    BankRig r(p);
    refused(r, kSwap, etn::kSwapUnlocked, "UNLOCKED, no bank valid");
    r.load(0);
    r.finish(0);
    r.tick();
    r.load(1);
    r.finish(1);
    r.tick();
    check(r.model.bank_valid(0) && r.model.bank_valid(1) && r.model.active_bank() == 0,
          "unlocked loads: both valid, second activated");
    refused(r, kSwap, etn::kSwapUnlocked, "UNLOCKED with a valid shadow");
    uint64_t w = r.now();
    refused(r, kSwap | kLoad, etn::kSwapWithLoad, "WITH_LOAD before UNLOCKED");
    check(r.model.milestones().load_accept == w && r.model.load_running(), "WITH_LOAD: the LOAD acts alone");
  }

  // locked, nothing valid
  {
    BankRig r(p);
    r.lock();
    r.idle(2);
    refused(r, kSwap, etn::kSwapNoShadow, "NO_SHADOW");
    r.load(0);
    refused(r, kSwap, etn::kSwapLoadBusy, "LOAD_BUSY before NO_SHADOW");
  }

  // a refused LOAD is busy while a swap is pending: PENDING comes first
  {
    BankRig r(p, 50);
    make_ready(r);
    swap_next(r);
    check(r.bit(etn::kStatSwapPend) && r.swap_cause() == etn::kSwapNone, "SWAP pending, SWAP_CAUSE NONE");
    r.load(0);
    check(r.bit(etn::kStatBusy), "refused LOAD busy at w + 1");
    refused(r, kSwap, etn::kSwapPending, "PENDING before LOAD_BUSY");
    check(r.bit(etn::kStatSwapPend), "PENDING refusal leaves the swap pending");
  }

  // a LOAD while a commit waits: LOAD_BUSY comes before ACTIVATING
  {
    BankRig r(p);
    r.lock();
    r.idle(3);
    r.load(0);
    uint64_t t = r.model.milestones().load_start + 2;
    while ((t + 3 - r.lock_cycle) % 10 != 2) t++;
    r.read(t);
    r.idle(2);
    r.load(1);
    refused(r, kSwap, etn::kSwapLoadBusy, "LOAD_BUSY before ACTIVATING");
    check(r.model.activating(), "commit still waits");
  }
}

// Serial compare of the orbit number at orbit boundaries (ORBIT_LEN 2)
void test_bank_serial() {
  Params p{16, 4, 4, 1};
  struct Case {
    const char* name;
    int64_t offset;  // SWAP_ORBIT less the orbit of the next boundary, mod 2^32
    int boundary;    // boundary that takes it, 0 for the next, -1 for none in six
  };
  const Case cases[] = {
      {"past", -5, 0},
      {"equal", 0, 0},
      {"three ahead", 3, 3},
      {"far ahead", 1000, -1},
      {"exactly 2^31 behind", -(int64_t{1} << 31), -1},
      {"2^31 - 1 behind", -((int64_t{1} << 31) - 1), 0},
  };
  BankRig r(p, 2);
  make_ready(r);
  for (const Case& c : cases) {
    uint64_t b = r.boundary_from(r.now() + 1);
    r.run_to(b - 4);
    uint32_t next_orbit = r.model.orbit_count() + 1;
    r.base.swap_orbit = next_orbit + static_cast<uint32_t>(c.offset);
    int active = r.model.active_bank();
    r.tick(kSwap);
    check(r.model.swap_pending() && r.model.swap_orbit() == r.base.swap_orbit, std::string(c.name) + ": pending");
    int taken_at = -1;
    for (int k = 0; k < 6 && taken_at < 0; k++) {
      uint64_t boundary = r.boundary_from(r.now());
      r.run_to(boundary);
      r.tick();
      if (!r.model.swap_pending()) {
        taken_at = k;
        check(r.model.active_bank() == 1 - active && r.swap_cause() == etn::kSwapDone,
              std::string(c.name) + ": ACTIVE and SWAP_CAUSE DONE from b + 1");
        check_eq(static_cast<long long>(r.model.milestones().boundary), static_cast<long long>(boundary),
                 std::string(c.name) + ": boundary cycle");
        check_eq(r.irq() & etn::kIrqSwapDone, 0, std::string(c.name) + ": SWAP_DONE clear at b + 1");
        r.tick();
        check_eq(r.irq() & etn::kIrqSwapDone, etn::kIrqSwapDone, std::string(c.name) + ": SWAP_DONE from b + 2");
      }
    }
    check_eq(taken_at, c.boundary, std::string(c.name) + ": boundary that takes the swap");
    if (taken_at < 0) {
      uint64_t w = r.now();
      r.tick(kAbort);
      check(!r.model.swap_pending() && r.swap_cause() == etn::kSwapAbort && r.model.milestones().cancel == w,
            std::string(c.name) + ": ABORT cancels, SWAP_CAUSE ABORT from w + 1");
      check(r.model.active_bank() == active, std::string(c.name) + ": cancelled swap leaves the active bank");
      r.tick();
      check_eq(r.irq() & etn::kIrqSwapErr, etn::kIrqSwapErr, std::string(c.name) + ": SWAP_ERR from w + 2");
    }
  }
  r.idle(100);
  int bad = 0;
  std::vector<int16_t> zero(p.features, 0);
  for (const Expected& e : r.words) {
    if (!e.model_defined) continue;
    Fields f = decode(e);
    int image = r.holds[f.bank];
    if (image < 0 || std::array<int32_t, 4>{f.score[0], f.score[1], f.score[2], f.score[3]} !=
                         reference_scores(r.models[image], zero))
      bad++;
  }
  check_eq(bad, 0, "serial: every word scored by the image of its bank");
}

// Marker at phase 0 of a crossing that does not wrap reloads BX and advances
// the orbit, so it is an orbit boundary; a marker at phase 5 is not
void test_bank_marker_boundary() {
  Params p{16, 4, 4, 1};
  BankRig r(p, 100);
  make_ready(r);
  uint32_t orbit = r.model.orbit_count();
  r.base.swap_orbit = orbit + 1;
  r.tick(kSwap);
  int active = r.model.active_bank();
  uint64_t mid = r.phase0_from(r.now() + 20) + 5;
  r.run_to(mid);
  CycleIn in = r.base;
  in.orbit = true;
  r.step(in);
  check(r.model.swap_pending() && r.model.orbit_count() == orbit, "marker at phase 5: no boundary");
  uint64_t b = r.phase0_from(r.now() + 20);
  r.run_to(b);
  r.step(in);
  check(!r.model.swap_pending() && r.model.active_bank() == 1 - active && r.model.orbit_count() == orbit + 1,
        "marker at phase 0 reloads BX: the swap takes effect");
  r.idle(100);
  const Expected* e = r.crossing_at(b);
  check(e != nullptr, "marker boundary word");
  if (e) {
    Fields f = decode(*e);
    check(f.bank == 1 - active && f.bx == 0 && f.orbit == static_cast<int>((orbit + 1) & 0xFFFF) && f.model == 1,
          "crossing of the reload takes the new bank");
  }
}

// LOAD one cycle after a swap waits T_SCORE - 10 cycles for the crossings of
// its bank, and an ABORT ends a waiting load
void test_bank_drain_wait() {
  for (int abort_after : {0, 10}) {
    BankRig r(Params{}, 2);
    make_ready(r);
    uint64_t b = swap_next(r);
    r.run_to(b + 1);
    int old_active = 1 - r.model.active_bank();
    uint64_t w = r.load(0);
    std::string name = abort_after ? "wait then ABORT" : "drain wait";
    check_eq(r.model.load_target(), old_active, name + ": target is the bank active before the swap");
    check_eq(static_cast<long long>(r.model.milestones().load_start), static_cast<long long>(w + 41),
             name + ": s = w + 41 at the default build");
    check(!r.model.bank_valid(old_active) && !r.bit(etn::kStatModelOk), name + ": target and MODEL_OK clear");
    if (abort_after) {
      r.idle(static_cast<uint64_t>(abort_after) - 1);
      uint64_t a = r.now();
      r.tick(kAbort);
      check(r.bit(etn::kStatBusy) && r.bit(etn::kStatDrain) && !r.bit(etn::kStatLoadWait), name + ": a + 1");
      r.tick();
      check(r.bit(etn::kStatBusy) && r.bit(etn::kStatDrain) && r.irq() == 0, name + ": a + 2");
      r.tick();
      check(!r.bit(etn::kStatBusy) && !r.bit(etn::kStatDrain) && r.cause() == etn::kCauseAbort &&
                r.irq() == etn::kIrqLoadErr && r.model.milestones().load_end == a + 2,
            name + ": a + 3 idle, CAUSE ABORT, LOAD_ERR");
      continue;
    }
    int waiting = 1;
    uint32_t busy_refusal = 0;
    while (r.bit(etn::kStatLoadWait)) {
      bool swap = waiting == 20;
      r.tick(swap ? kSwap : 0);
      if (swap) busy_refusal = static_cast<uint32_t>(r.swap_cause());
      waiting += r.bit(etn::kStatLoadWait) ? 1 : 0;
    }
    check_eq(waiting, 41, name + ": LOAD_WAIT reads set in 41 cycles");
    check_eq(static_cast<long long>(r.now()), static_cast<long long>(w + 42), name + ": first cycle without it");
    check_eq(busy_refusal, etn::kSwapLoadBusy, name + ": SWAP during the wait refused LOAD_BUSY");
    r.finish(0);
    check(r.model.bank_valid(old_active) && r.model.active_bank() == 1 - old_active && !r.model.activating(),
          name + ": commit to the shadow, RUN set, no activation");
  }
}

void test_bank_meeting_points() {
  Params p{16, 4, 4, 1};

  // SWAP, ABORT, LOAD, and LOAD with SWAP accepted in the boundary cycle
  for (uint32_t command : {kSwap, kAbort, kLoad, kLoad | kSwap}) {
    BankRig r(p, 3);
    make_ready(r);
    int active = r.model.active_bank();
    uint64_t b = swap_next(r);
    r.run_to(b);
    r.tick(command);
    bool with_load = (command & kLoad) != 0;
    std::string name = command == kSwap    ? "SWAP at b"
                       : command == kAbort ? "ABORT at b"
                       : command == kLoad  ? "LOAD at b"
                                           : "LOAD with SWAP at b";
    check(r.model.active_bank() == 1 - active && !r.bit(etn::kStatSwapPend), name + ": the swap takes effect");
    int cause = command == kSwap ? etn::kSwapPending : command == (kLoad | kSwap) ? etn::kSwapWithLoad : etn::kSwapDone;
    check_eq(r.swap_cause(), cause, name + ": SWAP_CAUSE");
    if (with_load)
      check(r.bit(etn::kStatBusy) && r.bit(etn::kStatDrain) && !r.bit(etn::kStatModelOk) &&
                r.model.bank_valid(0) && r.model.bank_valid(1),
            name + ": refused LOAD busy and draining, valid bits kept");
    r.tick();
    uint32_t want = (command & kSwap) ? (etn::kIrqSwapDone | etn::kIrqSwapErr) : etn::kIrqSwapDone;
    check_eq(r.irq(), want, name + ": interrupts at the end of b + 1");
    if (with_load) {
      check(r.bit(etn::kStatBusy) && r.bit(etn::kStatDrain), name + ": b + 2 busy");
      r.tick();
      check(!r.bit(etn::kStatBusy) && !r.bit(etn::kStatDrain) && r.cause() == etn::kCauseSwap &&
                r.irq() == etn::kIrqLoadErr,
            name + ": from b + 3 CAUSE SWAP, LOAD_ERR");
    }
  }

  // one write with ABORT and SWAP, with and without a swap pending
  {
    BankRig r(p, 3);
    make_ready(r);
    int before = r.swap_cause();
    r.tick(kAbort | kSwap);
    check(!r.model.swap_pending() && r.swap_cause() == before && !r.model.abort_acted(),
          "ABORT with SWAP and nothing to act on: no effect");
    r.tick();
    check_eq(r.irq(), 0, "ABORT with SWAP: no SWAP_ERR");
    swap_next(r);
    r.tick(kAbort | kSwap);
    check(!r.model.swap_pending() && r.swap_cause() == etn::kSwapAbort, "ABORT with SWAP cancels the pending swap");
  }

  // SWAP in the commit cycle, LOAD between t + 3 and a, activation at an
  // orbit boundary (ORBIT_LEN 1 wraps every crossing)
  for (int load_at : {3, -1}) {
    BankRig r(p, 1);
    make_ready(r);
    r.base.run = false;
    r.load(0);
    uint64_t t = r.model.milestones().load_start + 2;
    while ((t + 3 - r.lock_cycle) % 10 != 6) t++;
    r.read(t);
    r.tick();
    r.tick(kSwap);
    check_eq(r.swap_cause(), etn::kSwapLoadBusy, "SWAP at t + 2 refused LOAD_BUSY");
    check(r.model.activating(), "RUN clear: the commit activates");
    uint64_t a = r.phase0_from(t + 3);
    int old_active = r.model.active_bank();
    uint64_t w = load_at < 0 ? a : t + 3;
    r.run_to(w);
    r.load(1);
    std::string name = load_at < 0 ? "LOAD at a" : "LOAD at t + 3";
    check_eq(r.model.load_target(), old_active, name + ": targets the bank active until a");
    uint64_t d = a - 10 + static_cast<uint64_t>(etn::t_score(p));
    check_eq(static_cast<long long>(r.model.milestones().load_start), static_cast<long long>(d + 1),
             name + ": waits for the last crossing of that bank");
    r.run_to(a + 1);
    check(r.model.active_bank() == 1 - old_active && r.model.milestones().activation == a,
          name + ": activation at a, an orbit boundary");
  }

  // RUN written in the commit cycle: the commit uses RUN as it was
  for (bool run_before : {true, false}) {
    BankRig r(p, 3);
    make_ready(r);
    r.base.run = run_before;
    r.load(0);
    uint64_t t = r.model.milestones().load_start + 2;
    r.read(t);
    r.tick();
    r.tick();  // t + 2, RUN as before its write
    r.base.run = !run_before;
    check_eq(r.model.activating(), !run_before,
             std::string("RUN ") + (run_before ? "cleared" : "set") + " in t + 2: activation follows the old RUN");
  }

  // reset in the boundary cycle, and accesses in the first cycle after it
  {
    BankRig r(p, 3);
    make_ready(r);
    uint64_t b = swap_next(r);
    r.run_to(b);
    r.reset(1);
    check(r.status() == 0 && r.model.active_bank() == 0 && !r.model.bank_valid(0) && !r.model.bank_valid(1) &&
              !r.model.swap_pending() && !r.model.activating(),
          "reset in the boundary cycle: no swap, bank 0 active, nothing valid or pending");
    r.tick(kSwap);
    check_eq(r.swap_cause(), etn::kSwapUnlocked, "SWAP in the first cycle after reset refused UNLOCKED");
  }
  {
    BankRig r(p, 3);
    make_ready(r);
    r.reset(1);
    uint64_t w = r.load(0);
    check(r.model.milestones().load_start == w && r.model.load_target() == 1,
          "LOAD in the first cycle after reset starts at once on bank 1");
  }
}

// ABORT around a good trailer, a beat error, invalid parameters
void test_bank_load_ends() {
  Params p{16, 4, 4, 1};
  for (int offset : {-3, 0, 1, 2, 3}) {
    BankRig r(p);
    r.load(0);
    uint64_t t = r.model.milestones().load_start + 6;
    std::string name = "ABORT at t" + std::string(offset < 0 ? "" : "+") + std::to_string(offset);
    if (offset < 0) {
      r.run_to(t + static_cast<uint64_t>(offset));
      r.tick(kAbort);
    }
    r.read(t, offset == 0 ? kAbort : 0);
    for (uint64_t c = t + 1; c <= t + 5; c++) r.tick(c == t + static_cast<uint64_t>(offset) ? kAbort : 0);
    if (offset >= 3) {
      check(r.model.bank_valid(1) && r.cause() == etn::kCauseOk && !r.model.abort_acted(), name + ": committed");
    } else if (offset >= 1) {
      check(!r.model.bank_valid(1) && r.cause() == etn::kCauseAbort && !r.bit(etn::kStatBusy) &&
                r.model.milestones().load_end == t + (offset == 1 ? 3 : 2),
            name + ": CAUSE ABORT, BUSY clear from t + " + std::to_string(offset == 1 ? 4 : 3));
    } else {
      check(!r.model.load_end_known() && (r.known() & etn::kStatBusy) == 0, name + ": drain end left open");
      r.model.loader_idle();
      check(!r.bit(etn::kStatBusy) && r.cause() == etn::kCauseAbort && !r.model.bank_valid(1),
            name + ": ends with cause ABORT once idle");
    }
  }
  {
    BankRig r(p);
    r.lock();
    r.load(0);
    uint64_t c = r.model.milestones().load_start + 3;
    r.run_to(c);
    CycleIn in = r.base;
    in.load_beat = true;
    in.load_word = 7;
    in.load_resp = 2;
    r.step(in);
    check(!r.bit(etn::kStatDrain), "SLVERR at c: DRAIN clear at c + 1");
    r.tick(kAbort);
    check(r.bit(etn::kStatDrain) && (r.known() & etn::kStatDrain) && !r.model.abort_acted(),
          "SLVERR at c: DRAIN from c + 2, ABORT at c + 1 changes nothing");
    r.tick();
    check((r.known() & etn::kStatBusy) == 0, "drain end left open");
    bool thrown = false;
    try {
      r.tick(kSwap);
    } catch (const std::logic_error&) {
      thrown = true;
    }
    check(thrown, "SWAP during a drain of unknown length is refused by the model");
    r.model.loader_idle();
    check_eq(r.cause(), etn::kCauseSlverr, "cause SLVERR");
  }
  {
    BankRig r(p, 2);
    make_ready(r);
    uint64_t b = swap_next(r);
    r.run_to(b - 3);
    r.base.load_regs.line = 8;
    r.tick(kLoad);
    check(r.bit(etn::kStatBusy) && r.bit(etn::kStatDrain), "LOAD with invalid parameters and a swap pending: busy");
    r.idle(2);
    check_eq(r.cause(), etn::kCauseSwap, "LOAD with invalid parameters and a swap pending refused with cause SWAP");
    r.run_to(b + 1);
    int target = 1 - r.model.active_bank();
    uint64_t w = r.now();
    r.tick(kLoad);
    check(!r.bit(etn::kStatLoadWait) && !r.model.bank_valid(target) && !r.bit(etn::kStatModelOk) &&
              r.model.load_target() == target,
          "PARAM one cycle after a swap: no wait, target and MODEL_OK clear");
    r.tick();
    r.tick();
    check(!r.bit(etn::kStatBusy) && !r.bit(etn::kStatLoadWait) && r.cause() == etn::kCauseParam &&
              r.model.milestones().load_end == w + 2,
          "PARAM one cycle after a swap: idle from w + 3");
  }
  {
    BankRig r(p);
    r.base.load_regs.line = 8;
    uint64_t w = r.now();
    r.tick(kLoad);
    check(r.bit(etn::kStatBusy) && r.bit(etn::kStatDrain), "PARAM: w + 1");
    r.tick();
    check(r.bit(etn::kStatBusy) && r.bit(etn::kStatDrain), "PARAM: w + 2");
    r.tick();
    check(!r.bit(etn::kStatBusy) && r.cause() == etn::kCauseParam && r.irq() == etn::kIrqLoadErr &&
              r.model.milestones().load_end == w + 2,
          "PARAM: w + 3 idle, CAUSE PARAM, LOAD_ERR");
  }
}

// A load of the shadow while RUN is set masks no word of the active bank
void test_bank_load_in_run() {
  Params p{16, 4, 4, 1};
  BankRig r(p, 3);
  make_ready(r);
  uint64_t from = r.phase0_from(r.now());
  r.load(0);
  r.finish(0);
  r.idle(400);
  int masked = 0;
  int seen = 0;
  for (const Expected& e : r.words) {
    if (e.cycle < from + 90) continue;
    seen++;
    Fields f = decode(e);
    if (f.model != 1 || f.bank != 1 || f.run != 1) masked++;
  }
  check(seen > 20 && masked == 0, "load in run: active bank words keep MODEL and BANK");
}

// ---------------------------------------------------------------------------
// Crossings from playback
// ---------------------------------------------------------------------------
void set_play(CycleIn& in, const Params& p, bool ready, const std::vector<int16_t>& features) {
  in.play = true;
  in.play_ready = ready;
  in.play_features.fill(0);
  for (int f = 0; f < p.features; f++) in.play_features[f] = features[f];
}

void test_play_crossings() {
  Params p;
  Model m = always_candidate(p);
  std::vector<int16_t> line = Bench::features_of(p, 100);
  Bench b(m);
  b.event_at(0, 0);
  b.event(1, {2, 3, 4, 5, 6, 7, 8}, true, false);         // late, leaves DROP
  b.beats[20] = BeatAt{2, 5, false, false};               // stray, extra and
  b.event(2, {1, 2, 3, 4, 5, 6, 7, 8});                   // short beats under
  b.beats[29] = BeatAt{2, 0, true, true};                 // playback are ignored
  b.event_at(3, 0);
  b.beats[40] = BeatAt{4, 7, false, false};               // IDLE again, so stray
  b.event(4, {1, 2, 3, 4, 5, 6, 7, 8});
  b.event_at(5, 0);
  b.run(6, [&](int offset, CycleIn& in) {
    if (offset == 20) set_play(in, p, true, line);
    if (offset == 30) set_play(in, p, false, line);
    if (offset == 25 || offset == 35) set_play(in, p, false, line);  // read at cycle 0 only
  });

  const Expected* played = b.word_of(2);
  const Expected* missed = b.word_of(3);
  check(played && missed, "play words present");
  if (!played || !missed) return;
  Fields f = decode(*played);
  check_eq(f.status, 0, "play valid status");
  check_eq(f.play, 1, "play valid PLAY bit");
  check(std::array<int32_t, 4>{f.score[0], f.score[1], f.score[2], f.score[3]} == reference_scores(m, line),
        "play valid scores");
  check_eq(f.trigger, 15, "play valid unmasked");
  check(std::equal(line.begin(), line.end(), played->features.begin()), "play valid features as evaluated");

  Fields g = decode(*missed);
  check_eq(g.status, 5, "playmiss status");
  check_eq(g.play, 1, "playmiss PLAY bit");
  std::vector<int16_t> zero(p.features, 0);
  check(std::array<int32_t, 4>{g.score[0], g.score[1], g.score[2], g.score[3]} == reference_scores(m, zero),
        "playmiss scores of the invalid event");
  check_eq(g.trigger, 0, "playmiss masked");
  check(std::all_of(missed->features.begin(), missed->features.end(), [](int16_t v) { return v == 0; }),
        "playmiss features zero");

  b.expect_crossing(0, 0, "stream before playback");
  b.expect_crossing(1, 3, "late before playback");
  b.expect_crossing(4, 0, "stream after playback");
  b.expect_crossing(5, 0, "second stream crossing after playback");
  for (int n : {0, 1, 4, 5})
    check_eq(decode(*b.word_of(n)).play, 0, "stream crossing " + std::to_string(n) + " PLAY bit");
  const etn::Counters& c = b.model.counters();
  check_eq(c.play_missed, 1, "ERR_PLAY");
  check_eq(c.late_events, 1, "ERR_LATE around playback");
  check_eq(c.stray_beats, 1, "ERR_STRAY, framer restarts in IDLE");
  check_eq(c.short_events + c.long_events + c.extra_events, 0, "no framing count under playback");
  check_eq(c.missing_events, 10, "ERR_MISSING of the empty tail only");
}

void test_play_lock_crossing() {
  Params p{16, 4, 4, 1};
  Model m = always_candidate(p);
  std::vector<int16_t> line = Bench::features_of(p, 7);
  Bench b(m);
  b.event_at(1, 0);
  b.run(2, [&](int offset, CycleIn& in) {
    if (offset == 0) set_play(in, p, true, line);
  });
  const Expected* first = b.word_of(0);
  check(first != nullptr, "lock crossing word present");
  if (!first) return;
  Fields f = decode(*first);
  check(f.play == 1 && f.status == 0 && f.seq == 0, "lock crossing from playback");
  check(std::array<int32_t, 4>{f.score[0], f.score[1], f.score[2], f.score[3]} == reference_scores(m, line),
        "lock crossing scores from the line");
  b.expect_crossing(1, 0, "stream crossing after the lock crossing");
}

// ---------------------------------------------------------------------------
// Playback unit
// ---------------------------------------------------------------------------
uint8_t memory_byte(uint32_t addr) { return static_cast<uint8_t>((addr * 2654435761u) >> 24); }

struct PlayRig {
  Params params;
  int beats;
  std::vector<std::string> faults;
  etn::PlayModel model;
  etn::PlayIn in;
  uint64_t cycle = 0;
  etn::PlayOut out;
  std::vector<etn::PlayOut> takes;
  bool read_error = false;

  explicit PlayRig(const Params& p)
      : params(p), beats(p.features / 8),
        model(p, memory_byte, [this](uint64_t, const std::string& text) { faults.push_back(text); }) {
    in.rst_n = true;
  }

  void setup(uint32_t base, uint32_t stride, uint32_t lines, uint32_t frames) {
    in.regs.enable = true;
    in.regs.base = base;
    in.regs.stride = stride;
    in.regs.lines = lines;
    in.regs.frames = frames;
  }

  etn::PlayOut step(const etn::PlayPins& pins = etn::PlayPins{}, bool start = false) {
    in.pins = pins;
    in.crossing_start = start;
    out = model.step(in, cycle++);
    if (out.take) takes.push_back(out);
    read_error = read_error || out.read_error;
    return out;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  void ar(uint32_t addr, uint32_t count, uint32_t id = 1) {
    etn::PlayPins pins;
    pins.arvalid = pins.arready = true;
    pins.arid = id;
    pins.araddr = addr;
    pins.arlen = count - 1;
    pins.arsize = 4;
    pins.arburst = 1;
    step(pins);
  }

  // count beats of a read, error on beat error_beat, RLAST on the last unless
  // the read goes on
  void burst(uint32_t count, int error_beat = -1, bool ends = true) {
    for (uint32_t k = 0; k < count; k++) {
      etn::PlayPins pins;
      pins.rvalid = pins.rready = true;
      pins.rid = 1;
      pins.rresp = static_cast<int>(k) == error_beat ? 2 : 0;
      pins.rlast = ends && k + 1 == count;
      step(pins);
    }
  }

  bool start() { return step(etn::PlayPins{}, true).take; }

  bool fault_with(const std::string& words) const {
    for (const std::string& text : faults)
      if (text.find(words) != std::string::npos) return true;
    return false;
  }

  std::array<int16_t, etn::kMaxFeatures> line_at(uint32_t addr) const {
    std::array<int16_t, etn::kMaxFeatures> x{};
    for (int f = 0; f < params.features; f++)
      x[f] = static_cast<int16_t>(memory_byte(addr + 2 * f) | (memory_byte(addr + 2 * f + 1) << 8));
    return x;
  }
};

// F16 lines are 2 beats. Frames of 10 contiguous lines at 0x1000 (320 bytes):
// store 0 at 0x1000, store 1 at 0x1140.
void test_play_switch_and_take() {
  PlayRig rig(Params{16, 4, 4, 1});
  rig.setup(0x1000, 32, 10, 2);
  rig.step();
  check(rig.model.enabled() && rig.model.busy(), "play enable in the first cycle");
  rig.ar(0x1000, 16);  // lines 0-7
  rig.ar(0x1100, 4);   // lines 8-9, end of frame 0
  rig.ar(0x1140, 16);  // frame 1 in store 1, lines 10-17
  rig.ar(0x1240, 4);   // lines 18-19
  rig.ar(0x1000, 16);  // frame 2 back in store 0, lines 20-27
  check(rig.faults.empty(), "contiguous reads accepted");
  check_eq(rig.model.stats().max_reserved, 28, "lines reserved");
  check_eq(rig.model.outstanding(), 5, "reads outstanding");
  rig.burst(16);
  rig.burst(4);
  rig.burst(16);
  rig.burst(4);
  rig.burst(8, 7, false);  // lines 20-23, line 23 with an error beat
  uint64_t last = rig.cycle - 1;
  check_eq(rig.model.buffered(last + 1), 23, "line buffered two cycles after its last beat");
  check_eq(rig.model.buffered(last + 2), 24, "24 lines buffered");
  check(!rig.start(), "no switch with 23 lines buffered");
  check(rig.start(), "switch with 24 lines buffered, error line included");
  check(rig.read_error, "error beat flagged");
  const etn::PlayOut& first = rig.takes.back();
  check(first.ready && first.line == 0 && first.frame_start && !first.frame_done, "line 0 of frame 0 taken");
  check(first.features == rig.line_at(0x1000), "line 0 features from its store");
  for (int n = 1; n < 26; n++) rig.start();
  const auto& takes = rig.takes;
  check(takes[9].frame_done && takes[9].frame == 0 && takes[10].frame_start, "frame 0 done at line 9");
  check(takes[12].ready && takes[12].features == rig.line_at(0x1180), "line 2 of frame 1 from store 1");
  check(!takes[23].ready && takes[23].miss, "error line is a playmiss");
  check(!takes[24].ready && takes[24].miss, "line in flight is a playmiss");
  check_eq(rig.model.stats().misses, 3, "playmiss count");
  rig.burst(8);  // lines 24-27 arrive, 24 and 25 already taken
  check_eq(rig.model.outstanding(), 0, "every read returned");
  rig.idle(2);
  rig.start();
  check(rig.takes.back().ready && rig.takes.back().line == 26, "line 26 buffered after the missed ones");
  check_eq(rig.model.stats().dropped_beats, 4, "beats of taken lines dropped");
  check(rig.faults.empty(), "no fault in the switch case");
  for (const std::string& text : rig.faults) std::printf("  %s\n", text.c_str());
}

void test_play_read_rules() {
  const Params f16{16, 4, 4, 1};
  struct Case {
    std::string name;
    std::function<void(PlayRig&)> run;
    std::string fault;  // empty when the reads are legal
  };
  const std::vector<Case> cases = {
      {"wrong store", [](PlayRig& r) { r.setup(0x1000, 32, 10, 2); r.step(); r.ar(0x1020, 2); },
       "expected the start of store"},
      {"wrong line", [](PlayRig& r) { r.setup(0x1000, 32, 10, 2); r.step(); r.ar(0x1000, 2); r.ar(0x1040, 2); },
       "expected 0x1020"},
      {"several strided lines", [](PlayRig& r) { r.setup(0x1000, 64, 10, 2); r.step(); r.ar(0x1000, 4); },
       "several lines with PLAY_STRIDE"},
      {"two frames in a read",
       [](PlayRig& r) { r.setup(0x1000, 32, 10, 2); r.step(); r.ar(0x1000, 16); r.ar(0x1100, 6); },
       "lines of two frames"},
      {"part of a line", [](PlayRig& r) { r.setup(0x1000, 32, 10, 2); r.step(); r.ar(0x1000, 1); },
       "ends inside the line"},
      {"line across 4 KB in one burst", [](PlayRig& r) { r.setup(0x1FF0, 32, 10, 2); r.step(); r.ar(0x1FF0, 2); },
       "crosses 4 KB after 1 beats"},
      {"line across 4 KB in two bursts",
       [](PlayRig& r) { r.setup(0x1FF0, 32, 10, 2); r.step(); r.ar(0x1FF0, 1); r.ar(0x2000, 1); r.ar(0x2010, 16); },
       ""},
      {"split line joined to the next",
       [](PlayRig& r) { r.setup(0x1FF0, 32, 10, 2); r.step(); r.ar(0x1FF0, 1); r.ar(0x2000, 3); },
       "joins the end of a split line"},
      {"lines across 4 KB", [](PlayRig& r) { r.setup(0x1F80, 32, 10, 2); r.step(); r.ar(0x1F80, 16); },
       "crosses a 4 KB boundary"},
      {"33 lines reserved",
       [](PlayRig& r) {
         r.setup(0x1000, 32, 64, 1);
         r.step();
         for (int k = 0; k < 4; k++) r.ar(0x1000 + 256 * k, 16);
         r.ar(0x1400, 2);
       },
       "reserves 33 lines"},
      {"space freed by a take",
       [](PlayRig& r) {
         r.setup(0x1000, 32, 64, 1);
         r.step();
         for (int k = 0; k < 3; k++) r.ar(0x1000 + 256 * k, 16);
         for (int k = 0; k < 3; k++) r.burst(16);
         r.idle(2);
         r.start();
         r.ar(0x1300, 16);
         r.ar(0x1400, 2);
       },
       ""},
      {"17 beats", [](PlayRig& r) { r.setup(0x1000, 64, 10, 2); r.step(); r.ar(0x1000, 17); }, "of 17 beats"},
      {"request while not enabled", [](PlayRig& r) { r.setup(0x1000, 32, 10, 0); r.step(); r.ar(0x1000, 2); },
       "while playback is not enabled"},
      {"loader read ignored", [](PlayRig& r) { r.setup(0x1000, 32, 10, 2); r.step(); r.ar(0x9000, 16, 0); }, ""},
      {"beat with no read", [](PlayRig& r) { r.setup(0x1000, 32, 10, 2); r.step(); r.burst(1); },
       "no playback read outstanding"},
  };
  for (const Case& c : cases) {
    PlayRig rig(f16);
    c.run(rig);
    if (c.fault.empty()) {
      check(rig.faults.empty(), "play read rule " + c.name + " accepted");
      for (const std::string& text : rig.faults) std::printf("  %s\n", text.c_str());
    } else {
      check(rig.fault_with(c.fault), "play read rule " + c.name + " flagged");
      if (!rig.fault_with(c.fault))
        for (const std::string& text : rig.faults) std::printf("  %s\n", text.c_str());
    }
  }
}

void test_play_enable_and_drain() {
  PlayRig rig(Params{16, 4, 4, 1});
  rig.setup(0x1000, 32, 10, 0);
  rig.step();
  rig.in.regs.frames = 33;
  rig.step();
  rig.in.regs.frames = 2;
  rig.in.regs.lines = 0;
  rig.step();
  check(!rig.model.enabled() && !rig.model.busy(), "no enable with PLAY_FRAMES 0 or 33 or PLAY_LINES 0");
  rig.in.regs.lines = 10;
  check(rig.step().enabled, "enable once the registers are in range");

  rig.ar(0x1000, 16);
  rig.burst(3);
  rig.in.regs.enable = false;
  check(rig.step().disabled, "disable seen in the cycle after the write");
  check(rig.model.busy() && !rig.model.source(), "draining after the disable");
  check(!rig.start(), "no line taken after the disable");
  rig.in.regs.enable = true;
  rig.in.regs.base = 0x8000;
  rig.idle(3);
  check(!rig.model.enabled(), "no enable while a read drains");
  rig.ar(0x8000, 2);
  check(rig.fault_with("draining after a disable"), "request while draining flagged");
  rig.faults.clear();
  rig.burst(13);  // the first read drains
  rig.burst(2);   // the one issued while draining
  check(rig.model.stats().dropped_beats == 15, "drained beats dropped");
  check(rig.step().enabled, "enable in the cycle after the last beat");
  check_eq(rig.model.held().base, 0x8000, "new PLAY_BASE taken at the enable");
  rig.ar(0x8000, 16);
  check(rig.faults.empty(), "first read of the new enable at its base");

  // held registers, low bits of base and stride ignored
  PlayRig low(Params{32, 5, 5, 2});
  low.setup(0x200F, 0x4C, 3, 2);
  low.step();
  low.in.regs.base = 0x9000;
  low.in.regs.lines = 1;
  low.ar(0x2000, 4);
  low.ar(0x2040, 4);
  low.ar(0x2080, 4);
  low.ar(0x20C0, 4);  // frame 1, store 1 at 0x2000 + 3 x 0x40
  check(low.faults.empty(), "registers held from the enable, low bits ignored");
  for (const std::string& text : low.faults) std::printf("  %s\n", text.c_str());

  // reset abandons everything
  PlayRig reset(Params{16, 4, 4, 1});
  reset.setup(0x1000, 32, 10, 2);
  reset.step();
  reset.ar(0x1000, 16);
  reset.in.rst_n = false;
  reset.step();
  check(!reset.model.busy() && !reset.model.enabled(), "reset abandons reads");
  reset.in.rst_n = true;
  reset.step();
  reset.ar(0x1000, 16);
  check(reset.faults.empty(), "reads restart at line 0 after reset");
}

// Lines taken before their read may be left unread, later ones may not
void test_play_skip() {
  PlayRig rig(Params{16, 4, 4, 1});
  rig.setup(0x1000, 64, 40, 1);
  rig.step();
  for (uint32_t n = 0; n < 24; n++) rig.ar(0x1000 + 64 * n, 2);
  for (int n = 0; n < 24; n++) rig.burst(2);
  rig.idle(2);
  for (int n = 0; n < 26; n++) rig.start();
  check_eq(static_cast<long long>(rig.model.taken()), 26, "lines taken past the reads");
  check_eq(static_cast<long long>(rig.model.stats().misses), 2, "unread lines missed");
  rig.ar(0x1000 + 64 * 26, 2);
  check(rig.faults.empty(), "read leaves out lines already taken");
  check_eq(static_cast<long long>(rig.model.stats().skipped_lines), 2, "lines left unread");
  rig.ar(0x1000 + 64 * 28, 2);
  check(rig.fault_with("expected 0x16c0"), "line not yet taken left out flagged");
}

// Strided stores of 2 lines at 0x4000 with stride 64: store s at 0x4000 + 128 s.
// The park settings of a frame are those in force from the first read of the
// frame before up to its own first read.
void test_play_park() {
  PlayRig rig(Params{16, 4, 4, 1});
  rig.setup(0x4000, 64, 2, 4);
  rig.in.regs.park = 3;
  rig.in.regs.park_mode = true;
  rig.step();
  rig.ar(0x4180, 2);  // frame 0 parked in store 3
  rig.ar(0x41C0, 2);
  rig.ar(0x4180, 2);  // frame 1, park mode over its whole window
  rig.ar(0x41C0, 2);
  rig.in.regs.park_mode = false;
  rig.step();
  rig.ar(0x4100, 2);  // frame 2 at ring position 2, store 3 also allowed
  rig.ar(0x4140, 2);
  rig.ar(0x4180, 2);  // frame 3 at ring position 3
  rig.ar(0x41C0, 2);
  rig.in.regs.park_mode = true;
  rig.in.regs.park = 2;
  rig.step();
  rig.ar(0x4100, 2);  // frame 4 parked in store 2, ring position 0 also allowed
  rig.ar(0x4140, 2);
  check(rig.faults.empty(), "park and ring stores accepted");
  for (const std::string& text : rig.faults) std::printf("  %s\n", text.c_str());
  check_eq(rig.model.stats().parked_frames, 3, "parked frames");
  check_eq(rig.model.stats().ring_frames, 2, "frames on the ring");
  rig.ar(0x4080, 2);  // frame 5 at ring position 1 while parked
  check(rig.fault_with("expected the start of store 2 (0x4100)"), "ring store with park mode on flagged");
}

// ---------------------------------------------------------------------------
// Throughput
// ---------------------------------------------------------------------------
void test_throughput() {
  Params p;
  Model m = random_model(p, 61);
  RefModel model(p);
  check_eq(model.load_image(pack(m), 56960), 1, "throughput load");
  CycleIn first;
  first.rst_n = true;
  first.load_regs.length = 56960;
  commit_unlocked(model, first);
  const int crossings = 20000;
  std::mt19937 rng(3);
  std::vector<std::vector<int16_t>> events;
  for (int n = 0; n < crossings; n++) events.push_back(random_event(m, rng));

  std::vector<Expected> words;
  auto begin = std::chrono::steady_clock::now();
  CycleIn in;
  in.rst_n = true;
  in.run = true;
  for (int cycle = 0; cycle < 10 * crossings + 90; cycle++) {
    in.orbit = cycle == 0;
    int phase = cycle % 10;
    int n = cycle / 10;
    in.tvalid = n < crossings && phase < 8;
    if (in.tvalid) {
      in.tuser = phase == 0;
      in.tlast = phase == 7;
      for (int i = 0; i < 8; i++) {
        uint16_t value = static_cast<uint16_t>(events[n][8 * phase + i]);
        in.tdata[2 * i] = static_cast<uint8_t>(value);
        in.tdata[2 * i + 1] = static_cast<uint8_t>(value >> 8);
      }
    }
    model.step(in);
    while (model.has_expected()) words.push_back(model.pop_expected());
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("throughput: %d crossings, %d cycles in %.3f s\n", crossings, 10 * crossings + 90, seconds);

  check_eq(static_cast<long long>(words.size()), crossings, "throughput word count");
  int mismatches = 0;
  for (int n = 0; n < crossings; n += 7) {
    Fields f = decode(words[n]);
    std::array<int32_t, 4> want = reference_scores(m, events[n]);
    for (int c = 0; c < 4; c++)
      if (f.score[c] != want[c]) mismatches++;
    if (f.classes != reference_class_bits(m, want) || f.status != 0) mismatches++;
  }
  check_eq(mismatches, 0, "throughput words against direct evaluation");
}

// ---------------------------------------------------------------------------
// Register writes under byte strobes
// ---------------------------------------------------------------------------
void test_register_strobes() {
  const uint32_t old = 0x00A50F3Cu;
  const uint32_t data = 0xFFFFFFFFu;

  // lanes of every strobe value
  for (uint32_t strb = 0; strb < 16; strb++) {
    uint32_t lanes = 0;
    for (int bit = 0; bit < 32; bit++)
      if (strb >> (bit / 8) & 1) lanes |= 1u << bit;
    check_eq(etn::strobe_lanes(strb), lanes, "strobe lanes " + std::to_string(strb));
  }

  // RW field of 12 bits across lanes 0 and 1, unused bits stay 0
  etn::RegBits orbit{etn::RegKind::ReadWrite, 0xFFFu, 0, false};
  for (uint32_t strb = 0; strb < 16; strb++) {
    etn::RegWrite w = etn::write_register(orbit, 0x0DEu, 0x5A5A5A5Au, strb);
    uint32_t want = 0x0DEu;
    if (strb & 1) want = (want & ~0xFFu) | 0x5Au;
    if (strb & 2) want = (want & ~0xF00u) | 0xA00u;
    check_eq(w.value, want, "RW lanes, strobe " + std::to_string(strb));
    check(!w.action && !w.command && !w.cleared, "RW write has no side effect, strobe " + std::to_string(strb));
  }

  // CTRL: RW bits in lanes 0 and 1, LOAD and ABORT act from lane 0 only
  etn::RegBits ctrl{etn::RegKind::ReadWrite, 0x371u, 0x6u, false};
  for (uint32_t strb = 0; strb < 16; strb++) {
    etn::RegWrite w = etn::write_register(ctrl, 0x100u, 0x277u, strb);
    uint32_t want = 0x100u;
    if (strb & 1) want = (want & ~0x71u) | 0x71u;
    if (strb & 2) want = (want & ~0x300u) | 0x200u;
    check_eq(w.value, want, "CTRL lanes, strobe " + std::to_string(strb));
    check_eq(w.command, (strb & 1) ? 0x6u : 0u, "CTRL commands, strobe " + std::to_string(strb));
    check(!(w.value & 0x6u), "CTRL command bits read 0, strobe " + std::to_string(strb));
  }

  // PRESCALEc: lanes written, the count reset whatever the strobes
  etn::RegBits prescale{etn::RegKind::ReadWrite, 0xFFFFu, 0, true};
  for (uint32_t strb = 0; strb < 16; strb++) {
    etn::RegWrite w = etn::write_register(prescale, 0x1234u, 0x00FF00FFu, strb);
    uint32_t want = 0x1234u;
    if (strb & 1) want = (want & ~0xFFu) | 0xFFu;
    if (strb & 2) want &= ~0xFF00u;
    check_eq(w.value, want, "PRESCALE lanes, strobe " + std::to_string(strb));
    check(w.action, "PRESCALE count reset, strobe " + std::to_string(strb));
  }

  // IRQ_STATUS: bits in lanes 0 and 1 cleared only where the lane is strobed
  etn::RegBits irq{etn::RegKind::W1c, 0x3FFu, 0, false};
  for (uint32_t strb = 0; strb < 16; strb++) {
    etn::RegWrite w = etn::write_register(irq, 0x3FFu, data, strb);
    uint32_t cleared = ((strb & 1) ? 0xFFu : 0u) | ((strb & 2) ? 0x300u : 0u);
    check_eq(w.cleared, cleared, "W1C lanes, strobe " + std::to_string(strb));
    check_eq(w.value, 0x3FFu & ~cleared, "W1C value, strobe " + std::to_string(strb));
  }
  check_eq(etn::write_register(irq, 0x3FFu, 0x0F0u, 0xF).value, 0x30Fu, "W1C leaves bits written 0");

  // RC counter cleared and RO register unchanged, whatever the strobes
  etn::RegBits counter{etn::RegKind::Clear, 0, 0, false};
  etn::RegBits readonly{etn::RegKind::ReadOnly, 0, 0, false};
  for (uint32_t strb = 0; strb < 16; strb++) {
    etn::RegWrite w = etn::write_register(counter, 0x1234u, 0u, strb);
    check(w.action && w.value == 0, "RC cleared, strobe " + std::to_string(strb));
    w = etn::write_register(readonly, old, data, strb);
    check(w.value == old && !w.action && !w.command && !w.cleared, "RO unchanged, strobe " + std::to_string(strb));
  }
}

// ---------------------------------------------------------------------------
// Node parity and scrubbing
// ---------------------------------------------------------------------------
// XOR masks of flipped node bits by tree and heap index
using Flips = std::map<std::pair<int, int>, uint16_t>;

int parity_of(uint32_t value) {
  int parity = 0;
  for (; value; value >>= 1) parity ^= static_cast<int>(value & 1);
  return parity;
}

uint16_t loaded_word(const Tree& t, int node) {
  uint16_t value = static_cast<uint16_t>((t.feature[node] << 7) | t.cut[node]);
  return static_cast<uint16_t>(value | (parity_of(value) << 13));
}

int bit_reverse(int value, int bits) {
  int result = 0;
  for (int i = 0; i < bits; i++) result |= ((value >> i) & 1) << (bits - 1 - i);
  return result;
}

struct Walk {
  std::array<int32_t, 4> scores{};
  int perr = 0;
};

// Path of the tables as written, flipped words included; step >= 0 forces
// the branch of level l to bit l of the step
Walk reference_walk(const Model& m, const std::vector<int16_t>& x, const Flips& flips, int step = -1) {
  const Params& p = m.params;
  Walk walk;
  std::array<long long, 4> score{};
  for (int c = 0; c < 4; c++) score[c] = m.base[c];
  for (int s = 0; s < 10; s++) {
    long long sum = 0;
    bool fail = false;
    for (int e = 0; e < p.engines; e++) {
      int tree = s * p.engines + e;
      const Tree& t = m.trees[tree];
      int j = 0;
      for (int l = 0; l < p.depth; l++) {
        int node = (1 << l) - 1 + j;
        uint16_t word = loaded_word(t, node);
        auto flip = flips.find({tree, node});
        if (flip != flips.end()) word ^= flip->second;
        if (parity_of(word)) fail = true;
        int feature = (word >> 7) & 0x3F;
        int cut = word & 0x7F;
        int branch = step >= 0 ? (step >> l) & 1 : (bin_of(m, feature, x[feature < p.features ? feature : 0]) > cut);
        j = 2 * j + branch;
      }
      sum += t.leaf[j];
    }
    long long& target = score[m.slot_class[s]];
    target = std::min(131071LL, std::max(-131072LL, target + sum));
    if (fail && m.slot_class[s] < p.classes) walk.perr |= 1 << m.slot_class[s];
  }
  for (int c = 0; c < p.classes; c++) walk.scores[c] = static_cast<int32_t>(score[c]);
  return walk;
}

int perr_of(const Expected& e) { return static_cast<int>(e.word.field(etn::kFieldPerr, 4)); }

bool same_scores(const Fields& f, const std::array<int32_t, 4>& scores) {
  for (int c = 0; c < 4; c++)
    if (f.score[c] != scores[c]) return false;
  return true;
}

// BankRig with a stream event in every crossing, features_of() of its number
struct ParityRig : BankRig {
  bool stream = false;
  uint32_t irq_clear = 0;  // W1C bits of the next tick only

  explicit ParityRig(const Params& p, uint32_t orbit_len = 3564) : BankRig(p, orbit_len) {}

  void use_image(int index, const Model& m) {
    models[index] = m;
    images[index] = pack(m);
  }
  void tick(uint32_t command = 0) {
    CycleIn in = base;
    in.command = command;
    in.irq_clear = irq_clear;
    irq_clear = 0;
    if (stream && model.locked()) {
      uint64_t since = now() - lock_cycle;
      int phase = static_cast<int>(since % 10);
      if (phase < beats_of(params)) {
        std::vector<int16_t> x = Bench::features_of(params, static_cast<int>(since / 10));
        in.tvalid = true;
        in.tuser = phase == 0;
        in.tlast = phase == beats_of(params) - 1;
        for (int i = 0; i < 8; i++) {
          uint16_t value = static_cast<uint16_t>(x[8 * phase + i]);
          in.tdata[2 * i] = static_cast<uint8_t>(value);
          in.tdata[2 * i + 1] = static_cast<uint8_t>(value >> 8);
        }
      }
    }
    step(in);
  }
  void idle(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) tick();
  }
  void run_to(uint64_t cycle) {
    while (now() < cycle) tick();
  }
  uint64_t load(int image, uint32_t extra = 0) {
    model.load_image(images[image], base.load_regs);
    uint64_t w = now();
    tick(kLoad | extra);
    return w;
  }
  void read(uint64_t t) {
    uint64_t s = model.milestones().load_start;
    while (now() < t) {
      CycleIn in = base;
      if (now() == s + 1) {
        in.load_beat = true;
        in.load_word = 0;
      }
      step(in);
    }
    CycleIn in = base;
    in.load_beat = true;
    in.load_word = trailer();
    step(in);
  }
  uint64_t finish(int image) {
    uint64_t t = std::max(now(), model.milestones().load_start + 1) + 1;
    int target = model.load_target();
    read(t);
    idle(2);
    if (model.bank_valid(target)) holds[target] = image;
    return t;
  }
  // lock, first load of image 0 into bank 1 and its activation; before()
  // runs between the commit and the activation, when no crossing reads bank 1
  void start(int image = 0, const std::function<void()>& before = nullptr) {
    lock();
    idle(3);
    load(image);
    finish(image);
    if (before) before();
    while (model.activating()) tick();
  }
  uint64_t activation() const { return model.milestones().activation; }
  int t_score() const { return etn::t_score(params); }
  uint64_t next_phase0() const { return phase0_from(now()); }
};

// Node words after a load carry even parity over 14 bits, and image bits
// 15:13 of a node field are not written
void test_parity_words() {
  Params p{16, 4, 4, 2};
  ParityRig r(p);
  Model m = random_model(p, 71);
  std::vector<uint8_t> image = pack(m);
  int first_node_row = 3 + beats_of(p) * 127;
  for (int row = first_node_row; row < first_node_row + 10 * ((1 << p.depth) - 1); row++)
    for (int lane = 0; lane < 4; lane++) put(image, row, 16 * lane + 13, 3, 7);
  reseal(image);
  r.images[0] = image;
  r.models[0] = m;
  r.start(0);
  bool all = true;
  for (int e = 0; e < p.engines; e++)
    for (int l = 0; l < p.depth; l++)
      for (int row = 0; row < (10 << l); row++) {
        int s = row >> l;
        int j = row & ((1 << l) - 1);
        uint16_t want = loaded_word(m.trees[s * p.engines + e], (1 << l) - 1 + j);
        if (r.model.read_node(1, e, l, row) != want) all = false;
      }
  check(all, "node words of bank 1: fields of the image, even parity in bit 13, image bits 15:13 dropped");

  bool threw = false;
  try {
    r.model.flip_node(1, p.engines, 0, 0, 0);
  } catch (const std::out_of_range&) {
    threw = true;
  }
  check(threw, "flip of an engine outside the build throws");
  threw = false;
  try {
    r.model.flip_node(1, 0, 0, 0, 14);
  } catch (const std::out_of_range&) {
    threw = true;
  }
  check(threw, "flip of bit 14 throws");
  uint16_t before = r.model.read_node(1, 2, 3, 77);
  r.model.flip_node(1, 2, 3, 77, 5);
  check_eq(r.model.read_node(1, 2, 3, 77), before ^ 0x20, "flip inverts the chosen bit of the model's copy");
}

// A flipped data bit and a flipped parity bit on the path at every level:
// PERR of the slot's class, scores and class bits along the corrupted path,
// the PERR class masked from the trigger bits, counters and capture
void run_flips(bool parity_bit) {
  Params p{16, 4, 4, 4};
  std::string name = parity_bit ? "parity bit flip" : "data bit flip";
  Model m = random_model(p, 321);
  for (Tree& tree : m.trees)
    for (int& feature : tree.feature) feature %= p.features;
  m.threshold = {-131072, -131072, 0, -131072};
  m.slot_class = {0, 1, 2, 3, 0, 1, 2, 3, 0, 1};
  ParityRig r(p);
  r.use_image(0, m);
  r.base.run = true;
  r.stream = true;
  r.lock();
  r.idle(3);
  r.load(0);
  r.finish(0);
  check(!r.model.bank_in_flight(1), name + ": no crossing reads bank 1 before the activation crossing");

  // one flip per level, on the path of the activation crossing's event, slot = level
  uint64_t first = r.phase0_from(r.now());
  int first_seq = static_cast<int>((first - r.lock_cycle) / 10);
  std::vector<int16_t> x = Bench::features_of(p, first_seq);
  Flips flips;
  for (int l = 0; l < p.depth; l++) {
    int s = l;
    int e = l % p.engines;
    Walk clean = reference_walk(m, x, flips);
    // node of level l on the current (flipped) path of this slot and engine
    int tree = s * p.engines + e;
    int j = 0;
    for (int level = 0; level < l; level++) {
      int node = (1 << level) - 1 + j;
      uint16_t word = loaded_word(m.trees[tree], node);
      auto flip = flips.find({tree, node});
      if (flip != flips.end()) word ^= flip->second;
      int feature = (word >> 7) & 0x3F;
      j = 2 * j + (bin_of(m, feature, x[feature < p.features ? feature : 0]) > (word & 0x7F));
    }
    int node = (1 << l) - 1 + j;
    int bit = 13;
    if (!parity_bit) {
      // a data bit that turns the branch, when one does
      bit = 0;
      uint16_t word = loaded_word(m.trees[tree], node);
      for (int b = 12; b >= 0; b--) {
        uint16_t flipped = word ^ static_cast<uint16_t>(1u << b);
        int f0 = (word >> 7) & 0x3F, f1 = (flipped >> 7) & 0x3F;
        int d0 = bin_of(m, f0, x[f0 < p.features ? f0 : 0]) > (word & 0x7F);
        int d1 = bin_of(m, f1, x[f1 < p.features ? f1 : 0]) > (flipped & 0x7F);
        if (d0 != d1) {
          bit = b;
          break;
        }
      }
    }
    flips[{tree, node}] ^= static_cast<uint16_t>(1u << bit);
    r.model.flip_node(1, e, l, s * (1 << l) + j, bit);
    Walk flipped = reference_walk(m, x, flips);
    check_eq(flipped.perr & (1 << m.slot_class[s]), 1 << m.slot_class[s],
             name + " level " + std::to_string(l) + ": slot class in the reference PERR");
    if (!parity_bit)
      check(!(clean.scores == flipped.scores), name + " level " + std::to_string(l) + ": flip changes the path");
    else
      check(clean.scores == flipped.scores, name + " level " + std::to_string(l) + ": parity flip keeps the scores");
  }

  // ERR_PARITY after the decision of the last crossing compared
  r.run_to(first + 10 * 12 + r.t_score() + 1);
  uint32_t counted = r.model.counters().parity_failures;
  r.run_to(first + 10 * 12 + 100);
  check_eq(static_cast<long long>(r.activation()), static_cast<long long>(first), name + ": activation crossing");
  int compared = 0, failing = 0, exact = 0;
  std::set<int> seen;
  uint64_t first_failure = UINT64_MAX;
  for (const Expected& e : r.words) {
    if (e.cycle < first + 90 || !e.model_defined) continue;
    compared++;
    Fields f = decode(e);
    std::vector<int16_t> features = Bench::features_of(p, static_cast<int>(e.seq));
    Walk want = reference_walk(m, features, flips);
    int classes = reference_class_bits(m, want.scores);
    bool ok = same_scores(f, want.scores) && f.classes == classes && perr_of(e) == want.perr &&
              e.perr == want.perr && f.trigger == (classes & ~want.perr & 0xF) && !e.parity_unsure;
    if (ok) exact++;
    seen.insert(want.perr);
    if (want.perr) {
      failing++;
      if (first_failure == UINT64_MAX) first_failure = e.cycle - 90;
    }
  }
  check(compared >= 12, name + ": words compared");
  check_eq(exact, compared, name + ": scores, class bits, PERR and trigger bits of every word");
  check(seen.size() > 1, name + ": PERR classes differ between paths");
  check_eq(counted, failing, name + ": ERR_PARITY counts crossings with a failure");
  check(r.model.parity().sticky[1] && !r.model.parity().sticky[0], name + ": STATUS.PERR1 sticky, PERR0 clear");
  check(r.bit(etn::kStatPerr1) && !r.bit(etn::kStatPerr0), name + ": STATUS bits 21 and 20");
  check(r.known() & etn::kStatPerr1, name + ": STATUS.PERR1 known");
  const Expected* e = r.crossing_at(first_failure);
  check(e != nullptr, name + ": first failing word");
  if (e) {
    uint32_t info = r.model.parity().perr_info;
    check_eq(info & 0xFFF, decode(*e).bx, name + ": PERR_INFO BX of the first failure");
    check_eq((info >> 12) & 0xF, perr_of(*e), name + ": PERR_INFO PERR");
    check_eq((info >> 16) & 1, 1, name + ": PERR_INFO BANK");
    check_eq(info >> 17, 0, name + ": PERR_INFO SCRUB and STEP clear");
    check_eq(r.model.parity().perr_orbit, decode(*e).orbit, name + ": PERR_ORBIT");
  }
}

void test_parity_flips() {
  run_flips(false);
  run_flips(true);
}

// Failures of a slot whose class is at or above CLASSES are not reported,
// and a crossing of an invalid bank reports none
void test_parity_unreported() {
  Params p{16, 4, 4, 2};
  Model m = random_model(p, 77);
  m.slot_class = {0, 1, 3, 0, 1, 0, 1, 0, 1, 0};
  ParityRig r(p);
  r.use_image(0, m);
  r.start(0, [&] {
    for (int e = 0; e < p.engines; e++) r.model.flip_node(1, e, 0, 2, 13);  // slot 2, level 0
  });
  r.run_to(r.now() + 300);
  int words = 0, clean = 0;
  for (const Expected& e : r.words)
    if (e.model_defined && e.bank == 1) {
      words++;
      if (perr_of(e) == 0) clean++;
    }
  check(words > 10 && clean == words, "failure of a slot of class 3 at CLASSES 2 is not reported");
  check_eq(r.model.counters().parity_failures, 0, "no ERR_PARITY count for it");

  ParityRig u(p);
  for (int s = 0; s < 10; s++) u.model.flip_node(0, 0, 0, s, 13);
  u.base.scrub = etn::kScrubEnable | (4095u << etn::kScrubLast);
  u.lock();
  u.run_to(u.now() + 10 * 20 + 100);
  int reported = 0, scrubbed = 0;
  for (const Expected& e : u.words) {
    if (perr_of(e)) reported++;
    if (e.scrub) scrubbed++;
  }
  check(scrubbed >= 16 && reported == 0, "crossings with MODEL clear report no failure, scrub crossings included");
  check_eq(u.model.counters().parity_failures, 0, "MODEL clear: no ERR_PARITY count");
  check_eq(u.model.parity().scrub_pass, 0, "MODEL clear: no pass counted");
  check(u.model.parity().scrub_step != 0, "MODEL clear: the step still advances");
}

// Scrub crossings of a hand-built model: leaves (s + 1) * 100 + 10 e + j and,
// in slot 9, -(1000 + j). Level l takes bit l of the step, so the leaf read
// is the DEPTH-bit reverse J of the step, and score0 = -500 + 6300 + 20 J,
// score1 = sat(120000 + slots 5 to 8) - 4000 - 4 J = 127071 - 4 J.
void test_scrub_scores() {
  Params p{16, 4, 4, 2};
  Model m = random_model(p, 5);
  m.slot_class = {0, 0, 0, 0, 0, 1, 1, 1, 1, 1};
  m.base = {-500, 120000, 0, 0};
  m.threshold = {5800 + 160, 0, 0, 0};
  for (int s = 0; s < 10; s++)
    for (int e = 0; e < p.engines; e++)
      for (int j = 0; j < 16; j++)
        m.trees[s * p.engines + e].leaf[j] = s == 9 ? -(1000 + j) : (s + 1) * 100 + 10 * e + j;
  ParityRig r(p);
  r.use_image(0, m);
  r.base.run = true;
  r.base.prescale = {1, 1, 1, 1};
  r.start(0);
  uint32_t steps_before = r.model.parity().scrub_step;
  check_eq(steps_before, 0, "SCRUB_STEP 0 before any scrub crossing");
  r.stream = true;
  uint64_t first = r.next_phase0() + 10;
  r.run_to(first);
  etn::Counters before = r.model.counters();
  r.base.scrub = etn::kScrubEnable | (4095u << etn::kScrubLast);
  r.tick();
  check(r.model.scrub_taken() && r.model.scrub_bank() == 1, "cycle 0 of a scrub crossing of bank 1");
  check_eq(r.model.parity().scrub_step, 1u << 8, "STEP1 advances at the end of cycle 0");
  r.run_to(first + 10 * 20 + 100);

  int matched = 0;
  for (int n = 0; n < 20; n++) {
    const Expected* e = r.crossing_at(first + 10 * n);
    if (!e) continue;
    Fields f = decode(*e);
    int step = n % 16;
    int leaf = bit_reverse(step, 4);
    std::array<int32_t, 4> want = {-500 + 6300 + 20 * leaf, 127071 - 4 * leaf, 0, 0};
    bool fixed = f.status == etn::kStatusScrub && f.trigger == 0 && f.play == 0 && f.model == 1 && f.bank == 1 &&
                 e->scrub && e->step == static_cast<uint32_t>(step) && perr_of(*e) == 0;
    bool zero = true;
    for (int16_t value : e->features) zero = zero && value == 0;
    if (fixed && zero && same_scores(f, want) && f.classes == ((leaf >= 8 ? 1 : 0) | 2)) matched++;
  }
  check_eq(matched, 20, "scrub words: STATUS 6, TRIG 0, scores of leaf bit_reverse(STEP), zero features");
  etn::Counters after = r.model.counters();
  check_eq(after.short_events + after.missing_events + after.stray_beats - before.short_events -
               before.missing_events - before.stray_beats,
           0, "valid events of scrub crossings count nothing");
  std::array<int32_t, 4> direct = r.model.scrub_scores(1, 1, nullptr);
  check(direct[0] == -500 + 6300 + 20 * 8 && direct[1] == 127071 - 32, "scrub_scores() of step 1 reads leaf 8");
}

// Windows with and without wrap, the enable, a SCRUB change at cycle 0 and
// a crossing from playback in the window
void test_scrub_window() {
  Params p{16, 4, 4, 1};
  struct Case {
    uint32_t scrub;
    std::vector<int> bx;
  };
  const std::vector<Case> cases = {
      {etn::kScrubEnable | 6u | (1u << etn::kScrubLast), {0, 1, 6, 7}},
      {etn::kScrubEnable | 2u | (4u << etn::kScrubLast), {2, 3, 4}},
      {etn::kScrubEnable | 5u | (5u << etn::kScrubLast), {5}},
      {6u | (1u << etn::kScrubLast), {}},
  };
  for (const Case& c : cases) {
    ParityRig r(p, 8);
    r.start(0);
    r.base.scrub = c.scrub;
    uint64_t first = r.next_phase0() + 10;
    r.run_to(first + 10 * 16 + 100);
    bool ok = true;
    int count = 0;
    for (int n = 0; n < 16; n++) {
      const Expected* e = r.crossing_at(first + 10 * n);
      if (!e) {
        ok = false;
        continue;
      }
      int bx = decode(*e).bx;
      bool inside = std::find(c.bx.begin(), c.bx.end(), bx) != c.bx.end();
      if (e->scrub != inside || (decode(*e).status == etn::kStatusScrub) != inside) ok = false;
      if (e->scrub) count++;
    }
    char name[64];
    std::snprintf(name, sizeof name, "SCRUB 0x%08x: scrub crossings at the window BX", c.scrub);
    check(ok && count == 2 * static_cast<int>(c.bx.size()), name);
  }

  // SCRUB at cycle 0 decides, a later write in the window applies to the next
  ParityRig r(p, 8);
  r.start(0);
  uint64_t c0 = r.next_phase0();
  r.run_to(c0 + 1);
  r.base.scrub = etn::kScrubEnable | (4095u << etn::kScrubLast);
  r.run_to(c0 + 10 + 1);
  r.base.scrub = 0;
  r.run_to(c0 + 20 + 1);
  r.run_to(c0 + 200);
  const Expected* a = r.crossing_at(c0);
  const Expected* b = r.crossing_at(c0 + 10);
  const Expected* c = r.crossing_at(c0 + 20);
  check(a && b && c && !a->scrub && b->scrub && !c->scrub, "SCRUB as it stands in cycle 0 of each crossing");

  // playback in the window: not a scrub crossing and no step advance
  uint64_t d0 = r.next_phase0();
  r.base.scrub = etn::kScrubEnable | (4095u << etn::kScrubLast);
  r.run_to(d0);
  uint32_t step = r.model.parity().scrub_step;
  CycleIn in = r.base;
  set_play(in, p, true, Bench::features_of(p, 1));
  r.step(in);
  check(!r.model.scrub_taken() && r.model.parity().scrub_step == step, "playback crossing: no scrub, no step");
  r.tick();
  check(r.model.parity().scrub_step == step, "step unchanged in cycle 1");
  r.run_to(d0 + 10);
  r.tick();
  check(r.model.scrub_taken() && r.model.parity().scrub_step == ((step + (1u << 8)) & 0xF00u),
        "stream again: scrub crossing, step advances");
  r.run_to(d0 + 200);
  const Expected* played = r.crossing_at(d0);
  check(played && !played->scrub && decode(*played).play == 1 && decode(*played).status == 0,
        "playback word: PLAY set, status valid");
}

// Alternation between A and S, steps per bank, scores from the bank taken,
// the LOAD of section 13.6 and the drain rule for scrub crossings of S
void test_scrub_alternation() {
  Params p;
  ParityRig r(p);
  make_ready(r);
  int t = r.t_score();
  r.base.scrub = etn::kScrubEnable | (4095u << etn::kScrubLast);
  uint64_t first = r.next_phase0();
  r.run_to(first + 10 * 8);
  bool alternates = true;
  for (int n = 0; n < 8; n++) {
    r.run_to(first + 10 * n + 100);
    const Expected* e = r.crossing_at(first + 10 * n);
    if (!e || !e->scrub || e->bank != (n % 2 ? 0 : 1) || e->step != static_cast<uint32_t>(n / 2) ||
        !e->model_defined)
      alternates = false;
    if (!e) continue;
    Walk want = reference_walk(r.models[r.holds[e->bank]], std::vector<int16_t>(p.features, 0), {},
                               static_cast<int>(e->step));
    if (!same_scores(decode(*e), want.scores)) alternates = false;
  }
  check(alternates, "scrub crossings alternate A, S with a step per bank, scores from the bank taken");

  // LOAD in cycle 0 of a crossing that takes S
  uint64_t c = r.next_phase0();
  if (r.model.parity().alternation == false) c += 10;
  r.run_to(c);
  check(r.model.parity().alternation, "alternation bit set before a crossing that takes S");
  uint32_t steps = r.model.parity().scrub_step;
  r.load(0);
  check_eq(r.model.scrub_bank(), 0, "LOAD in cycle 0: the crossing still takes S");
  check_eq(static_cast<long long>(r.model.milestones().load_start), static_cast<long long>(c + t + 1),
           "the load into S waits for its cycle T_SCORE");
  check(r.bit(etn::kStatLoadWait), "LOAD_WAIT while it waits");
  r.run_to(c + 10 * 4 + 1);
  check(!r.model.parity().alternation, "bit unchanged while BUSY");
  check_eq(r.model.parity().scrub_step & 0xFF, (steps & 0xFF) + 1, "STEP0 advanced once");
  check_eq(r.model.parity().scrub_step >> 8, (steps >> 8) + 4, "STEP1 advanced by the crossings that took A");
  r.run_to(c + 200);
  const Expected* e = r.crossing_at(c);
  check(e && e->bank == 0 && e->model_defined, "its word carries BANK S and MODEL of S in cycle 0");

  // STEP0 and PASS0 restart at the commit into bank 0, STEP1 and PASS1 kept
  uint64_t t_trailer = r.finish(0);
  uint32_t after = r.model.parity().scrub_step;
  check_eq(after & 0xFF, 0, "STEP0 reads 0 from t + 3");
  check(after >> 8 != 0, "STEP1 kept at the commit into bank 0");
  (void)t_trailer;

  // LOAD accepted while a scrub crossing of S is in flight
  ParityRig q(p);
  make_ready(q);
  q.base.scrub = etn::kScrubEnable | (4095u << etn::kScrubLast);
  uint64_t s0 = q.next_phase0() + 10;
  q.run_to(s0 + 1);
  q.tick();
  check_eq(q.model.scrub_bank(), -1, "cycle 1 is no crossing start");
  uint64_t s_cycle = UINT64_MAX;
  for (int n = 0; n < 3 && s_cycle == UINT64_MAX; n++) {
    q.run_to(s0 + 10 * n);
    q.tick();
    if (q.model.scrub_bank() == 0) s_cycle = s0 + 10 * n;
  }
  check(s_cycle != UINT64_MAX, "a scrub crossing takes S");
  q.run_to(s_cycle + 5);
  q.load(1);
  check_eq(static_cast<long long>(q.model.milestones().load_start), static_cast<long long>(s_cycle + q.t_score() + 1),
           "LOAD while a scrub crossing of S is in flight waits for its T_SCORE");
  q.run_to(s_cycle + 10 * 5 + 1);
  bool to_a = true;
  for (const Expected& w : q.words)
    if (w.cycle > s_cycle + 90 && w.bank != 1) to_a = false;
  q.run_to(s_cycle + 10 * 6 + 90);
  for (const Expected& w : q.words)
    if (w.cycle > s_cycle + 90 && w.bank != 1) to_a = false;
  check(to_a, "later scrub crossings take A while the load runs");
}

// A swap at the boundary of BX 0 inside a window that wraps: the BX 0
// crossing is a scrub crossing of the banks after the swap
void test_scrub_swap() {
  std::set<bool> bits;
  for (int parity : {0, 1}) {
    ParityRig r(Params{16, 4, 4, 2}, 8);
    make_ready(r);
    r.base.scrub = etn::kScrubEnable | 6u | (1u << etn::kScrubLast);
    uint64_t b = swap_next(r);
    // the BX 7 crossing outside scrubbing in the second run, so the bit differs
    r.run_to(b - 10);
    if (parity) {
      r.base.scrub = 0;
      r.tick();
      r.base.scrub = etn::kScrubEnable | 6u | (1u << etn::kScrubLast);
    }
    r.run_to(b);
    bool bit = r.model.parity().alternation;
    bits.insert(bit);
    r.tick();
    int want = bit ? 1 : 0;  // S after the swap is bank 1
    std::string name = "swap at BX 0 in a wrapping window, bit " + std::to_string(bit);
    check(r.model.active_bank() == 0, name + ": bank 0 active after the swap");
    check_eq(r.model.scrub_bank(), want, name + ": scrub crossing of the new A or S");
    r.run_to(b + 100);
    const Expected* e = r.crossing_at(b);
    check(e && e->scrub && decode(*e).bx == 0 && e->bank == want, name + ": its word");
  }
  check_eq(bits.size(), 2, "swap at BX 0: both values of the alternation bit");
}

// Passes: PASS_b advances at the end of cycle T_SCORE + 1 of the crossing
// whose step has its low DEPTH - 1 bits set, and restarts with STEP_b at a
// commit into b
void test_scrub_pass() {
  Params p{16, 4, 4, 1};
  ParityRig r(p);
  r.start(0);
  int t = r.t_score();
  r.base.scrub = etn::kScrubEnable | (4095u << etn::kScrubLast);
  uint64_t first = r.next_phase0();
  r.run_to(first + 10 * 7 + t + 1);
  check_eq(r.model.parity().scrub_pass, 0, "step 7 crossing: no pass before the end of T_SCORE + 1");
  r.tick();
  check_eq(r.model.parity().scrub_pass, 1u << 16, "PASS1 at the end of T_SCORE + 1 of step 7");
  check_eq(static_cast<long long>(r.model.parity().last_pass), static_cast<long long>(first + 70 + t + 1),
           "pass cycle");
  r.run_to(first + 10 * 15 + t + 2);
  check_eq(r.model.parity().scrub_pass, 2u << 16, "second pass at step 15");

  // RUN clear: the load into bank 0 activates it, the next load targets bank 1
  r.load(1);
  r.finish(1);
  while (r.model.activating()) r.tick();
  check_eq(r.model.active_bank(), 0, "bank 0 active after the reload with RUN clear");
  r.load(0);
  uint64_t t_trailer = std::max(r.now(), r.model.milestones().load_start + 1) + 1;
  r.read(t_trailer);
  r.tick();
  check(r.model.parity().scrub_pass >> 16 == 2 && (r.model.parity().scrub_step >> 8) != 0,
        "PASS1 and STEP1 held up to the commit");
  r.tick();
  check_eq(r.model.parity().scrub_pass >> 16, 0, "PASS1 reads 0 from t + 3");
  check_eq(r.model.parity().scrub_step >> 8, 0, "STEP1 reads 0 from t + 3");
}

// IRQ bit, sticky bit, ERR_PARITY and capture timing, and the W1C meeting
void test_parity_capture() {
  Params p{16, 4, 4, 2};
  ParityRig r(p);
  // slot 0 level 0, read by every crossing
  r.start(0, [&] {
    for (int e = 0; e < p.engines; e++) r.model.flip_node(1, e, 0, 0, 13);
  });
  int t = r.t_score();
  uint64_t c0 = r.activation();
  auto d = [&](int k) { return c0 + 10 * static_cast<uint64_t>(k) + t; };
  auto bx_of = [&](int k) { return static_cast<uint32_t>((c0 + 10 * k - r.lock_cycle) / 10); };
  auto captured = [&]() { return r.model.parity().perr_info & 0xFFF; };

  r.run_to(d(0));
  check_eq(r.model.counters().parity_failures, 0, "no count before d");
  r.tick();
  check_eq(r.model.counters().parity_failures, 1, "ERR_PARITY counted in the step of d");
  check(!r.model.parity().irq && !r.bit(etn::kStatPerr1), "IRQ and sticky not yet set at the end of d");
  r.tick();
  check(r.model.parity().irq && (r.irq() & etn::kIrqPerr) && r.bit(etn::kStatPerr1),
        "IRQ PERR and STATUS.PERR1 set at the end of d + 1");
  check_eq(captured(), bx_of(0), "first failure captured at d + 1");
  check_eq(static_cast<long long>(r.model.parity().last_failure), static_cast<long long>(d(0)), "failure cycle");
  check_eq((r.model.parity().perr_info >> 12) & 0xF, 1, "PERR_INFO PERR class 0");

  r.run_to(d(1) + 2);
  check_eq(captured(), bx_of(0), "capture held while the IRQ bit is set");

  // W1C in d + 1: the bit stays set and the capture takes the new failure
  r.run_to(d(2) + 1);
  r.irq_clear = etn::kIrqPerr;
  r.tick();
  check(r.model.parity().irq, "W1C in d + 1 leaves PERR set");
  check_eq(captured(), bx_of(2), "W1C in d + 1: capture of that failure");

  // W1C in d: the bit reads clear in d + 1, capture
  r.run_to(d(3));
  r.irq_clear = etn::kIrqPerr;
  r.tick();
  check(!r.model.parity().irq, "W1C in d clears the bit at the end of d");
  r.tick();
  check(r.model.parity().irq, "set again at the end of d + 1");
  check_eq(captured(), bx_of(3), "W1C in d: capture at d + 1");

  // W1C in d + 2: not captured, the bit clear afterwards, the next one captured
  r.run_to(d(4) + 2);
  check_eq(captured(), bx_of(3), "failure with the bit set is not captured");
  r.irq_clear = etn::kIrqPerr;
  r.tick();
  check(!r.model.parity().irq, "W1C in d + 2 clears the bit");
  check_eq(captured(), bx_of(3), "capture held over the W1C");
  r.run_to(d(5) + 2);
  check_eq(captured(), bx_of(5), "next failure after the clear is captured");
  check_eq(r.model.counters().parity_failures, 6, "six crossings counted");
  check_eq(r.model.parity().perr_orbit, 0, "PERR_ORBIT low orbit bits");

  // reset clears the parity state, not the tables
  CycleIn in = r.base;
  in.rst_n = false;
  r.step(in);
  etn::ParityState state = r.model.parity();
  check(state.scrub_step == 0 && state.scrub_pass == 0 && state.perr_info == 0 && state.perr_orbit == 0 && !state.irq &&
            !state.sticky[0] && !state.sticky[1] && !state.alternation,
        "reset clears steps, passes, capture, IRQ, sticky bits and the alternation");
  check_eq(r.model.counters().parity_failures, 0, "reset clears ERR_PARITY");
  check_eq(r.status() & (etn::kStatPerr0 | etn::kStatPerr1), 0, "STATUS.PERRb after reset");
  check_eq(parity_of(r.model.read_node(1, 0, 0, 0)), 1, "flipped word kept over reset");
}

// STATUS.PERRb is cleared by the commit into bank b, not by its LOAD
void test_parity_sticky() {
  Params p{16, 4, 4, 2};
  ParityRig r(p);
  r.start(0, [&] {
    for (int e = 0; e < p.engines; e++) r.model.flip_node(1, e, 0, 0, 13);
  });
  r.idle(r.t_score() + 2);
  check(r.bit(etn::kStatPerr1), "PERR1 set by the failures of bank 1");
  r.load(1);
  r.finish(1);
  while (r.model.activating()) r.tick();
  check(r.model.active_bank() == 0 && r.bit(etn::kStatPerr1) && !r.bit(etn::kStatPerr0),
        "commit into bank 0 leaves PERR1");
  r.load(0);
  check_eq(r.model.load_target(), 1, "reload targets bank 1");
  check(r.bit(etn::kStatPerr1), "PERR1 kept after the LOAD is accepted");
  uint64_t t = std::max(r.now(), r.model.milestones().load_start + 1) + 1;
  r.read(t);
  r.tick();
  check(r.bit(etn::kStatPerr1), "PERR1 kept in t + 1");
  r.tick();
  check(!r.bit(etn::kStatPerr1) && !r.model.parity().sticky[1], "PERR1 clear from t + 3");
  check_eq(parity_of(r.model.read_node(1, 0, 0, 0)), 0, "the commit rewrites the flipped word");
}

// A flip while a crossing of the bank is in flight leaves that word open
void test_parity_unsure() {
  Params p{16, 4, 4, 2};
  ParityRig r(p);
  r.start(0);
  uint64_t c0 = r.next_phase0();
  r.run_to(c0 + 25);
  check(r.model.bank_in_flight(1), "bank 1 read by crossings in flight");
  r.model.flip_node(1, 0, 0, 0, 13);
  r.run_to(c0 + 10 * 12 + 90);
  bool ok = true;
  for (const Expected& e : r.words) {
    if (e.cycle < c0 + 90) continue;
    uint64_t start = e.cycle - 90;
    bool in_flight = start <= c0 + 20 && start + r.t_score() >= c0 + 25;
    if (e.parity_unsure != in_flight) ok = false;
    if (!in_flight && start > c0 + 20 && perr_of(e) != 1) ok = false;
  }
  check(ok, "parity_unsure exactly on the crossings in flight at the flip, failures after it");
}

// PARITY_INJECT taken by a LOAD that is neither ignored nor refused
void test_parity_inject() {
  Params p{16, 4, 4, 2};
  ParityRig r(p);
  Model m = random_model(p, 99);
  m.slot_class = {0, 0, 1, 1, 0, 1, 0, 1, 0, 1};
  r.use_image(0, m);
  r.lock();
  r.idle(3);
  const int first_node_row = 3 + beats_of(p) * 127;
  const int level1_row = first_node_row + 10;  // level 1, group 0
  uint32_t word = static_cast<uint32_t>(level1_row + 5);  // slot 2, node 1
  r.base.parity_inject = etn::kInjectArm | word | (0x8Au << etn::kInjectLanes);
  r.load(0);
  check(r.model.inject_taken(), "LOAD takes PARITY_INJECT");
  r.base.parity_inject &= ~etn::kInjectArm;
  r.model.load_image(r.images[0], r.base.load_regs);
  r.tick(kLoad);
  check(!r.model.inject_taken(), "ignored LOAD does not take it");
  r.finish(0);
  while (r.model.activating()) r.tick();
  bool ok = true;
  for (int e = 0; e < p.engines; e++)
    for (int l = 0; l < p.depth; l++)
      for (int row = 0; row < (10 << l); row++) {
        bool injected = l == 1 && row == 5 && (e == 1 || e == 3);
        if (parity_of(r.model.read_node(1, e, l, row)) != (injected ? 1 : 0)) ok = false;
      }
  check(ok, "parity inverted for lanes 1 and 3 of the injected row only, lane 7 past ENGINES ignored");

  // scrub crossings read it where step bit 0 is 1, class of slot 2
  // the capture is cleared once the crossings before the window are decided
  r.base.scrub = etn::kScrubEnable | (4095u << etn::kScrubLast);
  uint64_t first = r.next_phase0();
  r.run_to(first + r.t_score());
  r.irq_clear = etn::kIrqPerr;
  r.run_to(first + 10 * 16 + 100);
  Flips flips;
  flips[{2 * p.engines + 1, 2}] = 1u << 13;
  flips[{2 * p.engines + 3, 2}] = 1u << 13;
  int exact = 0;
  for (int n = 0; n < 16; n++) {
    const Expected* e = r.crossing_at(first + 10 * n);
    if (!e) continue;
    Walk want = reference_walk(m, std::vector<int16_t>(p.features, 0), flips, static_cast<int>(e->step));
    int expected_perr = (e->step & 1) ? 2 : 0;
    if (e->scrub && perr_of(*e) == want.perr && want.perr == expected_perr &&
        e->step == static_cast<uint32_t>(n % 16))
      exact++;
  }
  check_eq(exact, 16, "scrub crossings fail exactly at the steps that read the injected row");
  check_eq((r.model.parity().perr_info >> 17) & 1, 1, "capture of a scrub crossing has SCRUB set");
  check_eq(r.model.parity().perr_info >> 24, 1, "and its step");

  // a WORD that is no node row injects nothing, PARAM loads take it, ABORT
  // with LOAD and a refused LOAD do not
  ParityRig q(p);
  make_ready(q);
  q.base.parity_inject = etn::kInjectArm | 1u | (0xFFu << etn::kInjectLanes);
  q.base.run = false;
  q.load(0);
  check(q.model.inject_taken(), "LOAD with a WORD outside the node rows takes it");
  q.finish(0);
  bool clean = true;
  int target = q.model.load_target();
  for (int e = 0; e < p.engines; e++)
    for (int l = 0; l < p.depth; l++)
      for (int row = 0; row < (10 << l); row++)
        if (parity_of(q.model.read_node(target, e, l, row))) clean = false;
  check(clean, "WORD 1 injects nothing");
  q.tick(kLoad | kAbort);
  check(!q.model.inject_taken(), "LOAD with ABORT does not take it");
  q.idle(20);
  etn::LoadRegs good = q.base.load_regs;
  q.base.load_regs.length = 8;
  q.tick(kLoad);
  check(q.model.inject_taken() && q.model.load_cause() == etn::kCauseParam, "PARAM load takes it");
  q.base.load_regs = good;
  q.idle(5);
}

// Refused LOAD leaves ARM with the testbench
void test_parity_inject_refused() {
  Params p;
  ParityRig r(p);
  make_ready(r);
  swap_next(r);
  check(r.model.swap_pending(), "swap pending");
  r.base.parity_inject = etn::kInjectArm | 300u | (1u << etn::kInjectLanes);
  r.model.load_image(r.images[0], r.base.load_regs);
  r.tick(kLoad);
  check(r.model.load_taken() && !r.model.inject_taken(), "LOAD refused by a pending swap does not take it");

  // BUSY of a refused LOAD, written in the cycle before a crossing that
  // would take S, keeps that crossing on A with the bit unchanged
  r.base.parity_inject = 0;
  r.base.scrub = etn::kScrubEnable | (4095u << etn::kScrubLast);
  r.idle(10);
  uint64_t c = r.phase0_from(r.now());
  if (!r.model.parity().alternation) c += 10;
  r.run_to(c);
  r.tick();
  check(r.model.scrub_bank() == 0 && !r.model.parity().alternation, "scrub crossing takes S when the bit is 1");
  r.run_to(c + 10);
  r.tick();
  check_eq(r.model.scrub_bank(), 1, "and A when it is 0");
  r.run_to(c + 19);
  r.tick(kLoad);
  check(r.bit(etn::kStatBusy) && r.model.bank_valid(0), "refused LOAD: BUSY with S still valid");
  r.tick();
  check(r.model.scrub_bank() == 1 && r.model.parity().alternation, "BUSY at the start of cycle 0: A, bit unchanged");
  r.idle(9);
  r.tick();
  check(r.model.scrub_bank() == 0 && !r.model.parity().alternation, "BUSY clear again: S, bit toggles");
}

}  // namespace

int main() {
  test_crc();
  test_sizes();
  test_load_causes();
  test_random_builds();
  test_tree_rules();
  test_saturation();
  test_lock_and_release();
  test_framing();
  test_markers();
  test_run_and_status_mask();
  test_bank_first_load();
  test_bank_activation();
  test_bank_refusals();
  test_bank_serial();
  test_bank_marker_boundary();
  test_bank_drain_wait();
  test_bank_meeting_points();
  test_bank_load_ends();
  test_bank_load_in_run();
  test_prescale();
  test_play_crossings();
  test_play_lock_crossing();
  test_play_switch_and_take();
  test_play_read_rules();
  test_play_enable_and_drain();
  test_play_skip();
  test_play_park();
  test_throughput();
  test_register_strobes();
  test_parity_words();
  test_parity_flips();
  test_parity_unreported();
  test_scrub_scores();
  test_scrub_window();
  test_scrub_alternation();
  test_scrub_swap();
  test_scrub_pass();
  test_parity_capture();
  test_parity_sticky();
  test_parity_unsure();
  test_parity_inject();
  test_parity_inject_refused();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
