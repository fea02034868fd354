#pragma once

#include <array>
#include <cstdint>

namespace kb {

enum class Opcode : uint8_t { kConv = 0, kDepthwise = 1, kDeformable = 2, kMatmul = 3 };

enum Pool : uint8_t { kPoolNone = 0, kPool1x2 = 1, kPool2x1 = 2, kPool2x2 = 3 };

enum ErrorCode : uint8_t {
  kErrNone = 0x00,
  kErrOpcode = 0x01,
  kErrReserved = 0x02,
  kErrKernel = 0x03,
  kErrStride = 0x04,
  kErrDilation = 0x05,
  kErrSize = 0x06,
  kErrTileShape = 0x07,
  kErrTileFit = 0x08,
  kErrOffsetGroups = 0x09,
  kErrAlign = 0x0a,
  kErrDeformLayout = 0x0b,
  kErrDeformPad = 0x0c,
  kErrChannels = 0x0d,
  kErrPool = 0x0e,
  kErrClip = 0x0f,
  kErrWeightWidth = 0x10,
  kErrOutputMode = 0x11,
  kErrAxiRead = 0x20,
  kErrAxiWrite = 0x21,
  kErrTailRange = 0x30,
};

constexpr unsigned kDescriptorBytes = 128;
constexpr unsigned kDescriptorWords = 32;
constexpr unsigned kWeightBlockBytes = 512;
constexpr unsigned kParameterBytes = 8;
constexpr unsigned kOffsetRecordBytes = 48;

// every field of one layer descriptor, decoded
struct Descriptor {
  unsigned opcode = 0;
  bool wgt_int4 = false;
  bool irq_en = false;
  bool fence = false;
  bool mask_en = false;
  bool offset_src_mem = false;
  unsigned offset_groups_log2 = 0;
  bool relu = false;
  unsigned pool = kPoolNone;
  bool out_offsets = false;
  int pad_value = 0;

  unsigned kernel_h = 1;
  unsigned kernel_w = 1;
  unsigned stride_h = 1;
  unsigned stride_w = 1;
  unsigned dil_h = 1;
  unsigned dil_w = 1;
  unsigned pad_top = 0;
  unsigned pad_left = 0;
  unsigned margin = 0;

  unsigned in_w = 1;
  unsigned in_h = 1;
  unsigned in_c = 1;
  unsigned out_c = 1;
  unsigned out_w = 1;
  unsigned out_h = 1;
  unsigned tile_w = 1;
  unsigned tile_h = 1;
  int out_zero_point = 0;
  int clip_min = -128;
  int clip_max = 127;

  uint64_t in_base = 0;
  uint32_t in_pixel_stride = 0;
  uint32_t in_row_stride = 0;
  uint32_t in_group_stride = 0;
  uint64_t out_base = 0;
  uint32_t out_pixel_stride = 0;
  uint32_t out_row_stride = 0;
  uint32_t out_group_stride = 0;
  uint64_t wgt_base = 0;
  uint64_t par_base = 0;
  uint64_t ofs_base = 0;
  uint32_t ofs_pixel_stride = 0;
  uint32_t ofs_row_stride = 0;
  uint64_t ofs_wgt_base = 0;
  uint64_t ofs_par_base = 0;

  Opcode mode() const { return static_cast<Opcode>(opcode); }
  unsigned groups() const { return 1u << offset_groups_log2; }
  unsigned taps() const { return kernel_h * kernel_w; }
  unsigned input_blocks() const { return wgt_int4 ? (in_c + 31) / 32 : (in_c + 15) / 16; }
  unsigned output_groups() const { return (out_c + 31) / 32; }
};

using DescriptorWords = std::array<uint32_t, kDescriptorWords>;

DescriptorWords encode(const Descriptor& descriptor);
Descriptor decode(const DescriptorWords& words);

// first failing validity rule, in the order the rules are checked
ErrorCode validate(const DescriptorWords& words);

// columns and rows of one tile's input window, margins included
void tile_window(const Descriptor& descriptor, unsigned* width, unsigned* height);

const char* error_name(unsigned code);

}  // namespace kb
