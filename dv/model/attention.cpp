#include <algorithm>

#include "layer.h"
#include "npy.h"

namespace kb {

namespace {

bool overlaps(uint64_t low, uint64_t high, uint64_t start, uint64_t length) {
  return low < start + length && start < high;
}

}  // namespace

LevelTableWords read_level_table(const Memory& memory, uint64_t base) {
  LevelTableWords table{};
  for (unsigned word = 0; word < kLevelTableWords; ++word)
    table[word] = memory.read32((base + 4 * word) & Memory::kAddressMask);
  return table;
}

ErrorCode validate(const DescriptorWords& words, const Memory& memory) {
  return validate(words, read_level_table(memory, decode(words).level_table_base()));
}

void Layer::load_attention(const Memory& memory) {
  AttentionData& attention = data_.attention;
  attention.levels = decode_levels(read_level_table(memory, d_.level_table_base()));

  const unsigned queries = d_.queries();
  attention.references.assign(2 * static_cast<size_t>(queries), 0);
  for (unsigned q = 0; q < queries; ++q) {
    const uint64_t at = d_.reference_address(q);
    attention.references[2 * q] = memory.read16(at & Memory::kAddressMask);
    attention.references[2 * q + 1] = memory.read16((at + 2) & Memory::kAddressMask);
  }

  const unsigned points = d_.level_points();
  attention.points.assign(static_cast<size_t>(d_.heads) * queries * points, AttentionPoint{});
  for (unsigned h = 0; h < d_.heads; ++h)
    for (unsigned q = 0; q < queries; ++q)
      for (unsigned k = 0; k < points; ++k) {
        const uint64_t at = d_.record_address(q, h, k);
        AttentionPoint& point = attention.points[(static_cast<size_t>(h) * queries + q) * points + k];
        point.dy = static_cast<int16_t>(memory.read16(at & Memory::kAddressMask));
        point.dx = static_cast<int16_t>(memory.read16((at + 2) & Memory::kAddressMask));
        point.weight = memory.read8((at + 4) & Memory::kAddressMask);
      }

  data_.parameters = load_parameters(memory, d_.par_base, d_.out_c);
}

BilinearCorners Layer::attention_corners(unsigned query, unsigned head, unsigned level, unsigned point) const {
  const AttentionData& attention = data_.attention;
  const LevelEntry& entry = attention.levels[level];
  const unsigned k = level * d_.points + point;
  const AttentionPoint& record =
      attention.points[(static_cast<size_t>(head) * d_.queries() + query) * d_.level_points() + k];
  BilinearInput position;
  position.px_fixed = attention_base(attention.references[2 * query], entry.width) + record.dx;
  position.py_fixed = attention_base(attention.references[2 * query + 1], entry.height) + record.dy;
  position.scale = record.weight;
  return bilinear_corners(position, entry.width, entry.height);
}

std::vector<int32_t> Layer::sample_attention(const Memory& memory) {
  AttentionData& attention = data_.attention;
  const unsigned channels = d_.out_c;
  const unsigned groups = d_.channel_groups();

  // value maps of the used levels, in the order of their channels
  attention.values.assign(d_.levels, {});
  for (unsigned l = 0; l < d_.levels; ++l) {
    const LevelEntry& level = attention.levels[l];
    std::vector<int8_t>& values = attention.values[l];
    values.assign(static_cast<size_t>(level.width) * level.height * channels, 0);
    uint8_t element[16];
    for (unsigned y = 0; y < level.height; ++y)
      for (unsigned x = 0; x < level.width; ++x)
        for (unsigned g = 0; g < groups; ++g) {
          memory.read(level.pixel_address(x, y, g) & Memory::kAddressMask, element, 16);
          for (unsigned lane = 0; lane < 16; ++lane)
            values[(static_cast<size_t>(y) * level.width + x) * channels + 16 * g + lane] =
                static_cast<int8_t>(element[lane]);
        }
  }

  const unsigned queries = d_.queries();
  attention.reduced.assign(static_cast<size_t>(queries) * channels, 0);
  std::vector<int32_t> accumulators(attention.reduced.size(), 0);
  std::vector<int64_t> sums(channels);
  for (unsigned q = 0; q < queries; ++q) {
    std::fill(sums.begin(), sums.end(), 0);
    for (unsigned h = 0; h < d_.heads; ++h)
      for (unsigned l = 0; l < d_.levels; ++l)
        for (unsigned p = 0; p < d_.points; ++p) {
          const LevelEntry& level = attention.levels[l];
          const BilinearCorners corners = attention_corners(q, h, l, p);
          for (unsigned corner = 0; corner < 4; ++corner) {
            if (corners.weight[corner] == 0) continue;
            const unsigned x = static_cast<unsigned>(corners.x0 + static_cast<int>(corner & 1));
            const unsigned y = static_cast<unsigned>(corners.y0 + static_cast<int>(corner >> 1));
            const int8_t* pixel =
                &attention.values[l][(static_cast<size_t>(y) * level.width + x) * channels + h * d_.head_size];
            for (unsigned c = 0; c < d_.head_size; ++c)
              sums[h * d_.head_size + c] += int64_t{pixel[c]} * corners.weight[corner];
          }
        }

    // one rounding per query and channel, and the array's unit weights pass it on exactly
    for (unsigned c = 0; c < channels; ++c) {
      const int8_t value = static_cast<int8_t>(clamp((sums[c] + 2048) >> 12, -128, 127));
      attention.reduced[static_cast<size_t>(q) * channels + c] = value;
      accumulators[static_cast<size_t>(q) * channels + c] = value;
    }
  }
  return accumulators;
}

bool Layer::attention_reads(uint64_t low, uint64_t high) const {
  const AttentionData& attention = data_.attention;
  if (overlaps(low, high, d_.level_table_base(), kLevelTableBytes)) return true;
  if (overlaps(low, high, d_.par_base, uint64_t{kParameterBytes} * 32 * d_.output_groups())) return true;
  const unsigned queries = d_.queries();
  if (overlaps(low, high, d_.reference_base(), uint64_t{kReferenceBytes} * queries)) return true;
  for (unsigned h = 0; h < d_.heads; ++h)
    if (overlaps(low, high, d_.record_address(0, h, 0), uint64_t{kAttentionPointBytes} * queries * d_.level_points()))
      return true;

  // every window is loaded for every channel group
  const unsigned groups = d_.channel_groups();
  for (unsigned l = 0; l < d_.levels; ++l) {
    const LevelEntry& level = attention.levels[l];
    if (level.window_empty()) continue;
    for (unsigned g = 0; g < groups; ++g)
      for (unsigned y = level.window_y; y < level.window_y + level.window_h; ++y) {
        const uint64_t first = level.pixel_address(level.window_x, y, g);
        if (overlaps(low, high, first, 16ull * level.window_w)) return true;
      }
  }

  // a corner of nonzero weight outside its window is fetched as part of a line
  const unsigned head_groups = d_.head_size / 16;
  for (unsigned q = 0; q < queries; ++q)
    for (unsigned h = 0; h < d_.heads; ++h)
      for (unsigned l = 0; l < d_.levels; ++l)
        for (unsigned p = 0; p < d_.points; ++p) {
          const LevelEntry& level = attention.levels[l];
          const BilinearCorners corners = attention_corners(q, h, l, p);
          for (unsigned corner = 0; corner < 4; ++corner) {
            if (corners.weight[corner] == 0) continue;
            const int x = corners.x0 + static_cast<int>(corner & 1);
            const int y = corners.y0 + static_cast<int>(corner >> 1);
            for (unsigned g = h * head_groups; g < (h + 1) * head_groups; ++g)
              if (overlaps(low, high, level.pixel_address(x, y, g), 16)) return true;
          }
        }
  return false;
}

bool Layer::dump_attention(const std::string& prefix) const {
  const AttentionData& attention = data_.attention;
  const unsigned queries = d_.queries();
  bool good = true;
  std::vector<int32_t> shape = {static_cast<int32_t>(d_.levels), static_cast<int32_t>(d_.points),
                                static_cast<int32_t>(d_.head_size), static_cast<int32_t>(d_.heads),
                                static_cast<int32_t>(d_.out_w), static_cast<int32_t>(d_.out_h)};
  for (unsigned l = 0; l < d_.levels; ++l) {
    shape.push_back(static_cast<int32_t>(attention.levels[l].width));
    shape.push_back(static_cast<int32_t>(attention.levels[l].height));
  }
  good &= write_npy(prefix + "shape.npy", shape, {static_cast<unsigned>(shape.size())});
  for (unsigned l = 0; l < d_.levels && l < attention.values.size(); ++l)
    good &= write_npy(prefix + "level" + std::to_string(l) + ".npy", attention.values[l],
                      {attention.levels[l].height, attention.levels[l].width, d_.out_c});
  std::vector<int32_t> references(attention.references.begin(), attention.references.end());
  good &= write_npy(prefix + "references.npy", references, {queries, 2});
  std::vector<int32_t> points;
  for (const AttentionPoint& point : attention.points) {
    points.push_back(point.dy);
    points.push_back(point.dx);
    points.push_back(point.weight);
  }
  good &= write_npy(prefix + "points.npy", points, {d_.heads, queries, d_.level_points(), 3});
  good &= write_npy(prefix + "reduced.npy", attention.reduced, {queries, d_.out_c});
  good &= write_npy(prefix + "output.npy", data_.output, {queries, d_.out_c});
  return good;
}

}  // namespace kb
