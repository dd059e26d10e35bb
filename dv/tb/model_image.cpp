// =============================================================================
// model_image.cpp : model image generation and corruption
// =============================================================================

#include "model_image.h"

#include <algorithm>
#include <set>
#include <stdexcept>

namespace {

constexpr int      kSlots    = 10;
constexpr int      kCuts     = 127;
constexpr int      kSteps    = 7;
constexpr int      kWord     = 16;
constexpr int16_t  kCutPad   = 32767;
constexpr uint16_t kNodePad  = 127;
constexpr uint32_t kMagic    = 0x414E5445u;
constexpr int      kScoreMin = -131072;
constexpr int      kScoreMax = 131071;

int uniform(std::mt19937_64& rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

}  // namespace

int BuildShape::words() const {
  return 3 + beats() * kCuts + groups() * kSlots * ((1 << depth) - 1) + groups() * kSlots * (1 << depth) + 1;
}

int cut_row_word(const BuildShape&) { return 3; }

int leaf_row_word(const BuildShape& shape) {
  return 3 + shape.beats() * kCuts + shape.groups() * kSlots * ((1 << shape.depth) - 1);
}

size_t ModelTables::node_at(int slot, int engine, int level, int index) const {
  size_t tree = static_cast<size_t>(slot * shape.engines + engine);
  return tree * ((1u << shape.depth) - 1) + (1u << level) - 1 + static_cast<size_t>(index);
}

size_t ModelTables::leaf_at(int slot, int engine, int index) const {
  size_t tree = static_cast<size_t>(slot * shape.engines + engine);
  return tree * (1u << shape.depth) + static_cast<size_t>(index);
}

// ---------------------------------------------------------------------------
// Bit fields
// ---------------------------------------------------------------------------
void set_bits(uint8_t* word, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint8_t mask = static_cast<uint8_t>(1u << (bit % 8));
    if ((value >> i) & 1u)
      word[bit / 8] |= mask;
    else
      word[bit / 8] &= static_cast<uint8_t>(~mask);
  }
}

uint64_t get_bits(const uint8_t* word, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((word[bit / 8] >> (bit % 8)) & 1u) value |= uint64_t{1} << i;
  }
  return value;
}

uint32_t crc32_bytes(const uint8_t* data, size_t size) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < size; ++i) {
    crc ^= data[i];
    for (int k = 0; k < 8; ++k) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return crc ^ 0xFFFFFFFFu;
}

void refresh_crc(std::vector<uint8_t>& image) {
  if (image.size() < kWord) return;
  size_t trailer = image.size() - kWord;
  uint32_t crc = crc32_bytes(image.data(), trailer);
  std::fill(image.begin() + static_cast<long>(trailer), image.end(), 0);
  set_bits(&image[trailer], 0, 32, crc);
}

// ---------------------------------------------------------------------------
// Tables
// ---------------------------------------------------------------------------
ModelTables make_tables(const BuildShape& shape, const std::string& kind, std::mt19937_64& rng) {
  if (kind != "random" && kind != "maxleaf" && kind != "minleaf")
    throw std::invalid_argument("unknown model kind '" + kind + "'");

  ModelTables tables;
  tables.shape = shape;
  int nodes_per_tree = (1 << shape.depth) - 1;
  int leaves_per_tree = 1 << shape.depth;
  int trees_max = kSlots * shape.engines;
  tables.nodes.assign(static_cast<size_t>(trees_max) * nodes_per_tree, kNodePad);
  tables.leaves.assign(static_cast<size_t>(trees_max) * leaves_per_tree, 0);
  tables.trees = trees_max - uniform(rng, 0, shape.engines / 2);

  // cuts, some features narrow so events land in many bins
  std::vector<int> cut_count(shape.features);
  tables.cuts.resize(shape.features);
  for (int f = 0; f < shape.features; ++f) {
    int count = uniform(rng, 0, 3) == 0 ? kCuts : uniform(rng, 1, kCuts);
    int span = uniform(rng, 0, 1) ? 32767 : 3000;
    std::set<int> values;
    while (static_cast<int>(values.size()) < count) values.insert(uniform(rng, -span - 1, span - 1));
    int k = 0;
    for (int value : values) tables.cuts[f][k++] = static_cast<int16_t>(value);
    for (; k < kCuts; ++k) tables.cuts[f][k] = kCutPad;
    cut_count[f] = count;
  }

  // class map and scores
  for (int s = 0; s < kSlots; ++s) tables.slot_class[s] = uniform(rng, 0, shape.classes - 1);
  for (int c = 0; c < shape.classes; ++c) {
    tables.base[c] = uniform(rng, -30000, 30000);
    tables.threshold[c] = uniform(rng, -20000, 20000);
  }
  if (kind == "maxleaf")
    for (int c = 0; c < shape.classes; ++c) tables.base[c] = uniform(rng, 100000, kScoreMax);
  if (kind == "minleaf")
    for (int c = 0; c < shape.classes; ++c) tables.base[c] = uniform(rng, kScoreMin, -100000);

  // trees, with padded subtrees and out-of-range feature indices mixed in
  for (int t = 0; t < tables.trees; ++t) {
    int slot = t / shape.engines;
    int engine = t % shape.engines;
    for (int level = 0; level < shape.depth; ++level) {
      for (int j = 0; j < (1 << level); ++j) {
        uint16_t field = kNodePad;
        int pick = uniform(rng, 0, 19);
        if (pick == 0) {
          field = kNodePad;
        } else {
          bool outside = pick == 1 && shape.features < 64;
          int feature = outside ? uniform(rng, shape.features, 63) : uniform(rng, 0, shape.features - 1);
          int cut = feature < shape.features ? uniform(rng, 0, std::min(cut_count[feature], kCuts) - 1) : 0;
          if (pick == 2) cut = uniform(rng, 0, kCuts);
          field = static_cast<uint16_t>((feature << 7) | (cut & 0x7F));
        }
        tables.nodes[tables.node_at(slot, engine, level, j)] = field;
      }
    }
    for (int j = 0; j < leaves_per_tree; ++j) {
      int16_t value = static_cast<int16_t>(uniform(rng, -3000, 3000));
      if (kind == "maxleaf") value = 32767;
      if (kind == "minleaf") value = -32768;
      tables.leaves[tables.leaf_at(slot, engine, j)] = value;
    }
  }
  return tables;
}

// ---------------------------------------------------------------------------
// Packing
// ---------------------------------------------------------------------------
std::vector<uint8_t> pack_image(const ModelTables& tables) {
  const BuildShape& shape = tables.shape;
  int words = shape.words();
  std::vector<uint8_t> image(static_cast<size_t>(words) * kWord, 0);
  auto word = [&](int index) { return &image[static_cast<size_t>(index) * kWord]; };

  // header and constants
  uint8_t* header = word(0);
  set_bits(header, 0, 32, kMagic);
  set_bits(header, 32, 8, 1);
  set_bits(header, 40, 8, static_cast<uint64_t>(shape.features));
  set_bits(header, 48, 8, static_cast<uint64_t>(shape.engines));
  set_bits(header, 56, 4, static_cast<uint64_t>(shape.depth));
  set_bits(header, 60, 4, static_cast<uint64_t>(shape.classes));
  set_bits(header, 64, 16, static_cast<uint64_t>(tables.trees));
  set_bits(header, 80, 32, static_cast<uint64_t>(words) * kWord);
  for (int c = 0; c < shape.classes; ++c) {
    set_bits(word(1), 18 * c, 18, static_cast<uint32_t>(tables.base[c]) & 0x3FFFFu);
    set_bits(word(2), 18 * c, 18, static_cast<uint32_t>(tables.threshold[c]) & 0x3FFFFu);
  }
  for (int s = 0; s < kSlots; ++s) set_bits(word(2), 72 + 2 * s, 2, static_cast<uint64_t>(tables.slot_class[s]));

  // cut rows, one binary search step at a time
  int row = cut_row_word(shape);
  for (int step = 0; step < kSteps; ++step) {
    for (int r = 0; r < shape.beats() << step; ++r) {
      int beat = r >> step;
      int prefix = r & ((1 << step) - 1);
      int index = prefix * (1 << (kSteps - step)) + (1 << (kSteps - 1 - step)) - 1;
      for (int lane = 0; lane < 8; ++lane)
        set_bits(word(row), 16 * lane, 16, static_cast<uint16_t>(tables.cuts[8 * beat + lane][index]));
      ++row;
    }
  }

  // node rows
  for (int level = 0; level < shape.depth; ++level)
    for (int group = 0; group < shape.groups(); ++group)
      for (int r = 0; r < kSlots << level; ++r) {
        int slot = r >> level;
        int index = r & ((1 << level) - 1);
        for (int lane = 0; lane < 8; ++lane) {
          int engine = 8 * group + lane;
          if (engine < shape.engines) set_bits(word(row), 16 * lane, 13, tables.nodes[tables.node_at(slot, engine, level, index)]);
        }
        ++row;
      }

  // leaf rows
  for (int group = 0; group < shape.groups(); ++group)
    for (int r = 0; r < kSlots << shape.depth; ++r) {
      int slot = r >> shape.depth;
      int index = r & ((1 << shape.depth) - 1);
      for (int lane = 0; lane < 8; ++lane) {
        int engine = 8 * group + lane;
        if (engine < shape.engines)
          set_bits(word(row), 16 * lane, 16, static_cast<uint16_t>(tables.leaves[tables.leaf_at(slot, engine, index)]));
      }
      ++row;
    }

  refresh_crc(image);
  return image;
}

std::vector<std::array<int16_t, 127>> image_cuts(const std::vector<uint8_t>& image, const BuildShape& shape) {
  std::vector<std::array<int16_t, 127>> cuts(shape.features);
  if (image.size() < static_cast<size_t>(shape.words()) * kWord)
    throw std::invalid_argument("image shorter than the build needs");
  int row = cut_row_word(shape);
  for (int step = 0; step < kSteps; ++step)
    for (int r = 0; r < shape.beats() << step; ++r) {
      int beat = r >> step;
      int prefix = r & ((1 << step) - 1);
      int index = prefix * (1 << (kSteps - step)) + (1 << (kSteps - 1 - step)) - 1;
      for (int lane = 0; lane < 8; ++lane)
        cuts[8 * beat + lane][index] =
            static_cast<int16_t>(get_bits(&image[static_cast<size_t>(row) * kWord], 16 * lane, 16));
      ++row;
    }
  return cuts;
}

// ---------------------------------------------------------------------------
// Unpacking and the partner model
// ---------------------------------------------------------------------------
ModelTables unpack_image(const std::vector<uint8_t>& image, const BuildShape& shape) {
  if (image.size() < static_cast<size_t>(shape.words()) * kWord)
    throw std::invalid_argument("image shorter than the build needs");
  auto word = [&](int index) { return &image[static_cast<size_t>(index) * kWord]; };
  ModelTables tables;
  tables.shape = shape;
  tables.trees = static_cast<int>(get_bits(word(0), 64, 16));
  for (int c = 0; c < 4; ++c) {
    int32_t base = static_cast<int32_t>(get_bits(word(1), 18 * c, 18));
    int32_t threshold = static_cast<int32_t>(get_bits(word(2), 18 * c, 18));
    tables.base[c] = base >= 0x20000 ? base - 0x40000 : base;
    tables.threshold[c] = threshold >= 0x20000 ? threshold - 0x40000 : threshold;
  }
  for (int s = 0; s < kSlots; ++s) tables.slot_class[s] = static_cast<int>(get_bits(word(2), 72 + 2 * s, 2));
  tables.cuts = image_cuts(image, shape);

  int trees = kSlots * shape.engines;
  tables.nodes.assign(static_cast<size_t>(trees) * ((1u << shape.depth) - 1), kNodePad);
  tables.leaves.assign(static_cast<size_t>(trees) * (1u << shape.depth), 0);
  int row = cut_row_word(shape) + shape.beats() * kCuts;
  for (int level = 0; level < shape.depth; ++level)
    for (int group = 0; group < shape.groups(); ++group)
      for (int r = 0; r < kSlots << level; ++r, ++row)
        for (int lane = 0; lane < 8 && 8 * group + lane < shape.engines; ++lane)
          tables.nodes[tables.node_at(r >> level, 8 * group + lane, level, r & ((1 << level) - 1))] =
              static_cast<uint16_t>(get_bits(word(row), 16 * lane, 13));
  for (int group = 0; group < shape.groups(); ++group)
    for (int r = 0; r < kSlots << shape.depth; ++r, ++row)
      for (int lane = 0; lane < 8 && 8 * group + lane < shape.engines; ++lane)
        tables.leaves[tables.leaf_at(r >> shape.depth, 8 * group + lane, r & ((1 << shape.depth) - 1))] =
            static_cast<int16_t>(get_bits(word(row), 16 * lane, 16));
  return tables;
}

ModelTables make_partner(const ModelTables& tables, std::mt19937_64& rng) {
  ModelTables partner = tables;
  for (int c = 0; c < partner.shape.classes; ++c) {
    partner.base[c] = uniform(rng, -30000, 30000);
    partner.threshold[c] = uniform(rng, -20000, 20000);
  }
  int leaves_per_tree = 1 << partner.shape.depth;
  for (int t = 0; t < partner.trees; ++t)
    for (int j = 0; j < leaves_per_tree; ++j) {
      size_t index = static_cast<size_t>(t * leaves_per_tree + j);
      int value = -partner.leaves[index] + uniform(rng, -500, 500);
      partner.leaves[index] = static_cast<int16_t>(std::max(-32768, std::min(32767, value)));
    }
  return partner;
}
