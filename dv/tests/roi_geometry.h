#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "descriptor.h"
#include "memory.h"
#include "random.h"

namespace kb {

class Session;

constexpr unsigned kRoiOpcode = 5;
constexpr unsigned kRoiRecordBytes = 32;
constexpr unsigned kRoiRecordBeats = 2;
constexpr unsigned kRoiMaxRois = 1024;
constexpr unsigned kRoiMaxOutW = 128;
constexpr unsigned kRoiMaxOutH = 32;

// the fields of one 32-byte ROI record, positions and steps in signed Q16.16 pixels
struct RoiRecordFields {
  int32_t p0_x = 0;
  int32_t p0_y = 0;
  int32_t u_x = 0;
  int32_t u_y = 0;
  int32_t v_x = 0;
  int32_t v_y = 0;
  unsigned window_x = 0;
  unsigned window_y = 0;
  unsigned window_w = 0;
  unsigned window_h = 0;
  unsigned width_bins = 0;
  // bits 31:24 of the last word
  unsigned reserved = 0;

  bool window_empty() const { return window_w == 0 || window_h == 0; }
  // scratchpad words of one channel group's window
  unsigned window_words() const { return window_empty() ? 0 : (window_w + 1) / 2 * ((window_h + 1) / 2); }
};

std::array<uint8_t, kRoiRecordBytes> pack_roi_record(const RoiRecordFields& record);
RoiRecordFields unpack_roi_record(const uint8_t* bytes);
RoiRecordFields read_roi_record(const Memory& memory, uint64_t address);

// word 7 of an ROI layer
uint32_t roi_word(unsigned samples_log2, unsigned rois);

// a built ROI layer and where its parts sit
struct RoiLayer {
  Descriptor d;
  unsigned samples_log2 = 1;
  unsigned rois = 1;
  std::vector<RoiRecordFields> records;

  DescriptorWords words() const;
  unsigned samples() const { return 1u << samples_log2; }
  unsigned groups() const { return d.in_c / 16; }
  uint64_t table_base() const { return d.ofs_base; }
  uint32_t roi_stride() const { return d.ofs_pixel_stride; }
  uint64_t record_address(unsigned roi) const { return d.ofs_base + uint64_t{kRoiRecordBytes} * roi; }
  uint64_t map_address(unsigned x, unsigned y, unsigned group) const {
    return d.in_base + 16ull * x + uint64_t{y} * d.in_row_stride + uint64_t{group} * d.in_group_stride;
  }
  uint64_t output_address(unsigned roi, unsigned row, unsigned column, unsigned group) const {
    return d.out_base + uint64_t{roi} * d.ofs_pixel_stride + uint64_t{column} * d.out_pixel_stride +
           uint64_t{row} * d.out_row_stride + uint64_t{group} * d.out_group_stride;
  }
  // bytes of the outputs of ROIs first to last - 1, group element by element
  std::vector<std::pair<uint64_t, uint64_t>> output_ranges(unsigned first, unsigned last) const;
};

// how a test asks for an ROI layer; the records are written as given
struct RoiShape {
  unsigned map_w = 12;
  unsigned map_h = 8;
  unsigned channels = 32;
  unsigned out_w = 6;
  unsigned out_h = 3;
  unsigned samples_log2 = 1;
  unsigned tile_h = 2;
  bool relu = false;
  int zero_point = 0;
  int clip_min = -128;
  int clip_max = 127;
  bool irq_en = true;
  bool fence = false;
  // rows and groups of the map with gaps between them
  bool map_gaps = false;
  // bytes between the outputs of consecutive ROIs beyond the tensor itself
  unsigned roi_gap = 0;
  // unit parameters, so that each stored value is the bin's sampled value
  bool unit_parameters = false;
  std::vector<RoiRecordFields> records;
};

// map, table, parameters and output region in every image of the session
RoiLayer build_roi_layer(Session& session, const RoiShape& shape);
// rewrites one record in memory
void write_roi_record(Session& session, const RoiLayer& layer, unsigned roi, const RoiRecordFields& record);

// a rotated box with pixel centres at integer coordinates, angle in radians
struct RotatedBox {
  double centre_x = 0;
  double centre_y = 0;
  double length = 0;
  double height = 0;
  double angle = 0;
};

// the record that samples a box with w_r bins along its length and out_h bins across it,
// s x s samples a bin at the bins' own centres of mass; the window is the box's bounding
// rectangle widened by one pixel and clipped to the map
RoiRecordFields box_record(const RotatedBox& box, unsigned width_bins, unsigned out_h, unsigned samples, unsigned map_w,
                           unsigned map_h);

// a box of the given length and height ranges at an angle within the limit, wholly inside the
// rectangle [left, right] x [top, bottom] of map coordinates
RotatedBox random_box(Random& random, double min_length, double max_length, double min_height, double max_height,
                      double max_angle_degrees, double left, double top, double right, double bottom);

// the throughput layer of ROI alignment: text lines on a 160 x 96 map of 64 channels
struct TextLineLayer {
  unsigned map_w = 160;
  unsigned map_h = 96;
  unsigned channels = 64;
  unsigned rois = 48;
  unsigned out_w = 32;
  unsigned out_h = 8;
  unsigned samples_log2 = 1;
  unsigned tile_h = 4;
  double min_length = 24;
  double max_length = 64;
  double min_height = 6;
  double max_height = 10;
  double max_angle_degrees = 20;
};

// boxes wholly inside the map, w_r half the length in pixels
std::vector<RotatedBox> draw_text_lines(Random& random, const TextLineLayer& layer);
RoiShape text_line_shape(Random& random, const TextLineLayer& layer);

// how the samples of one ROI land on the map, by the positions the specification rounds
struct RoiCensus {
  uint64_t samples = 0;
  // every corner of nonzero bilinear weight inside the map lies in the window
  uint64_t hits = 0;
  // a corner of nonzero weight inside the map lies outside the window
  uint64_t misses = 0;
  // no corner of nonzero weight inside the map
  uint64_t outside = 0;
  // in the border region before the rule: Px in [-64, 0), (64 (W - 1), 64 W], and likewise for y
  uint64_t border_left = 0;
  uint64_t border_right = 0;
  uint64_t border_top = 0;
  uint64_t border_bottom = 0;
  // bins past w_r, one step each
  uint64_t empty_bins = 0;
};

// the position of sample (a, b) of bin (column, row) in 1/64 pixel, rounded and after the border rule
void roi_position(const RoiRecordFields& record, unsigned map_w, unsigned map_h, unsigned samples, unsigned column,
                  unsigned row, unsigned a, unsigned b, int64_t* px, int64_t* py);

RoiCensus roi_census(const RoiRecordFields& record, unsigned map_w, unsigned map_h, unsigned out_w, unsigned out_h,
                     unsigned samples);
RoiCensus roi_census(const RoiLayer& layer);

// The bound of an ROI layer's rate is taken pair by pair: for each (ROI, channel group) pair,
// the larger of its point steps, out_h x (w_r x s^2 + out_w - w_r), and its read beats. The
// beats of a pair are its window (width x height, one beat per pixel, whether the window comes
// with every group in one load or alone), the 2 beats of the ROI's record on the ROI's first
// pair, and the layer's parameter array, 16 x ceil(C / 32) beats, on every pair.
struct RoiPair {
  unsigned roi = 0;
  unsigned group = 0;
  uint64_t steps = 0;
  uint64_t beats = 0;
};

std::vector<RoiPair> roi_pairs(const RoiLayer& layer);
uint64_t roi_bound(const std::vector<RoiPair>& pairs);
// every group of the ROI's window fits one activation buffer, so one load brings them all
bool roi_groups_fit(const RoiLayer& layer, const RoiRecordFields& record);

std::string describe_roi(const RoiLayer& layer);

}  // namespace kb
