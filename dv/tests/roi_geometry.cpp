#include "roi_geometry.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "session.h"

namespace kb {

namespace {

void put32(uint8_t* bytes, uint32_t value) {
  for (unsigned byte = 0; byte < 4; ++byte) bytes[byte] = static_cast<uint8_t>(value >> (8 * byte));
}

uint32_t get32(const uint8_t* bytes) {
  return uint32_t{bytes[0]} | (uint32_t{bytes[1]} << 8) | (uint32_t{bytes[2]} << 16) | (uint32_t{bytes[3]} << 24);
}

int32_t fixed(double pixels) { return static_cast<int32_t>(std::lround(pixels * 65536.0)); }

double uniform(Random& random, double low, double high) {
  const double unit = static_cast<double>(random.next() >> 11) * 0x1.0p-53;
  return low + (high - low) * unit;
}

// one axis of a position in 1/64 pixel after the border rule
int64_t border_rule(int64_t position, unsigned size, uint64_t* low_border, uint64_t* high_border) {
  const int64_t last = 64 * (int64_t{size} - 1);
  if (position >= -64 && position < 0) {
    ++*low_border;
    return 0;
  }
  if (position > last && position <= 64 * int64_t{size}) {
    ++*high_border;
    return last;
  }
  return position;
}

}  // namespace

std::array<uint8_t, kRoiRecordBytes> pack_roi_record(const RoiRecordFields& record) {
  std::array<uint8_t, kRoiRecordBytes> bytes{};
  const int32_t words[6] = {record.p0_x, record.p0_y, record.u_x, record.u_y, record.v_x, record.v_y};
  for (unsigned word = 0; word < 6; ++word) put32(&bytes[4 * word], static_cast<uint32_t>(words[word]));
  put32(&bytes[24], (record.window_x & 0xfff) | ((record.window_y & 0xfff) << 12) | ((record.width_bins & 0xff) << 24));
  put32(&bytes[28], (record.window_w & 0xfff) | ((record.window_h & 0xfff) << 12) | ((record.reserved & 0xff) << 24));
  return bytes;
}

RoiRecordFields unpack_roi_record(const uint8_t* bytes) {
  RoiRecordFields record;
  int32_t* words[6] = {&record.p0_x, &record.p0_y, &record.u_x, &record.u_y, &record.v_x, &record.v_y};
  for (unsigned word = 0; word < 6; ++word) *words[word] = static_cast<int32_t>(get32(bytes + 4 * word));
  const uint32_t origin = get32(bytes + 24);
  const uint32_t size = get32(bytes + 28);
  record.window_x = origin & 0xfff;
  record.window_y = origin >> 12 & 0xfff;
  record.width_bins = origin >> 24;
  record.window_w = size & 0xfff;
  record.window_h = size >> 12 & 0xfff;
  record.reserved = size >> 24;
  return record;
}

RoiRecordFields read_roi_record(const Memory& memory, uint64_t address) {
  uint8_t bytes[kRoiRecordBytes];
  memory.read(address, bytes, kRoiRecordBytes);
  return unpack_roi_record(bytes);
}

uint32_t roi_word(unsigned samples_log2, unsigned rois) { return (samples_log2 & 3) | ((rois & 0x7ff) << 16); }

DescriptorWords RoiLayer::words() const {
  DescriptorWords words = encode(d);
  words[7] = roi_word(samples_log2, rois);
  return words;
}

std::vector<std::pair<uint64_t, uint64_t>> RoiLayer::output_ranges(unsigned first, unsigned last) const {
  std::vector<std::pair<uint64_t, uint64_t>> ranges;
  for (unsigned roi = first; roi < last; ++roi)
    for (unsigned group = 0; group < groups(); ++group)
      for (unsigned row = 0; row < d.out_h; ++row)
        for (unsigned column = 0; column < d.out_w; ++column) {
          const uint64_t low = output_address(roi, row, column, group);
          ranges.push_back({low, low + 16});
        }
  return ranges;
}

RoiLayer build_roi_layer(Session& session, const RoiShape& shape) {
  Random& random = session.random;
  RoiLayer layer;
  layer.samples_log2 = shape.samples_log2;
  layer.rois = static_cast<unsigned>(shape.records.size());
  layer.records = shape.records;
  Descriptor& d = layer.d;
  d.opcode = kRoiOpcode;
  d.irq_en = shape.irq_en;
  d.fence = shape.fence;
  d.relu = shape.relu;
  d.kernel_h = d.kernel_w = 0;
  d.stride_h = d.stride_w = 0;
  d.dil_h = d.dil_w = 0;
  d.in_w = shape.map_w;
  d.in_h = shape.map_h;
  d.in_c = d.out_c = shape.channels;
  d.out_w = shape.out_w;
  d.out_h = shape.out_h;
  d.tile_w = 0;
  d.tile_h = shape.tile_h;
  d.out_zero_point = shape.zero_point;
  d.clip_min = shape.clip_min;
  d.clip_max = shape.clip_max;
  const unsigned groups = shape.channels / 16;

  // map, channel-group planar
  d.in_pixel_stride = 16;
  d.in_row_stride = 16 * shape.map_w + (shape.map_gaps ? 16 * (1 + random.below(3)) : 0);
  d.in_group_stride = d.in_row_stride * shape.map_h + (shape.map_gaps ? 16 * (1 + random.below(3)) : 0);
  const uint64_t map_bytes = uint64_t{d.in_group_stride} * (groups - 1) + uint64_t{d.in_row_stride} * (shape.map_h - 1) +
                             16ull * shape.map_w;
  d.in_base = session.allocate(map_bytes, 16, 0, "roi map");
  uint8_t element[16];
  for (unsigned group = 0; group < groups; ++group)
    for (unsigned y = 0; y < shape.map_h; ++y)
      for (unsigned x = 0; x < shape.map_w; ++x) {
        for (uint8_t& byte : element) byte = random.byte();
        session.poke(layer.map_address(x, y, group), element, 16);
      }

  // ROI table
  d.ofs_base = session.allocate(uint64_t{kRoiRecordBytes} * std::max(1u, layer.rois), kRoiRecordBytes, 0, "roi table");
  for (unsigned roi = 0; roi < layer.rois; ++roi) write_roi_record(session, layer, roi, shape.records[roi]);

  // parameters for whole blocks of 32 channels
  const unsigned parameter_channels = (shape.channels + 31) / 32 * 32;
  d.par_base = session.allocate(uint64_t{kParameterBytes} * parameter_channels, 16, 0, "roi parameters");
  if (shape.unit_parameters) {
    session.stimulus.uniform_parameters(d.par_base, shape.channels, 0, 1, 0);
  } else {
    for (unsigned channel = 0; channel < parameter_channels; ++channel) {
      const int32_t bias = static_cast<int32_t>(random.range(-40, 40));
      const uint16_t multiplier = static_cast<uint16_t>(random.range(20000, 40000));
      const uint8_t bytes[kParameterBytes] = {static_cast<uint8_t>(bias),       static_cast<uint8_t>(bias >> 8),
                                              static_cast<uint8_t>(bias >> 16), static_cast<uint8_t>(bias >> 24),
                                              static_cast<uint8_t>(multiplier), static_cast<uint8_t>(multiplier >> 8),
                                              15,                               random.byte()};
      session.poke(d.par_base + uint64_t{kParameterBytes} * channel, bytes, kParameterBytes);
    }
  }

  // outputs, group planar per ROI, with an optional gap between ROIs
  d.out_pixel_stride = 16;
  d.out_row_stride = 16 * shape.out_w;
  d.out_group_stride = d.out_row_stride * shape.out_h;
  d.ofs_pixel_stride = d.out_group_stride * groups + shape.roi_gap;
  const uint64_t output_bytes = uint64_t{d.ofs_pixel_stride} * (std::max(1u, layer.rois) - 1) +
                                uint64_t{d.out_group_stride} * groups;
  d.out_base = session.allocate(output_bytes, 16, 0, "roi output");
  d.ofs_row_stride = 0;
  d.wgt_base = d.ofs_wgt_base = d.ofs_par_base = 0;
  return layer;
}

void write_roi_record(Session& session, const RoiLayer& layer, unsigned roi, const RoiRecordFields& record) {
  const std::array<uint8_t, kRoiRecordBytes> bytes = pack_roi_record(record);
  session.poke(layer.record_address(roi), bytes.data(), kRoiRecordBytes);
}

RoiRecordFields box_record(const RotatedBox& box, unsigned width_bins, unsigned out_h, unsigned samples, unsigned map_w,
                           unsigned map_h) {
  const double along_x = std::cos(box.angle);
  const double along_y = std::sin(box.angle);
  const double across_x = -along_y;
  const double across_y = along_x;
  const double step_u = box.length / std::max(1u, width_bins) / samples;
  const double step_v = box.height / out_h / samples;
  const double start_u = -box.length / 2 + step_u / 2;
  const double start_v = -box.height / 2 + step_v / 2;

  RoiRecordFields record;
  record.p0_x = fixed(box.centre_x + start_u * along_x + start_v * across_x);
  record.p0_y = fixed(box.centre_y + start_u * along_y + start_v * across_y);
  record.u_x = fixed(step_u * along_x);
  record.u_y = fixed(step_u * along_y);
  record.v_x = fixed(step_v * across_x);
  record.v_y = fixed(step_v * across_y);
  record.width_bins = width_bins;

  // bounding rectangle of the corners, widened by one pixel and clipped
  double low_x = 1e9, high_x = -1e9, low_y = 1e9, high_y = -1e9;
  for (int side_u : {-1, 1})
    for (int side_v : {-1, 1}) {
      const double x = box.centre_x + side_u * box.length / 2 * along_x + side_v * box.height / 2 * across_x;
      const double y = box.centre_y + side_u * box.length / 2 * along_y + side_v * box.height / 2 * across_y;
      low_x = std::min(low_x, x);
      high_x = std::max(high_x, x);
      low_y = std::min(low_y, y);
      high_y = std::max(high_y, y);
    }
  const int first_x = std::max(0, static_cast<int>(std::floor(low_x)) - 1);
  const int last_x = std::min(static_cast<int>(map_w) - 1, static_cast<int>(std::ceil(high_x)) + 1);
  const int first_y = std::max(0, static_cast<int>(std::floor(low_y)) - 1);
  const int last_y = std::min(static_cast<int>(map_h) - 1, static_cast<int>(std::ceil(high_y)) + 1);
  if (last_x >= first_x && last_y >= first_y) {
    record.window_x = static_cast<unsigned>(first_x);
    record.window_y = static_cast<unsigned>(first_y);
    record.window_w = static_cast<unsigned>(last_x - first_x + 1);
    record.window_h = static_cast<unsigned>(last_y - first_y + 1);
  }
  return record;
}

RotatedBox random_box(Random& random, double min_length, double max_length, double min_height, double max_height,
                      double max_angle_degrees, double left, double top, double right, double bottom) {
  const double limit = max_angle_degrees * M_PI / 180.0;
  RotatedBox box;
  box.length = uniform(random, min_length, max_length);
  box.height = uniform(random, min_height, max_height);
  box.angle = uniform(random, -limit, limit);
  const double extent_x = box.length / 2 * std::fabs(std::cos(box.angle)) + box.height / 2 * std::fabs(std::sin(box.angle));
  const double extent_y = box.length / 2 * std::fabs(std::sin(box.angle)) + box.height / 2 * std::fabs(std::cos(box.angle));
  box.centre_x = uniform(random, left + extent_x, std::max(left + extent_x, right - extent_x));
  box.centre_y = uniform(random, top + extent_y, std::max(top + extent_y, bottom - extent_y));
  return box;
}

std::vector<RotatedBox> draw_text_lines(Random& random, const TextLineLayer& layer) {
  std::vector<RotatedBox> boxes;
  for (unsigned roi = 0; roi < layer.rois; ++roi)
    boxes.push_back(random_box(random, layer.min_length, layer.max_length, layer.min_height, layer.max_height,
                               layer.max_angle_degrees, 0, 0, layer.map_w - 1, layer.map_h - 1));
  return boxes;
}

RoiShape text_line_shape(Random& random, const TextLineLayer& layer) {
  RoiShape shape;
  shape.map_w = layer.map_w;
  shape.map_h = layer.map_h;
  shape.channels = layer.channels;
  shape.out_w = layer.out_w;
  shape.out_h = layer.out_h;
  shape.samples_log2 = layer.samples_log2;
  shape.tile_h = layer.tile_h;
  shape.unit_parameters = true;
  for (const RotatedBox& box : draw_text_lines(random, layer)) {
    const unsigned width_bins =
        std::clamp(static_cast<unsigned>(std::lround(box.length / 2)), 1u, layer.out_w);
    shape.records.push_back(
        box_record(box, width_bins, layer.out_h, 1u << layer.samples_log2, layer.map_w, layer.map_h));
  }
  return shape;
}

void roi_position(const RoiRecordFields& record, unsigned map_w, unsigned map_h, unsigned samples, unsigned column,
                  unsigned row, unsigned a, unsigned b, int64_t* px, int64_t* py) {
  uint64_t ignored[4] = {};
  const int64_t n = int64_t{column} * samples + b;
  const int64_t m = int64_t{row} * samples + a;
  const int64_t x = int64_t{record.p0_x} + n * record.u_x + m * record.v_x;
  const int64_t y = int64_t{record.p0_y} + n * record.u_y + m * record.v_y;
  *px = border_rule((x + 512) >> 10, map_w, &ignored[0], &ignored[1]);
  *py = border_rule((y + 512) >> 10, map_h, &ignored[2], &ignored[3]);
}

RoiCensus roi_census(const RoiRecordFields& record, unsigned map_w, unsigned map_h, unsigned out_w, unsigned out_h,
                     unsigned samples) {
  RoiCensus census;
  for (unsigned row = 0; row < out_h; ++row)
    for (unsigned column = 0; column < out_w; ++column) {
      if (column >= record.width_bins) {
        ++census.empty_bins;
        continue;
      }
      for (unsigned a = 0; a < samples; ++a)
        for (unsigned b = 0; b < samples; ++b) {
          const int64_t n = int64_t{column} * samples + b;
          const int64_t m = int64_t{row} * samples + a;
          const int64_t x = int64_t{record.p0_x} + n * record.u_x + m * record.v_x;
          const int64_t y = int64_t{record.p0_y} + n * record.u_y + m * record.v_y;
          const int64_t px = border_rule((x + 512) >> 10, map_w, &census.border_left, &census.border_right);
          const int64_t py = border_rule((y + 512) >> 10, map_h, &census.border_top, &census.border_bottom);
          const int64_t x0 = px >> 6;
          const int64_t y0 = py >> 6;
          const int64_t fx = px & 63;
          const int64_t fy = py & 63;
          unsigned inside = 0;
          bool missing = false;
          for (unsigned corner = 0; corner < 4; ++corner) {
            const int64_t cx = x0 + corner % 2;
            const int64_t cy = y0 + corner / 2;
            const int64_t weight = (corner % 2 ? fx : 64 - fx) * (corner / 2 ? fy : 64 - fy);
            if (weight == 0 || cx < 0 || cy < 0 || cx >= map_w || cy >= map_h) continue;
            ++inside;
            const bool in_window = !record.window_empty() && cx >= record.window_x && cy >= record.window_y &&
                                   cx < record.window_x + record.window_w && cy < record.window_y + record.window_h;
            if (!in_window) missing = true;
          }
          ++census.samples;
          if (inside == 0) ++census.outside;
          else if (missing) ++census.misses;
          else ++census.hits;
        }
    }
  return census;
}

RoiCensus roi_census(const RoiLayer& layer) {
  RoiCensus total;
  for (const RoiRecordFields& record : layer.records) {
    const RoiCensus one = roi_census(record, layer.d.in_w, layer.d.in_h, layer.d.out_w, layer.d.out_h, layer.samples());
    total.samples += one.samples;
    total.hits += one.hits;
    total.misses += one.misses;
    total.outside += one.outside;
    total.border_left += one.border_left;
    total.border_right += one.border_right;
    total.border_top += one.border_top;
    total.border_bottom += one.border_bottom;
    total.empty_bins += one.empty_bins;
  }
  return total;
}

bool roi_groups_fit(const RoiLayer& layer, const RoiRecordFields& record) {
  return uint64_t{layer.groups()} * record.window_words() <= 1024;
}

std::vector<RoiPair> roi_pairs(const RoiLayer& layer) {
  std::vector<RoiPair> pairs;
  const uint64_t samples = layer.samples();
  const uint64_t parameter_beats = 16ull * ((layer.d.out_c + 31) / 32);
  for (unsigned roi = 0; roi < layer.rois; ++roi) {
    const RoiRecordFields& record = layer.records[roi];
    const uint64_t width = record.width_bins;
    const uint64_t window = record.window_empty() ? 0 : uint64_t{record.window_w} * record.window_h;
    for (unsigned group = 0; group < layer.groups(); ++group) {
      RoiPair pair;
      pair.roi = roi;
      pair.group = group;
      pair.steps = uint64_t{layer.d.out_h} * (width * samples * samples + layer.d.out_w - width);
      pair.beats = window + (group == 0 ? kRoiRecordBeats : 0) + parameter_beats;
      pairs.push_back(pair);
    }
  }
  return pairs;
}

uint64_t roi_bound(const std::vector<RoiPair>& pairs) {
  uint64_t bound = 0;
  for (const RoiPair& pair : pairs) bound += std::max(pair.steps, pair.beats);
  return bound;
}

std::string describe_roi(const RoiLayer& layer) {
  char text[200];
  std::snprintf(text, sizeof text, "roi map %ux%ux%u, %u rois of %ux%u bins, s %u, tile_h %u, roi stride %u",
                layer.d.in_w, layer.d.in_h, layer.d.in_c, layer.rois, layer.d.out_w, layer.d.out_h, layer.samples(),
                layer.d.tile_h, layer.roi_stride());
  return text;
}

}  // namespace kb
