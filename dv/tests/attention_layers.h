#pragma once

#include <cstdint>
#include <string>

#include "descriptor.h"
#include "layer.h"
#include "memory.h"

namespace kb {

class Session;

// the level table that an attention descriptor names, as it sits in memory
LevelTable level_table(const Memory& memory, const Descriptor& d);

AttentionPoint read_point(const Memory& memory, const Descriptor& d, unsigned query, unsigned head, unsigned point);
void read_reference(const Memory& memory, const Descriptor& d, unsigned query, unsigned* rx, unsigned* ry);

// the offset-buffer words of one tile's records and reference points, and the largest tile
// whose words fit half the buffer
unsigned tile_record_words(unsigned tile_w, unsigned level_points);
unsigned largest_tile(unsigned level_points);

// where a point lands in its level, in 1/64 pixel, and how the block serves it
struct PointPlace {
  int py = 0;
  int px = 0;
  // both fractions zero
  bool integer = false;
  // no corner of nonzero bilinear weight inside the level
  bool outside = false;
  // a corner of nonzero bilinear weight inside the level but outside its window
  bool miss = false;
};

PointPlace place_point(const LevelEntry& level, unsigned rx, unsigned ry, int dy, int dx);

// a point whose position on its level is (x, y) plus the given fraction in 1/64 pixel
AttentionPoint aim_point(const Memory& memory, const Descriptor& d, const LevelTable& table, unsigned query,
                         unsigned level, unsigned x, unsigned y, unsigned fraction, uint8_t weight);

struct PointCensus {
  uint64_t points = 0;
  uint64_t hits = 0;
  uint64_t misses = 0;
  uint64_t integer = 0;
  uint64_t outside = 0;
  bool empty_window = false;
};

PointCensus census(const Memory& memory, const Descriptor& d);

std::string describe_attention(const Memory& memory, const Descriptor& d);

// the model's dump of the layer with the block's output as its reduced values, for the
// double-precision check; the layer must run with unit parameters
bool dump_block_attention(const std::string& prefix, Session& session, const Descriptor& d);

}  // namespace kb
