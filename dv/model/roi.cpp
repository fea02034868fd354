#include <algorithm>

#include "layer.h"
#include "npy.h"

namespace kb {

namespace {

bool overlaps(uint64_t low, uint64_t high, uint64_t start, uint64_t length) {
  return low < start + length && start < high;
}

// a position less than one pixel outside the map goes onto its edge
int64_t border(int64_t position, unsigned size) {
  const int64_t last = 64 * (int64_t{size} - 1);
  if (position >= -64 && position < 0) return 0;
  if (position > last && position <= 64 * int64_t{size}) return last;
  return position;
}

RoiRecord read_record(const Memory& memory, const Descriptor& d, unsigned roi) {
  RoiRecordWords words;
  for (unsigned word = 0; word < kRoiRecordWords; ++word)
    words[word] = memory.read32((d.record_address(roi) + 4 * word) & Memory::kAddressMask);
  return decode_record(words);
}

}  // namespace

RoiPosition roi_position(const Descriptor& d, const RoiRecord& record, unsigned column, unsigned row, unsigned a,
                         unsigned b) {
  const int64_t along = int64_t{column} * d.samples() + b;
  const int64_t down = int64_t{row} * d.samples() + a;
  RoiPosition position;
  position.x_exact = int64_t{record.p0_x} + along * record.u_x + down * record.v_x;
  position.y_exact = int64_t{record.p0_y} + along * record.u_y + down * record.v_y;
  position.px = border((position.x_exact + 512) >> 10, d.in_w);
  position.py = border((position.y_exact + 512) >> 10, d.in_h);
  return position;
}

BilinearCorners roi_corners(const Descriptor& d, const RoiPosition& position) {
  // keep far positions a few pixels outside, where every corner is outside as well, so the
  // 32-bit corner arithmetic never wraps
  const int64_t limit = 64 * (int64_t{std::max(d.in_w, d.in_h)} + 4);
  BilinearInput input;
  input.px_fixed = static_cast<int32_t>(std::clamp<int64_t>(position.px, -limit, limit));
  input.py_fixed = static_cast<int32_t>(std::clamp<int64_t>(position.py, -limit, limit));
  input.scale = 256u >> (2 * d.samples_log2);
  return bilinear_corners(input, d.in_w, d.in_h);
}

uint64_t roi_pair_steps(const Descriptor& d, const RoiRecord& record) {
  const uint64_t sampled = std::min(record.width_bins, d.out_w);
  return uint64_t{d.out_h} * (sampled * d.samples() * d.samples() + d.out_w - sampled);
}

void Layer::load_roi(const Memory& memory) {
  RoiData& roi = data_.roi;
  roi.records.clear();
  roi.failing = d_.rois;
  for (unsigned r = 0; r < d_.rois; ++r) {
    roi.records.push_back(read_record(memory, d_, r));
    if (!record_valid(d_, roi.records.back())) {
      roi.failing = r;
      break;
    }
  }
  data_.parameters = load_parameters(memory, d_.par_base, d_.out_c);
}

std::vector<int32_t> Layer::sample_roi(const Memory& memory) {
  RoiData& roi = data_.roi;
  const unsigned channels = d_.out_c;
  const unsigned groups = d_.channel_groups();
  roi.map.assign(static_cast<size_t>(d_.in_w) * d_.in_h * channels, 0);
  uint8_t element[16];
  for (unsigned y = 0; y < d_.in_h; ++y)
    for (unsigned x = 0; x < d_.in_w; ++x)
      for (unsigned g = 0; g < groups; ++g) {
        memory.read(input_address(x, y, g), element, 16);
        for (unsigned lane = 0; lane < 16; ++lane)
          roi.map[(static_cast<size_t>(y) * d_.in_w + x) * channels + 16 * g + lane] = static_cast<int8_t>(element[lane]);
      }

  const size_t bins = static_cast<size_t>(d_.out_w) * d_.out_h;
  roi.reduced.assign(size_t{d_.rois} * bins * channels, 0);
  std::vector<int32_t> accumulators(roi.reduced.size(), 0);
  std::vector<int64_t> sums(channels);
  const unsigned s = d_.samples();
  for (unsigned r = 0; r < roi.failing; ++r) {
    const RoiRecord& record = roi.records[r];
    for (unsigned i = 0; i < d_.out_h; ++i)
      for (unsigned j = 0; j < d_.out_w; ++j) {
        std::fill(sums.begin(), sums.end(), 0);
        if (j < record.width_bins)
          for (unsigned a = 0; a < s; ++a)
            for (unsigned b = 0; b < s; ++b) {
              const BilinearCorners corners = roi_corners(d_, roi_position(d_, record, j, i, a, b));
              for (unsigned corner = 0; corner < 4; ++corner) {
                if (corners.weight[corner] == 0) continue;
                const unsigned x = static_cast<unsigned>(corners.x0 + static_cast<int>(corner & 1));
                const unsigned y = static_cast<unsigned>(corners.y0 + static_cast<int>(corner >> 1));
                const int8_t* pixel = &roi.map[(static_cast<size_t>(y) * d_.in_w + x) * channels];
                for (unsigned c = 0; c < channels; ++c) sums[c] += int64_t{pixel[c]} * corners.weight[corner];
              }
            }

        // one rounding per bin, and the array's unit weights pass it on exactly
        const size_t at = ((size_t{r} * d_.out_h + i) * d_.out_w + j) * channels;
        for (unsigned c = 0; c < channels; ++c) {
          const int8_t value = static_cast<int8_t>(clamp((sums[c] + 2048) >> 12, -128, 127));
          roi.reduced[at + c] = value;
          accumulators[at + c] = value;
        }
      }
  }
  return accumulators;
}

void Layer::write_roi(Memory& memory) const {
  const unsigned channels = d_.out_c;
  for (unsigned r = 0; r < data_.roi.failing; ++r)
    for (unsigned i = 0; i < d_.out_h; ++i)
      for (unsigned j = 0; j < d_.out_w; ++j)
        for (unsigned g = 0; g < d_.channel_groups(); ++g) {
          const size_t at = ((size_t{r} * d_.out_h + i) * d_.out_w + j) * channels + 16 * g;
          uint8_t element[16];
          for (unsigned lane = 0; lane < 16; ++lane) element[lane] = static_cast<uint8_t>(data_.output[at + lane]);
          const uint64_t address = d_.roi_output_address(r, j, i, g);
          for (unsigned lane = 0; lane < 16; ++lane)
            memory.write8((address + lane) & Memory::kAddressMask, element[lane]);
        }
}

std::vector<ByteRange> Layer::roi_output_ranges() const {
  std::vector<ByteRange> ranges;
  for (unsigned r = 0; r < data_.roi.failing; ++r)
    for (unsigned i = 0; i < d_.out_h; ++i)
      for (unsigned j = 0; j < d_.out_w; ++j)
        for (unsigned g = 0; g < d_.channel_groups(); ++g) {
          const uint64_t at = d_.roi_output_address(r, j, i, g) & Memory::kAddressMask;
          ranges.push_back({at, at + 16});
        }
  return ranges;
}

bool Layer::roi_reads(uint64_t low, uint64_t high) const {
  const RoiData& roi = data_.roi;
  const unsigned records = std::min(roi.failing + 1, d_.rois);
  if (overlaps(low, high, d_.roi_table_base(), uint64_t{kRoiRecordBytes} * records)) return true;
  if (overlaps(low, high, d_.par_base, uint64_t{kParameterBytes} * 32 * d_.output_groups())) return true;

  const unsigned groups = d_.channel_groups();
  const unsigned s = d_.samples();
  for (unsigned r = 0; r < roi.failing; ++r) {
    const RoiRecord& record = roi.records[r];
    if (!record.window_empty())
      for (unsigned g = 0; g < groups; ++g)
        for (unsigned y = record.window_y; y < record.window_y + record.window_h; ++y)
          if (overlaps(low, high, input_address(record.window_x, y, g), 16ull * record.window_w)) return true;

    // a corner of nonzero weight outside the window is fetched as part of a line
    for (unsigned i = 0; i < d_.out_h; ++i)
      for (unsigned j = 0; j < record.width_bins && j < d_.out_w; ++j)
        for (unsigned a = 0; a < s; ++a)
          for (unsigned b = 0; b < s; ++b) {
            const BilinearCorners corners = roi_corners(d_, roi_position(d_, record, j, i, a, b));
            for (unsigned corner = 0; corner < 4; ++corner) {
              if (corners.weight[corner] == 0) continue;
              const int x = corners.x0 + static_cast<int>(corner & 1);
              const int y = corners.y0 + static_cast<int>(corner >> 1);
              if (record.in_window(x, y)) continue;
              for (unsigned g = 0; g < groups; ++g)
                if (overlaps(low, high, input_address(x, y, g), 16)) return true;
            }
          }
  }
  return false;
}

bool Layer::roi_optional_reads(uint64_t low, uint64_t high) const {
  const unsigned failing = data_.roi.failing;
  if (failing >= d_.rois) return false;
  const unsigned records = std::min(2u, d_.rois - failing - 1);
  return overlaps(low, high, d_.record_address(failing + 1), uint64_t{kRoiRecordBytes} * records);
}

bool Layer::dump_roi(const std::string& prefix) const {
  const RoiData& roi = data_.roi;
  bool good = true;
  const std::vector<int32_t> shape = {static_cast<int32_t>(d_.in_w),  static_cast<int32_t>(d_.in_h),
                                      static_cast<int32_t>(d_.in_c),  static_cast<int32_t>(d_.out_w),
                                      static_cast<int32_t>(d_.out_h), static_cast<int32_t>(d_.samples()),
                                      static_cast<int32_t>(roi.failing)};
  good &= write_npy(prefix + "shape.npy", shape, {static_cast<unsigned>(shape.size())});
  good &= write_npy(prefix + "map.npy", roi.map, {d_.in_h, d_.in_w, d_.in_c});
  std::vector<int64_t> records;
  for (unsigned r = 0; r < roi.failing; ++r) {
    const RoiRecord& record = roi.records[r];
    for (int64_t value : {int64_t{record.p0_x}, int64_t{record.p0_y}, int64_t{record.u_x}, int64_t{record.u_y},
                          int64_t{record.v_x}, int64_t{record.v_y}, int64_t{record.window_x}, int64_t{record.window_y},
                          int64_t{record.width_bins}, int64_t{record.window_w}, int64_t{record.window_h}})
      records.push_back(value);
  }
  good &= write_npy(prefix + "records.npy", records, {roi.failing, 11});
  const size_t kept = size_t{roi.failing} * d_.out_h * d_.out_w * d_.out_c;
  const std::vector<int8_t> reduced(roi.reduced.begin(), roi.reduced.begin() + static_cast<std::ptrdiff_t>(kept));
  good &= write_npy(prefix + "reduced.npy", reduced, {roi.failing, d_.out_h, d_.out_w, d_.out_c});
  return good;
}

}  // namespace kb
