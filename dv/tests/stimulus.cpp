#include "stimulus.h"

#include <algorithm>
#include <cmath>

#include "layer.h"

namespace kb {

namespace {

double uniform(Random& random) { return static_cast<double>(random.next() >> 11) / 9007199254740992.0; }

unsigned output_size(unsigned input, unsigned pad, unsigned kernel, unsigned dilation, unsigned stride) {
  const int span = static_cast<int>(input + 2 * pad) - static_cast<int>(dilation * (kernel - 1)) - 1;
  return span < 0 ? 1 : static_cast<unsigned>(span) / stride + 1;
}

unsigned index_bits(unsigned field) { return field == kCodebookIndex2 ? 2 : field == kCodebookIndex4 ? 4 : 8; }

// field n of a run of packed indices, low bits first
void put_index(uint8_t* bytes, unsigned field, unsigned bits, unsigned index) {
  const unsigned per_byte = 8 / bits;
  bytes[field / per_byte] |= static_cast<uint8_t>(index << (bits * (field % per_byte)));
}

}  // namespace

void Stimulus::poke(uint64_t address, const void* data, uint64_t bytes) {
  for (Memory* image : images_) image->write(address, data, bytes);
}

uint64_t Stimulus::allocate(uint64_t bytes, uint64_t align, uint64_t offset, const std::string& name) {
  const uint64_t address = (next_address_ + align - 1) / align * align;
  next_address_ = address + offset + bytes + 64 + 16 * random_.below(8);
  for (Memory* image : images_) image->declare(address + offset, bytes, name);
  return address + offset;
}

uint64_t Stimulus::allocate_tail(uint64_t bytes, uint64_t align, const std::string& name) {
  constexpr uint64_t kPage = 4096;
  // the draw that allocate() makes for its gap, so the tensor data stay the same
  random_.below(8);
  const uint64_t end = (next_address_ + bytes + align + kPage - 1) / kPage * kPage;
  const uint64_t address = (end - bytes) / align * align;
  next_address_ = end + kPage;
  for (Memory* image : images_) image->declare(address, bytes, name);
  return address;
}

// as place(), without a draw from the data stream
uint64_t Stimulus::place_quiet(bool tail, uint64_t bytes, uint64_t align, uint64_t offset, const std::string& name) {
  constexpr uint64_t kPage = 4096;
  uint64_t address = 0;
  if (tail) {
    const uint64_t end = (next_address_ + bytes + align + kPage - 1) / kPage * kPage;
    address = (end - bytes) / align * align;
    next_address_ = end + kPage;
  } else {
    address = (next_address_ + align - 1) / align * align + offset;
    next_address_ = address + bytes + 64 + 16 * codebook_random_.below(8);
  }
  for (Memory* image : images_) image->declare(address, bytes, name);
  return address;
}

uint64_t Stimulus::place(bool tail, uint64_t bytes, uint64_t align, uint64_t offset, const std::string& name) {
  if (!tail) return allocate(bytes, align, offset, name);
  // an offset that breaks the alignment asks for a start at any byte
  return allocate_tail(bytes, offset % align != 0 ? 1 : align, name);
}

void Stimulus::uniform_parameters(uint64_t base, unsigned out_c, int32_t bias, uint16_t multiplier,
                                  uint8_t shift) {
  for (unsigned n = 0; n < (out_c + 31) / 32 * 32; ++n) {
    const uint8_t bytes[kParameterBytes] = {
        static_cast<uint8_t>(bias),       static_cast<uint8_t>(bias >> 8),
        static_cast<uint8_t>(bias >> 16), static_cast<uint8_t>(bias >> 24),
        static_cast<uint8_t>(multiplier), static_cast<uint8_t>(multiplier >> 8),
        shift,                            0};
    poke(base + uint64_t{kParameterBytes} * n, bytes, kParameterBytes);
  }
}

void Stimulus::strides(Layout layout, unsigned width, unsigned height, unsigned channels,
                      bool unaligned, uint32_t* pixel, uint32_t* row, uint32_t* group,
                      uint64_t* bytes) {
  const unsigned groups = (channels + 15) / 16;
  switch (layout) {
    case Layout::kPlanar:
      *pixel = 16;
      *row = 16 * width + (unaligned ? 16 * random_.below(3) : 0);
      *group = *row * height + (unaligned ? 16 * random_.below(3) : 0);
      break;
    case Layout::kInterleaved:
      *pixel = channels;
      *row = channels * width;
      *group = 16;
      break;
    case Layout::kPadded:
      *pixel = 16 * groups + 1 + random_.below(7);
      *row = *pixel * width + 3 + random_.below(21);
      *group = 16;
      break;
  }
  // the last element may be shorter than 16 bytes
  const unsigned last = channels - 16 * (groups - 1);
  *bytes = uint64_t{width - 1} * *pixel + uint64_t{height - 1} * *row + uint64_t{groups - 1} * *group + last;
}

void Stimulus::fill_tensor(uint64_t base, unsigned width, unsigned height, unsigned channels,
                          uint32_t pixel_stride, uint32_t row_stride, uint32_t group_stride) {
  uint8_t element[16];
  for (unsigned y = 0; y < height; ++y)
    for (unsigned x = 0; x < width; ++x)
      for (unsigned g = 0; g < (channels + 15) / 16; ++g) {
        const unsigned count = std::min(16u, channels - 16 * g);
        for (unsigned lane = 0; lane < count; ++lane) element[lane] = random_.byte();
        poke(base + uint64_t{x} * pixel_stride + uint64_t{y} * row_stride + uint64_t{g} * group_stride,
             element, count);
      }
}

// A codebook layer takes one draw per real weight, as an INT8 layer does, and keeps its low bits as
// the index, so a seed draws the same data whether a layer is coded or not.
void Stimulus::write_weights(uint64_t base, const Descriptor& d, unsigned out_c, double* weight_rms) {
  const unsigned taps = d.taps();
  const bool coded = d.codebook == kCodebookIndex4 || d.codebook == kCodebookIndex2;
  const unsigned bits = index_bits(d.codebook);
  double sum = 0;
  uint64_t count = 0;
  auto draw = [&]() {
    const int value = d.wgt_int4 ? static_cast<int>(random_.range(-8, 7)) : static_cast<int8_t>(random_.byte());
    sum += double(value) * value;
    ++count;
    return value;
  };
  auto draw_index = [&]() {
    const unsigned index = random_.byte() % codebook_.usable;
    const int value = codebook_.entries[index];
    sum += double(value) * value;
    ++count;
    ++codebook_.uses[index];
    return index;
  };
  auto padding_index = [&]() {
    const unsigned index = zero_index();
    ++codebook_.padding[index];
    return index;
  };

  if (coded && d.mode() == Opcode::kDepthwise) {
    const unsigned groups = (d.in_c + 15) / 16;
    const unsigned element = 16 * bits / 8;
    std::vector<uint8_t> bytes(uint64_t{element} * groups * taps, 0);
    for (unsigned g = 0; g < groups; ++g)
      for (unsigned t = 0; t < taps; ++t)
        for (unsigned lane = 0; lane < 16; ++lane)
          put_index(&bytes[uint64_t{element} * (g * taps + t)], lane, bits,
                    16 * g + lane < d.in_c ? draw_index() : padding_index());
    poke(base, bytes.data(), bytes.size());
  } else if (coded) {
    const unsigned output_groups = (out_c + 31) / 32;
    const unsigned input_blocks = (d.in_c + 15) / 16;
    const unsigned block_bytes = kWeightBlockBytes * bits / 8;
    std::vector<uint8_t> bytes(uint64_t{block_bytes} * output_groups * input_blocks * taps, 0);
    for (unsigned og = 0; og < output_groups; ++og)
      for (unsigned ib = 0; ib < input_blocks; ++ib)
        for (unsigned t = 0; t < taps; ++t) {
          uint8_t* block = &bytes[block_bytes * ((uint64_t{og} * input_blocks + ib) * taps + t)];
          for (unsigned row = 0; row < 16; ++row)
            for (unsigned column = 0; column < 32; ++column) {
              const bool real = 32 * og + column < out_c && 16 * ib + row < d.in_c;
              put_index(block, 32 * row + column, bits, real ? draw_index() : padding_index());
            }
        }
    poke(base, bytes.data(), bytes.size());
  } else if (d.mode() == Opcode::kDepthwise) {
    const unsigned groups = (d.in_c + 15) / 16;
    std::vector<uint8_t> bytes(16ull * groups * taps, 0);
    for (unsigned g = 0; g < groups; ++g)
      for (unsigned t = 0; t < taps; ++t)
        for (unsigned lane = 0; lane < 16; ++lane)
          if (16 * g + lane < d.in_c) bytes[(g * taps + t) * 16 + lane] = static_cast<uint8_t>(draw());
    poke(base, bytes.data(), bytes.size());
  } else {
    const unsigned output_groups = (out_c + 31) / 32;
    const unsigned input_blocks = d.input_blocks();
    std::vector<uint8_t> bytes(uint64_t{kWeightBlockBytes} * output_groups * input_blocks * taps, 0);
    for (unsigned og = 0; og < output_groups; ++og)
      for (unsigned ib = 0; ib < input_blocks; ++ib)
        for (unsigned t = 0; t < taps; ++t) {
          uint8_t* block = &bytes[kWeightBlockBytes * ((uint64_t{og} * input_blocks + ib) * taps + t)];
          for (unsigned row = 0; row < 16; ++row)
            for (unsigned column = 0; column < 32; ++column) {
              if (32 * og + column >= out_c) continue;
              if (d.wgt_int4) {
                const int low = 32 * ib + row < d.in_c ? draw() : 0;
                const int high = 32 * ib + 16 + row < d.in_c ? draw() : 0;
                block[32 * row + column] = static_cast<uint8_t>((low & 0xf) | ((high & 0xf) << 4));
              } else if (16 * ib + row < d.in_c) {
                block[32 * row + column] = static_cast<uint8_t>(draw());
              }
            }
        }
    poke(base, bytes.data(), bytes.size());
  }
  *weight_rms = count ? std::sqrt(sum / count) : 1.0;
}

std::array<int8_t, kCodebookEntries> Stimulus::draw_codebook(const LayerShape& shape, unsigned usable) {
  Random& random = codebook_random_;
  std::array<int8_t, kCodebookEntries> entries{};
  for (int8_t& entry : entries) entry = static_cast<int8_t>(random.byte());
  std::array<unsigned, kCodebookEntries> order{};
  for (unsigned index = 0; index < kCodebookEntries; ++index) order[index] = index;
  for (unsigned index = usable; index > 1; --index) std::swap(order[index - 1], order[random.below(index)]);

  switch (shape.codebook_table) {
    case CodebookTable::kGiven:
      entries = shape.codebook_entries;
      break;
    case CodebookTable::kRandom:
      entries[order[0]] = 0;
      if (usable >= 3 && random.chance(35)) {
        entries[order[1]] = -128;
        entries[order[2]] = 127;
      }
      break;
    case CodebookTable::kExtremes: {
      std::vector<int> values = {0, -128, 127};
      while (values.size() < usable) {
        const int value = static_cast<int8_t>(random.byte());
        if (std::find(values.begin(), values.end(), value) == values.end()) values.push_back(value);
      }
      for (unsigned index = 0; index < usable; ++index) entries[order[index]] = static_cast<int8_t>(values[index]);
      break;
    }
  }
  return entries;
}

// one of the entries in use that hold 0, for a padding weight
unsigned Stimulus::zero_index() {
  unsigned zeros[kCodebookEntries];
  unsigned count = 0;
  for (unsigned index = 0; index < codebook_.usable; ++index)
    if (codebook_.entries[index] == 0) zeros[count++] = index;
  return count ? zeros[codebook_random_.below(count)] : 0;
}

void Stimulus::write_parameters(uint64_t base, unsigned out_c, double accumulator_rms, double spread,
                               bool small_bias) {
  const unsigned channels = (out_c + 31) / 32 * 32;
  const double ratio = spread / std::max(accumulator_rms, 1.0);
  for (unsigned n = 0; n < channels; ++n) {
    const double jitter = 0.7 + 0.6 * uniform(random_);
    unsigned shift = 0;
    while (shift < 63 && ratio * jitter * std::ldexp(1.0, static_cast<int>(shift) + 1) < 65535.0) ++shift;
    const double scaled = ratio * jitter * std::ldexp(1.0, static_cast<int>(shift));
    const uint16_t multiplier = static_cast<uint16_t>(std::min(65535.0, std::floor(scaled + 0.5)));
    const double bias_range = small_bias ? accumulator_rms / 8 : accumulator_rms / 2;
    const int32_t bias = static_cast<int32_t>(random_.range(-static_cast<int64_t>(bias_range),
                                                           static_cast<int64_t>(bias_range)));
    uint8_t bytes[kParameterBytes];
    for (unsigned byte = 0; byte < 4; ++byte) bytes[byte] = static_cast<uint8_t>(static_cast<uint32_t>(bias) >> (8 * byte));
    bytes[4] = static_cast<uint8_t>(multiplier);
    bytes[5] = static_cast<uint8_t>(multiplier >> 8);
    bytes[6] = static_cast<uint8_t>(shift);
    bytes[7] = random_.byte();
    poke(base + uint64_t{kParameterBytes} * n, bytes, kParameterBytes);
  }
}

Descriptor Stimulus::build(const LayerShape& shape) {
  Descriptor d;
  d.opcode = static_cast<unsigned>(shape.mode);
  d.wgt_int4 = shape.int4;
  d.irq_en = shape.irq_en;
  d.fence = shape.fence;
  d.mask_en = shape.mask_en;
  d.offset_src_mem = shape.offset_src_mem;
  d.offset_groups_log2 = shape.groups_log2;
  d.relu = shape.relu;
  d.pool = shape.pool;
  d.out_offsets = shape.out_offsets;
  d.pad_value = shape.pad_value;
  d.kernel_h = shape.kernel_h;
  d.kernel_w = shape.kernel_w;
  d.stride_h = shape.stride_h;
  d.stride_w = shape.stride_w;
  d.dil_h = shape.dil_h;
  d.dil_w = shape.dil_w;
  d.pad_top = shape.pad_top;
  d.pad_left = shape.pad_left;
  d.margin = shape.margin;
  d.in_w = shape.in_w;
  d.in_h = shape.in_h;
  d.in_c = shape.in_c;
  d.out_c = shape.out_c;
  const bool pool_x = shape.pool == kPool1x2 || shape.pool == kPool2x2;
  const bool pool_y = shape.pool == kPool2x1 || shape.pool == kPool2x2;
  d.out_w = shape.out_w ? shape.out_w : output_size(shape.in_w, shape.pad_left, shape.kernel_w, shape.dil_w, shape.stride_w);
  d.out_h = shape.out_h ? shape.out_h : output_size(shape.in_h, shape.pad_top, shape.kernel_h, shape.dil_h, shape.stride_h);
  if (shape.mode == Opcode::kMatmul && !shape.out_w) {
    d.out_w = shape.in_w;
    d.out_h = shape.in_h;
  }
  if (!shape.out_w && pool_x && d.out_w % 2) d.out_w += d.out_w > 1 ? -1 : 1;
  if (!shape.out_h && pool_y && d.out_h % 2) d.out_h += d.out_h > 1 ? -1 : 1;
  d.tile_w = shape.tile_w;
  d.tile_h = shape.tile_h;
  d.out_zero_point = shape.zero_point;
  d.clip_min = shape.clip_min;
  d.clip_max = shape.clip_max;

  const bool tail = shape.placement == Placement::kTail ||
                    (shape.placement == Placement::kRandom && placement_random_.chance(25));

  // input
  const bool deformable = shape.mode == Opcode::kDeformable;
  uint64_t bytes = 0;
  strides(deformable ? Layout::kPlanar : shape.in_layout, d.in_w, d.in_h, d.in_c, shape.unaligned,
          &d.in_pixel_stride, &d.in_row_stride, &d.in_group_stride, &bytes);
  d.in_base = place(tail, bytes, 16, shape.unaligned && !deformable ? 1 + random_.below(15) : 0, "input");
  fill_tensor(d.in_base, d.in_w, d.in_h, d.in_c, d.in_pixel_stride, d.in_row_stride, d.in_group_stride);

  // output, or offset records
  if (shape.out_offsets) {
    d.ofs_pixel_stride = kOffsetRecordBytes * d.groups() + (shape.unaligned ? 2 * random_.below(8) : 0);
    d.ofs_row_stride = d.ofs_pixel_stride * d.out_w + (shape.unaligned ? random_.below(40) : 0);
    const uint64_t records = uint64_t{d.out_h - 1} * d.ofs_row_stride + uint64_t{d.out_w - 1} * d.ofs_pixel_stride +
                             uint64_t{kOffsetRecordBytes} * d.groups();
    d.ofs_base = place(tail, records, 16, shape.unaligned ? random_.below(16) : 0, "offset output");
  } else {
    const unsigned width = pool_x ? d.out_w / 2 : d.out_w;
    const unsigned height = pool_y ? d.out_h / 2 : d.out_h;
    strides(shape.out_layout, width, height, d.out_c, shape.unaligned, &d.out_pixel_stride,
            &d.out_row_stride, &d.out_group_stride, &bytes);
    d.out_base = place(tail, bytes, 16, shape.unaligned ? 1 + random_.below(15) : 0, "output");
  }

  // weights, their codebook and parameters
  const unsigned taps = d.taps();
  d.codebook = shape.codebook;
  const unsigned bits = index_bits(d.codebook);
  const uint64_t weight_bytes =
      shape.mode == Opcode::kDepthwise
          ? uint64_t{16 * bits / 8} * ((d.in_c + 15) / 16) * taps
          : uint64_t{kWeightBlockBytes * bits / 8} * d.output_groups() * d.input_blocks() * taps;
  d.wgt_base = place(tail, weight_bytes, 32, 32 * random_.below(4), "weights");
  if (d.codebook != kCodebookPlain) {
    codebook_ = CodebookUse{};
    codebook_.field = d.codebook;
    codebook_.usable = d.codebook == kCodebookIndex2 ? 4 : kCodebookEntries;
    codebook_.entries = draw_codebook(shape, codebook_.usable);
    d.codebook_base = place_quiet(tail, kCodebookBytes, kCodebookAlign, kCodebookAlign * codebook_random_.below(4),
                                  "codebook");
    uint8_t table[kCodebookBytes];
    for (unsigned index = 0; index < kCodebookBytes; ++index)
      table[index] = static_cast<uint8_t>(codebook_.entries[index]);
    poke(d.codebook_base, table, kCodebookBytes);
  }
  double weight_rms = 1;
  write_weights(d.wgt_base, d, d.out_c, &weight_rms);
  const double input_rms = 74.0;
  const double terms = shape.mode == Opcode::kDepthwise ? taps : double(taps) * d.in_c;
  double accumulator_rms = input_rms * weight_rms * std::sqrt(terms);
  if (deformable) accumulator_rms *= 0.8;
  const double spread = shape.out_offsets ? 120.0 : shape.output_spread;
  d.par_base = place(tail, uint64_t{kParameterBytes} * 32 * d.output_groups(), 16, 16 * random_.below(4), "parameters");
  write_parameters(d.par_base, d.out_c, accumulator_rms, spread, false);

  if (deformable && shape.offset_src_mem) {
    d.ofs_pixel_stride = kOffsetRecordBytes * d.groups() + 16 * random_.below(2);
    d.ofs_row_stride = d.ofs_pixel_stride * d.out_w + 16 * random_.below(3);
    const uint64_t records = uint64_t{d.out_h - 1} * d.ofs_row_stride + uint64_t{d.out_w - 1} * d.ofs_pixel_stride +
                             uint64_t{kOffsetRecordBytes} * d.groups();
    d.ofs_base = place(tail, records, 16, 0, "offsets");
    const int limit = 64 * static_cast<int>(shape.offset_pixels);
    for (unsigned y = 0; y < d.out_h; ++y)
      for (unsigned x = 0; x < d.out_w; ++x)
        for (unsigned g = 0; g < d.groups(); ++g) {
          uint8_t record[kOffsetRecordBytes] = {};
          for (unsigned t = 0; t < 9; ++t) {
            const int dy = static_cast<int>(random_.range(-limit, limit));
            const int dx = static_cast<int>(random_.range(-limit, limit));
            record[4 * t] = static_cast<uint8_t>(dy);
            record[4 * t + 1] = static_cast<uint8_t>(dy >> 8);
            record[4 * t + 2] = static_cast<uint8_t>(dx);
            record[4 * t + 3] = static_cast<uint8_t>(dx >> 8);
            record[36 + t] = random_.byte();
          }
          poke(d.ofs_base + uint64_t{x} * d.ofs_pixel_stride + uint64_t{y} * d.ofs_row_stride +
                   kOffsetRecordBytes * g,
               record, kOffsetRecordBytes);
        }
  } else if (deformable) {
    Descriptor offset = d;
    offset.opcode = static_cast<unsigned>(Opcode::kConv);
    offset.out_c = 27 * d.groups();
    offset.codebook = kCodebookPlain;
    const uint64_t offset_weight_bytes =
        uint64_t{kWeightBlockBytes} * offset.output_groups() * offset.input_blocks() * 9;
    d.ofs_wgt_base = place(tail, offset_weight_bytes, 32, 0, "offset weights");
    double offset_weight_rms = 1;
    write_weights(d.ofs_wgt_base, offset, offset.out_c, &offset_weight_rms);
    const double offset_accumulator_rms = input_rms * offset_weight_rms * std::sqrt(9.0 * d.in_c);
    d.ofs_par_base = place(tail, uint64_t{kParameterBytes} * 32 * offset.output_groups(), 16, 0, "offset parameters");
    write_parameters(d.ofs_par_base, offset.out_c, offset_accumulator_rms,
                     32.0 * shape.offset_pixels, true);
  }
  return d;
}

}  // namespace kb

namespace kb {

AttentionShape encoder_layer() {
  AttentionShape shape;
  shape.levels = 4;
  shape.points = 4;
  shape.head_size = 32;
  shape.heads = 8;
  shape.out_w = 32 * 32 + 16 * 16 + 8 * 8 + 4 * 4;
  shape.out_h = 1;
  shape.tile_w = 31;
  shape.level[0] = {32, 32};
  shape.level[1] = {16, 16};
  shape.level[2] = {8, 8};
  shape.level[3] = {4, 4};
  shape.references = References::kPixelCentres;
  shape.offset_pixels = 4.0;
  shape.weights = AttentionWeights::kSoftmax;
  return shape;
}

Descriptor Stimulus::build_attention(const AttentionShape& shape) {
  Descriptor d;
  d.opcode = static_cast<unsigned>(Opcode::kAttention);
  d.irq_en = shape.irq_en;
  d.fence = shape.fence;
  d.relu = shape.relu;
  d.levels = shape.levels;
  d.points = shape.points;
  d.head_size = shape.head_size;
  d.heads = shape.heads;
  d.in_c = shape.heads * shape.head_size;
  d.out_c = d.in_c;
  d.out_w = shape.out_w;
  d.out_h = shape.out_h;
  d.tile_w = shape.tile_w;
  d.tile_h = 1;
  d.out_zero_point = shape.zero_point;
  d.clip_min = shape.clip_min;
  d.clip_max = shape.clip_max;
  d.kernel_h = d.kernel_w = 0;
  d.stride_h = d.stride_w = 0;
  d.dil_h = d.dil_w = 0;
  d.in_w = d.in_h = 0;
  const unsigned groups = d.channel_groups();
  const unsigned queries = d.queries();
  const unsigned level_points = d.level_points();

  // value maps, channel-group planar
  LevelTable table{};
  for (unsigned l = 0; l < shape.levels; ++l) {
    const LevelShape& level_shape = shape.level[l];
    LevelEntry& level = table[l];
    level.width = level_shape.width;
    level.height = level_shape.height;
    level.row_stride = 16 * level.width + (shape.unaligned ? 16 * random_.below(3) : 0);
    level.group_stride = level.row_stride * level.height + (shape.unaligned ? 16 * random_.below(3) : 0);
    const uint64_t bytes = 16ull * (level.width - 1) + uint64_t{level.row_stride} * (level.height - 1) +
                           uint64_t{level.group_stride} * (groups - 1) + 16;
    level.base = allocate(bytes, 16, 0, "level " + std::to_string(l));
    const bool whole = level_shape.window_w == kWholeLevel || level_shape.window_h == kWholeLevel;
    level.window_x = whole ? 0 : level_shape.window_x;
    level.window_y = whole ? 0 : level_shape.window_y;
    level.window_w = whole ? std::min(level.width, kMaxWindow) : level_shape.window_w;
    level.window_h = whole ? std::min(level.height, kMaxWindow) : level_shape.window_h;

    uint8_t element[16];
    for (unsigned y = 0; y < level.height; ++y)
      for (unsigned x = 0; x < level.width; ++x)
        for (unsigned g = 0; g < groups; ++g) {
          for (unsigned lane = 0; lane < 16; ++lane)
            element[lane] = shape.values == AttentionValues::kExtremes ? (lane % 2 ? 0x80 : 0x7f) : random_.byte();
          poke(level.pixel_address(x, y, g), element, 16);
        }
  }
  LevelTableWords table_words = encode_levels(table);
  if (shape.unused_entries_random)
    for (unsigned word = kLevelEntryWords * shape.levels; word < kLevelTableWords; ++word)
      table_words[word] = static_cast<uint32_t>(random_.next());
  d.in_base = allocate(kLevelTableBytes, kLevelTableBytes, 0, "level table");
  write_level_table(d, table_words);

  // reference points
  d.ofs_wgt_base = allocate(uint64_t{kReferenceBytes} * queries, 16, shape.unaligned ? 4 * random_.below(4) : 0,
                            "reference points");
  unsigned pixel_level = 0;
  unsigned pixel = 0;
  for (unsigned q = 0; q < queries; ++q) {
    uint16_t rx = static_cast<uint16_t>(random_.next());
    uint16_t ry = static_cast<uint16_t>(random_.next());
    if (shape.references == References::kPixelCentres) {
      const LevelShape& level = shape.level[pixel_level];
      const unsigned x = pixel % level.width;
      const unsigned y = pixel / level.width;
      rx = static_cast<uint16_t>(std::min(65535u, ((2 * x + 1) * 32768u + level.width / 2) / level.width));
      ry = static_cast<uint16_t>(std::min(65535u, ((2 * y + 1) * 32768u + level.height / 2) / level.height));
      if (++pixel == level.width * level.height) {
        pixel = 0;
        pixel_level = (pixel_level + 1) % shape.levels;
      }
    }
    set_reference(d, q, rx, ry);
  }

  // records, head-major and contiguous over the queries of a head
  const uint64_t head_bytes = uint64_t{kAttentionPointBytes} * queries * level_points;
  d.ofs_pixel_stride = static_cast<uint32_t>(head_bytes + (shape.unaligned ? 8 * random_.below(4) : 0));
  d.ofs_base = allocate(uint64_t{d.ofs_pixel_stride} * (shape.heads - 1) + head_bytes, 16,
                        shape.unaligned ? 8 * random_.below(2) : 0, "attention records");
  const int limit = static_cast<int>(64.0 * shape.offset_pixels);
  std::vector<double> logits(level_points);
  for (unsigned h = 0; h < shape.heads; ++h)
    for (unsigned q = 0; q < queries; ++q) {
      double total = 0;
      for (double& logit : logits) {
        logit = std::exp(3.0 * uniform(random_));
        total += logit;
      }
      for (unsigned k = 0; k < level_points; ++k) {
        const int dy = static_cast<int>(random_.range(-limit, limit));
        const int dx = static_cast<int>(random_.range(-limit, limit));
        uint8_t weight = 0;
        switch (shape.weights) {
          case AttentionWeights::kRandom: weight = random_.byte(); break;
          case AttentionWeights::kSoftmax:
            weight = static_cast<uint8_t>(std::min(255.0, std::floor(256.0 * logits[k] / total + 0.5)));
            break;
          case AttentionWeights::kZero: weight = 0; break;
          case AttentionWeights::kFull: weight = 255; break;
        }
        set_attention_point(d, q, h, k / shape.points, k % shape.points, dy, dx, weight);
      }
    }

  // parameters for reduced values of a few tens of LSB, and the output
  d.par_base = allocate(uint64_t{kParameterBytes} * 32 * d.output_groups(), 16, 16 * random_.below(4), "parameters");
  write_parameters(d.par_base, d.out_c, 30.0, shape.output_spread, false);
  uint64_t bytes = 0;
  strides(shape.out_layout, d.out_w, d.out_h, d.out_c, shape.unaligned, &d.out_pixel_stride, &d.out_row_stride,
          &d.out_group_stride, &bytes);
  d.out_base = allocate(bytes, 16, shape.unaligned ? 1 + random_.below(15) : 0, "output");
  return d;
}

void Stimulus::set_attention_point(const Descriptor& d, unsigned query, unsigned head, unsigned level,
                                   unsigned point, int dy, int dx, uint8_t weight) {
  // the last three bytes are ignored by the block, so they hold random values
  const uint8_t bytes[kAttentionPointBytes] = {static_cast<uint8_t>(dy), static_cast<uint8_t>(dy >> 8),
                                               static_cast<uint8_t>(dx), static_cast<uint8_t>(dx >> 8),
                                               weight, random_.byte(), random_.byte(), random_.byte()};
  poke(d.record_address(query, head, level * d.points + point), bytes, kAttentionPointBytes);
}

void Stimulus::set_reference(const Descriptor& d, unsigned query, uint16_t rx, uint16_t ry) {
  const uint8_t bytes[kReferenceBytes] = {static_cast<uint8_t>(rx), static_cast<uint8_t>(rx >> 8),
                                          static_cast<uint8_t>(ry), static_cast<uint8_t>(ry >> 8)};
  poke(d.reference_address(query), bytes, kReferenceBytes);
}

void Stimulus::write_level_table(const Descriptor& d, const LevelTableWords& table) {
  uint8_t bytes[kLevelTableBytes];
  for (unsigned word = 0; word < kLevelTableWords; ++word)
    for (unsigned byte = 0; byte < 4; ++byte) bytes[4 * word + byte] = static_cast<uint8_t>(table[word] >> (8 * byte));
  poke(d.level_table_base(), bytes, kLevelTableBytes);
}

void Stimulus::set_level_pixel(const Descriptor& d, const LevelEntry& level, unsigned x, unsigned y, int8_t value) {
  uint8_t element[16];
  std::fill(std::begin(element), std::end(element), static_cast<uint8_t>(value));
  for (unsigned g = 0; g < d.channel_groups(); ++g) poke(level.pixel_address(x, y, g), element, 16);
}

}  // namespace kb

namespace kb {

RoiShape text_line_layer() {
  RoiShape shape;
  shape.map_w = 160;
  shape.map_h = 96;
  shape.channels = 64;
  shape.out_w = 32;
  shape.out_h = 8;
  shape.tile_h = 4;
  shape.samples_log2 = 1;
  shape.rois = 48;
  shape.length_min = 24;
  shape.length_max = 64;
  shape.height_min = 6;
  shape.height_max = 10;
  shape.angle_max = 20;
  shape.windows = RoiWindows::kBounding;
  shape.window_margin = 1;
  shape.widths = RoiWidths::kHalfLength;
  return shape;
}

namespace {

int32_t q16(double value) {
  return static_cast<int32_t>(std::clamp<double>(std::llround(value * 65536.0), INT32_MIN, INT32_MAX));
}

}  // namespace

RoiRecord box_record(const Descriptor& d, const RoiBox& box, unsigned width_bins) {
  const double angle = box.angle * M_PI / 180.0;
  const double along_x = std::cos(angle);
  const double along_y = std::sin(angle);
  const double s = d.samples();
  // the sampled bins cover the box's length, and the rows its height
  const double bin_w = box.length / (width_bins ? width_bins : d.out_w);
  const double bin_h = box.height / d.out_h;
  const double first_along = -box.length / 2 + bin_w / (2 * s);
  const double first_down = -box.height / 2 + bin_h / (2 * s);
  RoiRecord record;
  record.p0_x = q16(box.centre_x + first_along * along_x - first_down * along_y);
  record.p0_y = q16(box.centre_y + first_along * along_y + first_down * along_x);
  record.u_x = q16(along_x * bin_w / s);
  record.u_y = q16(along_y * bin_w / s);
  record.v_x = q16(-along_y * bin_h / s);
  record.v_y = q16(along_x * bin_h / s);
  record.width_bins = width_bins;
  return record;
}

void bounding_window(const Descriptor& d, RoiRecord& record, unsigned margin) {
  record.window_x = record.window_y = record.window_w = record.window_h = 0;
  int64_t low_x = INT64_MAX;
  int64_t low_y = INT64_MAX;
  int64_t high_x = INT64_MIN;
  int64_t high_y = INT64_MIN;
  for (unsigned i = 0; i < d.out_h; ++i)
    for (unsigned j = 0; j < record.width_bins && j < d.out_w; ++j)
      for (unsigned a = 0; a < d.samples(); ++a)
        for (unsigned b = 0; b < d.samples(); ++b) {
          const RoiPosition position = roi_position(d, record, j, i, a, b);
          low_x = std::min(low_x, position.px >> 6);
          low_y = std::min(low_y, position.py >> 6);
          high_x = std::max(high_x, (position.px >> 6) + 1);
          high_y = std::max(high_y, (position.py >> 6) + 1);
        }
  low_x = std::max<int64_t>(low_x - margin, 0);
  low_y = std::max<int64_t>(low_y - margin, 0);
  high_x = std::min<int64_t>(high_x + margin, int64_t{d.in_w} - 1);
  high_y = std::min<int64_t>(high_y + margin, int64_t{d.in_h} - 1);
  if (high_x < low_x || high_y < low_y) return;
  unsigned width = static_cast<unsigned>(std::min<int64_t>(high_x - low_x + 1, kMaxWindow));
  unsigned height = static_cast<unsigned>(std::min<int64_t>(high_y - low_y + 1, kMaxWindow));
  while ((width + 1) / 2 * ((height + 1) / 2) > kBufferWords) {
    if (height > width) --height; else --width;
  }
  record.window_x = static_cast<unsigned>(low_x);
  record.window_y = static_cast<unsigned>(low_y);
  record.window_w = width;
  record.window_h = height;
}

std::vector<RoiRecord> border_records(const Descriptor& d, uint32_t empty_windows) {
  constexpr int32_t kPixel = 65536;
  constexpr int32_t kFine = kPixel / 64;
  constexpr int32_t kCoarse = kPixel / 8;
  const int32_t width = static_cast<int32_t>(d.in_w) * kPixel;
  const int32_t height = static_cast<int32_t>(d.in_h) * kPixel;
  std::vector<RoiRecord> records;

  // one record per sweep: x runs along the bin rows from start, y down the columns from one
  // pixel in, or the same with the axes swapped
  auto sweep = [&](bool along_x, int32_t start, int32_t step) {
    RoiRecord record;
    if (along_x) {
      record.p0_x = start;
      record.p0_y = kPixel;
      record.u_x = step;
      record.v_y = kPixel;
    } else {
      record.p0_y = start;
      record.p0_x = kPixel;
      record.u_y = step;
      record.v_x = kPixel;
    }
    record.width_bins = d.out_w;
    records.push_back(record);
  };
  for (bool along_x : {true, false}) {
    const int32_t size = along_x ? width : height;
    sweep(along_x, -kPixel - 2 * kFine, kFine);
    sweep(along_x, -3 * kPixel / 2, kCoarse);
    sweep(along_x, size - kPixel - 2 * kFine, kFine);
    sweep(along_x, size - 2 * kFine, kFine);
    sweep(along_x, size - 3 * kPixel / 2, kCoarse);
  }

  // far outside each side, with steps that lead further out and back across the map
  const int32_t far = 16300 * kPixel / 64 * 64;
  auto far_record = [&](int32_t x, int32_t y, int32_t u_x, int32_t u_y) {
    RoiRecord record;
    record.p0_x = x;
    record.p0_y = y;
    record.u_x = u_x;
    record.u_y = u_y;
    record.v_x = -u_y / 2;
    record.v_y = u_x / 2;
    record.width_bins = d.out_w;
    records.push_back(record);
  };
  far_record(-far, 40 * kPixel, 3 * kPixel, kPixel);
  far_record(width + far, 5 * kPixel / 2, -kPixel, kPixel / 3);
  far_record(3 * kPixel / 2, -far, kPixel / 5, 2 * kPixel);
  far_record(kPixel, height + far, -kPixel / 7, -3 * kPixel);

  // 90 and 180 degrees about the map centre, with negative steps
  const int32_t centre_x = width / 2;
  const int32_t centre_y = height / 2;
  far_record(centre_x, centre_y, 0, 45875);
  far_record(centre_x, centre_y, -45875, 0);
  far_record(centre_x, centre_y, -kCoarse - 77, -kFine + 5);

  // integer positions from the last pixel back, so every fraction is zero at x = W - 1
  far_record(width - kPixel, height - kPixel, -kPixel, 0);

  // steps at the ends of their range: the first sample is inside, the rest sum far beyond any
  // 32-bit coordinate
  far_record(kPixel / 3, kPixel / 2, INT32_MAX, INT32_MIN);
  far_record(width - kPixel / 3, height - kPixel / 2, INT32_MIN, INT32_MAX);
  records.back().v_x = INT32_MIN;
  records.back().v_y = INT32_MIN;

  for (size_t index = 0; index < records.size(); ++index) {
    if (empty_windows >> index & 1) continue;
    bounding_window(d, records[index], 1);
  }
  return records;
}

RoiBox Stimulus::draw_box(const RoiShape& shape) {
  RoiBox box;
  box.centre_x = -shape.centre_outside + (shape.map_w - 1 + 2 * shape.centre_outside) * uniform(random_);
  box.centre_y = -shape.centre_outside + (shape.map_h - 1 + 2 * shape.centre_outside) * uniform(random_);
  box.length = shape.length_min + (shape.length_max - shape.length_min) * uniform(random_);
  box.height = shape.height_min + (shape.height_max - shape.height_min) * uniform(random_);
  box.angle = shape.angle_max * (2 * uniform(random_) - 1);
  return box;
}

Descriptor Stimulus::build_roi(const RoiShape& shape) {
  Descriptor d;
  d.opcode = static_cast<unsigned>(Opcode::kRoi);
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
  d.tile_h = shape.tile_h ? shape.tile_h : std::max(1u, std::min(shape.out_h, 128 / std::max(1u, shape.out_w)));
  d.out_zero_point = shape.zero_point;
  d.clip_min = shape.clip_min;
  d.clip_max = shape.clip_max;
  d.samples_log2 = shape.samples_log2;
  d.rois = shape.rois;
  const unsigned groups = d.channel_groups();

  // map, channel-group planar
  d.in_pixel_stride = 16;
  d.in_row_stride = 16 * d.in_w + (shape.unaligned ? 16 * random_.below(3) : 0);
  d.in_group_stride = d.in_row_stride * d.in_h + (shape.unaligned ? 16 * random_.below(3) : 0);
  const uint64_t map_bytes = 16ull * (d.in_w - 1) + uint64_t{d.in_row_stride} * (d.in_h - 1) +
                             uint64_t{d.in_group_stride} * (groups - 1) + 16;
  d.in_base = allocate(map_bytes, 16, 0, "ROI map");
  uint8_t element[16];
  for (unsigned y = 0; y < d.in_h; ++y)
    for (unsigned x = 0; x < d.in_w; ++x)
      for (unsigned g = 0; g < groups; ++g) {
        for (unsigned lane = 0; lane < 16; ++lane)
          element[lane] = shape.values == AttentionValues::kExtremes ? (lane % 2 ? 0x80 : 0x7f) : random_.byte();
        poke(d.in_base + 16ull * x + uint64_t{y} * d.in_row_stride + uint64_t{g} * d.in_group_stride, element, 16);
      }

  // records
  d.ofs_base = allocate(uint64_t{kRoiRecordBytes} * d.rois, kRoiRecordBytes, 0, "ROI table");
  for (unsigned r = 0; r < d.rois; ++r) {
    const RoiBox box = draw_box(shape);
    unsigned width_bins = d.out_w;
    if (shape.widths == RoiWidths::kHalfLength)
      width_bins = std::clamp(static_cast<unsigned>(std::lround(box.length / 2)), 1u, d.out_w);
    else if (shape.widths == RoiWidths::kRandom)
      width_bins = random_.below(d.out_w + 1);
    RoiRecord record = box_record(d, box, width_bins);
    switch (shape.windows) {
      case RoiWindows::kBounding: bounding_window(d, record, shape.window_margin); break;
      case RoiWindows::kHalf:
        bounding_window(d, record, shape.window_margin);
        record.window_w = (record.window_w + 1) / 2;
        record.window_h = (record.window_h + 1) / 2;
        break;
      case RoiWindows::kEmpty: break;
      case RoiWindows::kWholeMap:
        record.window_w = std::min(d.in_w, kMaxWindow);
        record.window_h = std::min(d.in_h, kMaxWindow);
        break;
    }
    set_roi_record(d, r, record);
  }

  // parameters for bins of a few tens of LSB, and the outputs of the ROIs one after the other
  d.par_base = allocate(uint64_t{kParameterBytes} * 32 * d.output_groups(), 16, 16 * random_.below(4), "parameters");
  write_parameters(d.par_base, d.out_c, 40.0, shape.output_spread, false);
  uint64_t bytes = 0;
  strides(shape.out_layout, d.out_w, d.out_h, d.out_c, shape.unaligned, &d.out_pixel_stride, &d.out_row_stride,
          &d.out_group_stride, &bytes);
  d.ofs_pixel_stride = static_cast<uint32_t>(bytes + shape.roi_gap);
  d.out_base = allocate(uint64_t{d.ofs_pixel_stride} * (d.rois - 1) + bytes, 16,
                        shape.unaligned ? 1 + random_.below(15) : 0, "ROI outputs");
  return d;
}

void Stimulus::set_roi_record(const Descriptor& d, unsigned roi, const RoiRecord& record) {
  set_roi_words(d, roi, encode_record(record));
}

void Stimulus::set_roi_words(const Descriptor& d, unsigned roi, const RoiRecordWords& words) {
  uint8_t bytes[kRoiRecordBytes];
  for (unsigned word = 0; word < kRoiRecordWords; ++word)
    for (unsigned byte = 0; byte < 4; ++byte) bytes[4 * word + byte] = static_cast<uint8_t>(words[word] >> (8 * byte));
  poke(d.record_address(roi), bytes, kRoiRecordBytes);
}

void Stimulus::set_map_pixel(const Descriptor& d, unsigned x, unsigned y, int8_t value) {
  uint8_t element[16];
  std::fill(std::begin(element), std::end(element), static_cast<uint8_t>(value));
  for (unsigned g = 0; g < d.channel_groups(); ++g)
    poke(d.in_base + 16ull * x + uint64_t{y} * d.in_row_stride + uint64_t{g} * d.in_group_stride, element, 16);
}

}  // namespace kb
