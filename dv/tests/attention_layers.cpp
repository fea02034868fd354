#include "attention_layers.h"

#include <cstdio>
#include <vector>

#include "npy.h"
#include "session.h"

namespace kb {

namespace {

uint64_t ceil_div(uint64_t value, uint64_t divisor) { return (value + divisor - 1) / divisor; }

int reference_position(unsigned reference, unsigned size) {
  return attention_base(static_cast<uint16_t>(reference), size);
}

}  // namespace

LevelTable level_table(const Memory& memory, const Descriptor& d) {
  return decode_levels(read_level_table(memory, d.level_table_base()));
}

AttentionPoint read_point(const Memory& memory, const Descriptor& d, unsigned query, unsigned head, unsigned point) {
  const uint64_t address = d.record_address(query, head, point);
  AttentionPoint value;
  value.dy = static_cast<int16_t>(memory.read16(address));
  value.dx = static_cast<int16_t>(memory.read16(address + 2));
  value.weight = memory.read8(address + 4);
  return value;
}

void read_reference(const Memory& memory, const Descriptor& d, unsigned query, unsigned* rx, unsigned* ry) {
  *rx = memory.read16(d.reference_address(query));
  *ry = memory.read16(d.reference_address(query) + 2);
}

unsigned tile_record_words(unsigned tile_w, unsigned level_points) {
  return static_cast<unsigned>(ceil_div(uint64_t{tile_w} * level_points, 2) + ceil_div(tile_w, 4));
}

unsigned largest_tile(unsigned level_points) {
  unsigned tile = 128;
  while (tile > 1 && tile_record_words(tile, level_points) > 256) --tile;
  return tile;
}

PointPlace place_point(const LevelEntry& level, unsigned rx, unsigned ry, int dy, int dx) {
  PointPlace place;
  place.px = reference_position(rx, level.width) + dx;
  place.py = reference_position(ry, level.height) + dy;
  const int x0 = place.px >> 6;
  const int y0 = place.py >> 6;
  const int fx = place.px & 63;
  const int fy = place.py & 63;
  place.integer = fx == 0 && fy == 0;
  place.outside = true;
  for (unsigned corner = 0; corner < 4; ++corner) {
    const int x = x0 + static_cast<int>(corner % 2);
    const int y = y0 + static_cast<int>(corner / 2);
    const int weight = (corner % 2 ? fx : 64 - fx) * (corner / 2 ? fy : 64 - fy);
    if (weight == 0 || x < 0 || y < 0 || x >= static_cast<int>(level.width) || y >= static_cast<int>(level.height))
      continue;
    place.outside = false;
    place.miss = place.miss || level.window_empty() || !level.in_window(x, y);
  }
  return place;
}

AttentionPoint aim_point(const Memory& memory, const Descriptor& d, const LevelTable& table, unsigned query,
                         unsigned level, unsigned x, unsigned y, unsigned fraction, uint8_t weight) {
  unsigned rx = 0;
  unsigned ry = 0;
  read_reference(memory, d, query, &rx, &ry);
  AttentionPoint point;
  point.dx = static_cast<int16_t>(64 * static_cast<int>(x) + static_cast<int>(fraction) -
                                  reference_position(rx, table[level].width));
  point.dy = static_cast<int16_t>(64 * static_cast<int>(y) + static_cast<int>(fraction) -
                                  reference_position(ry, table[level].height));
  point.weight = weight;
  return point;
}

PointCensus census(const Memory& memory, const Descriptor& d) {
  PointCensus count;
  const LevelTable table = level_table(memory, d);
  for (unsigned level = 0; level < d.levels; ++level) count.empty_window = count.empty_window || table[level].window_empty();
  for (unsigned query = 0; query < d.queries(); ++query) {
    unsigned rx = 0;
    unsigned ry = 0;
    read_reference(memory, d, query, &rx, &ry);
    for (unsigned head = 0; head < d.heads; ++head)
      for (unsigned point = 0; point < d.level_points(); ++point) {
        const AttentionPoint value = read_point(memory, d, query, head, point);
        const PointPlace place = place_point(table[point / d.points], rx, ry, value.dy, value.dx);
        ++count.points;
        count.integer += place.integer;
        count.outside += place.outside;
        count.misses += place.miss;
        count.hits += !place.outside && !place.miss;
      }
  }
  return count;
}

std::string describe_attention(const Memory& memory, const Descriptor& d) {
  const LevelTable table = level_table(memory, d);
  char text[400];
  int used = std::snprintf(text, sizeof text, "attention L %u P %u D %u H %u, %u x %u queries, tile %u, levels",
                           d.levels, d.points, d.head_size, d.heads, d.out_w, d.out_h, d.tile_w);
  for (unsigned level = 0; level < d.levels && used > 0 && used < static_cast<int>(sizeof text); ++level)
    used += std::snprintf(text + used, sizeof text - used, " %ux%u window %ux%u at (%u, %u)", table[level].width,
                          table[level].height, table[level].window_w, table[level].window_h, table[level].window_x,
                          table[level].window_y);
  std::string result = text;
  if (d.relu) result += " relu";
  if (d.fence) result += " fence";
  if (d.irq_en) result += " irq";
  return result;
}

bool dump_block_attention(const std::string& prefix, Session& session, const Descriptor& d) {
  Memory scratch = session.expected;
  Layer layer(d, scratch);
  layer.execute(scratch);
  bool good = layer.dump(prefix);
  std::vector<int8_t> reduced(size_t{d.queries()} * d.out_c);
  for (unsigned query = 0; query < d.queries(); ++query)
    for (unsigned channel = 0; channel < d.out_c; ++channel) {
      const uint64_t address = d.out_base + uint64_t{query % d.out_w} * d.out_pixel_stride +
                               uint64_t{query / d.out_w} * d.out_row_stride +
                               uint64_t{channel / 16} * d.out_group_stride + channel % 16;
      reduced[size_t{query} * d.out_c + channel] = static_cast<int8_t>(session.tb.memory.read8(address));
    }
  good &= write_npy(prefix + "reduced.npy", reduced, {d.queries(), d.out_c});
  return good;
}

}  // namespace kb
