#include "layer.h"

#include <algorithm>
#include <cstdio>

#include "npy.h"

namespace kb {

namespace {

int nibble(uint8_t value) { return (value & 0x8) ? static_cast<int>(value & 0xf) - 16 : value & 0xf; }

bool overlaps(uint64_t low, uint64_t high, uint64_t start, uint64_t length) {
  return low < start + length && start < high;
}

}  // namespace

Layer::Layer(const Descriptor& descriptor, const Memory& memory) : d_(descriptor) {
  if (d_.attention()) {
    load_attention(memory);
    return;
  }
  if (d_.roi()) {
    load_roi(memory);
    return;
  }
  load_input(memory);
  if (d_.coded()) {
    data_.codebook.resize(kCodebookEntries);
    for (unsigned entry = 0; entry < kCodebookEntries; ++entry)
      data_.codebook[entry] = static_cast<int8_t>(memory.read8((d_.codebook_base + entry) & Memory::kAddressMask));
    data_.packed.resize(d_.weight_bytes());
    memory.read(d_.wgt_base & Memory::kAddressMask, data_.packed.data(), data_.packed.size());
  }
  if (d_.mode() == Opcode::kDepthwise) {
    const unsigned taps = d_.taps();
    const unsigned bits = d_.index_bits();
    const unsigned bytes = d_.depthwise_bytes();
    data_.weights.assign(static_cast<size_t>(taps) * d_.in_c, 0);
    uint8_t row[16];
    for (unsigned g = 0; g < (d_.in_c + 15) / 16; ++g)
      for (unsigned t = 0; t < taps; ++t) {
        memory.read((d_.wgt_base + (uint64_t{g} * taps + t) * bytes) & Memory::kAddressMask, row, bytes);
        for (unsigned i = 0; i < 16 && 16 * g + i < d_.in_c; ++i)
          data_.weights[t * d_.in_c + 16 * g + i] =
              d_.coded() ? data_.codebook[codebook_index(row, i, bits)] : static_cast<int8_t>(row[i]);
      }
  } else {
    data_.weights = load_weights(memory, {d_.out_c, d_.wgt_base, d_.par_base, d_.pad_value, d_.coded()});
  }
  data_.parameters = load_parameters(memory, d_.par_base, d_.out_c);

  if (d_.mode() == Opcode::kDeformable) {
    if (d_.offset_src_mem) {
      data_.offsets = load_offsets(memory);
    } else {
      // the fused offset convolution keeps plain weights beside codebook main weights
      const Convolution offset_convolution{27 * d_.groups(), d_.ofs_wgt_base, d_.ofs_par_base, 0, false};
      const std::vector<int8_t> weights = load_weights(memory, offset_convolution);
      const std::vector<ChannelParameters> parameters =
          load_parameters(memory, d_.ofs_par_base, offset_convolution.out_c);
      data_.offsets = offset_records(convolve(offset_convolution, weights), parameters);
    }
  }
}

uint64_t Layer::input_address(unsigned x, unsigned y, unsigned group) const {
  return (d_.in_base + uint64_t{x} * d_.in_pixel_stride + uint64_t{y} * d_.in_row_stride +
          uint64_t{group} * d_.in_group_stride) &
         Memory::kAddressMask;
}

uint64_t Layer::output_address(unsigned x, unsigned y, unsigned group) const {
  return (d_.out_base + uint64_t{x} * d_.out_pixel_stride + uint64_t{y} * d_.out_row_stride +
          uint64_t{group} * d_.out_group_stride) &
         Memory::kAddressMask;
}

uint64_t Layer::offset_address(unsigned x, unsigned y, unsigned group) const {
  return (d_.ofs_base + uint64_t{x} * d_.ofs_pixel_stride + uint64_t{y} * d_.ofs_row_stride +
          uint64_t{group} * kOffsetRecordBytes) &
         Memory::kAddressMask;
}

void Layer::load_input(const Memory& memory) {
  data_.input.assign(static_cast<size_t>(d_.in_w) * d_.in_h * d_.in_c, 0);
  const unsigned groups = (d_.in_c + 15) / 16;
  uint8_t element[16];
  for (unsigned y = 0; y < d_.in_h; ++y)
    for (unsigned x = 0; x < d_.in_w; ++x)
      for (unsigned group = 0; group < groups; ++group) {
        const unsigned count = std::min(16u, d_.in_c - 16 * group);
        memory.read(input_address(x, y, group), element, count);
        for (unsigned lane = 0; lane < count; ++lane)
          data_.input[(static_cast<size_t>(y) * d_.in_w + x) * d_.in_c + 16 * group + lane] =
              static_cast<int8_t>(element[lane]);
      }
}

std::vector<int8_t> Layer::load_weights(const Memory& memory, const Convolution& convolution) const {
  const unsigned taps = d_.taps();
  const unsigned input_blocks = d_.input_blocks();
  const unsigned output_groups = (convolution.out_c + 31) / 32;
  std::vector<int8_t> weights(static_cast<size_t>(taps) * d_.in_c * convolution.out_c, 0);
  const unsigned bits = convolution.coded ? d_.index_bits() : 8;
  const unsigned block_bytes = convolution.coded ? d_.block_bytes() : kWeightBlockBytes;
  uint8_t block[kWeightBlockBytes];
  for (unsigned og = 0; og < output_groups; ++og)
    for (unsigned ib = 0; ib < input_blocks; ++ib)
      for (unsigned t = 0; t < taps; ++t) {
        const uint64_t index = (uint64_t{og} * input_blocks + ib) * taps + t;
        memory.read((convolution.weight_base + block_bytes * index) & Memory::kAddressMask, block, block_bytes);
        for (unsigned row = 0; row < 16; ++row)
          for (unsigned column = 0; column < 32; ++column) {
            const unsigned n = 32 * og + column;
            if (n >= convolution.out_c) continue;
            auto place = [&](unsigned c, int value) {
              if (c < d_.in_c)
                weights[(static_cast<size_t>(t) * d_.in_c + c) * convolution.out_c + n] =
                    static_cast<int8_t>(value);
            };
            if (convolution.coded) {
              place(16 * ib + row, data_.codebook[codebook_index(block, 32 * row + column, bits)]);
              continue;
            }
            const uint8_t byte = block[32 * row + column];
            if (d_.wgt_int4) {
              place(32 * ib + row, nibble(byte & 0xf));
              place(32 * ib + 16 + row, nibble(byte >> 4));
            } else {
              place(16 * ib + row, static_cast<int8_t>(byte));
            }
          }
      }
  return weights;
}

std::vector<ChannelParameters> Layer::load_parameters(const Memory& memory, uint64_t base,
                                                      unsigned out_c) const {
  std::vector<ChannelParameters> parameters(out_c);
  for (unsigned n = 0; n < out_c; ++n) {
    const uint64_t at = (base + uint64_t{kParameterBytes} * n) & Memory::kAddressMask;
    parameters[n].bias = static_cast<int32_t>(memory.read32(at));
    parameters[n].multiplier = memory.read16(at + 4);
    parameters[n].shift = memory.read8(at + 6) & 0x3f;
  }
  return parameters;
}

std::vector<int32_t> Layer::convolve(const Convolution& convolution,
                                     const std::vector<int8_t>& weights) const {
  const unsigned out_c = convolution.out_c;
  std::vector<int32_t> accumulators(static_cast<size_t>(d_.out_w) * d_.out_h * out_c, 0);
  std::vector<int64_t> sums(out_c);
  std::vector<int> samples(d_.in_c);
  for (unsigned oy = 0; oy < d_.out_h; ++oy)
    for (unsigned ox = 0; ox < d_.out_w; ++ox) {
      std::fill(sums.begin(), sums.end(), 0);
      for (unsigned ky = 0; ky < d_.kernel_h; ++ky)
        for (unsigned kx = 0; kx < d_.kernel_w; ++kx) {
          const unsigned t = ky * d_.kernel_w + kx;
          const int py = static_cast<int>(oy * d_.stride_h + ky * d_.dil_h) - static_cast<int>(d_.pad_top);
          const int px = static_cast<int>(ox * d_.stride_w + kx * d_.dil_w) - static_cast<int>(d_.pad_left);
          const bool inside = py >= 0 && px >= 0 && py < static_cast<int>(d_.in_h) &&
                              px < static_cast<int>(d_.in_w);
          for (unsigned c = 0; c < d_.in_c; ++c)
            samples[c] = inside ? input_at(px, py, c) : convolution.pad_value;
          for (unsigned c = 0; c < d_.in_c; ++c) {
            const int sample = samples[c];
            if (sample == 0) continue;
            const int8_t* row = &weights[(static_cast<size_t>(t) * d_.in_c + c) * out_c];
            for (unsigned n = 0; n < out_c; ++n) sums[n] += sample * row[n];
          }
        }
      int32_t* out = &accumulators[(static_cast<size_t>(oy) * d_.out_w + ox) * out_c];
      for (unsigned n = 0; n < out_c; ++n) out[n] = wrap32(sums[n]);
    }
  return accumulators;
}

std::vector<int32_t> Layer::convolve_depthwise() const {
  std::vector<int32_t> accumulators(static_cast<size_t>(d_.out_w) * d_.out_h * d_.out_c, 0);
  for (unsigned oy = 0; oy < d_.out_h; ++oy)
    for (unsigned ox = 0; ox < d_.out_w; ++ox)
      for (unsigned n = 0; n < d_.out_c; ++n) {
        int64_t sum = 0;
        for (unsigned ky = 0; ky < d_.kernel_h; ++ky)
          for (unsigned kx = 0; kx < d_.kernel_w; ++kx) {
            const unsigned t = ky * d_.kernel_w + kx;
            const int py = static_cast<int>(oy * d_.stride_h + ky * d_.dil_h) - static_cast<int>(d_.pad_top);
            const int px = static_cast<int>(ox * d_.stride_w + kx * d_.dil_w) - static_cast<int>(d_.pad_left);
            const bool inside = py >= 0 && px >= 0 && py < static_cast<int>(d_.in_h) &&
                                px < static_cast<int>(d_.in_w);
            const int sample = inside ? input_at(px, py, n) : d_.pad_value;
            sum += sample * data_.weights[t * d_.in_c + n];
          }
        accumulators[(static_cast<size_t>(oy) * d_.out_w + ox) * d_.out_c + n] = wrap32(sum);
      }
  return accumulators;
}

std::vector<int32_t> Layer::convolve_deformable() const {
  const unsigned groups = d_.groups();
  const unsigned group_channels = d_.in_c / groups;
  std::vector<int32_t> accumulators(static_cast<size_t>(d_.out_w) * d_.out_h * d_.out_c, 0);
  std::vector<int64_t> sums(d_.out_c);
  std::vector<int> samples(d_.in_c);
  for (unsigned oy = 0; oy < d_.out_h; ++oy)
    for (unsigned ox = 0; ox < d_.out_w; ++ox) {
      std::fill(sums.begin(), sums.end(), 0);
      for (unsigned ky = 0; ky < 3; ++ky)
        for (unsigned kx = 0; kx < 3; ++kx) {
          const unsigned t = ky * 3 + kx;
          const int py = static_cast<int>(oy * d_.stride_h + ky * d_.dil_h) - static_cast<int>(d_.pad_top);
          const int px = static_cast<int>(ox * d_.stride_w + kx * d_.dil_w) - static_cast<int>(d_.pad_left);
          for (unsigned g = 0; g < groups; ++g) {
            const OffsetRecord& record = data_.offsets[(static_cast<size_t>(oy) * d_.out_w + ox) * groups + g];
            BilinearInput position;
            position.py_fixed = 64 * py + record.dy[t];
            position.px_fixed = 64 * px + record.dx[t];
            position.scale = d_.mask_en ? record.mask[t] : 256;
            const BilinearCorners corners = bilinear_corners(position, d_.in_w, d_.in_h);
            bool inside[4];
            for (unsigned corner = 0; corner < 4; ++corner) {
              const int y = corners.y0 + static_cast<int>(corner >> 1);
              const int x = corners.x0 + static_cast<int>(corner & 1);
              inside[corner] = x >= 0 && y >= 0 && x < static_cast<int>(d_.in_w) && y < static_cast<int>(d_.in_h);
            }
            for (unsigned c = g * group_channels; c < (g + 1) * group_channels; ++c) {
              int values[4];
              for (unsigned corner = 0; corner < 4; ++corner)
                values[corner] = inside[corner] ? input_at(corners.x0 + (corner & 1),
                                                           corners.y0 + (corner >> 1), c)
                                                : 0;
              const int8_t sample = bilinear_value(corners, values);
              samples[c] = sample;
              if (sample_hook_) {
                SampleRecord sample_record;
                sample_record.py_fixed = position.py_fixed;
                sample_record.px_fixed = position.px_fixed;
                sample_record.scale = static_cast<uint16_t>(position.scale);
                for (unsigned corner = 0; corner < 4; ++corner) {
                  sample_record.values[corner] = static_cast<int16_t>(values[corner]);
                  sample_record.inside[corner] = inside[corner];
                }
                sample_record.result = sample;
                sample_hook_(sample_record);
              }
            }
          }
          for (unsigned c = 0; c < d_.in_c; ++c) {
            const int sample = samples[c];
            if (sample == 0) continue;
            const int8_t* row = &data_.weights[(static_cast<size_t>(t) * d_.in_c + c) * d_.out_c];
            for (unsigned n = 0; n < d_.out_c; ++n) sums[n] += sample * row[n];
          }
        }
      int32_t* out = &accumulators[(static_cast<size_t>(oy) * d_.out_w + ox) * d_.out_c];
      for (unsigned n = 0; n < d_.out_c; ++n) out[n] = wrap32(sums[n]);
    }
  return accumulators;
}

std::vector<OffsetRecord> Layer::offset_records(const std::vector<int32_t>& accumulators,
                                                const std::vector<ChannelParameters>& parameters) const {
  const unsigned groups = d_.groups();
  const unsigned out_c = 27 * groups;
  std::vector<OffsetRecord> records(static_cast<size_t>(d_.out_w) * d_.out_h * groups);
  for (size_t pixel = 0; pixel < static_cast<size_t>(d_.out_w) * d_.out_h; ++pixel)
    for (unsigned g = 0; g < groups; ++g) {
      OffsetRecord& record = records[pixel * groups + g];
      for (unsigned j = 0; j < 27; ++j) {
        const unsigned k = 27 * g + j;
        const int16_t value = offset_value(accumulators[pixel * out_c + k], parameters[k]);
        if (j < 18 && j % 2 == 0) {
          record.dy[j / 2] = value;
        } else if (j < 18) {
          record.dx[(j - 1) / 2] = value;
        } else {
          record.mask[j - 18] = sigmoid(value);
        }
      }
    }
  return records;
}

std::vector<OffsetRecord> Layer::load_offsets(const Memory& memory) const {
  const unsigned groups = d_.groups();
  std::vector<OffsetRecord> records(static_cast<size_t>(d_.out_w) * d_.out_h * groups);
  for (unsigned y = 0; y < d_.out_h; ++y)
    for (unsigned x = 0; x < d_.out_w; ++x)
      for (unsigned g = 0; g < groups; ++g) {
        OffsetRecord& record = records[(static_cast<size_t>(y) * d_.out_w + x) * groups + g];
        const uint64_t at = offset_address(x, y, g);
        for (unsigned t = 0; t < 9; ++t) {
          record.dy[t] = static_cast<int16_t>(memory.read16((at + 4 * t) & Memory::kAddressMask));
          record.dx[t] = static_cast<int16_t>(memory.read16((at + 4 * t + 2) & Memory::kAddressMask));
          record.mask[t] = memory.read8((at + 36 + t) & Memory::kAddressMask);
        }
      }
  return records;
}

void Layer::execute(Memory& memory) {
  switch (d_.mode()) {
    case Opcode::kAttention: data_.accumulators = sample_attention(memory); break;
    case Opcode::kRoi: data_.accumulators = sample_roi(memory); break;
    case Opcode::kDepthwise: data_.accumulators = convolve_depthwise(); break;
    case Opcode::kDeformable: data_.accumulators = convolve_deformable(); break;
    default:
      data_.accumulators = convolve({d_.out_c, d_.wgt_base, d_.par_base, d_.pad_value, d_.coded()}, data_.weights);
      break;
  }

  if (d_.out_offsets) {
    const std::vector<OffsetRecord> records = offset_records(data_.accumulators, data_.parameters);
    const unsigned groups = d_.groups();
    for (unsigned y = 0; y < d_.out_h; ++y)
      for (unsigned x = 0; x < d_.out_w; ++x)
        for (unsigned g = 0; g < groups; ++g) {
          const OffsetRecord& record = records[(static_cast<size_t>(y) * d_.out_w + x) * groups + g];
          uint8_t bytes[kOffsetRecordBytes] = {};
          for (unsigned t = 0; t < 9; ++t) {
            bytes[4 * t] = static_cast<uint8_t>(record.dy[t]);
            bytes[4 * t + 1] = static_cast<uint8_t>(static_cast<uint16_t>(record.dy[t]) >> 8);
            bytes[4 * t + 2] = static_cast<uint8_t>(record.dx[t]);
            bytes[4 * t + 3] = static_cast<uint8_t>(static_cast<uint16_t>(record.dx[t]) >> 8);
            bytes[36 + t] = record.mask[t];
          }
          const uint64_t at = offset_address(x, y, g);
          for (unsigned index = 0; index < kOffsetRecordBytes; ++index)
            memory.write8((at + index) & Memory::kAddressMask, bytes[index]);
        }
    return;
  }

  const OutputStage stage{d_.out_zero_point, d_.relu, d_.clip_min, d_.clip_max};
  data_.output.assign(data_.accumulators.size(), 0);
  for (size_t index = 0; index < data_.accumulators.size(); ++index)
    data_.output[index] = requantize(data_.accumulators[index], data_.parameters[index % d_.out_c], stage);
  if (d_.roi()) {
    write_roi(memory);
    return;
  }

  const bool pool_x = d_.pool == kPool1x2 || d_.pool == kPool2x2;
  const bool pool_y = d_.pool == kPool2x1 || d_.pool == kPool2x2;
  const unsigned width = pool_x ? d_.out_w / 2 : d_.out_w;
  const unsigned height = pool_y ? d_.out_h / 2 : d_.out_h;
  const unsigned span_x = pool_x ? 2 : 1;
  const unsigned span_y = pool_y ? 2 : 1;
  const unsigned groups = (d_.out_c + 15) / 16;
  for (unsigned y = 0; y < height; ++y)
    for (unsigned x = 0; x < width; ++x)
      for (unsigned g = 0; g < groups; ++g) {
        const unsigned count = std::min(16u, d_.out_c - 16 * g);
        const uint64_t at = output_address(x, y, g);
        for (unsigned lane = 0; lane < count; ++lane) {
          const unsigned n = 16 * g + lane;
          int best = -129;
          for (unsigned dy = 0; dy < span_y; ++dy)
            for (unsigned dx = 0; dx < span_x; ++dx) {
              const size_t pixel = static_cast<size_t>(y * span_y + dy) * d_.out_w + x * span_x + dx;
              best = std::max(best, static_cast<int>(data_.output[pixel * d_.out_c + n]));
            }
          memory.write8((at + lane) & Memory::kAddressMask, static_cast<uint8_t>(best));
        }
      }
}

uint64_t Layer::needed_macs() const {
  const uint64_t pixels = uint64_t{d_.out_w} * d_.out_h;
  switch (d_.mode()) {
    case Opcode::kDepthwise: return pixels * d_.out_c * d_.taps();
    case Opcode::kDeformable: {
      uint64_t macs = pixels * d_.out_c * d_.in_c * 9;
      if (!d_.offset_src_mem) macs += pixels * 27 * d_.groups() * d_.in_c * 9;
      return macs;
    }
    case Opcode::kAttention:
    case Opcode::kRoi: return 0;
    default: return pixels * d_.out_c * d_.in_c * d_.taps();
  }
}

uint64_t Layer::point_samples() const {
  if (d_.roi()) {
    uint64_t steps = 0;
    for (unsigned r = 0; r < data_.roi.failing; ++r) steps += roi_pair_steps(d_, data_.roi.records[r]);
    return steps * d_.channel_groups();
  }
  if (!d_.attention()) return 0;
  return uint64_t{d_.queries()} * d_.channel_groups() * d_.level_points();
}

std::vector<ByteRange> Layer::output_ranges() const {
  if (d_.roi()) return roi_output_ranges();
  std::vector<ByteRange> ranges;
  if (d_.out_offsets) {
    for (unsigned y = 0; y < d_.out_h; ++y)
      for (unsigned x = 0; x < d_.out_w; ++x)
        for (unsigned g = 0; g < d_.groups(); ++g) {
          const uint64_t at = offset_address(x, y, g);
          ranges.push_back({at, at + kOffsetRecordBytes});
        }
    return ranges;
  }
  const bool pool_x = d_.pool == kPool1x2 || d_.pool == kPool2x2;
  const bool pool_y = d_.pool == kPool2x1 || d_.pool == kPool2x2;
  const unsigned width = pool_x ? d_.out_w / 2 : d_.out_w;
  const unsigned height = pool_y ? d_.out_h / 2 : d_.out_h;
  for (unsigned y = 0; y < height; ++y)
    for (unsigned x = 0; x < width; ++x)
      for (unsigned g = 0; g < (d_.out_c + 15) / 16; ++g) {
        const uint64_t at = output_address(x, y, g);
        ranges.push_back({at, at + std::min(16u, d_.out_c - 16 * g)});
      }
  return ranges;
}

void Layer::mark_input_reads(std::vector<uint8_t>& marks) const {
  const unsigned channel_groups = (d_.in_c + 15) / 16;
  marks.assign(static_cast<size_t>(d_.in_w) * d_.in_h * channel_groups, 0);
  auto mark = [&](int x, int y, unsigned first, unsigned count) {
    if (y < 0 || x < 0 || y >= static_cast<int>(d_.in_h) || x >= static_cast<int>(d_.in_w)) return;
    for (unsigned group = first; group < first + count; ++group)
      marks[(static_cast<size_t>(y) * d_.in_w + x) * channel_groups + group] = 1;
  };
  const bool deformable = d_.mode() == Opcode::kDeformable;
  const unsigned groups = d_.groups();
  for (unsigned oy = 0; oy < d_.out_h; ++oy)
    for (unsigned ox = 0; ox < d_.out_w; ++ox)
      for (unsigned ky = 0; ky < d_.kernel_h; ++ky)
        for (unsigned kx = 0; kx < d_.kernel_w; ++kx) {
          const int py = static_cast<int>(oy * d_.stride_h + ky * d_.dil_h) - static_cast<int>(d_.pad_top);
          const int px = static_cast<int>(ox * d_.stride_w + kx * d_.dil_w) - static_cast<int>(d_.pad_left);
          // the fused offset convolution reads the plain taps
          if (!deformable || !d_.offset_src_mem) mark(px, py, 0, channel_groups);
          if (!deformable) continue;

          // a sample needs every corner inside the image whose weight is not zero, in the
          // channel groups of its offset group
          const unsigned t = ky * 3 + kx;
          const unsigned per_group = channel_groups / groups;
          for (unsigned g = 0; g < groups; ++g) {
            const OffsetRecord& record = data_.offsets[(static_cast<size_t>(oy) * d_.out_w + ox) * groups + g];
            BilinearInput position;
            position.py_fixed = 64 * py + record.dy[t];
            position.px_fixed = 64 * px + record.dx[t];
            position.scale = d_.mask_en ? record.mask[t] : 256;
            const BilinearCorners corners = bilinear_corners(position, d_.in_w, d_.in_h);
            for (unsigned corner = 0; corner < 4; ++corner)
              if (corners.weight[corner] != 0)
                mark(corners.x0 + static_cast<int>(corner & 1), corners.y0 + static_cast<int>(corner >> 1),
                     g * per_group, per_group);
          }
        }
}

bool Layer::reads(uint64_t low, uint64_t high) const {
  if (d_.attention()) return attention_reads(low, high);
  if (d_.roi()) return roi_reads(low, high);
  if (overlaps(low, high, d_.wgt_base, d_.weight_bytes())) return true;
  if (d_.coded() && overlaps(low, high, d_.codebook_base & ~uint64_t{15}, kCodebookBytes)) return true;
  if (overlaps(low, high, d_.par_base, uint64_t{kParameterBytes} * 32 * d_.output_groups())) return true;

  if (d_.mode() == Opcode::kDeformable) {
    if (d_.offset_src_mem) {
      for (unsigned y = 0; y < d_.out_h; ++y)
        for (unsigned x = 0; x < d_.out_w; ++x)
          for (unsigned g = 0; g < d_.groups(); ++g)
            if (overlaps(low, high, offset_address(x, y, g), kOffsetRecordBytes)) return true;
    } else {
      const unsigned offset_groups = (27 * d_.groups() + 31) / 32;
      if (overlaps(low, high, d_.ofs_wgt_base,
                   uint64_t{kWeightBlockBytes} * offset_groups * d_.input_blocks() * 9))
        return true;
      if (overlaps(low, high, d_.ofs_par_base, uint64_t{kParameterBytes} * 32 * offset_groups))
        return true;
    }
  }

  std::vector<uint8_t> marks;
  mark_input_reads(marks);
  const unsigned channel_groups = (d_.in_c + 15) / 16;
  for (unsigned y = 0; y < d_.in_h; ++y)
    for (unsigned x = 0; x < d_.in_w; ++x)
      for (unsigned g = 0; g < channel_groups; ++g)
        if (marks[(static_cast<size_t>(y) * d_.in_w + x) * channel_groups + g] &&
            overlaps(low, high, input_address(x, y, g), std::min(16u, d_.in_c - 16 * g)))
          return true;
  return false;
}

bool Layer::writes(uint64_t low, uint64_t high) const {
  for (const ByteRange& range : output_ranges())
    if (low < range.high && range.low < high) return true;
  return false;
}

bool Layer::dump(const std::string& prefix) const {
  if (d_.attention()) return dump_attention(prefix);
  if (d_.roi()) return dump_roi(prefix);
  const unsigned taps = d_.taps();
  bool good = true;
  good &= write_npy(prefix + "input.npy", data_.input, {d_.in_h, d_.in_w, d_.in_c});
  if (d_.mode() == Opcode::kDepthwise) {
    good &= write_npy(prefix + "weights.npy", data_.weights, {d_.kernel_h, d_.kernel_w, d_.in_c});
  } else {
    good &= write_npy(prefix + "weights.npy", data_.weights, {d_.kernel_h, d_.kernel_w, d_.in_c, d_.out_c});
  }
  std::vector<int32_t> parameters;
  for (const auto& channel : data_.parameters) {
    parameters.push_back(channel.bias);
    parameters.push_back(channel.multiplier);
    parameters.push_back(channel.shift);
  }
  good &= write_npy(prefix + "parameters.npy", parameters, {d_.out_c, 3});
  good &= write_npy(prefix + "accumulators.npy", data_.accumulators, {d_.out_h, d_.out_w, d_.out_c});
  good &= write_npy(prefix + "output.npy", data_.output, {d_.out_h, d_.out_w, d_.out_c});
  const std::vector<int32_t> geometry = {
      static_cast<int32_t>(d_.opcode),   static_cast<int32_t>(d_.stride_h),
      static_cast<int32_t>(d_.stride_w), static_cast<int32_t>(d_.dil_h),
      static_cast<int32_t>(d_.dil_w),    static_cast<int32_t>(d_.pad_top),
      static_cast<int32_t>(d_.pad_left), d_.pad_value,
      d_.out_zero_point,                 static_cast<int32_t>(d_.relu),
      d_.clip_min,                       d_.clip_max,
      static_cast<int32_t>(taps),        static_cast<int32_t>(d_.wgt_int4),
      static_cast<int32_t>(d_.kernel_h), static_cast<int32_t>(d_.kernel_w),
      static_cast<int32_t>(d_.codebook)};
  good &= write_npy(prefix + "geometry.npy", geometry, {static_cast<unsigned>(geometry.size())});
  if (d_.coded()) {
    good &= write_npy(prefix + "codebook.npy", data_.codebook, {kCodebookEntries});
    good &= write_npy(prefix + "packed.npy", data_.packed, {static_cast<unsigned>(data_.packed.size())});
  }
  return good;
}

}  // namespace kb
