// =============================================================================
// model_image.h : model image generation and corruption
// =============================================================================

#ifndef MODEL_IMAGE_H
#define MODEL_IMAGE_H

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

struct BuildShape {
  int features = 64;
  int engines = 16;
  int depth = 6;
  int classes = 4;

  int beats() const { return features / 8; }
  int groups() const { return (engines + 7) / 8; }
  int words() const;
};

// ---------------------------------------------------------------------------
// Tables of one model
// ---------------------------------------------------------------------------
struct ModelTables {
  BuildShape shape;
  int trees = 0;
  std::array<int32_t, 4> base{};
  std::array<int32_t, 4> threshold{};
  std::array<int, 10> slot_class{};
  std::vector<std::array<int16_t, 127>> cuts;  // per feature, padded with 32767
  std::vector<uint16_t> nodes;                 // tree t, heap index n at t * (2^D - 1) + n
  std::vector<int16_t> leaves;                 // tree t, leaf j at t * 2^D + j

  size_t node_at(int slot, int engine, int level, int index) const;
  size_t leaf_at(int slot, int engine, int index) const;
};

// Generator kinds: random, maxleaf, minleaf
ModelTables make_tables(const BuildShape& shape, const std::string& kind, std::mt19937_64& rng);
std::vector<uint8_t> pack_image(const ModelTables& tables);
ModelTables unpack_image(const std::vector<uint8_t>& image, const BuildShape& shape);

// A second model for the other bank: the same cuts and tree nodes, leaves of
// the opposite sign with noise, and new base scores and thresholds, so that
// the two disagree on the scores of nearly every event
ModelTables make_partner(const ModelTables& tables, std::mt19937_64& rng);

// ---------------------------------------------------------------------------
// Image words
// ---------------------------------------------------------------------------
uint32_t crc32_bytes(const uint8_t* data, size_t size);
void set_bits(uint8_t* word, int lsb, int width, uint64_t value);
uint64_t get_bits(const uint8_t* word, int lsb, int width);

// Recompute the trailer CRC after an edit
void refresh_crc(std::vector<uint8_t>& image);

// Cut lists recovered from the cut rows of an image
std::vector<std::array<int16_t, 127>> image_cuts(const std::vector<uint8_t>& image, const BuildShape& shape);

// Image word offsets of the sections
int cut_row_word(const BuildShape& shape);
int leaf_row_word(const BuildShape& shape);

#endif  // MODEL_IMAGE_H
